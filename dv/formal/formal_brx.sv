// Receiver slot proof harness

module formal_brx
  import elw_pkg::*;
  import elw_brx_pkg::*;
(
    input logic        clk_i,
    input logic        core_up_i,
    input position_t   now_i,
    input logic        head_valid_i,
    input prefetch_t   head_i,
    input update_t     update_i,
    input notice_t     notice_i,
    input logic        lookup_tracked_i,
    input residual_t   lookup_residual_i,
    input logic        pulse_i,
    input position_t   pulse_position_i,
    input logic        event_free_i
);

  // Hold reset for the first cycle
  logic rst_n;

  initial rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // Arming pipeline and slots as elw_brx connects them. The table, the residual tracker and the
  // delimiter results are left free, so the slot properties, bound inside, hold for any records,
  // residuals and pulses.
  logic [SLOT_W:0] slots_used;
  logic arm_write;
  slot_t arm_slot;

  /* verilator lint_off PINCONNECTEMPTY */
  elw_brx_arm u_arm (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .now_i            (now_i),
      .head_valid_i     (head_valid_i),
      .head_ready_o     (),
      .head_i           (head_i),
      .slots_used_i     (slots_used),
      .update_i         (update_i),
      .notice_i         (notice_i),
      .lookup_onu_o     (),
      .lookup_frame_o   (),
      .lookup_tracked_i (lookup_tracked_i),
      .lookup_residual_i(lookup_residual_i),
      .arm_write_o      (arm_write),
      .arm_slot_o       (arm_slot),
      .late_o           ()
  );

  elw_brx_slots u_slots (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .core_up_i       (core_up_i),
      .now_i           (now_i),
      .pulse_i         (pulse_i),
      .pulse_position_i(pulse_position_i),
      .update_i        (update_i),
      .notice_i        (notice_i),
      .arm_write_i     (arm_write),
      .arm_slot_i      (arm_slot),
      .slots_used_o    (slots_used),
      .select_valid_o  (),
      .select_slot_o   (),
      .select_into_o   (),
      .event_free_i    (event_free_i),
      .retire_o        (),
      .retire_reports_o(),
      .retire_slot_o   (),
      .phy_rx_reset_o  (),
      .phy_agc_reset_o (),
      .phy_cdr_lock_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
