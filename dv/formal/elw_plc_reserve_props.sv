// Reserve properties

module elw_plc_reserve_props
  import elw_pkg::*;
#(
    localparam int unsigned POS_W = LEN_W + 2,
    localparam int unsigned RL_DEPTH = PERIODIC_ENTRIES + 2,
    localparam int unsigned RL_INDEX_W = $clog2(RL_DEPTH),
    localparam int unsigned FIFO_DEPTH = RESERVE_FIFO_DEPTH,
    localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH),
    localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1),
    localparam int unsigned SCAN_W = ENTRY_W + 1,
    localparam int unsigned ITEM_W = $bits(map_entry_t) + 2 * POS_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Build control and costs
    input logic                        start_i,
    input logic                        abort_i,
    input logic          [PHASE_W-1:0] phase_i,
    input logic          [  POS_W-1:0] margin_i,
    input logic          [  POS_W-1:0] pre_i        [NUM_PROFILES],
    input onu_entry_t                  window_onu_i,
    input frame_slices_t               slices_this_i,
    input logic          [  POS_W-1:0] tail_length_i,
    input logic                        done_o,

    // Active bank reads, the data one cycle after the request
    input logic            active_req_o,
    input periodic_entry_t active_rdata_i,
    input onu_entry_t      rdata_onu_i,

    // Reserved list writes
    input logic                        rl_write_o,
    input logic       [RL_INDEX_W-1:0] rl_write_addr_o,
    input map_entry_t                  rl_record_o,
    input logic       [     POS_W-1:0] rl_start_o,
    input logic       [     POS_W-1:0] rl_end_o,

    // Reserve state, read only by the invariants
    input logic                             busy_i,
    input logic                             waiting_i,
    input logic                             scanning_i,
    input logic            [   PHASE_W-1:0] this_phase_i,
    input logic            [    SCAN_W-1:0] scan_addr_i,
    input logic            [           2:0] inflight_i,
    input logic                             tail_pending_i,
    input logic                             window_pending_i,
    input logic            [     POS_W-1:0] head_end_i,
    input logic            [RL_INDEX_W-1:0] write_count_i,
    input logic                             read_valid_i,
    input logic                             entry_valid_i,
    input periodic_entry_t                  entry_i,
    input onu_entry_t                       entry_onu_i,
    input logic                             foot_valid_i,
    input periodic_entry_t                  foot_entry_i,
    input profile_t                         foot_profile_i,
    input logic                             foot_fixed_i,
    input logic                             foot_fronthaul_i,
    input logic            [     POS_W-1:0] foot_start_i,
    input logic            [     POS_W-1:0] foot_stop_i,
    input logic            [     POS_W-1:0] foot_low_i,
    input logic            [     POS_W-1:0] foot_high_i,
    input logic                             meet_valid_i,
    input periodic_entry_t                  meet_entry_i,
    input profile_t                         meet_profile_i,
    input logic                             meet_fixed_i,
    input logic                             meet_fronthaul_i,
    input logic            [     POS_W-1:0] meet_start_i,
    input logic            [     POS_W-1:0] meet_stop_i,
    input logic                             meet_hit_i,
    input logic            [     POS_W-1:0] lead_i          [NUM_PROFILES],
    input logic            [     POS_W-1:0] margin_frame_i,
    input logic            [     POS_W-1:0] slice_low_i     [           6],
    input logic            [     POS_W-1:0] slice_high_i    [           6],
    input logic            [   LEVEL_W-1:0] item_level_i,
    input logic            [FIFO_PTR_W-1:0] item_read_ptr_i,
    input logic            [FIFO_PTR_W-1:0] item_write_ptr_i,
    input logic            [    ITEM_W-1:0] item_storage_i  [  FIFO_DEPTH]
);

  `include "elw_formal.svh"

  localparam logic [POS_W-1:0] FRAME_WORDS = POS_W'(WORDS_PER_FRAME);
  localparam logic [POS_W-1:0] LIMIT = POS_W'(WORDS_PER_FRAME + MAX_SPAN);
  localparam int unsigned MARGIN_MAX = 7;
  localparam int unsigned HEAD_MAX = 255 + 255 + 15;

  typedef struct packed {
    map_entry_t record;
    logic [POS_W-1:0] start;
    logic [POS_W-1:0] stop;
  } item_t;

  // Footprint of an entry or record from its offset, length and profile
  function automatic logic [POS_W-1:0] foot_start(input word_t offset, input profile_t profile);
    return (POS_W'(offset) > pre_i[profile]) ? POS_W'(offset) - pre_i[profile] : '0;
  endfunction

  function automatic logic [POS_W-1:0] foot_stop(input word_t offset, input len_t length);
    return POS_W'(offset) + POS_W'(length) + margin_i;
  endfunction

  // Test a frame against an entry's period and phase
  function automatic logic occurs(input periodic_entry_t entry, input logic [PHASE_W-1:0] frame);
    logic [PHASE_W-1:0] mask;
    mask = ~({PHASE_W{1'b1}} << entry.period_log2);
    return ((entry.kind == PERIODIC_FIXED) || (entry.kind == PERIODIC_FRONTHAUL)) &&
        (((entry.phase ^ frame) & mask) == '0);
  endfunction

  // Build in progress and its inputs of the cycle before
  logic building_q;
  logic [PHASE_W-1:0] phase_q;
  logic [POS_W-1:0] margin_q;
  logic [POS_W-1:0] pre_q[NUM_PROFILES];
  onu_entry_t window_onu_q;
  frame_slices_t slices_q;
  logic [POS_W-1:0] tail_length_q;
  logic inputs_held;
  logic [POS_W-1:0] head_end;
  logic window_valid;
  logic [POS_W-1:0] window_start;
  logic [POS_W-1:0] window_end;

  // Entries read and items written in the build
  logic read_q;
  logic [POS_W-1:0] reach_q;
  logic [RL_INDEX_W:0] writes_q;
  logic [POS_W-1:0] last_end_q;
  logic [POS_W-1:0] entry_end_q;
  logic window_written_q;
  logic write;
  logic read_occurs;
  logic [POS_W-1:0] read_start;
  logic [POS_W-1:0] read_stop;
  logic is_tail;
  logic is_window;
  logic is_entry;
  map_entry_t window_record;

  assign write = rl_write_o && !start_i && !abort_i;
  assign head_end = (POS_W'(slices_this_i.tail_end) > tail_length_i) ?
      POS_W'(slices_this_i.tail_end) : tail_length_i;
  assign window_valid = slices_this_i.open.valid;
  assign window_start = POS_W'(slices_this_i.open.start);
  assign window_end = POS_W'(slices_this_i.open_end);

  always_ff @(posedge clk_i) begin
    phase_q <= start_i ? phase_i : phase_q;
    margin_q <= margin_i;
    pre_q <= pre_i;
    window_onu_q <= window_onu_i;
    slices_q <= slices_this_i;
    tail_length_q <= tail_length_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      building_q <= 1'b0;
      read_q <= 1'b0;
      reach_q <= '0;
      writes_q <= '0;
      last_end_q <= '0;
      entry_end_q <= '0;
      window_written_q <= 1'b0;
    end else if (start_i || abort_i) begin
      building_q <= start_i;
      read_q <= 1'b0;
      reach_q <= '0;
      writes_q <= '0;
      last_end_q <= '0;
      entry_end_q <= '0;
      window_written_q <= 1'b0;
    end else begin
      read_q <= active_req_o;
      if (done_o) building_q <= 1'b0;
      if (read_q && read_occurs) reach_q <= read_stop;
      if (write) begin
        writes_q   <= writes_q + 1'b1;
        last_end_q <= rl_end_o;
        if (is_entry) entry_end_q <= rl_end_o;
        if (is_window) window_written_q <= 1'b1;
      end
    end
  end

  // Take a start with an abort, as placement does, since a start alone leaves done up
  `ELW_RULE_NOW(reserve_start_aborts, clk_i, rst_ni, !start_i || abort_i)

  // Check the inputs against the cycle before once the slices have arrived. The slices come
  // while the reserve walks the head of the next frame, so its inputs settle only after that.
  logic settled;

  assign settled = building_q && !start_i && busy_i && !waiting_i;

  always_comb begin
    inputs_held = (margin_i == margin_q) && (slices_this_i == slices_q) &&
        (tail_length_i == tail_length_q) && (window_onu_i == window_onu_q);
    for (int p = 0; p < NUM_PROFILES; p++) begin
      if (pre_i[p] != pre_q[p]) inputs_held = 1'b0;
    end
  end

  `ELW_RULE_NOW(reserve_inputs_held, clk_i, rst_ni, !settled || inputs_held)

  // Bound the costs by the ranges of DRIFT_MARGIN and of the profile fields
  logic costs_bound;

  always_comb begin
    costs_bound = (margin_i <= POS_W'(MARGIN_MAX));
    for (int p = 0; p < NUM_PROFILES; p++) begin
      if ((pre_i[p] < margin_i) || (pre_i[p] > margin_i + POS_W'(HEAD_MAX))) costs_bound = 1'b0;
    end
  end

  `ELW_RULE_NOW(reserve_costs_bound, clk_i, rst_ni, !settled || costs_bound)

  // Footprint of the entry read, with the profile of its ONU
  assign read_occurs = occurs(active_rdata_i, phase_q);
  assign read_start  = foot_start(active_rdata_i.offset, rdata_onu_i.profile);
  assign read_stop   = foot_stop(active_rdata_i.offset, active_rdata_i.length);

  `ELW_RULE_NOW(
      reserve_entries_apart, clk_i, rst_ni,
      !building_q || start_i || abort_i || !read_q || !read_occurs || ((read_start >= reach_q) && (read_start >= tail_length_i) && (read_stop > read_start) && (32'(active_rdata_i.offset) + 32'(active_rdata_i.length) + 32'(margin_i) <= 32'(LIMIT))))

  `ELW_RULE_NOW(
      reserve_slices_ordered, clk_i, rst_ni,
      !settled || ((POS_W'(slices_this_i.tail_end) <= FRAME_WORDS) && (!window_valid || ((window_start >= head_end) && (window_end > window_start) && (window_end <= LIMIT)))))

  // Classify the item written
  always_comb begin
    window_record = '0;
    window_record.grant.rec_type = MAP_GRANT;
    window_record.grant.onu = slices_this_i.open.onu;
    window_record.grant.start_word = slices_this_i.open.start;
    window_record.grant.length = slices_this_i.open.length[LEN_W-1:0];
    window_record.grant.length_high = slices_this_i.open.length[WINDOW_LEN_W-1:LEN_W];
    window_record.grant.profile = window_onu_i.profile;
    window_record.grant.flags.ranging = 1'b1;
    window_record.grant.flags.discovery = slices_this_i.open.discovery;
    window_record.grant.flags.first = 1'b1;
  end

  assign is_tail = (rl_record_o == '0);
  assign is_window = rl_record_o.grant.flags.ranging;
  assign is_entry = (rl_record_o.grant.flags.fixed != rl_record_o.grant.flags.fronthaul) &&
      !rl_record_o.grant.flags.ranging;

  // Properties
  `ELW_PROPERTY_NOW(
      reserve_items_footprint, clk_i, rst_ni,
      !write || (is_tail && (rl_write_addr_o == '0) && (rl_start_o == '0) && (rl_end_o == head_end) && (head_end != '0)) || (is_window && window_valid && (rl_record_o == window_record) && (rl_start_o == window_start) && (rl_end_o == window_end)) || (is_entry && (rl_record_o.grant.rec_type == MAP_GRANT) && rl_record_o.grant.flags.first && (rl_record_o.placeholder == rl_record_o.grant.flags.fronthaul) && (rl_start_o == foot_start(
      rl_record_o.grant.start_word, rl_record_o.grant.profile)) && (rl_end_o == foot_stop(
      rl_record_o.grant.start_word, rl_record_o.grant.length))))

  `ELW_PROPERTY_NOW(
      reserve_items_apart, clk_i, rst_ni,
      !write || ((32'(rl_write_addr_o) == 32'(writes_q)) && (writes_q < RL_DEPTH) && (rl_start_o >= last_end_q) && (rl_end_o > rl_start_o)))

  // Tell an entry's record, its flags against its kind and its place after the chain
  function automatic logic entry_record(input map_entry_t record);
    return (record.grant.flags.fixed != record.grant.flags.fronthaul) &&
        !record.grant.flags.ranging && (record.grant.rec_type == MAP_GRANT) &&
        record.grant.flags.first && (record.placeholder == record.grant.flags.fronthaul);
  endfunction

  function automatic logic flags_match(input periodic_entry_t entry, input logic fixed,
                                       input logic fronthaul);
    return (!fixed || (entry.kind == PERIODIC_FIXED)) &&
        (!fronthaul || (entry.kind == PERIODIC_FRONTHAUL)) && occurs(entry, phase_q);
  endfunction

  function automatic logic placed(input logic [POS_W-1:0] start, input logic [POS_W-1:0] stop,
                                  input logic [POS_W-1:0] chain, input logic [POS_W-1:0] floor);
    return (stop > start) && (start >= chain) && (start >= tail_length_i) && (start >= floor);
  endfunction

  // Test a footprint against the slices of the frame
  function automatic logic clear_of_window(input logic [POS_W-1:0] start,
                                           input logic [POS_W-1:0] stop);
    return !window_valid || (stop <= window_start) || (start >= window_end);
  endfunction

  function automatic logic clear_of_tail(input logic [POS_W-1:0] start);
    return (slices_this_i.tail_end == '0) || (start >= POS_W'(slices_this_i.tail_end));
  endfunction

  // Invariants
  logic costs_kept;
  logic stages_kept;
  logic queue_kept;
  logic meet_kept;
  logic foot_kept;
  logic entry_kept;
  logic reach_kept;
  logic written_kept;
  logic [POS_W-1:0] chain;
  logic [POS_W-1:0] floor;
  logic in_flight;
  logic [3:0] stages;
  item_t item;
  logic [POS_W-1:0] entry_start;
  logic [POS_W-1:0] entry_stop;

  always_comb begin
    costs_kept = 1'b1;
    if (building_q && !start_i && (this_phase_i != phase_q)) costs_kept = 1'b0;
    if (settled) begin
      if ((head_end_i != head_end) && scanning_i) costs_kept = 1'b0;
      if (margin_frame_i != margin_i + FRAME_WORDS) costs_kept = 1'b0;
      for (int p = 0; p < NUM_PROFILES; p++) begin
        if (lead_i[p] != FRAME_WORDS - pre_i[p]) costs_kept = 1'b0;
      end
      if ((slice_low_i[2] != ((slices_this_i.tail_end != '0) ? FRAME_WORDS : '0)) ||
          (slice_high_i[2] != ((slices_this_i.tail_end != '0) ?
                               FRAME_WORDS + POS_W'(slices_this_i.tail_end) : '0)) ||
          (slice_low_i[3] != (window_valid ? FRAME_WORDS + window_start : '0)) ||
          (slice_high_i[3] != (window_valid ? FRAME_WORDS + window_end : '0))) begin
        costs_kept = 1'b0;
      end
    end
  end

  // Walk the entries in flight in list order, oldest first
  always_comb begin
    stages = 4'(read_valid_i) + 4'(entry_valid_i) + 4'(foot_valid_i) + 4'(meet_valid_i);
    in_flight = (stages != '0) || (item_level_i != '0);
    stages_kept = (32'(inflight_i) == 32'(stages)) && (scan_addr_i <= SCAN_W'(PERIODIC_ENTRIES)) &&
        (32'(item_level_i) <= FIFO_DEPTH) && (read_valid_i == read_q) &&
        (32'(write_count_i) == 32'(writes_q)) && (writes_q <= RL_DEPTH);
    if (32'(writes_q) + 32'(stages) + 32'(item_level_i) + 32'(tail_pending_i) >
        32'(scan_addr_i) + 32'(head_end_i != '0) + 32'(window_written_q)) begin
      stages_kept = 1'b0;
    end
    if (32'(stages) + 32'(item_level_i) > 32'(scan_addr_i)) stages_kept = 1'b0;
    if (32'(item_write_ptr_i) != (32'(item_read_ptr_i) + 32'(item_level_i)) % FIFO_DEPTH) begin
      stages_kept = 1'b0;
    end
    if (tail_pending_i && window_written_q) stages_kept = 1'b0;
    if ((writes_q == '0) && ((last_end_q != '0) || (entry_end_q != '0))) stages_kept = 1'b0;
    if (waiting_i && (in_flight || (writes_q != '0) || (scan_addr_i != '0) ||
                      (reach_q != '0) || window_written_q)) begin
      stages_kept = 1'b0;
    end
    if (tail_pending_i && ((writes_q != '0) || (head_end_i == '0))) stages_kept = 1'b0;
    if (settled && scanning_i && (window_pending_i != (window_valid && !window_written_q))) begin
      stages_kept = 1'b0;
    end
    if (!scanning_i && !waiting_i && (in_flight || tail_pending_i || window_pending_i)) begin
      stages_kept = 1'b0;
    end

    queue_kept = 1'b1;
    meet_kept = 1'b1;
    foot_kept = 1'b1;
    entry_kept = 1'b1;
    reach_kept = 1'b1;
    written_kept = 1'b1;
    chain = entry_end_q;
    floor = window_written_q ? window_start : '0;

    // Walk the item queue from its head
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      item = item_t'(item_storage_i[FIFO_PTR_W'((32'(item_read_ptr_i)+i)%FIFO_DEPTH)]);
      if (i < 32'(item_level_i)) begin
        if (!entry_record(
                item.record
            ) || (item.start != foot_start(
                item.record.grant.start_word, item.record.grant.profile
            )) || (item.stop != foot_stop(
                item.record.grant.start_word, item.record.grant.length
            )) || !placed(
                item.start, item.stop, chain, floor
            ) || (item.start < head_end) || !clear_of_window(
                item.start, item.stop
            )) begin
          queue_kept = 1'b0;
        end
        chain = item.stop;
      end
    end

    // Check the entry that meets the slices
    if (meet_valid_i && (meet_fixed_i || meet_fronthaul_i)) begin
      if (!(flags_match(
              meet_entry_i, meet_fixed_i, meet_fronthaul_i
          ) && (meet_start_i == foot_start(
              meet_entry_i.offset, meet_profile_i
          )) && (meet_stop_i == foot_stop(
              meet_entry_i.offset, meet_entry_i.length
          )) && placed(
              meet_start_i, meet_stop_i, chain, floor
          ) && (meet_hit_i || (clear_of_window(
              meet_start_i, meet_stop_i
          ) && clear_of_tail(
              meet_start_i
          ))))) begin
        meet_kept = 1'b0;
      end
      chain = meet_stop_i;
    end

    // Check the footprint stage
    if (foot_valid_i && (foot_fixed_i || foot_fronthaul_i)) begin
      if (!(flags_match(
              foot_entry_i, foot_fixed_i, foot_fronthaul_i
          ) && (foot_start_i == foot_start(
              foot_entry_i.offset, foot_profile_i
          )) && (foot_stop_i == foot_stop(
              foot_entry_i.offset, foot_entry_i.length
          )) && (foot_low_i == POS_W'(foot_entry_i.offset) + FRAME_WORDS - pre_i[foot_profile_i]) &&
              (foot_high_i == foot_stop_i + FRAME_WORDS) && placed(
              foot_start_i, foot_stop_i, chain, floor
          ))) begin
        foot_kept = 1'b0;
      end
      chain = foot_stop_i;
    end

    // Check the entry read
    if (entry_valid_i && occurs(entry_i, phase_q)) begin
      entry_start = foot_start(entry_i.offset, entry_onu_i.profile);
      entry_stop  = foot_stop(entry_i.offset, entry_i.length);
      if (!placed(
              entry_start, entry_stop, chain, floor
          ) || (32'(entry_i.offset) + 32'(entry_i.length) + 32'(margin_i) > 32'(LIMIT))) begin
        entry_kept = 1'b0;
      end
      chain = entry_stop;
    end

    // Reach past every entry in flight
    if (reach_q < chain) reach_kept = 1'b0;
    if (window_written_q && (reach_q < window_start) &&
        ((scan_addr_i != SCAN_W'(PERIODIC_ENTRIES)) || in_flight)) begin
      reach_kept = 1'b0;
    end


    // Bound what was written
    if (scanning_i && (last_end_q > ((entry_end_q > head_end) ? entry_end_q : head_end)) &&
        !(window_written_q && (last_end_q <= window_end))) begin
      written_kept = 1'b0;
    end
    if (scanning_i && window_pending_i && (entry_end_q > window_start)) written_kept = 1'b0;
    if (scanning_i && !tail_pending_i && (head_end != '0) && (writes_q == '0)) written_kept = 1'b0;
    if (scanning_i && window_written_q && !window_valid) written_kept = 1'b0;
  end

  `ELW_INVARIANT(
      state_reserve_idle, clk_i, rst_ni,
      (building_q || (!in_flight && !busy_i)) && (!done_o || !busy_i) && (!busy_i || !(scanning_i && waiting_i)) && (busy_i || !(scanning_i || waiting_i)))
  `ELW_INVARIANT(state_reserve_costs, clk_i, rst_ni, costs_kept)
  `ELW_INVARIANT(state_reserve_stages, clk_i, rst_ni, building_q && !start_i ? stages_kept : 1'b1)
  `ELW_INVARIANT(state_reserve_queue, clk_i, rst_ni, !settled || queue_kept)
  `ELW_INVARIANT(state_reserve_meet, clk_i, rst_ni, !settled || meet_kept)
  `ELW_INVARIANT(state_reserve_foot, clk_i, rst_ni, !settled || foot_kept)
  `ELW_INVARIANT(state_reserve_entry, clk_i, rst_ni, !settled || entry_kept)
  `ELW_INVARIANT(state_reserve_reach, clk_i, rst_ni, !settled || reach_kept)
  `ELW_INVARIANT(state_reserve_written, clk_i, rst_ni, !settled || written_kept)

endmodule

`ifndef ELW_FORMAL
bind elw_plc_reserve elw_plc_reserve_props u_reserve_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .start_i         (start_i),
    .abort_i         (abort_i),
    .phase_i         (phase_i),
    .margin_i        (margin_i),
    .pre_i           (pre_i),
    .window_onu_i    (onu_active_i[slices_this_i.open.onu]),
    .slices_this_i   (slices_this_i),
    .tail_length_i   (tail_length_i),
    .done_o          (done_o),
    .active_req_o    (active_req_o),
    .active_rdata_i  (active_rdata_i),
    .rdata_onu_i     (onu_active_i[active_rdata_i.onu]),
    .rl_write_o      (rl_write_o),
    .rl_write_addr_o (rl_write_addr_o),
    .rl_record_o     (rl_record_o),
    .rl_start_o      (rl_start_o),
    .rl_end_o        (rl_end_o),
    .busy_i          ((state_q != RESERVE_IDLE) && (state_q != RESERVE_DONE)),
    .waiting_i       ((state_q == RESERVE_WALK) || (state_q == RESERVE_LIMIT)),
    .scanning_i      (state_q == RESERVE_SCAN),
    .this_phase_i    (this_phase_q),
    .scan_addr_i     (scan_addr_q),
    .inflight_i      (inflight_q),
    .tail_pending_i  (tail_pending_q),
    .window_pending_i(window_pending_q),
    .head_end_i      (head_end_q),
    .write_count_i   (write_count_q),
    .read_valid_i    (read_valid_q),
    .entry_valid_i   (entry_valid_q),
    .entry_i         (entry_q),
    .entry_onu_i     (entry_onu_q),
    .foot_valid_i    (foot_valid_q),
    .foot_entry_i    (foot_q.entry),
    .foot_profile_i  (foot_q.profile),
    .foot_fixed_i    (foot_q.fixed),
    .foot_fronthaul_i(foot_q.fronthaul),
    .foot_start_i    (foot_q.start),
    .foot_stop_i     (foot_q.stop),
    .foot_low_i      (foot_low_q),
    .foot_high_i     (foot_high_q),
    .meet_valid_i    (meet_valid_q),
    .meet_entry_i    (meet_q.entry),
    .meet_profile_i  (meet_q.profile),
    .meet_fixed_i    (meet_q.fixed),
    .meet_fronthaul_i(meet_q.fronthaul),
    .meet_start_i    (meet_q.start),
    .meet_stop_i     (meet_q.stop),
    .meet_hit_i      (meet_hit_q),
    .lead_i          (lead_q),
    .margin_frame_i  (margin_frame_q),
    .slice_low_i     (slice_low_q),
    .slice_high_i    (slice_high_q),
    .item_level_i    (item_level),
    .item_read_ptr_i (u_item_fifo.read_ptr_q),
    .item_write_ptr_i(u_item_fifo.write_ptr_q),
    .item_storage_i  (u_item_fifo.storage_q)
);
`endif
