# Elwha-DBA timing repair hooks

source $::env(ELW_IO_TCL)

# Count the port delays from the register clock pin of median clock arrival
# once the clocks are propagated. A neighbouring block on a balanced clock
# tree sees the clock about as late as this block's flops, while the SDC
# refers the delays to the ideal edge, which after clock tree synthesis makes
# every input path a hold miss of the whole insertion delay.
proc elw_refer_io_delays {} {
  set propagated 0
  foreach clock [all_clocks] {
    if {[get_property $clock is_propagated]} {
      set propagated 1
    }
  }
  if {!$propagated} {
    return
  }
  set references [elw_median_clock_pins]
  dict for {clock pin} $references {
    puts "elw: port delays of $clock count from [get_full_name $pin],\
      [format %.1f [get_property $pin arrival_min_rise]] ps after the ideal edge"
  }
  elw_io_delays $references
}

# Let timing repair add buffers up to ELW_MAX_BUFFER_PERCENT of the cells.
# The flow stops at 20 percent by default (RSZ-0060), which a block with
# wide inputs passes in clock tree synthesis.
if {[info procs elw_stock_repair_timing_helper] eq ""} {
  rename repair_timing_helper elw_stock_repair_timing_helper
  proc repair_timing_helper {args} {
    elw_refer_io_delays
    elw_stock_repair_timing_helper {*}$args -max_buffer_percent $::env(ELW_MAX_BUFFER_PERCENT)
  }
}
