[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc boolector

[script]
read_slang -I . gb_cmd.v gb_cmd_queue.v gb_cmd_stat.v gb_cmd_fv.sv --top gb_cmd_fv
prep -top gb_cmd_fv

[files]
rtl/include/gb_defs.vh
rtl/units/gb_cmd.v
rtl/units/gb_cmd_queue.v
rtl/units/gb_cmd_stat.v
dv/formal/cmd/gb_cmd_fv.sv
