// Map emitter proof harness

module formal_map
  import elw_pkg::*;
(
    input logic clk_i,

    // Free inputs
    input config_t                           config_i,
    input onu_entry_t     [    NUM_ONUS-1:0] onu_i,
    input profile_entry_t [NUM_PROFILES-1:0] profile_i,
    input logic                              tick_i,
    input logic                              enable_i,
    input logic                              restart_i,
    input frame_t                            restart_frame_i,
    input logic                              build_go_i,
    input map_entry_t                        build_i,
    input logic                              build_last_i,
    input logic                              eqd_go_i,
    input map_eqd_t                          eqd_i,
    input logic                              eqd_last_i,
    input len_t                              booking_words_i,
    input logic                              grant_ready_i,
    input logic                              timeline_live_i,
    input logic                              expect_ready_i,
    input logic                              granted_ready_i,
    input logic                              refund_ready_i,
    input logic                              booking_lost_ready_i
);

  `include "elw_formal.svh"

  localparam int unsigned CHANNEL = 0;

  // Reset, tables and frame schedule. MAP_DEADLINE ends before the next frame tick, as the
  // register range does at full size.
  logic rst_n;
  config_t config_q;
  onu_entry_t onu_q[NUM_ONUS];
  profile_entry_t profile_q[NUM_PROFILES];
  logic frame_tick;
  logic build_start;
  frame_t build_frame;
  logic timeline_restart;

  formal_frames u_frames (
      .clk_i             (clk_i),
      .frame_cycles_i    (8'(config_q.map_deadline) + 8'd1),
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

  always_comb begin
    assume (config_q.map_deadline >= DEADLINE_W'(4));
    assume (config_q.map_deadline <= DEADLINE_W'(8));
  end

  // Placed records as placement guarantees them: ascending start words, at most MAX_GRANTS per
  // build, closed by one last beat, each held until taken. Queue, ONU and entry fields are held
  // at zero, since no map property reads them.
  logic build_owed_q;
  logic build_valid_q;
  map_entry_t build_q;
  logic build_last_q;
  logic build_ready;
  logic have_start_q;
  word_t last_start_q;
  logic [GRANT_COUNT_W:0] records_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n || timeline_restart || build_start) begin
      build_owed_q <= rst_n && build_start;
      build_valid_q <= 1'b0;
      have_start_q <= 1'b0;
      records_q <= '0;
    end else if (build_valid_q) begin
      if (build_ready) begin
        build_valid_q <= 1'b0;
        if (build_last_q) build_owed_q <= 1'b0;
      end
    end else if (build_owed_q && build_go_i) begin
      build_valid_q <= 1'b1;
      build_q <= build_i;
      build_last_q <= build_last_i;
      if (!build_last_i) begin
        have_start_q <= 1'b1;
        last_start_q <= build_i.grant.start_word;
        records_q <= records_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (build_last_i) begin
      assume (build_i == '0);
    end else begin
      assume (build_i.grant.rec_type == MAP_GRANT);
      assume (build_i.grant.queue == '0);
      assume (build_i.grant.onu == '0);
      assume (build_i.entry == '0);
      assume (!have_start_q || (build_i.grant.start_word > last_start_q));
      assume (records_q < (GRANT_COUNT_W + 1)'(MAX_GRANTS));
      assume (!build_i.grant.flags.ranging || !build_i.grant.flags.fixed);
      assume (build_i.grant.flags.ranging || (build_i.grant.length_high == '0));
    end
  end

  // Equalization records, at most MAX_EQD_PER_FRAME per build and closed by one last beat
  logic eqd_owed_q;
  logic eqd_valid_q;
  map_eqd_t eqd_q;
  logic eqd_last_q;
  logic eqd_ready;
  logic [3:0] eqd_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n || timeline_restart || build_start) begin
      eqd_owed_q  <= rst_n && build_start;
      eqd_valid_q <= 1'b0;
      eqd_count_q <= '0;
    end else if (eqd_valid_q) begin
      if (eqd_ready) begin
        eqd_valid_q <= 1'b0;
        if (eqd_last_q) eqd_owed_q <= 1'b0;
      end
    end else if (eqd_owed_q && eqd_go_i) begin
      eqd_valid_q <= 1'b1;
      eqd_q <= eqd_i;
      eqd_last_q <= eqd_last_i;
      if (!eqd_last_i) eqd_count_q <= eqd_count_q + 1'b1;
    end
  end

  always_comb begin
    if (eqd_last_i) begin
      assume (eqd_i == '0);
    end else begin
      assume (eqd_i.rec_type == MAP_EQD);
      assume (eqd_i.onu == '0);
      assume (eqd_i.effective_frame == '0);
      assume (32'(eqd_count_q) < MAX_EQD_PER_FRAME);
    end
  end

  // Booking store answers a fixed latency after each lookup
  logic booking_request;
  logic [FH_LATENCY-1:0] booking_delay_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      booking_delay_q <= '0;
    end else begin
      booking_delay_q <= {booking_delay_q[FH_LATENCY-2:0], booking_request};
    end
  end

  // Map emitter
  logic grant_valid;
  logic [63:0] grant_data;
  logic grant_last;
  logic commit_valid;
  map_commit_t commit;

  elw_map #(
      .CHANNEL(CHANNEL)
  ) u_map (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .config_i            (config_q),
      .onu_active_i        (onu_q),
      .profile_active_i    (profile_q),
      .frame_tick_i        (frame_tick),
      .rx_frame_i          ('0),
      .timeline_restart_i  (timeline_restart),
      .timeline_live_i     (timeline_live_i),
      .build_start_i       (build_start),
      .build_frame_i       (build_frame),
      .build_valid_i       (build_valid_q),
      .build_ready_o       (build_ready),
      .build_i             (build_q),
      .build_last_i        (build_last_q),
      .eqd_valid_i         (eqd_valid_q),
      .eqd_ready_o         (eqd_ready),
      .eqd_i               (eqd_q),
      .eqd_last_i          (eqd_last_q),
      .m_grant_tvalid_o    (grant_valid),
      .m_grant_tready_i    (grant_ready_i),
      .m_grant_tdata_o     (grant_data),
      .m_grant_tlast_o     (grant_last),
      .seal_valid_o        (),
      .seal_frame_o        (),
      .booking_request_o   (booking_request),
      .booking_ref_o       (),
      .booking_response_i  (booking_delay_q[FH_LATENCY-1]),
      .booking_words_i     (booking_words_i),
      .booking_lost_valid_o(),
      .booking_lost_ready_i(booking_lost_ready_i),
      .booking_lost_o      (),
      .expect_valid_o      (),
      .expect_ready_i      (expect_ready_i),
      .expect_o            (),
      .granted_valid_o     (),
      .granted_ready_i     (granted_ready_i),
      .granted_o           (),
      .commit_valid_o      (commit_valid),
      .commit_o            (commit),
      .refund_valid_o      (),
      .refund_ready_i      (refund_ready_i),
      .refund_o            (),
      .event_o             ()
  );

  // Properties
  elw_map_props u_map_props (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .config_i          (config_q),
      .frame_tick_i      (frame_tick),
      .timeline_restart_i(timeline_restart),
      .build_start_i     (build_start),
      .build_frame_i     (build_frame),
      .m_grant_tvalid_o  (grant_valid),
      .m_grant_tready_i  (grant_ready_i),
      .m_grant_tdata_o   (grant_data),
      .m_grant_tlast_o   (grant_last),
      .commit_valid_o    (commit_valid),
      .commit_o          (commit)
  );

  // Reach a normal commit, a fallback and a lost frame
  cover_normal :
  cover property (@(posedge clk_i) rst_n && commit_valid && (commit.outcome == COMMIT_NORMAL));
  cover_fallback :
  cover property (@(posedge clk_i) rst_n && commit_valid && (commit.outcome == COMMIT_FALLBACK));
  cover_lost :
  cover property (@(posedge clk_i) rst_n && commit_valid && (commit.outcome == COMMIT_LOST));

endmodule
