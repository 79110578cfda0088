# Elwha-DBA timing repair limit

# Let timing repair add buffers up to ELW_MAX_BUFFER_PERCENT of the cells.
# After clock tree synthesis every register clock arrives later than the ideal
# edge that the minimum input delays refer to, so hold repair pads each input
# path, and a block with wide inputs passes the 20 percent default
# (RSZ-0060).
if {[info procs elw_stock_repair_timing_helper] eq ""} {
  rename repair_timing_helper elw_stock_repair_timing_helper
  proc repair_timing_helper {args} {
    elw_stock_repair_timing_helper {*}$args -max_buffer_percent $::env(ELW_MAX_BUFFER_PERCENT)
  }
}
