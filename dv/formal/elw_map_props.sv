// Map emitter properties

module elw_map_props
  import elw_pkg::*;
#(
    // Emitter cycles after the deadline until the frame is resolved, framer waits excluded
    parameter int unsigned DEADLINE_BOUND = 8,
    // Emitter cycles within a map without a beat offered, one per unbooked placeholder skipped
    parameter int unsigned GAP_BOUND = PERIODIC_ENTRIES + 8,
    // The same within a fallback, one per grant record without the fixed flag skipped
    parameter int unsigned FALLBACK_GAP_BOUND = MAX_GRANTS + 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Frame schedule
    input config_t config_i,
    input logic    frame_tick_i,
    input logic    timeline_restart_i,
    input logic    build_start_i,
    input frame_t  build_frame_i,

    // Map records to the framer
    input logic        m_grant_tvalid_o,
    input logic        m_grant_tready_i,
    input logic [63:0] m_grant_tdata_o,
    input logic        m_grant_tlast_o,

    // Outcome
    input logic        commit_valid_o,
    input map_commit_t commit_o
);

  `include "elw_formal.svh"

  localparam int unsigned DEADLINE_AGE_W = DEADLINE_W + 1;
  localparam int unsigned WAIT_W = 10;

  // Decode the beat on the framer stream
  map_header_t header;
  map_grant_t grant;
  map_abort_t abort_record;
  logic beat;
  logic framer_wait;
  logic header_beat;
  logic grant_beat;
  logic abort_beat;
  logic outcome;

  assign header = map_header_t'(m_grant_tdata_o);
  assign grant = map_grant_t'(m_grant_tdata_o);
  assign abort_record = map_abort_t'(m_grant_tdata_o);
  assign beat = m_grant_tvalid_o && m_grant_tready_i;
  assign framer_wait = m_grant_tvalid_o && !m_grant_tready_i;
  assign header_beat = beat && (header.rec_type == MAP_HEADER);
  assign grant_beat = beat && (grant.rec_type == MAP_GRANT);
  assign abort_beat = beat && (abort_record.rec_type == MAP_ABORT);

  // Live frame, its deadline and its outcome
  logic live_q;
  frame_t live_frame_q;
  logic [DEADLINE_W-1:0] deadline_q;
  logic [DEADLINE_AGE_W-1:0] age_q;
  logic resolved_q;
  logic outcome_q;
  logic [WAIT_W-1:0] late_q;
  logic resolving;

  assign outcome = commit_valid_o && live_q && (commit_o.frame == live_frame_q);
  assign resolving = outcome ||
      (header_beat && (header.kind == MAP_FALLBACK) && (header.frame == live_frame_q)) ||
      (abort_beat && (abort_record.frame == live_frame_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      live_frame_q <= '0;
      deadline_q <= '0;
      age_q <= '0;
      resolved_q <= 1'b0;
      outcome_q <= 1'b0;
      late_q <= '0;
    end else if (timeline_restart_i) begin
      live_q <= 1'b0;
      late_q <= '0;
    end else if (build_start_i) begin
      live_q <= 1'b1;
      live_frame_q <= build_frame_i;
      deadline_q <= config_i.map_deadline;
      age_q <= '0;
      resolved_q <= 1'b0;
      outcome_q <= 1'b0;
      late_q <= '0;
    end else begin
      if (age_q != '1) age_q <= age_q + 1'b1;
      if (resolving) resolved_q <= 1'b1;
      if (outcome) outcome_q <= 1'b1;
      if (live_q && !resolved_q && !resolving && (age_q > DEADLINE_AGE_W'(deadline_q)) && !framer_wait &&
          (late_q != '1)) begin
        late_q <= late_q + 1'b1;
      end
    end
  end

  // Map in progress on the stream. A restart does not end it, since the held beat is still sent.
  logic in_map_q;
  logic fallback_map_q;
  logic [10:0] left_q;
  logic have_start_q;
  word_t prev_start_q;
  logic [WAIT_W-1:0] gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_map_q <= 1'b0;
      fallback_map_q <= 1'b0;
      left_q <= '0;
      have_start_q <= 1'b0;
      prev_start_q <= '0;
      gap_q <= '0;
    end else begin
      if (in_map_q && !m_grant_tvalid_o) begin
        if (gap_q != '1) gap_q <= gap_q + 1'b1;
      end else begin
        gap_q <= '0;
      end
      if (beat) begin
        if (header_beat) begin
          in_map_q <= !m_grant_tlast_o;
          fallback_map_q <= (header.kind == MAP_FALLBACK);
          left_q <= header.count;
          have_start_q <= 1'b0;
        end else begin
          left_q <= left_q - 1'b1;
          if (m_grant_tlast_o) in_map_q <= 1'b0;
        end
        if (grant_beat) begin
          have_start_q <= 1'b1;
          prev_start_q <= grant.start_word;
        end
      end
    end
  end

  // Map progress: the frame is resolved soon after its deadline, its outcome comes by the next
  // tick, and a map once started waits on the emitter only while it skips records
  `ELW_PROPERTY(map_deadline_resolved, clk_i, rst_ni, late_q <= WAIT_W'(DEADLINE_BOUND))
  `ELW_PROPERTY(map_outcome_by_tick, clk_i, rst_ni,
                !(build_start_i && !timeline_restart_i && live_q && !outcome_q && !outcome))
  `ELW_PROPERTY(map_emitter_busy, clk_i, rst_ni,
                gap_q <= WAIT_W'(fallback_map_q ? FALLBACK_GAP_BOUND : GAP_BOUND))

  // Map records by start word, with the count of the header
  `ELW_PROPERTY(map_start_ascending, clk_i, rst_ni,
                !(grant_beat && in_map_q && have_start_q && (grant.start_word <= prev_start_q)))
  `ELW_PROPERTY(map_count_kept, clk_i, rst_ni,
                !(beat && in_map_q && !abort_beat && (m_grant_tlast_o != (left_q == 11'd1))))
  `ELW_PROPERTY(map_header_first, clk_i, rst_ni,
                !(beat && !in_map_q && !header_beat && !abort_beat))

endmodule

`ifndef ELW_FORMAL
bind elw_map elw_map_props u_map_props (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .config_i          (config_i),
    .frame_tick_i      (frame_tick_i),
    .timeline_restart_i(timeline_restart_i),
    .build_start_i     (build_start_i),
    .build_frame_i     (build_frame_i),
    .m_grant_tvalid_o  (m_grant_tvalid_o),
    .m_grant_tready_i  (m_grant_tready_i),
    .m_grant_tdata_o   (m_grant_tdata_o),
    .m_grant_tlast_o   (m_grant_tlast_o),
    .commit_valid_o    (commit_valid_o),
    .commit_o          (commit_o)
);
`endif
