# Elwha-DBA port delays

# Leave a quarter of the period to the logic outside the block, and assume a
# short external path of 5 percent for hold at the inputs
set ::elw_io_max_fraction 0.25
set ::elw_io_min_fraction 0.05

# Name the ports of the word clock where the design has both clocks
set ::elw_word_patterns {rst_word_ni phy_* pps_i tod_* frame_start_o word_*}

# Keep word_up_o of elw_tod on the core clock. It is the word reset as the
# core domain sees it, driven by a core-clock synchronizer for the register
# block, although its name matches the word ports.
set ::elw_core_ports {word_up_o}

# Sort the ports by clock. A design with one clock puts every port on it.
proc elw_port_clock {port} {
  set clocks [all_clocks]
  if {[llength $clocks] == 1} {
    return [get_full_name [lindex $clocks 0]]
  }
  if {[get_full_name $port] in $::elw_core_ports} {
    return clk_core_i
  }
  foreach pattern $::elw_word_patterns {
    if {[string match $pattern [get_full_name $port]]} {
      return clk_word_i
    }
  }
  return clk_core_i
}

# Set the minimum and maximum delay of every port. With a reference pin given
# for a clock, its port delays count from the clock's arrival at that pin
# instead of from the ideal edge.
proc elw_io_delays {{references {}}} {
  foreach port [all_inputs -no_clocks] {
    set clock [elw_port_clock $port]
    set period [get_property [get_clocks $clock] period]
    set reference {}
    if {[dict exists $references $clock]} {
      set reference [list -reference_pin [dict get $references $clock]]
    }
    set_input_delay -clock $clock -max [expr {$::elw_io_max_fraction * $period}] {*}$reference $port
    set_input_delay -clock $clock -min [expr {$::elw_io_min_fraction * $period}] {*}$reference $port
  }
  foreach port [all_outputs] {
    set clock [elw_port_clock $port]
    set period [get_property [get_clocks $clock] period]
    set reference {}
    if {[dict exists $references $clock]} {
      set reference [list -reference_pin [dict get $references $clock]]
    }
    set_output_delay -clock $clock -max [expr {$::elw_io_max_fraction * $period}] {*}$reference $port
    set_output_delay -clock $clock -min 0 {*}$reference $port
  }
}

# Find, for each clock, the register clock pin with the median arrival of the
# clock at the fast corner
proc elw_median_clock_pins {} {
  set references {}
  foreach clock [all_clocks] {
    set arrivals {}
    foreach pin [all_registers -clock $clock -edge_triggered -clock_pins] {
      set arrival [get_property $pin arrival_min_rise]
      if {[string is double -strict $arrival]} {
        lappend arrivals [list $arrival $pin]
      }
    }
    if {[llength $arrivals]} {
      set arrivals [lsort -real -index 0 $arrivals]
      set median [lindex $arrivals [expr {[llength $arrivals] / 2}]]
      dict set references [get_full_name $clock] [lindex $median 1]
    }
  }
  return $references
}
