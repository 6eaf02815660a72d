# Routed timing at both corners, router DRC and unrouted nets
define_corners WC BC
foreach lib $::env(WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $::env(SIGNOFF_RESULTS)/6_final.odb
read_sdc $::env(SIGNOFF_RESULTS)/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(SIGNOFF_RESULTS)/6_final.spef

# Count signal nets with pins to connect but no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {POWER GROUND} && [llength [$net getITerms]] + [llength [$net getBTerms]] > 1
      && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "unrouted nets $unrouted"

# Count router DRC violations
set drc 0
set report [open $::env(SIGNOFF_DRC)]
foreach line [split [read $report] "\n"] {
  if {[string match "violation type:*" [string trim $line]]} {
    incr drc
  }
}
close $report
puts "drc violations $drc"

# Report the worst paths and slacks of each corner
foreach corner {WC BC} {
  report_checks -path_delay max -scenes $corner -digits 1
  report_checks -path_delay min -scenes $corner -digits 1
}
foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  puts [format "setup %s %.1f ps" $corner [expr {1e12 * [sta::worst_slack_scene $scene max]}]]
  puts [format "hold %s %.1f ps" $corner [expr {1e12 * [sta::worst_slack_scene $scene min]}]]
}
