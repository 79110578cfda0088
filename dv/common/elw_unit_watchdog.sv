// Unit bench watchdog

module elw_unit_watchdog;
  timeunit 1ns; timeprecision 1ps;

  longint unsigned limit_ns;

  // Stop the bench at the simulated time given by +watchdog_ns, and fail it
  initial begin
    if ($value$plusargs("watchdog_ns=%d", limit_ns)) begin
      #(limit_ns);
      $display("FAIL unit watchdog: bench still running at %0d ns", $time);
      $fatal(1, "unit watchdog expired");
    end
  end

  // Report the simulated time, from which the mutant runner sets the limit
  final $display("unit watchdog: bench ended at %0d ns", $time);
endmodule

// The Makefile names the bench top with ELW_UNIT_TOP
bind `ELW_UNIT_TOP elw_unit_watchdog unit_watchdog ();
