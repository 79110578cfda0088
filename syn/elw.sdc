# Elwha-DBA timing constraints

# Periods in ps, the time unit of the ASAP7 libraries
set core_period 1739
set word_period 2572

# Read the port delay rules, which the layout flow applies again after clock
# tree synthesis
if {![info exists ::env(ELW_IO_TCL)]} {
  error "ELW_IO_TCL does not name syn/elw_io.tcl"
}
source $::env(ELW_IO_TCL)

# Name the design, elw_top or one unit
if {[info exists ::env(ELW_TOP)]} {
  set design $::env(ELW_TOP)
} else {
  set design $::env(DESIGN_NAME)
}

# Create the clocks. The top level and elw_tod have both clock ports. Every
# other unit has one clk_i, on the word clock for elw_brx and on the core clock
# otherwise.
set single_clock ""
if {[llength [get_ports -quiet clk_i]]} {
  if {$design eq "elw_brx"} {
    create_clock -name clk_word_i -period $word_period [get_ports clk_i]
    set single_clock clk_word_i
  } else {
    create_clock -name clk_core_i -period $core_period [get_ports clk_i]
    set single_clock clk_core_i
  }
} else {
  create_clock -name clk_core_i -period $core_period [get_ports clk_core_i]
  create_clock -name clk_word_i -period $word_period [get_ports clk_word_i]
}

# Apply input and output delays from the ideal clock edges
elw_io_delays

# Drive the inputs and load the outputs like neighbouring logic
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# Release the reset synchronizers asynchronously. The first flop of each may
# go metastable when its reset pin rises, and the second flop samples a settled
# level a cycle later, so recovery and removal are not checked at their pins.
set synchronizer_resets [get_pins -hierarchical -quiet \
  {*reset_sync*stages_q*/RESETN *reset_sync*stages_q*/SETN}]
if {[llength $synchronizer_resets]} {
  set_false_path -to $synchronizer_resets
}

# Leave the reset ports and synchronized resets untimed in the timing of make
# synth, which runs before placement. Each reset is one unbuffered net with
# thousands of loads there, which shows several ns. The layout flow buffers
# these nets and times recovery and removal from the ports, with their input
# delays, and from the synchronizer outputs.
if {[info exists ::env(ELW_RESETS_UNBUFFERED)] && $::env(ELW_RESETS_UNBUFFERED)} {
  set reset_ports [get_ports -quiet {rst_ni rst_core_ni rst_word_ni}]
  set reset_outputs [get_pins -hierarchical -quiet *reset_sync/rst_no]
  if {[llength $reset_ports]} {
    set_false_path -from $reset_ports
  }
  if {[llength $reset_outputs]} {
    set_false_path -through $reset_outputs
  }
}

# Constrain each clock crossing through its synchronizer or FIFO. Any other
# path between the two clocks stays timed as a synchronous path, where the
# unrelated periods leave almost no time, so an unsynchronized crossing fails.
if {$single_clock eq ""} {

  # Limit the delay into the first flop of every two-flop synchronizer to one
  # core period. The async FIFO passes its gray pointers through these, and
  # a gray code must arrive within one source cycle to stay one-bit steps.
  set synchronizer_inputs [get_pins -hierarchical -quiet *meta_q*/D]
  if {[llength $synchronizer_inputs]} {
    set_max_delay -ignore_clock_latency $core_period -to $synchronizer_inputs
    set_false_path -hold -to $synchronizer_inputs
  }

  # Limit the delay from the async FIFO storage and the bundle data register
  # into the other domain to one core period. Both hold their data for at
  # least two destination cycles before the synchronized pointer or request
  # lets the destination read it, so hold is not checked.
  set held_data [get_pins -hierarchical -quiet {*storage_q*/Q* *src_data_q*/Q*}]
  if {[llength $held_data]} {
    foreach {launch capture} {clk_core_i clk_word_i clk_word_i clk_core_i} {
      set_max_delay -ignore_clock_latency $core_period -from [get_clocks $launch] \
        -through $held_data -to [get_clocks $capture]
      set_false_path -hold -from [get_clocks $launch] -through $held_data \
        -to [get_clocks $capture]
    }
  }
}
