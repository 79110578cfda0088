// Clock-domain crossing unit test

`timescale 1ps / 1ps

module tb_cdc;

  localparam int BENCHES = 8;

  logic start = 1'b0;
  logic [BENCHES-1:0] done;
  int errors[BENCHES];
  int checks[BENCHES];
  string names[BENCHES] = '{
      "fifo core to word",
      "fifo word to core",
      "fifo slow writer, depth 4",
      "fifo near-equal clocks",
      "bundle word to core",
      "bundle core to word",
      "bundle slow destination",
      "pulse and clock gate"
  };

  tb_cdc_fifo #(
      .WR_HALF(870),
      .RD_HALF(1286),
      .NAME   ("fifo core to word")
  ) u_fifo_core_word (
      .start_i (start),
      .done_o  (done[0]),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );

  tb_cdc_fifo #(
      .WR_HALF(1286),
      .RD_HALF(870),
      .NAME   ("fifo word to core")
  ) u_fifo_word_core (
      .start_i (start),
      .done_o  (done[1]),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );

  tb_cdc_fifo #(
      .WR_HALF   (5000),
      .RD_HALF   (1502),
      .DEPTH_LOG2(2),
      .NAME      ("fifo slow writer")
  ) u_fifo_slow (
      .start_i (start),
      .done_o  (done[2]),
      .errors_o(errors[2]),
      .checks_o(checks[2])
  );

  tb_cdc_fifo #(
      .WR_HALF(2000),
      .RD_HALF(1990),
      .NAME   ("fifo near-equal")
  ) u_fifo_equal (
      .start_i (start),
      .done_o  (done[3]),
      .errors_o(errors[3]),
      .checks_o(checks[3])
  );

  tb_cdc_bundle #(
      .SRC_HALF(1286),
      .DST_HALF(870),
      .NAME    ("bundle word to core")
  ) u_bundle_word_core (
      .start_i (start),
      .done_o  (done[4]),
      .errors_o(errors[4]),
      .checks_o(checks[4])
  );

  tb_cdc_bundle #(
      .SRC_HALF(870),
      .DST_HALF(1286),
      .NAME    ("bundle core to word")
  ) u_bundle_core_word (
      .start_i (start),
      .done_o  (done[5]),
      .errors_o(errors[5]),
      .checks_o(checks[5])
  );

  tb_cdc_bundle #(
      .SRC_HALF(870),
      .DST_HALF(5000),
      .RESETS  (1'b0),
      .NAME    ("bundle slow destination")
  ) u_bundle_slow (
      .start_i (start),
      .done_o  (done[6]),
      .errors_o(errors[6]),
      .checks_o(checks[6])
  );

  tb_cdc_pulse u_pulse (
      .start_i (start),
      .done_o  (done[7]),
      .errors_o(errors[7]),
      .checks_o(checks[7])
  );

  initial begin
    int unsigned seed = 1;
    int passed = 0;
    int failed = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("cdc: %0d benches started", BENCHES);
    $fflush();
    start = 1'b1;
    for (int i = 0; i < BENCHES; i++) begin
      wait (done[i]);
      if (errors[i] == 0 && checks[i] > 0) begin
        passed++;
        $display("test %s: passed, %0d checks", names[i], checks[i]);
      end else begin
        failed++;
        $display("test %s: FAILED, %0d errors in %0d checks", names[i], errors[i], checks[i]);
      end
      $fflush();
    end
    if (elw_crossing_monitor_pkg::failures == 0) begin
      passed++;
      $display("test output monitor: passed");
    end else begin
      failed++;
      $display("test output monitor: FAILED, %0d outputs changed between edges of their own clock",
               elw_crossing_monitor_pkg::failures);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
