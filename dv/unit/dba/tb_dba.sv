// Allocator unit test

module tb_dba;
  import elw_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  logic clk = 1'b0;
  logic start_single = 1'b0;
  logic start_dual = 1'b0;
  logic start_small = 1'b0;
  logic done_single;
  logic done_dual;
  logic done_small;
  int   passed_single;
  int   passed_dual;
  int   passed_small;
  int   failed_single;
  int   failed_dual;
  int   failed_small;

  always #1 clk = ~clk;

  tb_dba_env #(
      .NUM_CHANNELS(1),
      .NUM_QUEUES_P(NUM_QUEUES),
      .BUILDS      (12),
      .NAME        ("single")
  ) u_single (
      .clk   (clk),
      .start (start_single),
      .done  (done_single),
      .passed(passed_single),
      .failed(failed_single)
  );

  tb_dba_env #(
      .NUM_CHANNELS(2),
      .NUM_QUEUES_P(NUM_QUEUES),
      .BUILDS      (12),
      .NAME        ("dual")
  ) u_dual (
      .clk   (clk),
      .start (start_dual),
      .done  (done_dual),
      .passed(passed_dual),
      .failed(failed_dual)
  );

  tb_dba_env #(
      .NUM_CHANNELS(2),
      .NUM_QUEUES_P(8),
      .BUILDS      (60),
      .NAME        ("small")
  ) u_small (
      .clk   (clk),
      .start (start_small),
      .done  (done_small),
      .passed(passed_small),
      .failed(failed_small)
  );

  // Run the configurations one after the other, or the one named by +config
  initial begin
    int unsigned seed;
    string only;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("config=%s", only)) begin
      only = "";
    end
    void'($urandom(seed));
    $display("tb_dba: seed %0d", seed);

    // Let every environment clear its done flag first
    repeat (2) @(posedge clk);
    if (only == "" || only == "single") begin
      start_single = 1'b1;
      wait (done_single);
    end
    if (only == "" || only == "dual") begin
      start_dual = 1'b1;
      wait (done_dual);
    end
    if (only == "" || only == "small") begin
      start_small = 1'b1;
      wait (done_small);
    end

    $display("tb_dba: single %0d passed, %0d failed", passed_single, failed_single);
    $display("tb_dba: dual %0d passed, %0d failed", passed_dual, failed_dual);
    $display("tb_dba: small %0d passed, %0d failed", passed_small, failed_small);
    $display("%0d passed, %0d failed", passed_single + passed_dual + passed_small,
             failed_single + failed_dual + failed_small);
    $finish;
  end

endmodule
