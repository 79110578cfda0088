// Gap-filling properties

module elw_plc_cursor_props
  import elw_pkg::*;
#(
    localparam int unsigned POS_W = LEN_W + 2,
    localparam int unsigned GAP_DEPTH = PERIODIC_ENTRIES + 3,
    localparam int unsigned GAP_INDEX_W = $clog2(GAP_DEPTH),
    localparam int unsigned SWEEP_INDEX_W = $clog2(MAX_GRANTS),
    localparam int unsigned FIFO_DEPTH = 4,
    localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1),
    localparam int unsigned PTR_W = $clog2(FIFO_DEPTH),
    localparam int unsigned GAP_BITS = 2 * POS_W,
    localparam int unsigned RECORD_BITS = QUEUE_W + ONU_W + PROFILE_W + 1 + 2 * POS_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Build control
    input logic                     start_i,
    input logic                     abort_i,
    input logic [GRANT_COUNT_W-1:0] record_total_i,
    input logic [  GAP_INDEX_W-1:0] gap_count_i,

    // Costs of the build
    input logic [POS_W-1:0] margin_i,
    input logic [POS_W-1:0] pre_i   [NUM_PROFILES],
    input logic [POS_W-1:0] ovh_i   [NUM_PROFILES],

    // Sweep buffer and gap reads
    input logic                           sweep_read_o,
    input sweep_grant_t                   sweep_rdata_i,
    input logic                           gap_read_o,
    input logic         [GAP_INDEX_W-1:0] gap_addr_o,
    input logic         [      POS_W-1:0] gap_start_i,
    input logic         [      POS_W-1:0] gap_length_i,

    // Placed records
    input logic       out_valid_o,
    input logic       out_ready_i,
    input map_grant_t out_o,
    input logic       done_o,

    // Cursor state, read only by the invariants
    input logic                   cursor_running_i,
    input logic [GAP_INDEX_W-1:0] gap_next_i,
    input logic                   gap_pending_i,
    input logic [    LEVEL_W-1:0] gap_level_i,
    input logic [      PTR_W-1:0] gap_read_ptr_i,
    input logic [      PTR_W-1:0] gap_write_ptr_i,
    input logic [   GAP_BITS-1:0] gap_storage_i     [FIFO_DEPTH],
    input logic                   gap_open_i,
    input logic [      POS_W-1:0] cursor_i,
    input logic [      POS_W-1:0] left_i,
    input logic                   burst_open_i,
    input logic                   refund_mode_i,
    input logic                   head_valid_i,
    input logic                   head_fix_i,
    input logic [RECORD_BITS-1:0] head_i,
    input logic [    LEVEL_W-1:0] record_level_i,
    input logic [            1:0] record_inflight_i,
    input logic                   record_read_i,
    input logic                   fetched_valid_i,
    input logic [      PTR_W-1:0] record_read_ptr_i,
    input logic [      PTR_W-1:0] record_write_ptr_i,
    input logic [RECORD_BITS-1:0] record_storage_i  [FIFO_DEPTH],
    input logic                   have_last_i,
    input onu_t                   last_onu_i
);

  `include "elw_formal.svh"

  // One bit more than a position, so that no sum below wraps
  localparam int unsigned SUM_W = POS_W + 1;
  localparam logic [SUM_W-1:0] LIMIT = SUM_W'(WORDS_PER_FRAME + MAX_SPAN);

  // Build in progress and its costs
  logic running_q;
  logic [GRANT_COUNT_W-1:0] total_q;
  logic [GAP_INDEX_W-1:0] count_q;
  logic [POS_W-1:0] margin_q;
  logic [POS_W-1:0] pre_q[NUM_PROFILES];
  logic [POS_W-1:0] ovh_q[NUM_PROFILES];

  // Gaps read in this build
  logic gap_back_q;
  logic [GAP_INDEX_W-1:0] gap_index_q;
  logic [GAP_DEPTH-1:0] gap_seen_q;
  logic [SUM_W-1:0] gap_first_q[GAP_DEPTH];
  logic [SUM_W-1:0] gap_last_q[GAP_DEPTH];
  logic have_gap_q;
  logic [SUM_W-1:0] gap_end_q;
  logic sweep_back_q;

  // Previous record of the build
  logic have_record_q;
  logic [SUM_W-1:0] record_end_q;
  logic [SUM_W-1:0] payload_end_q;
  onu_t onu_q;

  // Decode the record
  logic record;
  logic continued;
  logic [SUM_W-1:0] start_pos;
  logic [SUM_W-1:0] pre;
  logic [SUM_W-1:0] foot_start;
  logic [SUM_W-1:0] payload_end;
  logic [SUM_W-1:0] foot_end;
  logic in_gap;
  logic [SUM_W-1:0] gap_end;

  // Leave out the cycle that starts or aborts a build, in which the merge takes no record
  assign record = out_valid_o && out_ready_i && !start_i && !abort_i;
  assign continued = !out_o.flags.first;
  assign start_pos = SUM_W'(out_o.start_word);
  assign pre = SUM_W'(pre_i[out_o.profile]);
  assign foot_start = continued ? start_pos : start_pos - pre;
  assign payload_end = start_pos + SUM_W'(out_o.length);
  assign foot_end = payload_end + SUM_W'(margin_i);
  assign gap_end = SUM_W'(gap_start_i) + SUM_W'(gap_length_i);

  // Find a gap of this build that holds the whole footprint
  always_comb begin
    in_gap = 1'b0;
    for (int g = 0; g < GAP_DEPTH; g++) begin
      if (gap_seen_q[g] && (foot_start >= gap_first_q[g]) && (foot_end <= gap_last_q[g])) begin
        in_gap = 1'b1;
      end
    end
  end

  // Follow the build
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      total_q   <= '0;
      count_q   <= '0;
      margin_q  <= '0;
      for (int p = 0; p < NUM_PROFILES; p++) begin
        pre_q[p] <= '0;
        ovh_q[p] <= '0;
      end
    end else if (start_i) begin
      running_q <= 1'b1;
      total_q <= record_total_i;
      count_q <= gap_count_i;
      margin_q <= margin_i;
      pre_q <= pre_i;
      ovh_q <= ovh_i;
    end else if (abort_i) begin
      running_q <= 1'b0;
    end
  end

  // Note the gaps and the sweep records as the reads return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_back_q <= 1'b0;
      gap_index_q <= '0;
      gap_seen_q <= '0;
      have_gap_q <= 1'b0;
      gap_end_q <= '0;
      sweep_back_q <= 1'b0;
      for (int g = 0; g < GAP_DEPTH; g++) begin
        gap_first_q[g] <= '0;
        gap_last_q[g]  <= '0;
      end
    end else if (start_i || abort_i) begin
      gap_back_q   <= 1'b0;
      gap_seen_q   <= '0;
      have_gap_q   <= 1'b0;
      sweep_back_q <= 1'b0;
    end else begin
      gap_back_q   <= gap_read_o;
      gap_index_q  <= gap_addr_o;
      sweep_back_q <= sweep_read_o;
      if (gap_back_q) begin
        have_gap_q <= 1'b1;
        gap_end_q  <= gap_end;
        for (int g = 0; g < GAP_DEPTH; g++) begin
          if (32'(gap_index_q) == g) begin
            gap_seen_q[g]  <= 1'b1;
            gap_first_q[g] <= SUM_W'(gap_start_i);
            gap_last_q[g]  <= gap_end;
          end
        end
      end
    end
  end

  // Follow the records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_record_q <= 1'b0;
      record_end_q <= '0;
      payload_end_q <= '0;
      onu_q <= '0;
    end else if (start_i || abort_i) begin
      have_record_q <= 1'b0;
    end else if (record) begin
      have_record_q <= 1'b1;
      record_end_q <= foot_end;
      payload_end_q <= payload_end;
      onu_q <= out_o.onu;
    end
  end

  // Each footprint inside one free gap, after the previous one, a burst continued without a gap
  logic record_in_gap;
  logic records_apart;
  logic burst_contiguous;

  assign record_in_gap = !record || (in_gap && (continued || (start_pos >= pre)));
  assign records_apart = !record || continued || !have_record_q || (foot_start >= record_end_q);
  assign burst_contiguous = !record || !continued ||
      (have_record_q && (start_pos == payload_end_q) && (out_o.onu == onu_q));

  `ELW_PROPERTY_NOW(cursor_record_in_gap, clk_i, rst_ni, record_in_gap)
  `ELW_PROPERTY_NOW(cursor_records_apart, clk_i, rst_ni, records_apart)
  `ELW_PROPERTY_NOW(cursor_burst_contiguous, clk_i, rst_ni, burst_contiguous)

  // Appends rules: gaps ascending, apart, not empty and inside the span
  logic gap_placeable;

  assign gap_placeable = !gap_back_q || ((gap_length_i != '0) && (gap_end <= LIMIT) &&
                                         (!have_gap_q || (SUM_W'(gap_start_i) >= gap_end_q)));

  `ELW_RULE_NOW(gaps_ascending, clk_i, rst_ni, gap_placeable)

  // Sweep rules: records with words of an ONU on the table
  logic sweep_placeable;

  assign sweep_placeable = !sweep_back_q ||
      ((sweep_rdata_i.words != '0) && (32'(sweep_rdata_i.onu) < NUM_ONUS));

  `ELW_RULE_NOW(sweep_records_placeable, clk_i, rst_ni, sweep_placeable)

  // Build rules: counts hold through the build and costs until its last record, with the
  // overhead of pre and margin and below the length range
  localparam logic [SUM_W-1:0] LENGTHS = SUM_W'(1) << LEN_W;

  logic counts_moved;
  logic costs_moved;
  logic costs_apart;
  logic latched_apart;

  assign counts_moved = (record_total_i != total_q) || (gap_count_i != count_q);

  always_comb begin
    costs_moved   = margin_i != margin_q;
    costs_apart   = 1'b0;
    latched_apart = 1'b0;
    for (int p = 0; p < NUM_PROFILES; p++) begin
      if ((pre_i[p] != pre_q[p]) || (ovh_i[p] != ovh_q[p])) costs_moved = 1'b1;
      if ((SUM_W'(ovh_i[p]) != SUM_W'(pre_i[p]) + SUM_W'(margin_i)) ||
          (SUM_W'(ovh_i[p]) >= LENGTHS)) begin
        costs_apart = 1'b1;
      end
      if ((SUM_W'(ovh_q[p]) != SUM_W'(pre_q[p]) + SUM_W'(margin_q)) ||
          (SUM_W'(ovh_q[p]) >= LENGTHS)) begin
        latched_apart = 1'b1;
      end
    end
  end

  logic counts_held;
  logic costs_held;

  assign counts_held = !running_q || start_i || abort_i || !counts_moved;
  assign costs_held = !((start_i || (running_q && !done_o)) && costs_apart) &&
      !(running_q && !done_o && !start_i && !abort_i && costs_moved);

  `ELW_RULE_NOW(build_counts_held, clk_i, rst_ni, counts_held)
  `ELW_RULE_NOW(build_costs_held, clk_i, rst_ni, costs_held)
  `ELW_RULE_NOW(build_counts_bound, clk_i, rst_ni,
                !start_i || (record_total_i <= GRANT_COUNT_W'(MAX_GRANTS)))

  // Invariants on the cursor state, which make the properties above provable by induction. The
  // record layout copies the cursor's own record_t and must change with it.
  typedef struct packed {
    queue_t queue;
    onu_t onu;
    profile_t profile;
    logic same_onu;
    logic [POS_W-1:0] words;
    logic [POS_W-1:0] words_ovh;
  } record_t;

  record_t head;
  record_t queued[FIFO_DEPTH];
  logic [FIFO_DEPTH-1:0] queued_valid;
  int unsigned seen_count;
  int unsigned popped;
  logic [SUM_W-1:0] open_first;
  logic [SUM_W-1:0] open_last;
  logic gaps_seen_kept;
  logic gaps_apart_kept;
  logic gap_queue_kept;
  logic records_costed;
  logic onu_chain_kept;
  onu_t newest_onu;
  logic [PTR_W-1:0] slot;
  logic [POS_W-1:0] gap_start;
  logic [POS_W-1:0] gap_length;

  assign head = record_t'(head_i);
  assign seen_count = 32'(gap_next_i) - 32'(gap_pending_i);
  assign popped = seen_count - 32'(gap_level_i);

  always_comb begin
    open_first = '0;
    open_last = '0;
    gaps_seen_kept = (have_gap_q == (seen_count != 0)) && (32'(gap_level_i) <= seen_count);
    gaps_apart_kept = 1'b1;
    for (int g = 0; g < GAP_DEPTH; g++) begin
      if (gap_seen_q[g] != (g < seen_count)) gaps_seen_kept = 1'b0;
      if ((g + 1 == seen_count) && (gap_end_q != gap_last_q[g])) gaps_seen_kept = 1'b0;
      if (g + 1 == popped) begin
        open_first = gap_first_q[g];
        open_last  = gap_last_q[g];
      end
      if (gap_seen_q[g] && ((gap_first_q[g] >= gap_last_q[g]) || (gap_last_q[g] > LIMIT))) begin
        gaps_apart_kept = 1'b0;
      end
      if ((g > 0) && gap_seen_q[g] && (gap_first_q[g] < gap_last_q[g-1])) begin
        gaps_apart_kept = 1'b0;
      end
    end
  end

  // Match each queued gap and record with the one read at its place in the stream
  always_comb begin
    gap_queue_kept = 1'b1;
    records_costed = 1'b1;
    onu_chain_kept = 1'b1;
    newest_onu = head.onu;
    for (int k = 0; k < FIFO_DEPTH; k++) begin
      slot = PTR_W'(32'(gap_read_ptr_i) + k);
      {gap_start, gap_length} = gap_storage_i[slot];
      if (k < 32'(gap_level_i)) begin
        for (int g = 0; g < GAP_DEPTH; g++) begin
          if ((g == popped + k) &&
              ((SUM_W'(gap_start) != gap_first_q[g]) ||
               (SUM_W'(gap_start) + SUM_W'(gap_length) != gap_last_q[g]))) begin
            gap_queue_kept = 1'b0;
          end
        end
      end
      slot = PTR_W'(32'(record_read_ptr_i) + k);
      queued[k] = record_t'(record_storage_i[slot]);
      queued_valid[k] = k < 32'(record_level_i);
      if (queued_valid[k]) begin
        if ((queued[k].words_ovh != queued[k].words + ovh_q[queued[k].profile]) ||
            (SUM_W'(queued[k].words) >= LENGTHS)) begin
          records_costed = 1'b0;
        end
        if (queued[k].same_onu && (queued[k].onu != newest_onu)) onu_chain_kept = 1'b0;
        newest_onu = queued[k].onu;
      end
    end
    if (head_valid_i && ((!head_fix_i && (head.words_ovh != head.words + ovh_q[head.profile])) ||
                         (SUM_W'(head.words) >= LENGTHS))) begin
      records_costed = 1'b0;
    end
  end

  // Relate the queue pointers, the reads in flight and the open gap and burst to the stream
  logic queues_kept;
  logic reads_counted;
  logic build_followed;
  logic gap_open_kept;
  logic record_end_kept;
  logic burst_open_kept;
  logic onu_kept;
  logic burst_onu_kept;

  assign queues_kept = (32'(gap_level_i) <= FIFO_DEPTH) && (32'(record_level_i) <= FIFO_DEPTH) &&
      (gap_write_ptr_i == PTR_W'(32'(gap_read_ptr_i) + 32'(gap_level_i))) &&
      (record_write_ptr_i == PTR_W'(32'(record_read_ptr_i) + 32'(record_level_i)));
  assign reads_counted = !running_q ||
      ((32'(record_inflight_i) == 32'(record_read_i) + 32'(fetched_valid_i)) &&
       (32'(record_level_i) + 32'(record_inflight_i) <= FIFO_DEPTH) &&
       (32'(gap_level_i) + 32'(gap_pending_i) <= FIFO_DEPTH));
  assign build_followed = (running_q == cursor_running_i) && (gap_back_q == gap_pending_i) &&
      (!gap_pending_i || (32'(gap_index_q) + 1 == 32'(gap_next_i)));
  assign gap_open_kept = !(running_q && gap_open_i) ||
      ((popped != 0) && (SUM_W'(cursor_i) >= open_first) &&
       (SUM_W'(cursor_i) + SUM_W'(left_i) == open_last));
  assign record_end_kept = !(running_q && have_record_q) ||
      ((popped != 0) && (record_end_q <= open_last) &&
       (!gap_open_i || (record_end_q <= SUM_W'(cursor_i))));
  assign burst_open_kept = !(running_q && burst_open_i) ||
      (gap_open_i && have_record_q && (record_end_q == SUM_W'(cursor_i)) &&
       (payload_end_q + SUM_W'(margin_q) == SUM_W'(cursor_i)) && (payload_end_q >= open_first));
  assign onu_kept = !running_q ||
      (onu_chain_kept && (have_last_i ? (last_onu_i == newest_onu) :
                                        ((record_level_i == '0) && !head_valid_i)));
  assign burst_onu_kept = !(running_q && burst_open_i && !refund_mode_i &&
                            (!head_valid_i || head.same_onu)) || (onu_q == head.onu);

  `ELW_INVARIANT(state_queues_level, clk_i, rst_ni, queues_kept)
  `ELW_INVARIANT(state_reads_counted, clk_i, rst_ni, reads_counted)
  `ELW_INVARIANT(state_build_followed, clk_i, rst_ni, build_followed)
  `ELW_INVARIANT(state_gaps_seen, clk_i, rst_ni, !running_q || (gaps_seen_kept && gaps_apart_kept))
  `ELW_INVARIANT(state_gaps_queued, clk_i, rst_ni, !running_q || gap_queue_kept)
  `ELW_INVARIANT(state_gap_open, clk_i, rst_ni, gap_open_kept)
  `ELW_INVARIANT(state_record_end, clk_i, rst_ni, record_end_kept)
  `ELW_INVARIANT(state_burst_open, clk_i, rst_ni, burst_open_kept)
  `ELW_INVARIANT(state_records_costed, clk_i, rst_ni,
                 !running_q || (records_costed && !latched_apart))
  `ELW_INVARIANT(state_onu_chain, clk_i, rst_ni, onu_kept)
  `ELW_INVARIANT(state_burst_onu, clk_i, rst_ni, burst_onu_kept)

endmodule

`ifndef ELW_FORMAL
bind elw_plc_cursor elw_plc_cursor_props u_cursor_props (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .start_i           (start_i),
    .abort_i           (abort_i),
    .record_total_i    (record_total_i),
    .gap_count_i       (gap_count_i),
    .margin_i          (margin_i),
    .pre_i             (pre_i),
    .ovh_i             (ovh_i),
    .sweep_read_o      (sweep_read_o),
    .sweep_rdata_i     (sweep_rdata_i),
    .gap_read_o        (gap_read_o),
    .gap_addr_o        (gap_addr_o),
    .gap_start_i       (gap_start_i),
    .gap_length_i      (gap_length_i),
    .out_valid_o       (out_valid_o),
    .out_ready_i       (out_ready_i),
    .out_o             (out_o),
    .done_o            (done_o),
    .cursor_running_i  (running_q),
    .gap_next_i        (gap_addr_q),
    .gap_pending_i     (gap_read_q),
    .gap_level_i       (gap_level),
    .gap_read_ptr_i    (u_gap_fifo.read_ptr_q),
    .gap_write_ptr_i   (u_gap_fifo.write_ptr_q),
    .gap_storage_i     (u_gap_fifo.storage_q),
    .gap_open_i        (gap_open_q),
    .cursor_i          (cursor_q),
    .left_i            (left_q),
    .burst_open_i      (burst_open_q),
    .refund_mode_i     (refund_mode_q),
    .head_valid_i      (head_valid_q),
    .head_fix_i        (head_fix_q),
    .head_i            (head_q),
    .record_level_i    (record_level),
    .record_inflight_i (record_inflight_q),
    .record_read_i     (record_read_q),
    .fetched_valid_i   (fetched_valid_q),
    .record_read_ptr_i (u_record_fifo.read_ptr_q),
    .record_write_ptr_i(u_record_fifo.write_ptr_q),
    .record_storage_i  (u_record_fifo.storage_q),
    .have_last_i       (have_last_q),
    .last_onu_i        (last_onu_q)
);
`endif
