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
    input  logic      arm_read_i,
    input  onu_t      arm_read_onu_i,
    input  onu_t      arm_onu_i,
    input  rframe_t   arm_frame_i,
    output logic      arm_tracked_o,
    output residual_t arm_residual_o,
    input  logic      match_read_i,
    input  onu_t      match_read_onu_i,
    input  onu_t      match_onu_i,
    input  rframe_t   match_frame_i,
    output logic      match_allowed_o
);

  `include "elw_assert.svh"

  // An EqD notice keeps the residual reached so far for the bursts of earlier
  // maps and starts the tracked residual again from zero. The notice expires
  // two frames after its effective frame, once every burst of an earlier map
  // is over, so the serial frame comparison never wraps.
  typedef struct packed {
    rframe_t   frame;
    residual_t kept;
  } notice_entry_t;

  residual_t tracked_q[NUM_ONUS];
  logic [NUM_ONUS-1:0] eqd_valid_q;

  // Work out the residual that a notice keeps, with a match of this cycle
  residual_t latest;
  notice_entry_t notice_entry;

  assign latest = (update_i.valid && update_i.onu == notice_i.onu) ? update_i.residual :
      tracked_q[notice_i.onu];
  assign notice_entry = '{frame: notice_i.frame, kept: latest};

  // Log the last notice, since a read in the cycle of a write returns the old entry
  logic log_valid_q;
  onu_t log_onu_q;
  notice_entry_t log_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
    end else begin
      log_valid_q <= notice_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (notice_i.valid) begin
      log_onu_q   <= notice_i.onu;
      log_entry_q <= notice_entry;
    end
  end

  // Keep two copies of the notice table, one for arming and one shared by
  // the matches and the expiry sweep
  localparam int unsigned ARM_COPY = 0;
  localparam int unsigned SHARED_COPY = 1;

  logic [1:0] copy_read;
  onu_t copy_onu[2];
  notice_entry_t copy_data[2];
  onu_t shared_onu;
  rframe_t shared_frame;

  for (genvar c = 0; c < 2; c++) begin : g_copy
    elw_ram_1r1w #(
        .WIDTH($bits(notice_entry_t)),
        .DEPTH(NUM_ONUS)
    ) u_notices (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .read_i (copy_read[c]),
        .raddr_i(copy_onu[c]),
        .rdata_o(copy_data[c]),
        .write_i(notice_i.valid),
        .waddr_i(notice_i.onu),
        .wdata_i(notice_entry)
    );
  end

  // Sweep the ONUs in the cycles without a match read
  logic [ONU_W-1:0] sweep_q;
  logic sweep_read_q;
  onu_t shared_onu_q;

  assign copy_read[ARM_COPY] = arm_read_i;
  assign copy_onu[ARM_COPY] = arm_read_onu_i;
  assign copy_read[SHARED_COPY] = 1'b1;
  assign copy_onu[SHARED_COPY] = shared_onu;
  assign shared_onu = match_read_i ? match_read_onu_i : sweep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
      sweep_read_q <= 1'b0;
    end else begin
      if (!match_read_i) begin
        sweep_q <= sweep_q + 1'b1;
      end
      sweep_read_q <= !match_read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    shared_onu_q <= shared_onu;
  end

  // Take the logged notice over the old entry of the same ONU
  notice_entry_t arm_entry;

  assign arm_entry = (log_valid_q && log_onu_q == arm_onu_i) ? log_entry_q : copy_data[ARM_COPY];
  assign shared_frame = (log_valid_q && log_onu_q == shared_onu_q) ? log_entry_q.frame :
      copy_data[SHARED_COPY].frame;

  // Expire a notice two frames after its effective frame
  logic sweep_expire;
  rframe_t sweep_age;

  assign sweep_age = now_frame_i - shared_frame;
  assign sweep_expire = sweep_read_q && eqd_valid_q[shared_onu_q] && !sweep_age[RFRAME_W-1] &&
      (sweep_age >= 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eqd_valid_q <= '0;
      for (int onu = 0; onu < NUM_ONUS; onu++) begin
        tracked_q[onu] <= '0;
      end
    end else begin
      if (sweep_expire) begin
        eqd_valid_q[shared_onu_q] <= 1'b0;
      end

      // Apply a match first, then a notice for the same ONU
      if (update_i.valid) begin
        tracked_q[update_i.onu] <= update_i.residual;
      end
      if (notice_i.valid) begin
        tracked_q[notice_i.onu]   <= '0;
        eqd_valid_q[notice_i.onu] <= 1'b1;
      end
    end
  end

  // Look up the residual of a record being armed, with a match of this cycle
  always_comb begin
    arm_tracked_o  = !(eqd_valid_q[arm_onu_i] && frame_before(arm_frame_i, arm_entry.frame));
    arm_residual_o = arm_tracked_o ? tracked_q[arm_onu_i] : arm_entry.kept;
    if (update_i.valid && update_i.onu == arm_onu_i && arm_tracked_o) begin
      arm_residual_o = update_i.residual;
    end
  end

  // Ignore matches of bursts of maps before the ONU's latest notice
  assign match_allowed_o = !(eqd_valid_q[match_onu_i] && frame_before(match_frame_i, shared_frame));

  // Check that each lookup finds the entry that was read for it
  onu_t arm_read_onu_q;

  always_ff @(posedge clk_i) begin
    arm_read_onu_q <= arm_read_onu_i;
  end

  `ELW_ASSERT_KNOWN(update_known, clk_i, rst_ni, update_i.valid)
  `ELW_ASSERT_KNOWN(notice_known, clk_i, rst_ni, notice_i.valid)
  `ELW_ASSERT(arm_lookup_read, clk_i, rst_ni, arm_read_i |=> arm_read_onu_q == arm_onu_i)
  `ELW_ASSERT(match_lookup_read, clk_i, rst_ni, match_read_i |=> shared_onu_q == match_onu_i)

endmodule
