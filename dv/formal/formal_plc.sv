// Placement proof harness

module formal_plc
  import elw_pkg::*;
(
    input logic clk_i,

    // Free inputs
    input config_t                                config_i,
    input onu_entry_t     [    NUM_ONUS-1:0]      onu_i,
    input profile_entry_t [NUM_PROFILES-1:0]      profile_i,
    input logic                                   tick_i,
    input logic                                   enable_i,
    input logic                                   restart_i,
    input frame_t                                 restart_frame_i,
    input logic                                   slices_go_i,
    input frame_slices_t                          slices_prev_i,
    input frame_slices_t                          slices_this_i,
    input frame_slices_t                          slices_next_i,
    input logic           [    NUM_ONUS-1:0]      blocked_i,
    input logic                                   sweep_go_i,
    input sweep_grant_t                           sweep_i,
    input logic                                   preload_ready_i,
    input logic                                   refund_ready_i,
    input logic                                   build_ready_i
);

  `include "elw_formal.svh"

  localparam int unsigned CHANNEL = 0;
  localparam int unsigned FRAME_CYCLES = 255;

  // Reset, tables and frame schedule
  logic rst_n;
  config_t config_q;
  onu_entry_t onu_q[NUM_ONUS];
  profile_entry_t profile_q[NUM_PROFILES];
  logic frame_tick;
  logic build_start;
  frame_t build_frame;
  logic timeline_restart;
  logic ticked_q;

  // Let the first tick come in any cycle after reset and keep later ticks a frame apart, since a
  // full-size build ends long before the next tick. A timeline restart still aborts a build.
  formal_frames u_frames (
      .clk_i             (clk_i),
      .frame_cycles_i    (ticked_q ? 8'(FRAME_CYCLES) : 8'd0),
      .config_i          (config_i),
      .onu_i             (onu_i),
      .profile_i         (profile_i),
      .tick_i            (tick_i),
      .enable_i          (enable_i),
      .restart_i         (restart_i),
      .restart_frame_i   (restart_frame_i),
      .rst_no            (rst_n),
      .config_o          (config_q),
      .onu_o             (onu_q),
      .profile_o         (profile_q),
      .frame_tick_o      (frame_tick),
      .build_start_o     (build_start),
      .build_frame_o     (build_frame),
      .timeline_restart_o(timeline_restart)
  );

  // Note the first tick
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      ticked_q <= 1'b0;
    end else if (frame_tick) begin
      ticked_q <= 1'b1;
    end
  end

  always_comb begin
    assume (config_q.drift_margin >= MARGIN_W'(1));
  end

  // Slices from equalization once per build, windows inside their frame
  logic slices_owed_q;
  logic slices_valid;

  assign slices_valid = slices_owed_q && slices_go_i && !build_start && !timeline_restart;

  always_ff @(posedge clk_i) begin
    if (!rst_n || timeline_restart) begin
      slices_owed_q <= 1'b0;
    end else if (build_start) begin
      slices_owed_q <= 1'b1;
    end else if (slices_valid) begin
      slices_owed_q <= 1'b0;
    end
  end

  function automatic logic slices_in_frame(frame_slices_t slices);
    return (slices.tail_end == '0) &&
        (slices.open.valid ? ((32'(slices.open.start) + 32'(slices.open.length) <= WORDS_PER_FRAME) &&
                              (slices.open.length != '0) &&
                              (32'(slices.open_end) == 32'(slices.open.start) + 32'(slices.open.length))) :
                             (slices.open == '0) && (slices.open_end == '0));
  endfunction

  always_comb begin
    assume (slices_in_frame(slices_prev_i));
    assume (slices_in_frame(slices_this_i));
    assume (slices_in_frame(slices_next_i));
  end

  // Final sweep from the allocator, held until taken and closed by one last beat
  logic sweep_owed_q;
  logic sweep_valid_q;
  sweep_grant_t sweep_q;
  logic sweep_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_n || timeline_restart || build_start) begin
      sweep_owed_q <= rst_n && build_start;
      sweep_valid_q <= 1'b0;
    end else if (sweep_valid_q) begin
      if (sweep_ready) begin
        sweep_valid_q <= 1'b0;
        if (sweep_q.last) sweep_owed_q <= 1'b0;
      end
    end else if (sweep_owed_q && sweep_go_i) begin
      sweep_valid_q <= 1'b1;
      sweep_q <= sweep_i;
    end
  end

  always_comb begin
    assume (sweep_i.channel == 1'(CHANNEL));
    assume (32'(sweep_i.onu) < NUM_ONUS);
  end

  // Placement, with the map buffer taking records at will
  logic build_valid;
  map_entry_t build_entry;
  logic build_last;

  elw_plc #(
      .CHANNEL(CHANNEL)
  ) u_plc (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .config_i          (config_q),
      .config_shadow_i   (config_q),
      .onu_active_i      (onu_q),
      .onu_shadow_i      (onu_q),
      .profile_active_i  (profile_q),
      .profile_shadow_i  (profile_q),
      .check_start_i     (1'b0),
      .check_frame_i     ('0),
      .check_done_o      (),
      .check_status_o    (),
      .commit_accepted_i (1'b0),
      .commit_frame_i    ('0),
      .commit_swap_i     (1'b0),
      .fixed_valid_o     (),
      .fixed_ready_i     (1'b1),
      .fixed_queue_o     (),
      .fixed_length_o    (),
      .fixed_done_o      (),
      .build_start_i     (build_start),
      .build_frame_i     (build_frame),
      .timeline_restart_i(timeline_restart),
      .slices_valid_i    (slices_valid),
      .slices_prev_i     (slices_prev_i),
      .slices_this_i     (slices_this_i),
      .slices_next_i     (slices_next_i),
      .blocked_onus_i    (blocked_i),
      .preload_valid_o   (),
      .preload_ready_i   (preload_ready_i),
      .preload_o         (),
      .budget_valid_o    (),
      .budget_o          (),
      .sweep_valid_i     (sweep_valid_q),
      .sweep_ready_o     (sweep_ready),
      .sweep_i           (sweep_q),
      .refund_valid_o    (),
      .refund_ready_i    (refund_ready_i),
      .refund_o          (),
      .build_valid_o     (build_valid),
      .build_ready_i     (build_ready_i),
      .build_o           (build_entry),
      .build_last_o      (build_last),
      .fh_entry_valid_o  (),
      .fh_entry_o        (),
      .table_req_i       ('0),
      .table_rsp_o       (),
      .event_o           (),
      .suspended_count_o ()
  );


  // Properties
  elw_plc_props #(
      .CHANNEL(CHANNEL)
  ) u_plc_props (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .config_i          (config_q),
      .onu_active_i      (onu_q),
      .profile_active_i  (profile_q),
      .build_start_i     (build_start),
      .build_frame_i     (build_frame),
      .timeline_restart_i(timeline_restart),
      .slices_valid_i    (slices_valid),
      .slices_prev_i     (slices_prev_i),
      .slices_this_i     (slices_this_i),
      .slices_next_i     (slices_next_i),
      .blocked_onus_i    (blocked_i),
      .sweep_valid_i     (sweep_valid_q),
      .sweep_ready_o     (sweep_ready),
      .sweep_i           (sweep_q),
      .build_valid_o     (build_valid),
      .build_ready_i     (build_ready_i),
      .build_o           (build_entry),
      .build_last_o      (build_last)
  );


  // Note a record and a closed build
  logic record;
  logic window;
  logic continued;
  logic recorded_q;
  logic build_closed_q;

  assign record = build_valid && build_ready_i && !build_last;
  assign window = build_entry.grant.flags.ranging;
  assign continued = !window && !build_entry.grant.flags.first;

  always_ff @(posedge clk_i) begin
    if (!rst_n || build_start) begin
      recorded_q <= 1'b0;
    end else if (record) begin
      recorded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      build_closed_q <= 1'b0;
    end else if (build_valid && build_ready_i && build_last) begin
      build_closed_q <= 1'b1;
    end
  end

  // Show that records leave placement, windows among them, and that a burst continues or a
  // second burst follows in the same build
  cover_record : cover property (@(posedge clk_i) rst_n && record);
  cover_window_record : cover property (@(posedge clk_i) rst_n && record && window);
  cover_second_record : cover property (@(posedge clk_i) rst_n && record && recorded_q);
  cover_burst_continued : cover property (@(posedge clk_i) rst_n && record && continued);
  cover_second_burst :
      cover property (@(posedge clk_i) rst_n && record && !window && !continued && recorded_q);
  cover_build_closed : cover property (@(posedge clk_i) rst_n && build_closed_q);

endmodule
