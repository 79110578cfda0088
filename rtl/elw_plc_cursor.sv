// Gap-filling cursor

module elw_plc_cursor
  import elw_pkg::*;
#(
    localparam int unsigned POS_W = LEN_W + 2,
    localparam int unsigned GAP_INDEX_W = $clog2(PERIODIC_ENTRIES + 3),
    localparam int unsigned SWEEP_INDEX_W = $clog2(MAX_GRANTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Build control
    input logic                     start_i,
    input logic                     abort_i,
    input logic [GRANT_COUNT_W-1:0] record_total_i,
    input logic [  GAP_INDEX_W-1:0] gap_count_i,
    input logic [GRANT_COUNT_W-1:0] record_base_i,

    // Costs of the build
    input logic [POS_W-1:0] margin_i,
    input logic [POS_W-1:0] pre_i   [NUM_PROFILES],
    input logic [POS_W-1:0] ovh_i   [NUM_PROFILES],

    // ONU state
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the profile of each ONU is needed here
    input onu_entry_t                onu_active_i[NUM_ONUS],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [NUM_ONUS-1:0] appended_i,

    // Sweep buffer reads
    output logic                             sweep_read_o,
    output logic         [SWEEP_INDEX_W-1:0] sweep_addr_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // Channel and last mark are known from the buffer position
    input  sweep_grant_t                     sweep_rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Gap reads
    output logic                   gap_read_o,
    output logic [GAP_INDEX_W-1:0] gap_addr_o,
    input  logic [      POS_W-1:0] gap_start_i,
    input  logic [      POS_W-1:0] gap_length_i,

    // Placed records in start order
    output logic       out_valid_o,
    input  logic       out_ready_i,
    output map_grant_t out_o,

    // Words left unplaced
    output logic    refund_valid_o,
    input  logic    refund_ready_i,
    output refund_t refund_o,

    output logic done_o
);

  `include "elw_assert.svh"

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    queue_t queue;
    onu_t onu;
    profile_t profile;
    logic same_onu;
    logic [POS_W-1:0] words;
    logic [POS_W-1:0] words_ovh;
  } record_t;

  typedef struct packed {
    logic [POS_W-1:0] start;
    logic [POS_W-1:0] length;
  } gap_t;

  logic running_q;

  // Record fetch
  logic [GRANT_COUNT_W-1:0] record_addr_q;
  logic [1:0] record_inflight_q;
  logic record_issue;
  logic record_read_q;
  logic fetched_valid_q;
  queue_t fetched_queue_q;
  onu_t fetched_onu_q;
  len_t fetched_words_q;
  logic fetched_skip_q;
  profile_t fetched_profile_q;
  logic have_last_q;
  onu_t last_onu_q;
  record_t record_push;
  logic record_valid;
  logic record_pop;
  record_t record_head;
  logic [LEVEL_W-1:0] record_level;
  /* verilator lint_off UNUSEDSIGNAL */
  // Issue is gated by level, so the write side is always ready
  logic record_wready;
  logic gap_wready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Gap fetch
  logic [GAP_INDEX_W-1:0] gap_addr_q;
  logic gap_read_q;
  logic gap_issue;
  gap_t gap_push;
  logic gap_valid;
  logic gap_pop;
  gap_t gap_head;
  logic [LEVEL_W-1:0] gap_level;
  logic gaps_exhausted;

  // Cursor
  logic head_valid_q;
  logic head_fix_q;
  record_t head_q;
  logic gap_open_q;
  logic [POS_W-1:0] cursor_q;
  logic [POS_W-1:0] left_q;
  logic burst_open_q;
  logic refund_mode_q;
  logic [GRANT_COUNT_W-1:0] count_q;

  logic step;
  logic extend;
  logic [POS_W-1:0] ovh;
  logic [POS_W-1:0] pre;
  logic full;
  logic do_refund;
  logic do_load;
  logic no_room;
  logic do_advance;
  logic do_emit;
  logic fits;
  word_t emit_start;
  logic [POS_W-1:0] emit_length;
  logic emitted;
  logic refunded;
  logic consume;

  // Fetch records in buffer order, two reads ahead
  assign record_issue = running_q && (record_addr_q < record_total_i) &&
      ((LEVEL_W + 1)'(record_level) + (LEVEL_W + 1)'(record_inflight_q) <
       (LEVEL_W + 1)'(FIFO_DEPTH));
  assign sweep_read_o = record_issue;
  assign sweep_addr_o = SWEEP_INDEX_W'(record_addr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_addr_q <= '0;
      record_inflight_q <= '0;
      record_read_q <= 1'b0;
      fetched_valid_q <= 1'b0;
      have_last_q <= 1'b0;
      last_onu_q <= '0;
    end else if (start_i || abort_i) begin
      record_addr_q <= '0;
      record_inflight_q <= '0;
      record_read_q <= 1'b0;
      fetched_valid_q <= 1'b0;
      have_last_q <= 1'b0;
    end else begin
      record_read_q   <= record_issue;
      fetched_valid_q <= record_read_q;
      if (record_issue) begin
        record_addr_q <= record_addr_q + 1'b1;
      end
      record_inflight_q <= record_inflight_q + 2'(record_issue) - 2'(fetched_valid_q);
      if (fetched_valid_q && !fetched_skip_q) begin
        have_last_q <= 1'b1;
        last_onu_q  <= fetched_onu_q;
      end
    end
  end

  // Skip appended ONUs
  always_ff @(posedge clk_i) begin
    fetched_queue_q <= sweep_rdata_i.queue;
    fetched_onu_q <= sweep_rdata_i.onu;
    fetched_words_q <= sweep_rdata_i.words;
    fetched_skip_q <= appended_i[sweep_rdata_i.onu];
    fetched_profile_q <= onu_active_i[sweep_rdata_i.onu].profile;
  end

  assign record_push = '{
          queue: fetched_queue_q,
          onu: fetched_onu_q,
          profile: fetched_profile_q,
          same_onu: have_last_q && (fetched_onu_q == last_onu_q),
          words: POS_W'(fetched_words_q),
          words_ovh: POS_W'(fetched_words_q) + ovh_i[fetched_profile_q]
      };

  elw_fifo_sync #(
      .WIDTH($bits(record_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_record_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (start_i || abort_i),
      .wr_valid_i(fetched_valid_q && !fetched_skip_q),
      .wr_ready_o(record_wready),
      .wr_data_i (record_push),
      .rd_valid_o(record_valid),
      .rd_ready_i(record_pop),
      .rd_data_o (record_head),
      .level_o   (record_level)
  );

  // Fetch gaps in order
  assign gap_issue = running_q && (gap_addr_q < gap_count_i) &&
      ((LEVEL_W + 1)'(gap_level) + (LEVEL_W + 1)'(gap_read_q) < (LEVEL_W + 1)'(FIFO_DEPTH));
  assign gap_read_o = gap_issue;
  assign gap_addr_o = gap_addr_q;
  assign gaps_exhausted = (gap_addr_q == gap_count_i) && !gap_read_q && !gap_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_addr_q <= '0;
      gap_read_q <= 1'b0;
    end else if (start_i || abort_i) begin
      gap_addr_q <= '0;
      gap_read_q <= 1'b0;
    end else begin
      gap_read_q <= gap_issue;
      if (gap_issue) begin
        gap_addr_q <= gap_addr_q + 1'b1;
      end
    end
  end

  assign gap_push = '{start: gap_start_i, length: gap_length_i};

  elw_fifo_sync #(
      .WIDTH($bits(gap_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_gap_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (start_i || abort_i),
      .wr_valid_i(gap_read_q),
      .wr_ready_o(gap_wready),
      .wr_data_i (gap_push),
      .rd_valid_o(gap_valid),
      .rd_ready_i(gap_pop),
      .rd_data_o (gap_head),
      .level_o   (gap_level)
  );

  // Decide one step for the head record. The cursor marks the footprint end of the open burst,
  // so a record of the same ONU continues m words before it and a new burst starts pre after it.
  assign step = running_q && head_valid_q && !head_fix_q;
  assign extend = burst_open_q && head_q.same_onu;
  assign ovh = ovh_i[head_q.profile];
  assign pre = pre_i[head_q.profile];
  assign full = (count_q >= GRANT_COUNT_W'(MAX_GRANTS));
  assign do_refund = step && (refund_mode_q || full || (!gap_open_q && gaps_exhausted));
  assign do_load = step && !do_refund && !gap_open_q && gap_valid;
  assign no_room = extend ? (left_q == '0) : (left_q <= ovh);
  assign do_advance = step && !do_refund && gap_open_q && no_room;
  assign do_emit = step && !do_refund && gap_open_q && !no_room;
  assign fits = extend ? (head_q.words <= left_q) : (head_q.words_ovh <= left_q);
  assign emit_start = word_t'(extend ? cursor_q - margin_i : cursor_q + pre);
  assign emit_length = fits ? head_q.words : (extend ? left_q : left_q - ovh);

  assign emitted = do_emit && out_ready_i;
  assign refunded = do_refund && refund_ready_i;
  assign consume = (emitted && fits) || refunded;
  assign gap_pop = gap_valid && (do_load || do_advance || (emitted && !fits));
  assign record_pop = record_valid && (!head_valid_q || consume);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      head_valid_q <= 1'b0;
      head_fix_q <= 1'b0;
      gap_open_q <= 1'b0;
      burst_open_q <= 1'b0;
      refund_mode_q <= 1'b0;
      count_q <= '0;
      cursor_q <= '0;
      left_q <= '0;
    end else begin
      // Load the next head
      if (record_pop) begin
        head_valid_q <= 1'b1;
      end else if (consume) begin
        head_valid_q <= 1'b0;
      end
      if (head_fix_q) begin
        head_fix_q <= 1'b0;
      end

      // Open a gap, or move to the next one after a split or when no burst fits
      if (do_load || do_advance || (emitted && !fits)) begin
        gap_open_q <= gap_valid;
        cursor_q <= gap_head.start;
        left_q <= gap_head.length;
        burst_open_q <= 1'b0;
      end

      // Place words
      if (emitted) begin
        count_q <= count_q + 1'b1;
        if (fits) begin
          burst_open_q <= 1'b1;
          cursor_q <= extend ? cursor_q + head_q.words : cursor_q + head_q.words_ovh;
          left_q <= extend ? left_q - head_q.words : left_q - head_q.words_ovh;
        end else begin
          head_fix_q <= 1'b1;
        end
      end

      if (refunded) begin
        refund_mode_q <= 1'b1;
      end

      if (abort_i) begin
        running_q <= 1'b0;
        head_valid_q <= 1'b0;
        head_fix_q <= 1'b0;
      end
      if (start_i) begin
        running_q <= 1'b1;
        head_valid_q <= 1'b0;
        head_fix_q <= 1'b0;
        gap_open_q <= 1'b0;
        burst_open_q <= 1'b0;
        refund_mode_q <= 1'b0;
        count_q <= record_base_i;
      end
    end
  end

  // Keep the words left after a split, then add the overhead back in the next cycle
  always_ff @(posedge clk_i) begin
    if (record_pop) begin
      head_q <= record_head;
    end else if (emitted && !fits) begin
      head_q.words <= extend ? head_q.words - left_q : head_q.words_ovh - left_q;
    end else if (head_fix_q) begin
      head_q.words_ovh <= head_q.words + ovh;
    end
  end

  always_comb begin
    out_o = '0;
    out_o.rec_type = MAP_GRANT;
    out_o.queue = head_q.queue;
    out_o.onu = head_q.onu;
    out_o.start_word = emit_start;
    out_o.length = len_t'(emit_length);
    out_o.profile = head_q.profile;
    out_o.flags.first = !extend;
  end

  assign out_valid_o = do_emit;
  assign refund_valid_o = do_refund;
  assign refund_o = '{queue: head_q.queue, words: len_t'(head_q.words)};
  assign done_o = running_q && (record_addr_q == record_total_i) && (record_inflight_q == '0) &&
      !record_valid && !head_valid_q;

  // Cursor checks
  `ELW_ASSERT_F(count_bound, clk_i, rst_ni, count_q <= GRANT_COUNT_W'(MAX_GRANTS))
  `ELW_ASSERT_F(piece_not_empty, clk_i, rst_ni, !do_emit || (emit_length != '0))
  `ELW_ASSERT_F(piece_inside_gap, clk_i, rst_ni,
                !do_emit || (emit_length + (extend ? '0 : ovh) <= left_q))
  `ELW_ASSERT_F(split_keeps_words, clk_i, rst_ni, !do_emit || fits || (emit_length < head_q.words))
  `ELW_ASSERT_STREAM(out_held, clk_i, rst_ni && !abort_i, out_valid_o, out_ready_i, out_o)
  `ELW_ASSERT_STREAM(refund_held, clk_i, rst_ni && !abort_i, refund_valid_o, refund_ready_i,
                     refund_o)

endmodule
