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

  // Values count up and each accepted one waits here, so order, loss and
  // duplication show against the sequence
  logic [WIDTH-1:0] next_value = 1;
  logic [WIDTH-1:0] in_flight[$];
  logic dst_reset_seen = 1'b0;
  int valid_percent = 50;
  int delivered = 0;
  int accepted = 0;
  int lost = 0;
  int resets = 0;

  always @(posedge src_clk) begin
    if ((!src_rst_n || !dst_rst_n) && $time > 25000) begin
      check(!src_ready, "source ready while a side is in reset");
    end
    if (!src_rst_n) begin
      src_valid <= 1'b0;
    end else if ((src_valid && src_ready) || !src_valid) begin
      if (src_valid) begin
        accepted++;
        in_flight.push_back(src_data);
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
    if ((!src_rst_n || !dst_rst_n) && $time > 25000) begin
      check(!dst_valid, "destination valid while a side is in reset");
    end
    if (dst_rst_n) begin
      check(!(dst_valid && previous_valid), "valid longer than one cycle");
      if (dst_valid) begin
        delivered++;
        while (in_flight.size() > 0 && in_flight[0] != dst_data) begin
          void'(in_flight.pop_front());
          lost++;
        end
        check(in_flight.size() > 0, $sformatf("delivered %0d out of order or twice", dst_data));
        if (in_flight.size() > 0) void'(in_flight.pop_front());
      end else if (!dst_reset_seen) begin
        check(dst_data == previous_data, "data changed between transfers");
      end
      dst_reset_seen = 1'b0;
    end
    previous_valid <= dst_valid && dst_rst_n;
    previous_data  <= dst_data;
  end

  task automatic run_cycles(int count);
    repeat (count) @(posedge dst_clk);
  endtask

  task automatic pulse_reset(bit source_side, int length);
    #(2 * ($urandom % 400) + 13);
    resets++;
    if (source_side) src_rst_n = 1'b0;
    else dst_rst_n = 1'b0;
    #(length * 1000 + 18);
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
    valid_percent = 0;
    run_cycles(100);
    check(lost == 0 && delivered == accepted, $sformatf(
          "%0d accepted, %0d delivered, %0d lost", accepted, delivered, lost));
    if (RESETS) begin
      for (int round = 0; round < 16; round++) begin
        int earlier_count;
        valid_percent = 30 + ($urandom % 71);
        run_cycles(200 + ($urandom % 300));
        pulse_reset(round % 2 == 1, 1 + ($urandom % 20));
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

      // At most the record in flight is lost at each reset
      check(lost <= resets, $sformatf("%0d lost over %0d resets", lost, resets));
    end
    valid_percent = 0;
    run_cycles(100);
    check(in_flight.size() == 0, "accepted value never delivered");
    $display("[%0t] %s: %0d delivered, %0d lost at resets, %0d checks", $time, NAME, delivered,
             lost, checks);
    errors_o = errors;
    checks_o = checks;
    done_o   = 1'b1;
  end

endmodule
