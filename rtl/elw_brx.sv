// Burst receiver control

module elw_brx
  import elw_pkg::*;
  import elw_brx_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        core_up_i,
    input  frame_t      word_frame_i,
    input  word_t       word_count_i,
    input  logic        expect_valid_i,
    output logic        expect_ready_o,
    input  expect_rec_t expect_i,
    output logic        rx_event_valid_o,
    input  logic        rx_event_ready_i,
    output rx_event_t   rx_event_o,
    output logic        phy_rx_reset_o,
    output logic        phy_agc_reset_o,
    output logic        phy_cdr_lock_o,
    input  logic        phy_delimiter_i
);

  `include "elw_assert.svh"

position_t now;
  position_t pulse_position_q;
  logic pulse_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Positions carry the 16-bit frame field, compared in serial order
  frame_t frame_in;
  /* verilator lint_on UNUSEDSIGNAL */

  assign frame_in = word_frame_i;
  assign now = '{frame: frame_in[RFRAME_W-1:0], word: word_count_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_position_q <= '0;
      pulse_q <= 1'b0;
    end else begin
      pulse_position_q <= now;
      pulse_q <= phy_delimiter_i;
    end
  end

  // Take records from the first cycle after the release
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Record intake
  logic table_full;
  logic intake;
  logic store;
  notice_t notice;

  assign expect_ready_o = active_q && !table_full;
  assign intake = expect_valid_i && expect_ready_o;
  assign store = intake && (expect_i.kind == EXPECT_BURST || expect_i.kind == EXPECT_WINDOW);
  assign notice.valid = intake && (expect_i.kind == EXPECT_EQD);
  assign notice.onu = expect_i.onu;
  assign notice.frame = expect_i.frame;

  // Record table
  logic prefetch_valid;
  logic arm_start;
  prefetch_t prefetch_head;

  elw_brx_table u_table (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .store_i     (store),
      .record_i    (expect_i),
      .full_o      (table_full),
      .head_valid_o(prefetch_valid),
      .head_ready_i(arm_start),
      .head_o      (prefetch_head)
  );

  // Residual tracking
  update_t update;
  onu_t lookup_onu;
  rframe_t lookup_frame;
  logic lookup_tracked;
  residual_t lookup_residual;
  onu_t match_onu;
  rframe_t match_frame;
  logic match_allowed;
  logic select_valid;
  burst_t select_slot;

  elw_brx_track u_track (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .now_frame_i     (now.frame),
      .notice_i        (notice),
      .update_i        (update),
      .arm_read_i      (arm_start),
      .arm_read_onu_i  (prefetch_head.record.onu),
      .arm_onu_i       (lookup_onu),
      .arm_frame_i     (lookup_frame),
      .arm_tracked_o   (lookup_tracked),
      .arm_residual_o  (lookup_residual),
      .match_read_i    (pulse_q),
      .match_read_onu_i(select_slot.onu),
      .match_onu_i     (match_onu),
      .match_frame_i   (match_frame),
      .match_allowed_o (match_allowed)
  );

  // Arming pipeline
  logic [SLOT_W:0] slots_used;
  logic arm_write;
  slot_t arm_slot;
  logic late;

  elw_brx_arm u_arm (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .now_i            (now),
      .head_valid_i     (prefetch_valid),
      .head_ready_o     (arm_start),
      .head_i           (prefetch_head),
      .slots_used_i     (slots_used),
      .update_i         (update),
      .notice_i         (notice),
      .lookup_onu_o     (lookup_onu),
      .lookup_frame_o   (lookup_frame),
      .lookup_tracked_i (lookup_tracked),
      .lookup_residual_i(lookup_residual),
      .arm_write_o      (arm_write),
      .arm_slot_o       (arm_slot),
      .late_o           (late)
  );

  // Armed slots
  window_len_t select_into;
  logic event_free;
  logic retire;
  logic retire_reports;
  burst_t retire_slot;

  elw_brx_slots u_slots (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .core_up_i       (core_up_i),
      .now_i           (now),
      .pulse_i         (pulse_q),
      .pulse_position_i(pulse_position_q),
      .update_i        (update),
      .notice_i        (notice),
      .arm_write_i     (arm_write),
      .arm_slot_i      (arm_slot),
      .slots_used_o    (slots_used),
      .select_valid_o  (select_valid),
      .select_slot_o   (select_slot),
      .select_into_o   (select_into),
      .event_free_i    (event_free),
      .retire_o        (retire),
      .retire_reports_o(retire_reports),
      .retire_slot_o   (retire_slot),
      .phy_rx_reset_o  (phy_rx_reset_o),
      .phy_agc_reset_o (phy_agc_reset_o),
      .phy_cdr_lock_o  (phy_cdr_lock_o)
  );

  // Delimiter results
  elw_brx_result u_result (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .core_up_i       (core_up_i),
      .pulse_i         (pulse_q),
      .pulse_position_i(pulse_position_q),
      .select_valid_i  (select_valid),
      .select_slot_i   (select_slot),
      .select_into_i   (select_into),
      .retire_i        (retire),
      .retire_reports_i(retire_reports),
      .retire_slot_i   (retire_slot),
      .late_i          (late),
      .event_free_o    (event_free),
      .match_onu_o     (match_onu),
      .match_frame_o   (match_frame),
      .match_allowed_i (match_allowed),
      .update_o        (update),
      .rx_event_valid_o(rx_event_valid_o),
      .rx_event_ready_i(rx_event_ready_i),
      .rx_event_o      (rx_event_o)
  );

  `ELW_ASSERT_KNOWN(intake_known, clk_i, rst_ni, intake)

  // Check that a stored window has a length that planning can give
  logic window_length_valid;

  assign window_length_valid = (expect_i.length != '0) &&
      (expect_i.length <= WINDOW_LEN_W'(MAX_WINDOW_WORDS));

  `ELW_ASSERT_F(window_length_in_range, clk_i, rst_ni,
                !(store && expect_i.kind == EXPECT_WINDOW && !window_length_valid))

endmodule
