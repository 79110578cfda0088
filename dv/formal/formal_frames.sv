// Proof reset, tables and frame schedule

module formal_frames
  import elw_pkg::*;
(
    input logic clk_i,
    input logic [7:0] frame_cycles_i,

    // Free inputs
    input config_t                           config_i,
    input onu_entry_t     [    NUM_ONUS-1:0] onu_i,
    input profile_entry_t [NUM_PROFILES-1:0] profile_i,
    input logic                              tick_i,
    input logic                              enable_i,
    input logic                              restart_i,
    input frame_t                            restart_frame_i,

    // Reset, tables and schedule
    output logic           rst_no,
    output config_t        config_o,
    output onu_entry_t     onu_o             [NUM_ONUS],
    output profile_entry_t profile_o         [NUM_PROFILES],
    output logic           frame_tick_o,
    output logic           build_start_o,
    output frame_t         build_frame_o,
    output logic           timeline_restart_o
);

  // Hold reset for the first cycle
  logic rst_n;

  initial rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // Take the tables and registers during reset and hold them
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      config_o <= config_i;
      for (int o = 0; o < NUM_ONUS; o++) onu_o[o] <= onu_i[o];
      for (int p = 0; p < NUM_PROFILES; p++) profile_o[p] <= profile_i[p];
    end
  end

  // Space frame ticks at least frame_cycles_i apart, each starting a build two cycles later
  // while building is on, and restart the timeline only between a tick and its build
  logic [1:0] tick_delay_q;
  logic [7:0] since_tick_q;
  frame_t next_frame_q;

  assign rst_no = rst_n;
  assign frame_tick_o = rst_n && tick_i && (since_tick_q >= frame_cycles_i);
  assign build_start_o = tick_delay_q[1];
  assign build_frame_o = next_frame_q;
  assign timeline_restart_o = rst_n && restart_i && (tick_delay_q == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      tick_delay_q <= '0;
      since_tick_q <= '0;
      next_frame_q <= restart_frame_i;
    end else begin
      tick_delay_q <= {tick_delay_q[0], frame_tick_o && enable_i};
      since_tick_q <= frame_tick_o ? '0 :
          ((since_tick_q == '1) ? since_tick_q : since_tick_q + 1'b1);
      if (timeline_restart_o) begin
        next_frame_q <= restart_frame_i;
      end else if (build_start_o) begin
        next_frame_q <= next_frame_q + 1'b1;
      end
    end
  end

endmodule
