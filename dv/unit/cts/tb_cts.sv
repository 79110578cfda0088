// Cooperative path unit testbench

module tb_cts;

  logic single_done;
  logic dual_done;
  logic single_abort;
  logic dual_abort;
  int   single_passed;
  int   single_failed;
  int   single_latency;
  int   dual_passed;
  int   dual_failed;
  int   dual_latency;

  cts_bench #(
      .NUM_CHANNELS(1)
  ) u_single (
      .start_i  (1'b1),
      .done_o   (single_done),
      .abort_o  (single_abort),
      .passed_o (single_passed),
      .failed_o (single_failed),
      .latency_o(single_latency)
  );

  cts_bench #(
      .NUM_CHANNELS(2)
  ) u_dual (
      .start_i  (single_done),
      .done_o   (dual_done),
      .abort_o  (dual_abort),
      .passed_o (dual_passed),
      .failed_o (dual_failed),
      .latency_o(dual_latency)
  );

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) $display("tb_cts: seed %0d", seed);
    #1;
    wait (dual_done || single_abort || dual_abort);
    if (single_abort || dual_abort) $display("tb_cts: stopped by the cycle watchdog");
    $display("tb_cts: maximum verdict latency %0d cycles (single), %0d cycles (dual)",
             single_latency, dual_latency);
    $display("%0d passed, %0d failed", single_passed + dual_passed, single_failed + dual_failed);
    $finish;
  end

endmodule
