# Block timing constraints
set clock_period 2778

# Port budgets
# The logic beyond a port may take 30 % of the cycle at the slow corner.
# At the fast corner a neighbouring flop launches 25 ps after the edge
# and needs 15 ps of hold.
set input_delay_max [expr {0.3 * $clock_period}]
set input_delay_min 25
set output_delay_max [expr {0.3 * $clock_period}]
set output_delay_min -15

# Budgets from the parent
# Three ports of gb_seq_ctx take their maximum delays from the logic beyond them,
# because the paths between them have no register in the block and end on registers
# through the logic of gb_seq. Each budget is the delay of that logic at the slow
# corner with ideal wires, plus 10 % and 50 ps for wires (Implementation chapter,
# Layout).
set parent_budgets {
  gb_seq_ctx {
    free_lines {input 990}
    alloc_lines {output 740}
    alloc_grains {output 140}
  }
}

create_clock -name core_clock -period $clock_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]

# Time ports against a register clock pin
# The port flops of neighbouring units hang on the same clock tree, so their
# launch and capture follow its insertion delay. Before the tree is built the pin
# sees the ideal edge, and afterwards its propagated latency at each corner. A
# block without registers keeps the clock edge itself.
set port_reference [lindex [all_registers -clock_pins] 0]
set reference_args {}
if {$port_reference ne ""} {
  set reference_args [list -reference_pin $port_reference]
}

# Drive and load every port like a neighbouring unit
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# Apply port delays
set_input_delay -max $input_delay_max -clock core_clock {*}$reference_args $data_inputs
set_input_delay -min $input_delay_min -clock core_clock {*}$reference_args $data_inputs
set_output_delay -max $output_delay_max -clock core_clock {*}$reference_args [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock {*}$reference_args [all_outputs]

# Replace the maximum delays of the budgeted ports
set design [current_design]
if {[dict exists $parent_budgets $design]} {
  dict for {port budget} [dict get $parent_budgets $design] {
    lassign $budget direction delay
    set ports [get_ports -quiet $port]
    if {[llength $ports] == 0} {
      error "$design has no port $port"
    }
    set_${direction}_delay -max $delay -clock core_clock {*}$reference_args $ports
  }
}
