// Bundle synchronizer bench

`timescale 1ps / 1ps

module tb_cdc_bundle #(
    parameter int    SRC_HALF = 1286,
    parameter int    DST_HALF = 870,
    parameter bit    RESETS   = 1'b1,
    parameter string NAME     = "bundle"
) (
    input  logic start_i,
    output logic done_o,
    output int   errors_o,
    output int   checks_o
);

  localparam int WIDTH = 40;

  logic src_clk = 1'b0;
  logic dst_clk = 1'b0;
  logic src_rst_n = 1'b0;
  logic dst_rst_n = 1'b0;
  logic src_valid = 1'b0;
  logic src_ready;
  logic [WIDTH-1:0] src_data = '0;
  logic dst_valid;
  logic [WIDTH-1:0] dst_data;

  initial begin
    #(2 * (SRC_HALF / 10));
    forever #(SRC_HALF) src_clk = !src_clk;
  end

  initial begin
    #(2 * (DST_HALF / 4));
    forever #(DST_HALF) dst_clk = !dst_clk;
  end

  elw_sync_bundle #(
      .WIDTH(WIDTH)
  ) dut (
      .src_clk_i  (src_clk),
      .src_rst_ni (src_rst_n),
      .src_valid_i(src_valid),
      .src_ready_o(src_ready),
      .src_data_i (src_data),
      .dst_clk_i  (dst_clk),
      .dst_rst_ni (dst_rst_n),
      .dst_valid_o(dst_valid),
      .dst_data_o (dst_data)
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

  // Values count up and each accepted one waits in the list until it arrives
  // A side sees its partner's reset within three of its own edges, and the
  // registered destination output shows it one edge later
  localparam time SRC_GRACE = 3 * 2 * SRC_HALF + 2;
  localparam time DST_GRACE = 4 * 2 * DST_HALF + 2;
  localparam int SETTLED = 25000;

  logic [WIDTH-1:0] next_value = 1;
  tb_cdc_pkg::record_list #(WIDTH) in_flight = new;
  logic dst_reset_seen = 1'b0;
  int valid_percent = 50;
  int delivered = 0;
  int accepted = 0;
  int resets = 0;
  int src_partner_edges = 0;
  int dst_partner_edges = 0;
  int partner_checks = 0;

  always @(negedge dst_rst_n or negedge src_rst_n) in_flight.reset($time);

  always @(negedge dst_rst_n) src_partner_edges = 0;
  always @(negedge src_rst_n) dst_partner_edges = 0;

  always @(posedge src_clk) begin
    if (src_partner_edges < 4) src_partner_edges++;
    if (!src_rst_n && $time > SETTLED) check(!src_ready, "source ready in its own reset");
    if (!dst_rst_n && src_partner_edges >= 3 && $time > SETTLED) begin
      partner_checks++;
      check(!src_ready, "source ready three cycles into a destination reset");
    end
    if (!src_rst_n) begin
      src_valid <= 1'b0;
    end else if ((src_valid && src_ready) || !src_valid) begin
      if (src_valid) begin
        accepted++;
        in_flight.add(src_data, $time, SRC_GRACE);
      end
      src_valid <= 1'b0;
      if (($urandom % 100) < valid_percent) begin
        src_valid  <= 1'b1;
        src_data   <= next_value;
        next_value <= next_value + 1;
      end
    end
  end

  logic previous_valid = 1'b0;
  logic [WIDTH-1:0] previous_data;

  always @(negedge dst_rst_n or negedge src_rst_n) dst_reset_seen = 1'b1;

  always @(posedge dst_clk) begin
    if (dst_partner_edges < 4) dst_partner_edges++;
    if (!dst_rst_n && $time > SETTLED) check(!dst_valid, "destination valid in its own reset");
    if (!src_rst_n && dst_partner_edges >= 4 && $time > SETTLED) begin
      partner_checks++;
      check(!dst_valid, "destination valid four cycles into a source reset");
    end
    if (dst_rst_n) begin
      check(!(dst_valid && previous_valid), "valid longer than one cycle");
      if (dst_valid) begin
        delivered++;
        in_flight.arrive(dst_data, $time, DST_GRACE, failures);
        report(failures);
      end else if (!dst_reset_seen) begin
        check(dst_data == previous_data, "data changed between transfers");
      end
      dst_reset_seen = 1'b0;
    end
    previous_valid <= dst_valid && dst_rst_n;
    previous_data  <= dst_data;
  end

  // Fail once for each failure the record list returns
  string failures[$];

  function automatic void report(ref string found[$]);
    foreach (found[i]) check(0, found[i]);
    if (found.size() == 0) check(1, "");
    found.delete();
  endfunction

  // Drop the doomed records left and fail on any other
  task automatic settle();
    valid_percent = 0;
    run_cycles(100);
    in_flight.settle(failures);
    report(failures);
  endtask

  task automatic run_cycles(int count);
    repeat (count) @(posedge dst_clk);
  endtask

  // Reset one side for a length in picoseconds, which may be shorter than a
  // cycle of either clock
  task automatic pulse_reset(bit source_side, int length);
    #(2 * ($urandom % 2400) + 13);
    resets++;
    if (source_side) src_rst_n = 1'b0;
    else dst_rst_n = 1'b0;
    #(2 * (length / 2) + 2);
    if (source_side) src_rst_n = 1'b1;
    else dst_rst_n = 1'b1;
  endtask

  initial begin
    done_o = 1'b0;
    wait (start_i);
    #(25001);
    src_rst_n = 1'b1;
    dst_rst_n = 1'b1;
    run_cycles(5000);
    valid_percent = 100;
    run_cycles(3000);
    settle();
    check(in_flight.dropped == 0 && delivered == accepted, $sformatf(
          "%0d accepted, %0d delivered, %0d lost", accepted, delivered, in_flight.dropped));
    if (RESETS) begin
      // Each side alone at random phases, a third of the resets shorter than
      // a cycle, then both overlapping
      for (int round = 0; round < 48; round++) begin
        int earlier_count;
        valid_percent = 30 + ($urandom % 71);
        run_cycles(100 + ($urandom % 300));
        if (round >= 40) begin
          fork
            pulse_reset(1'b1, 20 + ($urandom % 8000));
            pulse_reset(1'b0, 20 + ($urandom % 8000));
          join
        end else begin
          pulse_reset(round % 2 == 1,
                      (round % 3 == 0) ? 20 + ($urandom % 1700) : 1000 + ($urandom % 20000));
        end
        earlier_count = delivered;
        run_cycles(300);
        check(delivered > earlier_count, "no transfer after the reset");
      end

      // Reset the destination a cycle after a delivery, while the request is
      // still high, and the source while a request is on its way
      for (int round = 0; round < 8; round++) begin
        int earlier_count;
        valid_percent = 100;
        run_cycles(50 + ($urandom % 50));
        if (round % 2 == 0) begin
          // Wait for a delivery whose acknowledge the source has not sampled
          for (int attempt = 0; attempt < 40; attempt++) begin
            @(posedge dst_valid);
            @(posedge dst_clk);
            if (!dut.u_acknowledge_sync.meta_q && !dut.acknowledge_sync) break;
          end
          #1;
          resets++;
          dst_rst_n = 1'b0;
          #(2 * ($urandom % 3000) + 1000);
          dst_rst_n = 1'b1;
        end else begin
          @(negedge src_ready);
          #(2 * ($urandom % 200) + 1);
          resets++;
          src_rst_n = 1'b0;
          #(2 * ($urandom % 3000) + 1000);
          src_rst_n = 1'b1;
        end
        earlier_count = delivered;
        run_cycles(300);
        check(delivered > earlier_count, "no transfer after the reset");
      end

      check(partner_checks > 0, "no partner reset cycle checked");
    end
    settle();
    $display("[%0t] %s: %0d delivered, %0d lost at resets, %0d checks", $time, NAME, delivered,
             in_flight.dropped, checks);
    errors_o = errors;
    checks_o = checks;
    done_o   = 1'b1;
  end

endmodule
