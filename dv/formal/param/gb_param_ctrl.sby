[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . gb_param_ctrl.v gb_param_ctrl_fv.sv --top gb_param_ctrl_fv
prep -top gb_param_ctrl_fv

[files]
rtl/include/gb_defs.vh
rtl/units/gb_param_ctrl.v
dv/formal/param/gb_param_ctrl_fv.sv
