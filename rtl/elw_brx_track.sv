// Residual tracking per ONU

module elw_brx_track
  import elw_pkg::*;
  import elw_brx_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  rframe_t   now_frame_i,
    input  notice_t   notice_i,
    input  update_t   update_i,
    input  onu_t      arm_onu_i,
    input  rframe_t   arm_frame_i,
    output logic      arm_tracked_o,
    output residual_t arm_residual_o,
    input  onu_t      match_onu_i,
    input  rframe_t   match_frame_i,
    output logic      match_allowed_o
);

  `include "elw_assert.svh"

  // An EqD notice keeps the residual reached so far for the bursts of earlier
  // maps and starts the tracked residual again from zero. The notice expires
  // two frames after its effective frame, once every burst of an earlier map
  // is over, so the serial frame comparison never wraps.
  residual_t tracked_q[NUM_ONUS];
  residual_t kept_q[NUM_ONUS];
  rframe_t eqd_frame_q[NUM_ONUS];
  logic [NUM_ONUS-1:0] eqd_valid_q;
  logic [ONU_W-1:0] sweep_q;
  logic sweep_expire;
  rframe_t sweep_age;

  assign sweep_age = now_frame_i - eqd_frame_q[sweep_q];
  assign sweep_expire = eqd_valid_q[sweep_q] && !sweep_age[RFRAME_W-1] && (sweep_age >= 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
      eqd_valid_q <= '0;
      for (int onu = 0; onu < NUM_ONUS; onu++) begin
        tracked_q[onu] <= '0;
        kept_q[onu] <= '0;
      end
    end else begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_expire) begin
        eqd_valid_q[sweep_q] <= 1'b0;
      end

      // Apply a match first, then a notice for the same ONU
      for (int onu = 0; onu < NUM_ONUS; onu++) begin
        residual_t latest;
        latest = tracked_q[onu];
        if (update_i.valid && update_i.onu == ONU_W'(onu)) begin
          latest = update_i.residual;
        end
        if (notice_i.valid && notice_i.onu == ONU_W'(onu)) begin
          kept_q[onu] <= latest;
          tracked_q[onu] <= '0;
          eqd_valid_q[onu] <= 1'b1;
        end else begin
          tracked_q[onu] <= latest;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (notice_i.valid) begin
      eqd_frame_q[notice_i.onu] <= notice_i.frame;
    end
  end

  // Look up the residual of a record being armed, with a match of this cycle
  always_comb begin
    arm_tracked_o  = !(eqd_valid_q[arm_onu_i] && frame_before(arm_frame_i, eqd_frame_q[arm_onu_i]));
    arm_residual_o = arm_tracked_o ? tracked_q[arm_onu_i] : kept_q[arm_onu_i];
    if (update_i.valid && update_i.onu == arm_onu_i && arm_tracked_o) begin
      arm_residual_o = update_i.residual;
    end
  end

  // Ignore matches of bursts of maps before the ONU's latest notice
  assign match_allowed_o = !(eqd_valid_q[match_onu_i] && frame_before(
      match_frame_i, eqd_frame_q[match_onu_i]
  ));

  `ELW_ASSERT_KNOWN(update_known, clk_i, rst_ni, update_i.valid)
  `ELW_ASSERT_KNOWN(notice_known, clk_i, rst_ni, notice_i.valid)

endmodule
