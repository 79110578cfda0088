// Placement properties

module elw_plc_props
  import elw_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Costs and tables
    input config_t        config_i,
    input onu_entry_t     onu_active_i    [    NUM_ONUS],
    input profile_entry_t profile_active_i[NUM_PROFILES],

    // Frame schedule and plan
    input logic                         build_start_i,
    input frame_t                       build_frame_i,
    input logic                         timeline_restart_i,
    input logic                         slices_valid_i,
    input frame_slices_t                slices_prev_i,
    input frame_slices_t                slices_this_i,
    input frame_slices_t                slices_next_i,
    input logic          [NUM_ONUS-1:0] blocked_onus_i,

    // Final sweep from the allocator
    input logic         sweep_valid_i,
    input logic         sweep_ready_o,
    input sweep_grant_t sweep_i,

    // Placed map
    input logic       build_valid_o,
    input logic       build_ready_i,
    input map_entry_t build_o,
    input logic       build_last_o
);

  `include "elw_formal.svh"

  // Positions count words from word 0 of frame T - 1, so a footprint that starts before word 0
  // of T and a window that runs through later frames both stay positive
  localparam int unsigned POS_W = 22;
  localparam logic [POS_W-1:0] FRAME_WORDS = POS_W'(WORDS_PER_FRAME);

  // Costs of the build
  logic [POS_W-1:0] margin_q;
  logic [POS_W-1:0] pre_q[NUM_PROFILES];

  // Build in progress
  logic building_q;
  frame_t frame_q;
  logic [POS_W-1:0] prev_end_q;
  logic [POS_W-1:0] reach_q;
  logic have_start_q;
  word_t prev_start_q;
  logic burst_open_q;
  onu_t burst_onu_q;
  logic [POS_W-1:0] payload_end_q;
  logic [GRANT_COUNT_W:0] records_q;
  logic [NUM_ONUS-1:0] blocked_q;
  logic plan_valid_q;

  // Last completed build
  logic done_valid_q;
  frame_t done_frame_q;
  logic [POS_W-1:0] done_reach_q;
  frame_slices_t done_this_q;
  frame_slices_t done_next_q;

  // Final sweep of the build
  logic sweep_seen_q;
  queue_t sweep_queue_q;
  onu_t sweep_onu_q;
  logic [NUM_ONUS-1:0] sweep_onus_q;

  // Decode the record on the build stream
  map_grant_t grant;
  logic record;
  logic closing;
  logic window;
  logic empty_window;
  logic [POS_W-1:0] start_pos;
  logic [POS_W-1:0] foot_start;
  logic [POS_W-1:0] foot_end;
  logic [POS_W-1:0] payload_end;
  logic [POS_W-1:0] record_pre;
  logic onu_blocked;
  logic [POS_W-1:0] carried_end;

  assign grant = build_o.grant;
  assign record = build_valid_o && build_ready_i && !build_last_o;
  assign closing = build_valid_o && build_ready_i && build_last_o;
  assign window = grant.flags.ranging;
  assign empty_window = window && (grant.length == '0) && (grant.length_high == '0);
  assign record_pre = pre_q[grant.profile];
  assign start_pos = FRAME_WORDS + POS_W'(grant.start_word);
  assign payload_end = start_pos + POS_W'(grant.length);
  assign foot_start = (window || !grant.flags.first) ? start_pos : start_pos - record_pre;
  assign foot_end = window ? start_pos + POS_W'({grant.length_high, grant.length}) :
      payload_end + margin_q;

  always_comb begin
    onu_blocked = 1'b0;
    for (int o = 0; o < NUM_ONUS; o++) begin
      if (32'(grant.onu) == o && blocked_q[o]) onu_blocked = 1'b1;
    end
  end

  // Carry the reach of the previous frame's build into this one
  assign carried_end = (done_valid_q && (build_frame_i == done_frame_q + 1'b1) &&
                        (done_reach_q > FRAME_WORDS)) ? done_reach_q - FRAME_WORDS : '0;

  // Latch the costs at the build start
  always_ff @(posedge clk_i) begin
    if (build_start_i) begin
      margin_q <= POS_W'(config_i.drift_margin);
      for (int p = 0; p < NUM_PROFILES; p++) begin
        pre_q[p] <= POS_W'(config_i.drift_margin) + POS_W'(profile_active_i[p].guard) +
            POS_W'(profile_active_i[p].preamble) + POS_W'(profile_active_i[p].delimiter);
      end
    end
  end

  // Follow the build stream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      building_q <= 1'b0;
      frame_q <= '0;
      prev_end_q <= '0;
      reach_q <= '0;
      have_start_q <= 1'b0;
      prev_start_q <= '0;
      burst_open_q <= 1'b0;
      burst_onu_q <= '0;
      payload_end_q <= '0;
      records_q <= '0;
      blocked_q <= '0;
      plan_valid_q <= 1'b0;
      done_valid_q <= 1'b0;
      done_frame_q <= '0;
      done_reach_q <= '0;
      done_this_q <= '0;
      done_next_q <= '0;
    end else if (timeline_restart_i) begin
      building_q <= 1'b0;
      plan_valid_q <= 1'b0;
      done_valid_q <= 1'b0;
    end else if (build_start_i) begin
      building_q <= 1'b1;
      frame_q <= build_frame_i;
      prev_end_q <= carried_end;
      reach_q <= carried_end;
      have_start_q <= 1'b0;
      burst_open_q <= 1'b0;
      records_q <= '0;
      plan_valid_q <= 1'b0;
      done_valid_q <= done_valid_q && (build_frame_i == done_frame_q + 1'b1) && !building_q;
    end else begin
      if (slices_valid_i) begin
        plan_valid_q <= 1'b1;
        blocked_q <= blocked_onus_i;
      end
      if (record) begin
        records_q <= records_q + 1'b1;
        if (!empty_window) begin
          have_start_q <= 1'b1;
          prev_start_q <= grant.start_word;
          if (foot_end > prev_end_q) prev_end_q <= foot_end;
          if (foot_end > reach_q) reach_q <= foot_end;
          burst_open_q <= !window;
          burst_onu_q <= grant.onu;
          payload_end_q <= payload_end;
        end
      end
      if (closing) begin
        building_q <= 1'b0;
        done_valid_q <= building_q;
        done_frame_q <= frame_q;
        done_reach_q <= reach_q;
        done_this_q <= slices_this_i;
        done_next_q <= slices_next_i;
      end
    end
  end

  // Follow the final sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_seen_q <= 1'b0;
      sweep_queue_q <= '0;
      sweep_onu_q <= '0;
      sweep_onus_q <= '0;
    end else if (build_start_i || timeline_restart_i) begin
      sweep_seen_q <= 1'b0;
      sweep_onus_q <= '0;
    end else if (sweep_valid_i && sweep_ready_o) begin
      if (sweep_i.last) begin
        sweep_seen_q <= 1'b0;
        sweep_onus_q <= '0;
      end else if (sweep_i.words != '0) begin
        sweep_seen_q <= 1'b1;
        sweep_queue_q <= sweep_i.queue;
        sweep_onu_q <= sweep_i.onu;
        for (int o = 0; o < NUM_ONUS; o++) begin
          if (32'(sweep_i.onu) == o) sweep_onus_q[o] <= 1'b1;
        end
      end
    end
  end

  logic sweep_record;
  logic sweep_onu_seen;
  logic sweep_onu_ok;

  assign sweep_record = sweep_valid_i && sweep_ready_o && !sweep_i.last && (sweep_i.words != '0);

  always_comb begin
    sweep_onu_seen = 1'b0;
    sweep_onu_ok = 1'b0;
    for (int o = 0; o < NUM_ONUS; o++) begin
      if (32'(sweep_i.onu) == o) begin
        sweep_onu_seen = sweep_onus_q[o];
        sweep_onu_ok = onu_active_i[o].active && onu_active_i[o].channels[CHANNEL] &&
            !blocked_q[o];
      end
    end
  end

  // Collision freedom at the receiver, guards and carried tails included
  `ELW_PROPERTY(plc_footprints_apart, clk_i, rst_ni,
                !(record && !empty_window && (window || grant.flags.first) &&
                  (foot_start < prev_end_q)))
  `ELW_PROPERTY(plc_burst_contiguous, clk_i, rst_ni,
                !(record && !window && !grant.flags.first &&
                  !(burst_open_q && (start_pos == payload_end_q) && (grant.onu == burst_onu_q))))
  // Fronthaul placeholders stay in the list of a blocked ONU, as the reserved list rules say
  `ELW_PROPERTY(plc_blocked_onu_idle, clk_i, rst_ni,
                !(record && !window && !grant.flags.fronthaul && onu_blocked))

  // Map records by start word, within the record limit, and only during a build
  `ELW_PROPERTY(plc_start_ascending, clk_i, rst_ni,
                !(record && !empty_window && have_start_q && (grant.start_word <= prev_start_q)))
  `ELW_PROPERTY(plc_record_limit, clk_i, rst_ni,
                !(record && (records_q >= (GRANT_COUNT_W + 1)'(MAX_GRANTS))))
  `ELW_PROPERTY(plc_records_in_build, clk_i, rst_ni, !(record && !(building_q && plan_valid_q)))

  // Allocator rules: queue order, one run per ONU, eligible ONUs only
  `ELW_RULE(sweep_queue_order, clk_i, rst_ni,
            !(sweep_record && sweep_seen_q && (sweep_i.queue <= sweep_queue_q)))
  `ELW_RULE(sweep_onu_run, clk_i, rst_ni,
            !(sweep_record && sweep_seen_q && (sweep_i.onu != sweep_onu_q) && sweep_onu_seen))
  `ELW_RULE(sweep_onu_eligible, clk_i, rst_ni,
            !(sweep_record && !(plan_valid_q && sweep_onu_ok)))

  // Equalization rules: slices and blocked ONUs hold through the build and follow on from the
  // previous frame's plan
  `ELW_RULE(plan_stable, clk_i, rst_ni,
            !(plan_valid_q && !build_start_i && (blocked_onus_i != blocked_q)))
  `ELW_RULE(slices_follow_on, clk_i, rst_ni,
            !(slices_valid_i && done_valid_q && (frame_q == done_frame_q + 1'b1) &&
              ((slices_prev_i != done_this_q) || (slices_this_i != done_next_q))))

endmodule

`ifndef ELW_FORMAL
bind elw_plc elw_plc_props #(
    .CHANNEL(CHANNEL)
) u_plc_props (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .config_i          (config_i),
    .onu_active_i      (onu_active_i),
    .profile_active_i  (profile_active_i),
    .build_start_i     (build_start_i),
    .build_frame_i     (build_frame_i),
    .timeline_restart_i(timeline_restart_i),
    .slices_valid_i    (slices_valid_i),
    .slices_prev_i     (slices_prev_i),
    .slices_this_i     (slices_this_i),
    .slices_next_i     (slices_next_i),
    .blocked_onus_i    (blocked_onus_i),
    .sweep_valid_i     (sweep_valid_i),
    .sweep_ready_o     (sweep_ready_o),
    .sweep_i           (sweep_i),
    .build_valid_o     (build_valid_o),
    .build_ready_i     (build_ready_i),
    .build_o           (build_o),
    .build_last_o      (build_last_o)
);
`endif
