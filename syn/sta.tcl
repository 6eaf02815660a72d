# Slow-corner timing of a synthesized unit
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_db $::env(STA_DB)
read_sdc $::env(STA_SDC)

# Buffer the ports as placement will, then the high-fanout nets in place of the repair
# after placement. The repair leaves a net driven by an input port alone, so without the
# port buffers an input that reaches many macros would show its whole load on the port.
buffer_ports -buffer_cell BUFx2_ASAP7_75t_R
repair_design -pre_placement

# Report the worst paths, one per endpoint, then the summary
report_checks -path_delay max -group_path_count $::env(STA_PATHS) -endpoint_path_count 1 \
  -fields {fanout} -digits 1
puts "violating endpoints [sta::endpoint_violation_count max]"
report_worst_slack -max -digits 1
report_tns -max -digits 1
