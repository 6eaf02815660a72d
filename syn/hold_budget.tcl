# Hold repair buffer budget
# Give every timing repair of this step the buffer budget of GB_HOLD_BUFFER_PERCENT
if {[info commands gb_stock_repair_timing] eq ""} {
  rename repair_timing gb_stock_repair_timing
  proc repair_timing {args} {
    gb_stock_repair_timing {*}$args -max_buffer_percent $::env(GB_HOLD_BUFFER_PERCENT)
  }
}
