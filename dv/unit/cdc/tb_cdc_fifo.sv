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

  // Every accepted record is unique and waits in the list until it is read
  tb_cdc_pkg::record_list #(WIDTH) waiting = new;
  logic [WIDTH-1:0] next_value = 1;
  logic held_valid = 1'b0;
  logic [WIDTH-1:0] held_data;
  int write_percent = 50;
  int read_percent = 50;
  int transfers = 0;
  int full_seen = 0;

  // A side sees its partner's reset within three of its own edges
  localparam time WRITE_GRACE = 3 * 2 * WR_HALF + 2;
  localparam time READ_GRACE = 3 * 2 * RD_HALF + 2;

  // Flops start unknown until the first clock edge in reset, so checks start
  // once both clocks have ticked in reset
  localparam int SETTLED = 25000;

  // Count each side's edges since its own pin rose and since the partner's
  // pin fell. The first two after its own release are quiet.
  int wr_up_edges = 0;
  int rd_up_edges = 0;
  int wr_partner_edges = 0;
  int rd_partner_edges = 0;
  int release_checks = 0;
  int partner_checks = 0;

  always @(negedge wr_rst_n or negedge rd_rst_n) waiting.reset($time);

  always @(negedge rd_rst_n) wr_partner_edges = 0;
  always @(negedge wr_rst_n) rd_partner_edges = 0;

  // Writer, holding each record until it is taken
  always @(posedge wr_clk) begin
    if ((wr_valid && wr_ready) || !wr_valid) begin
      if (wr_valid) waiting.add(wr_data, $time, WRITE_GRACE);
      wr_valid <= 1'b0;
      if (($urandom % 100) < write_percent) begin
        wr_valid <= 1'b1;
        wr_data <= next_value;
        next_value <= next_value + 1;
      end
    end else begin
      if (wr_rst_n && rd_rst_n && waiting.records.size() >= (1 << DEPTH_LOG2)) full_seen++;
    end
    if (!wr_rst_n) wr_up_edges = 0;
    else if (wr_up_edges < 3) wr_up_edges++;
    if (wr_partner_edges < 4) wr_partner_edges++;
    if (!wr_rst_n && $time > SETTLED) begin
      check(!wr_ready, "write ready while the write side is in reset");
    end
    if (!rd_rst_n && wr_partner_edges >= 3 && $time > SETTLED) begin
      partner_checks++;
      check(!wr_ready, "write ready three write cycles into a read reset");
    end
    if (wr_up_edges inside {[1 : 2]} && $time > SETTLED) begin
      release_checks++;
      check(!wr_ready, "write ready in a release cycle");
    end
  end

  // Reader, checking order, loss, staleness and the stream hold rule
  always @(posedge rd_clk) begin
    if (!rd_rst_n) rd_up_edges = 0;
    else if (rd_up_edges < 3) rd_up_edges++;
    if (rd_partner_edges < 4) rd_partner_edges++;
    if (rd_up_edges inside {[1 : 2]} && $time > SETTLED) begin
      release_checks++;
      check(!rd_valid, "read valid in a release cycle");
    end
    if (!wr_rst_n && rd_partner_edges >= 3 && $time > SETTLED) begin
      partner_checks++;
      check(!rd_valid, "read valid three read cycles into a write reset");
    end
    if (!rd_rst_n) begin
      if ($time > SETTLED) check(!rd_valid, "read valid while the read side is in reset");
      held_valid <= 1'b0;
    end else begin
      if (held_valid && rd_valid) begin
        check(rd_data == held_data, "read beat changed before it was taken");
      end
      if (held_valid && !rd_valid) begin
        check(waiting.reset_at > 0 && $time - waiting.reset_at < READ_GRACE + 2 * RD_HALF,
              "read beat withdrawn with no reset");
      end
      if (rd_valid && rd_ready) begin
        transfers++;
        waiting.arrive(rd_data, $time, READ_GRACE, failures);
        report(failures);
      end
      held_valid <= rd_valid && !rd_ready;
      held_data  <= rd_data;
    end
    rd_ready <= ($urandom % 100) < read_percent;
  end

  // Fail once for each failure the record list returns
  string failures[$];

  function automatic void report(ref string found[$]);
    foreach (found[i]) check(0, found[i]);
    if (found.size() == 0) check(1, "");
    found.delete();
  endfunction

  task automatic run_words(int count);
    repeat (count) @(posedge rd_clk);
  endtask

  // Reset one side at a time that falls between clock edges, for a length in
  // picoseconds that may be shorter than one cycle of either clock
  task automatic pulse_reset(bit write_side, int length);
    #(2 * ($urandom % 2498) + 13);
    if (write_side) wr_rst_n = 1'b0;
    else rd_rst_n = 1'b0;
    #(2 * (length / 2) + 2);
    if (write_side) wr_rst_n = 1'b1;
    else rd_rst_n = 1'b1;
  endtask

  // Drop the doomed records left and fail on any other
  task automatic drain();
    write_percent = 0;
    read_percent  = 100;
    run_words(200);
    waiting.settle(failures);
    report(failures);
  endtask

  int short_pulses = 0;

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

    // Reset of each side alone, in mid-traffic and with a full FIFO, at
    // random phases and lengths, a third of them shorter than a cycle
    for (int round = 0; round < 48; round++) begin
      int earlier_count;
      int length;
      write_percent = 20 + ($urandom % 80);
      read_percent = (round % 3 == 2) ? 5 : 20 + ($urandom % 80);
      length = (round % 3 == 0) ? 20 + ($urandom % (2 * WR_HALF)) : 1000 + ($urandom % 40000);
      if (length < 2 * WR_HALF || length < 2 * RD_HALF) short_pulses++;
      run_words(100 + ($urandom % 300));
      pulse_reset(round % 2 == 0, length);
      earlier_count = transfers;
      run_words(200);
      read_percent  = 60;
      write_percent = 60;
      run_words(200);
      check(transfers > earlier_count, "no traffic after the reset");
    end

    // Both sides, overlapping in either order, and a second reset of one side
    // soon after the first
    for (int round = 0; round < 16; round++) begin
      int earlier_count;
      write_percent = 60;
      read_percent  = 60;
      run_words(100 + ($urandom % 200));
      fork
        pulse_reset(round % 2 == 0, 20 + ($urandom % 8000));
        pulse_reset(round % 2 == 1, 20 + ($urandom % 8000));
      join
      if (round % 4 == 3) begin
        #(2 * ($urandom % 8000) + 1);
        pulse_reset(round % 8 == 3, 20 + ($urandom % 3000));
      end
      earlier_count = transfers;
      run_words(400);
      check(transfers > earlier_count, "no traffic after the resets");
    end
    drain();
    check(full_seen > 0, "FIFO never filled");
    check(release_checks > 0 && partner_checks > 0, "no release or partner reset cycle checked");
    check(short_pulses > 0, "no reset shorter than a cycle");
    $display("[%0t] %s: %0d transfers, %0d doomed records dropped, %0d short resets, %0d checks",
             $time, NAME, transfers, waiting.dropped, short_pulses, checks);
    errors_o = errors;
    checks_o = checks;
    done_o   = 1'b1;
  end

endmodule
