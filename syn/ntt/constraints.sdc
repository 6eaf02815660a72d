# NTT datapath synthesis timing
set clk_period 2778
set io_delay_max [expr {$clk_period * 0.2}]
set io_delay_min 0

create_clock -name core_clock -period $clk_period [get_ports clk]

# Apply port delays
set_input_delay -max $io_delay_max -clock core_clock [all_inputs -no_clocks]
set_input_delay -min $io_delay_min -clock core_clock [all_inputs -no_clocks]
set_output_delay -max $io_delay_max -clock core_clock [all_outputs]
set_output_delay -min $io_delay_min -clock core_clock [all_outputs]

# Leave the reset untimed before placement because it is not yet buffered
set_false_path -from [get_ports rst_n]
