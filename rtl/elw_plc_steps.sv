// Placement build steps

module elw_plc_steps
  import elw_pkg::*;
#(
    localparam int unsigned POS_W = LEN_W + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Costs from the active tables
    input  logic           [MARGIN_W-1:0] drift_margin_i,
    input  profile_entry_t                profile_active_i[NUM_PROFILES],
    output logic           [   POS_W-1:0] margin_o,
    output logic           [   POS_W-1:0] pre_o           [NUM_PROFILES],
    output logic           [   POS_W-1:0] ovh_o           [NUM_PROFILES],
    output logic           [   POS_W-1:0] ovh_max_o,

    // Frame schedule
    input logic   build_start_i,
    input frame_t build_frame_i,
    input logic   timeline_restart_i,

    // Quiet slices of T - 1, T and T + 1
    input  logic          slices_valid_i,
    input  frame_slices_t slices_prev_i,
    input  frame_slices_t slices_this_i,
    input  frame_slices_t slices_next_i,
    output logic          slices_ready_o,
    output frame_slices_t slices_prev_o,
    output frame_slices_t slices_this_o,
    output frame_slices_t slices_next_o,

    // Step handshakes
    input logic reserve_done_i,
    input logic sweep_done_i,
    input logic appends_done_i,
    input logic merge_done_i,
    output logic sweep_start_o,
    output logic append_start_o,
    output logic place_start_o,
    output logic reserving_o,
    output logic placing_o,
    output rframe_t event_frame_o,

    // Carried tail
    input  logic [POS_W-1:0] merge_tail_end_i,
    output logic [POS_W-1:0] build_tail_o
);

  localparam logic [POS_W-1:0] FRAME_WORDS = POS_W'(WORDS_PER_FRAME);

  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_RESERVE,
    PHASE_SWEEP,
    PHASE_APPEND,
    PHASE_PLACE
  } build_phase_e;

  build_phase_e phase_q;
  frame_t frame_q;
  logic sweep_start_q;
  logic append_start_q;
  logic place_start_q;

  logic [POS_W-1:0] margin_q;
  logic [POS_W-1:0] pre_q[NUM_PROFILES];
  logic [POS_W-1:0] ovh_q[NUM_PROFILES];
  logic [POS_W-1:0] ovh_max_q;
  logic [POS_W-1:0] ovh_max;
  logic [POS_W-1:0] ovh_max_low;
  logic [POS_W-1:0] ovh_max_high;

  logic slices_ready_q;
  frame_slices_t slices_prev_q;
  frame_slices_t slices_this_q;
  frame_slices_t slices_next_q;

  logic tail_valid_q;
  frame_t tail_frame_q;
  logic [POS_W-1:0] tail_end_q;
  logic [POS_W-1:0] tail_length;
  logic [POS_W-1:0] build_tail_q;

  // Register the costs of each profile
  always_ff @(posedge clk_i) begin
    margin_q <= POS_W'(drift_margin_i);
    for (int p = 0; p < NUM_PROFILES; p++) begin
      pre_q[p] <= POS_W'(drift_margin_i) + POS_W'(profile_active_i[p].guard) +
          POS_W'(profile_active_i[p].preamble) + POS_W'(profile_active_i[p].delimiter);
      ovh_q[p] <= 2 * POS_W'(drift_margin_i) + POS_W'(profile_active_i[p].guard) +
          POS_W'(profile_active_i[p].preamble) + POS_W'(profile_active_i[p].delimiter);
    end
    ovh_max_q <= ovh_max;
  end

  // Pick the largest overhead of the four profiles in a tree of two compares
  assign ovh_max_low = (ovh_q[1] > ovh_q[0]) ? ovh_q[1] : ovh_q[0];
  assign ovh_max_high = (ovh_q[3] > ovh_q[2]) ? ovh_q[3] : ovh_q[2];
  assign ovh_max = (ovh_max_high > ovh_max_low) ? ovh_max_high : ovh_max_low;

  // Latch the slices of the build
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slices_ready_q <= 1'b0;
      slices_prev_q  <= '0;
      slices_this_q  <= '0;
      slices_next_q  <= '0;
    end else if (build_start_i || timeline_restart_i) begin
      slices_ready_q <= 1'b0;
    end else if (slices_valid_i) begin
      slices_ready_q <= 1'b1;
      slices_prev_q  <= slices_prev_i;
      slices_this_q  <= slices_this_i;
      slices_next_q  <= slices_next_i;
    end
  end

  // Step the build
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PHASE_IDLE;
      frame_q <= '0;
      sweep_start_q <= 1'b0;
      append_start_q <= 1'b0;
      place_start_q <= 1'b0;
    end else begin
      sweep_start_q  <= 1'b0;
      append_start_q <= 1'b0;
      place_start_q  <= 1'b0;
      unique case (phase_q)
        PHASE_IDLE: begin
        end
        PHASE_RESERVE: begin
          if (reserve_done_i) begin
            phase_q <= PHASE_SWEEP;
            sweep_start_q <= 1'b1;
          end
        end
        PHASE_SWEEP: begin
          if (sweep_done_i && !sweep_start_q) begin
            phase_q <= PHASE_APPEND;
            append_start_q <= 1'b1;
          end
        end
        PHASE_APPEND: begin
          if (appends_done_i && !append_start_q) begin
            phase_q <= PHASE_PLACE;
            place_start_q <= 1'b1;
          end
        end
        PHASE_PLACE: begin
          if (merge_done_i && !place_start_q) begin
            phase_q <= PHASE_IDLE;
          end
        end
        default: begin
          phase_q <= PHASE_IDLE;
        end
      endcase
      if (timeline_restart_i) begin
        phase_q <= PHASE_IDLE;
      end
      if (build_start_i) begin
        phase_q <= PHASE_RESERVE;
        frame_q <= build_frame_i;
      end
    end
  end

  // Carry the tail into the next frame when that frame is built next
  assign tail_length = (tail_end_q > FRAME_WORDS) ? tail_end_q - FRAME_WORDS : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= 1'b0;
      tail_frame_q <= '0;
      tail_end_q   <= '0;
      build_tail_q <= '0;
    end else begin
      if ((phase_q == PHASE_PLACE) && merge_done_i && !place_start_q) begin
        tail_valid_q <= 1'b1;
        tail_frame_q <= frame_q;
        tail_end_q   <= merge_tail_end_i;
      end
      if (build_start_i) begin
        tail_valid_q <= 1'b0;
        build_tail_q <= (tail_valid_q && (build_frame_i == tail_frame_q + 1'b1)) ? tail_length : '0;
      end
      if (timeline_restart_i) begin
        tail_valid_q <= 1'b0;
        build_tail_q <= '0;
      end
    end
  end

  assign margin_o = margin_q;
  assign pre_o = pre_q;
  assign ovh_o = ovh_q;
  assign ovh_max_o = ovh_max_q;
  assign slices_ready_o = slices_ready_q;
  assign slices_prev_o = slices_prev_q;
  assign slices_this_o = slices_this_q;
  assign slices_next_o = slices_next_q;
  assign sweep_start_o = sweep_start_q;
  assign append_start_o = append_start_q;
  assign place_start_o = place_start_q;
  assign reserving_o = (phase_q == PHASE_RESERVE);
  assign placing_o = (phase_q == PHASE_PLACE);
  assign event_frame_o = rframe_t'(frame_q);
  assign build_tail_o = build_tail_q;

endmodule
