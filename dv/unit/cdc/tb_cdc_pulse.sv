// Pulse synchronizer and clock gate bench

`timescale 1ps / 1ps

module tb_cdc_pulse (
    input  logic start_i,
    output logic done_o,
    output int   errors_o,
    output int   checks_o
);

  localparam int SRC_HALF = 870;
  localparam int DST_HALF = 1286;

  // Wait this many destination cycles after a release for the reset
  // handshake, which drops the pulses sent before it finishes
  localparam int HANDSHAKE_CYCLES = 40;

  logic src_clk = 1'b0;
  logic dst_clk = 1'b0;
  logic src_rst_n = 1'b0;
  logic dst_rst_n = 1'b0;
  logic src_pulse = 1'b0;
  logic dst_pulse;

  initial begin
    #(2 * (SRC_HALF / 6));
    forever #(SRC_HALF) src_clk = !src_clk;
  end

  initial begin
    #(2 * (DST_HALF / 10));
    forever #(DST_HALF) dst_clk = !dst_clk;
  end

  elw_sync_toggle dut (
      .src_clk_i  (src_clk),
      .src_rst_ni (src_rst_n),
      .src_pulse_i(src_pulse),
      .dst_clk_i  (dst_clk),
      .dst_rst_ni (dst_rst_n),
      .dst_pulse_o(dst_pulse)
  );

  // Gate a clock of its own with enables that change at any time
  logic gate_clk = 1'b0;
  logic gate_enable = 1'b0;
  logic gate_test = 1'b0;
  logic gated_clk;

  initial begin
    #(2 * (DST_HALF / 10));
    forever #(1000) gate_clk = !gate_clk;
  end

  elw_clock_gate u_gate (
      .clk_i        (gate_clk),
      .enable_i     (gate_enable),
      .test_enable_i(gate_test),
      .clk_o        (gated_clk)
  );

  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 10) $display("[%0t] ERROR pulse: %s", $time, message);
    end
  endfunction

  int sent = 0;
  int received = 0;

  always @(posedge dst_clk) begin
    if (dst_pulse && dst_rst_n) received++;
    if (!dst_rst_n && $time > 25000) check(!dst_pulse, "pulse while the destination is in reset");
  end

  // The gated clock follows the enable sampled in the low phase
  logic enable_low_phase = 1'b0;
  int   gated_edges = 0;
  int   ungated_edges = 0;

  always @(gate_clk or gate_enable or gate_test) begin
    if (!gate_clk) enable_low_phase = gate_enable || gate_test;
  end

  always @(posedge gate_clk) begin
    ungated_edges++;
    #1;
    check(gated_clk == enable_low_phase, "gated clock at the rising edge");
    if (gated_clk) gated_edges++;
  end

  always @(gated_clk) begin
    check(gated_clk == (gate_clk && enable_low_phase), "gated clock glitch");
  end

  task automatic send(int count);
    repeat (count) begin
      @(posedge src_clk);
      src_pulse <= 1'b1;
      sent++;
      @(posedge src_clk);
      src_pulse <= 1'b0;
      repeat (6 + ($urandom % 20)) @(posedge src_clk);
    end
  endtask

  initial begin
    done_o = 1'b0;
    wait (start_i);
    #(25001);
    src_rst_n = 1'b1;
    dst_rst_n = 1'b1;
    repeat (HANDSHAKE_CYCLES) @(posedge dst_clk);

    // Every pulse arrives once
    send(301);
    repeat (20) @(posedge dst_clk);
    check(received == sent, $sformatf("%0d pulses sent, %0d received", sent, received));

    // A destination reset with the toggle high raises no pulse, and a pulse
    // sent during the reset is dropped
    #(2 * ($urandom % 300) + 13);
    dst_rst_n = 1'b0;
    #(5018);
    send(1);
    sent--;
    dst_rst_n = 1'b1;
    repeat (HANDSHAKE_CYCLES) @(posedge dst_clk);
    check(received == sent, "pulse after a destination reset");
    send(40);
    repeat (20) @(posedge dst_clk);
    check(received == sent, "pulses after the destination reset");

    // Reset each side alone while pulses flow, at random phases and for
    // lengths down to a fraction of a cycle. Pulses near a reset may be
    // dropped, none may be made up, and every later one arrives.
    for (int round = 0; round < 24; round++) begin
      int sent_before;
      int received_before;
      fork
        send(8);
        begin
          #(2 * ($urandom % 20000) + 13);
          if (round % 2 == 0) src_rst_n = 1'b0;
          else dst_rst_n = 1'b0;
          #(2 * ($urandom % ((round % 3 == 0) ? 800 : 10000)) + 20);
          src_rst_n = 1'b1;
          dst_rst_n = 1'b1;
        end
      join
      repeat (HANDSHAKE_CYCLES) @(posedge dst_clk);
      check(received <= sent, $sformatf("%0d pulses received for %0d sent", received, sent));
      sent_before = sent;
      received_before = received;
      send(10);
      repeat (20) @(posedge dst_clk);
      check(received - received_before == sent - sent_before, "pulse lost with no reset");
      received = sent;
    end

    // Enable changes in both clock phases, with and without test enable
    for (int i = 0; i < 400; i++) begin
      #(2 * ($urandom % 1500) + 1);
      gate_enable = $urandom % 2;
      if (i % 50 == 0) gate_test = !gate_test;
    end
    check(gated_edges > 0 && gated_edges < ungated_edges, "gated clock toggled and stopped");
    $display("[%0t] pulse: %0d pulses, %0d of %0d gated edges, %0d checks", $time, received,
             gated_edges, ungated_edges, checks);
    errors_o = errors;
    checks_o = checks;
    done_o   = 1'b1;
  end

endmodule
