// Asynchronous FIFO bench

`timescale 1ps / 1ps

module tb_cdc_fifo #(
    parameter int    WR_HALF    = 870,
    parameter int    RD_HALF    = 1286,
    parameter int    DEPTH_LOG2 = 4,
    parameter string NAME       = "fifo"
) (
    input  logic start_i,
    output logic done_o,
    output int   errors_o,
    output int   checks_o
);

  localparam int WIDTH = 32;

  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  logic wr_rst_n = 1'b0;
  logic rd_rst_n = 1'b0;
  logic wr_valid = 1'b0;
  logic wr_ready;
  logic [WIDTH-1:0] wr_data = '0;
  logic rd_valid;
  logic rd_ready = 1'b0;
  logic [WIDTH-1:0] rd_data;

  // Keep every clock edge on an even picosecond and every reset edge on an
  // odd one, so the two never meet in the same time step
  initial begin
    #(2 * (WR_HALF / 6));
    forever #(WR_HALF) wr_clk = !wr_clk;
  end

  initial begin
    #(2 * (RD_HALF / 14));
    forever #(RD_HALF) rd_clk = !rd_clk;
  end

  elw_fifo_async #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) dut (
      .wr_clk_i  (wr_clk),
      .wr_rst_ni (wr_rst_n),
      .wr_valid_i(wr_valid),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_data),
      .rd_clk_i  (rd_clk),
      .rd_rst_ni (rd_rst_n),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready),
      .rd_data_o (rd_data)
  );

  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 10) $display("[%0t] ERROR %s: %s", $time, NAME, message);
    end
  endfunction

  // Every accepted record is unique and waits here until it is read. A reset
  // of either side discards whatever is waiting.
  logic [WIDTH-1:0] waiting[$];
  logic [WIDTH-1:0] next_value = 1;
  logic held_valid = 1'b0;
  logic [WIDTH-1:0] held_data;
  int write_percent = 50;
  int read_percent = 50;
  int transfers = 0;
  int full_seen = 0;

  // Flops start unknown until the first clock edge in reset, so checks start
  // once both clocks have ticked in reset
  localparam int SETTLED = 25000;

  // Count each side's edges since both pins are high. The first two are the
  // release cycles of that side's reset synchronizer, still quiet.
  int wr_up_edges = 0;
  int rd_up_edges = 0;
  int release_checks = 0;

  always @(negedge wr_rst_n or negedge rd_rst_n) begin
    waiting.delete();
    held_valid <= 1'b0;
  end

  // Writer, holding each record until it is taken
  always @(posedge wr_clk) begin
    if ((wr_valid && wr_ready) || !wr_valid) begin
      if (wr_valid) waiting.push_back(wr_data);
      wr_valid <= 1'b0;
      if (($urandom % 100) < write_percent) begin
        wr_valid <= 1'b1;
        wr_data <= next_value;
        next_value <= next_value + 1;
      end
    end else begin
      if (wr_rst_n && rd_rst_n && waiting.size() >= (1 << DEPTH_LOG2)) full_seen++;
    end
    if (!wr_rst_n || !rd_rst_n) wr_up_edges = 0;
    else if (wr_up_edges < 3) wr_up_edges++;
    if ((!wr_rst_n || !rd_rst_n) && $time > SETTLED) begin
      check(!wr_ready, "write ready while a side is in reset");
    end
    if (wr_up_edges inside {[1 : 2]} && $time > SETTLED) begin
      release_checks++;
      check(!wr_ready, "write ready in a release cycle");
    end
  end

  // Reader, checking order and the stream hold rule

  always @(posedge rd_clk) begin
    if (!rd_rst_n || !wr_rst_n) rd_up_edges = 0;
    else if (rd_up_edges < 3) rd_up_edges++;
    if (rd_up_edges inside {[1 : 2]} && $time > SETTLED) begin
      release_checks++;
      check(!rd_valid, "read valid in a release cycle");
    end
    if (!rd_rst_n || !wr_rst_n) begin
      if ($time > SETTLED) check(!rd_valid, "read valid while a side is in reset");
      held_valid <= 1'b0;
    end else begin
      if (held_valid) begin
        check(rd_valid && rd_data == held_data, "read beat changed earlier_count it was taken");
      end
      if (rd_valid && rd_ready) begin
        transfers++;
        if (waiting.size() == 0) begin
          check(0, $sformatf("read %0d with nothing written", rd_data));
        end else begin
          automatic logic [WIDTH-1:0] expected = waiting.pop_front();
          check(rd_data == expected, $sformatf("read %0d, expected %0d", rd_data, expected));
        end
      end
      held_valid <= rd_valid && !rd_ready;
      held_data  <= rd_data;
    end
    rd_ready <= ($urandom % 100) < read_percent;
  end

  task automatic run_words(int count);
    repeat (count) @(posedge rd_clk);
  endtask

  // Reset one side at a time that falls between clock edges
  task automatic pulse_reset(bit write_side, int length);
    #(2 * ($urandom % 498) + 13);
    if (write_side) wr_rst_n = 1'b0;
    else rd_rst_n = 1'b0;
    #(length * 1000 + 18);
    if (write_side) wr_rst_n = 1'b1;
    else rd_rst_n = 1'b1;
  endtask

  task automatic drain();
    write_percent = 0;
    read_percent  = 100;
    run_words(200);
    check(waiting.size() == 0, $sformatf("%0d records lost", waiting.size()));
  endtask

  initial begin
    done_o = 1'b0;
    wait (start_i);
    #(SETTLED + 1);
    wr_rst_n = 1'b1;
    #(3216);
    rd_rst_n = 1'b1;

    // Random traffic
    run_words(4000);
    drain();

    // Reset of each side alone, in mid-traffic, then a full FIFO
    for (int round = 0; round < 12; round++) begin
      int earlier_count;
      write_percent = 20 + ($urandom % 80);
      read_percent  = (round % 3 == 2) ? 5 : 20 + ($urandom % 80);
      run_words(300 + ($urandom % 500));
      pulse_reset(round % 2 == 0, 1 + ($urandom % 40));
      earlier_count = transfers;
      run_words(400);
      read_percent  = 60;
      write_percent = 60;
      run_words(200);
      check(transfers > earlier_count, "no traffic after the reset");
    end

    // Both sides together
    fork
      pulse_reset(1, 10);
      pulse_reset(0, 20);
    join
    run_words(1000);
    drain();
    check(full_seen > 0, "FIFO never filled");
    check(release_checks > 0, "no release cycle checked");
    $display("[%0t] %s: %0d transfers, %0d release cycles checked, %0d checks", $time, NAME,
             transfers, release_checks, checks);
    errors_o = errors;
    checks_o = checks;
    done_o   = 1'b1;
  end

endmodule
