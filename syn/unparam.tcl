# Drop the parameters of model instances
# A model is one liberty cell, so the overrides that its parent passes mean nothing
# to it, and OpenROAD rejects a netlist with parameters on a library cell.
foreach base [split [string trim $::env(GB_ABSTRACT_BASES)]] {
  set block [lindex [split [file tail $base] .] 0]
  set handle [open $base.params r]
  foreach name [split [string trim [read $handle]]] {
    if { $name ne "" } {
      setparam -unset $name t:$block
    }
  }
  close $handle
}
