# Slow-corner timing of the synthesized netlist
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(SYN_TOP)
read_sdc $::env(STA_SDC)

# Report the worst paths, then the register-to-register ones, then the summary
report_checks -path_delay max -group_path_count 3 -digits 1
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
