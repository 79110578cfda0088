// RAM macro view check

module tb_ram_macros;

  // The synth-check target lists every RAM configuration of the design here
  `include "ram_configs.svh"

  localparam int unsigned CYCLES = 20000;

  logic clk;
  logic rst_n;
  logic [CONFIGS-1:0] done;
  int unsigned compared[CONFIGS];
  int unsigned errors[CONFIGS];

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Hold reset for the first cycles, so the RAM checks start from reset
  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
  end

  for (genvar i = 0; i < CONFIGS; i++) begin : g_config
    if (CONFIG_TWO_PORT[i]) begin : g_1r1w
      tb_ram_pair_1r1w #(
          .WIDTH (CONFIG_WIDTH[i]),
          .DEPTH (CONFIG_DEPTH[i]),
          .CYCLES(CYCLES)
      ) u_pair (
          .clk_i     (clk),
          .rst_ni    (rst_n),
          .done_o    (done[i]),
          .compared_o(compared[i]),
          .errors_o  (errors[i])
      );
    end else begin : g_1rw
      tb_ram_pair_1rw #(
          .WIDTH (CONFIG_WIDTH[i]),
          .DEPTH (CONFIG_DEPTH[i]),
          .CYCLES(CYCLES)
      ) u_pair (
          .clk_i     (clk),
          .rst_ni    (rst_n),
          .done_o    (done[i]),
          .compared_o(compared[i]),
          .errors_o  (errors[i])
      );
    end
  end

  // Report progress
  initial begin
    for (int unsigned step = 1; step < 4; step++) begin
      repeat (CYCLES / 4) @(posedge clk);
      $display("tb_ram_macros: %0d of %0d cycles", step * CYCLES / 4, CYCLES);
    end
  end

  // Score every configuration once all are done
  initial begin
    int unsigned passed;
    int unsigned failed;
    passed = 0;
    failed = 0;
    wait (&done);
    for (int unsigned i = 0; i < CONFIGS; i++) begin
      if (errors[i] == 0 && compared[i] > 0) begin
        passed++;
        $display("PASS %s %0dx%0d: %0d cycles compared", CONFIG_TWO_PORT[i] ? "1r1w" : "1rw",
                 CONFIG_WIDTH[i], CONFIG_DEPTH[i], compared[i]);
      end else begin
        failed++;
        $display("FAIL %s %0dx%0d: %0d of %0d cycles differ", CONFIG_TWO_PORT[i] ? "1r1w" : "1rw",
                 CONFIG_WIDTH[i], CONFIG_DEPTH[i], errors[i], compared[i]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
