// Appends pass

module elw_plc_appends
  import elw_pkg::*;
#(
    localparam int unsigned POS_W = LEN_W + 2,
    localparam int unsigned RL_DEPTH = PERIODIC_ENTRIES + 2,
    localparam int unsigned RL_INDEX_W = $clog2(RL_DEPTH),
    localparam int unsigned GAP_INDEX_W = $clog2(PERIODIC_ENTRIES + 3),
    localparam int unsigned SWEEP_INDEX_W = $clog2(MAX_GRANTS),
    localparam int unsigned TOTAL_W = LEN_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Build control
    input logic                     start_i,
    input logic                     abort_i,
    input logic [   RL_INDEX_W-1:0] item_count_i,
    input logic [        POS_W-1:0] limit_i,
    input logic [        POS_W-1:0] ovh_max_i,
    input logic [GRANT_COUNT_W-1:0] record_base_i,

    // Reserved list reads
    output logic                        rl_read_o,
    output logic       [RL_INDEX_W-1:0] rl_read_addr_o,
    input  map_entry_t                  rl_record_i,
    input  logic       [     POS_W-1:0] rl_start_i,
    input  logic       [     POS_W-1:0] rl_end_i,

    // Reserved list write-back
    output logic                           rl_write_o,
    output logic       [   RL_INDEX_W-1:0] rl_write_addr_o,
    output map_entry_t                     rl_record_o,
    output logic       [        POS_W-1:0] rl_start_o,
    output logic       [        POS_W-1:0] rl_end_o,
    output logic                           rl_appended_o,
    output logic       [SWEEP_INDEX_W-1:0] rl_first_o,
    output logic       [GRANT_COUNT_W-1:0] rl_count_o,

    // ONU totals
    output logic                     onu_read_o,
    output onu_t                     onu_addr_o,
    input  logic [      TOTAL_W-1:0] onu_total_i,
    input  logic [SWEEP_INDEX_W-1:0] onu_first_i,
    input  logic [GRANT_COUNT_W-1:0] onu_count_i,
    input  logic [     NUM_ONUS-1:0] present_i,
    output logic [     NUM_ONUS-1:0] appended_o,

    // Gaps left after the appends
    output logic                   gap_write_o,
    output logic [GAP_INDEX_W-1:0] gap_addr_o,
    output logic [      POS_W-1:0] gap_start_o,
    output logic [      POS_W-1:0] gap_length_o,
    output logic [GAP_INDEX_W-1:0] gap_count_o,

    // Results
    output logic [GRANT_COUNT_W-1:0] record_count_o,
    output logic                     done_o
);

  `include "elw_assert.svh"

  typedef enum logic [1:0] {
    APPEND_IDLE,
    APPEND_RUN,
    APPEND_GAPS,
    APPEND_DONE
  } append_state_e;

  append_state_e state_q;
  logic [RL_INDEX_W-1:0] read_addr_q;
  logic read_issue;
  logic read_valid_q;

  // Item with its ONU lookup in flight
  logic item_valid_q;
  logic [RL_INDEX_W-1:0] item_index_q;
  map_entry_t item_record_q;
  logic [POS_W-1:0] item_start_q;
  logic [POS_W-1:0] item_end_q;

  // Item with its ONU totals and the next start
  logic cand_valid_q;
  logic cand_last_q;
  logic [RL_INDEX_W-1:0] cand_index_q;
  map_entry_t cand_record_q;
  logic [POS_W-1:0] cand_start_q;
  logic [POS_W-1:0] cand_end_q;
  logic [POS_W-1:0] cand_sum_q;
  logic [POS_W-1:0] cand_next_q;
  logic cand_fixed_q;
  logic [SWEEP_INDEX_W-1:0] cand_first_q;
  logic [GRANT_COUNT_W-1:0] cand_count_q;
  logic [POS_W-1:0] next_start;
  logic item_has_next;

  // Decided item
  logic take;
  logic [GRANT_COUNT_W:0] records_after;
  logic done_valid_q;
  logic done_last_q;
  logic [RL_INDEX_W-1:0] done_index_q;
  map_entry_t done_record_q;
  logic [POS_W-1:0] done_start_q;
  logic [POS_W-1:0] done_end_q;
  logic done_appended_q;
  logic [SWEEP_INDEX_W-1:0] done_first_q;
  logic [GRANT_COUNT_W-1:0] done_count_q;

  logic [NUM_ONUS-1:0] appended_q;
  logic [GRANT_COUNT_W-1:0] records_q;
  logic finish;
  logic finish_q;
  logic gaps_done;

  /* verilator lint_off UNUSEDSIGNAL */
  // The cursor needs the gaps themselves, the totals serve only the budget
  logic [POS_W-1:0] gap_words;
  logic [POS_W-1:0] gap_overhead;
  logic gap_overlap;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read the list once, one item per cycle
  assign read_issue = (state_q == APPEND_RUN) && (read_addr_q < item_count_i);
  assign rl_read_o = read_issue;
  assign rl_read_addr_o = read_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= APPEND_IDLE;
      read_addr_q <= '0;
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_issue;
      if (read_issue) begin
        read_addr_q <= read_addr_q + 1'b1;
      end
      unique case (state_q)
        APPEND_IDLE: begin
        end
        APPEND_RUN: begin
          if (finish) begin
            state_q <= APPEND_GAPS;
          end
        end
        APPEND_GAPS: begin
          if (gaps_done) begin
            state_q <= APPEND_DONE;
          end
        end
        APPEND_DONE: begin
        end
        default: begin
          state_q <= APPEND_IDLE;
        end
      endcase
      if (abort_i) begin
        state_q <= APPEND_IDLE;
        read_valid_q <= 1'b0;
      end
      if (start_i) begin
        state_q <= APPEND_RUN;
        read_addr_q <= '0;
        read_valid_q <= 1'b0;
      end
    end
  end

  // Look up the item's ONU
  assign onu_read_o = read_valid_q;
  assign onu_addr_o = rl_record_i.grant.onu;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q <= 1'b0;
      item_index_q <= '0;
    end else begin
      item_valid_q <= read_valid_q && !start_i && !abort_i;
      if (read_valid_q) begin
        item_index_q <= read_addr_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    item_record_q <= rl_record_i;
    item_start_q <= rl_start_i;
    item_end_q <= rl_end_i;
  end

  // The next item is on the read port now, so its start bounds the free words
  assign item_has_next = (RL_INDEX_W + 1)'(item_index_q) + 1'b1 < (RL_INDEX_W + 1)'(item_count_i);
  assign next_start = (item_has_next && (rl_start_i < limit_i)) ? rl_start_i : limit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_last_q  <= 1'b0;
    end else begin
      cand_valid_q <= item_valid_q && !start_i && !abort_i;
      cand_last_q  <= !item_has_next;
    end
  end

  always_ff @(posedge clk_i) begin
    cand_index_q <= item_index_q;
    cand_record_q <= item_record_q;
    cand_start_q <= item_start_q;
    cand_end_q <= item_end_q;
    cand_sum_q <= item_end_q + POS_W'(onu_total_i);
    cand_next_q <= next_start;
    cand_fixed_q <= item_record_q.grant.flags.fixed && present_i[item_record_q.grant.onu];
    cand_first_q <= onu_first_i;
    cand_count_q <= onu_count_i;
  end

  // Append when the ONU is still free, the words fit before the next start and the map has room
  assign records_after = (GRANT_COUNT_W + 1)'(records_q) + (GRANT_COUNT_W + 1)'(cand_count_q);
  assign take = cand_valid_q && cand_fixed_q && !appended_q[cand_record_q.grant.onu] &&
      (cand_sum_q <= cand_next_q) && (records_after <= (GRANT_COUNT_W + 1)'(MAX_GRANTS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      appended_q <= '0;
      records_q <= '0;
      done_valid_q <= 1'b0;
      done_last_q <= 1'b0;
      finish_q <= 1'b0;
    end else begin
      done_valid_q <= cand_valid_q && !start_i && !abort_i;
      done_last_q <= cand_valid_q && cand_last_q && !start_i && !abort_i;
      finish_q <= done_valid_q && done_last_q && !start_i && !abort_i;
      if (take) begin
        appended_q[cand_record_q.grant.onu] <= 1'b1;
        records_q <= records_after[GRANT_COUNT_W-1:0];
      end
      if (start_i) begin
        appended_q <= '0;
        records_q  <= record_base_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    done_index_q <= cand_index_q;
    done_record_q <= cand_record_q;
    done_start_q <= cand_start_q;
    done_end_q <= take ? cand_sum_q : cand_end_q;
    done_appended_q <= take;
    done_first_q <= cand_first_q;
    done_count_q <= cand_count_q;
  end

  // Write the item back with its new footprint end
  assign rl_write_o = done_valid_q;
  assign rl_write_addr_o = done_index_q;
  assign rl_record_o = done_record_q;
  assign rl_start_o = done_start_q;
  assign rl_end_o = done_end_q;
  assign rl_appended_o = done_appended_q;
  assign rl_first_o = done_first_q;
  assign rl_count_o = done_count_q;

  // Build the gaps again from the extended list, closing one cycle after the last item
  assign finish = (state_q == APPEND_RUN) && ((item_count_i == '0) || finish_q);

  elw_plc_gaps u_gaps (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (start_i || abort_i),
      .limit_i     (limit_i),
      .ovh_max_i   (ovh_max_i),
      .item_valid_i(done_valid_q),
      .item_start_i(done_start_q),
      .item_end_i  (done_end_q),
      .finish_i    (finish),
      .gap_valid_o (gap_write_o),
      .gap_index_o (gap_addr_o),
      .gap_start_o (gap_start_o),
      .gap_length_o(gap_length_o),
      .count_o     (gap_count_o),
      .words_o     (gap_words),
      .overhead_o  (gap_overhead),
      .overlap_o   (gap_overlap),
      .done_o      (gaps_done)
  );

  assign appended_o = appended_q;
  assign record_count_o = records_q;
  assign done_o = (state_q == APPEND_DONE);

  // Append checks
  `ELW_ASSERT_F(records_bound, clk_i, rst_ni, records_q <= GRANT_COUNT_W'(MAX_GRANTS))
  `ELW_ASSERT(append_once, clk_i, rst_ni, take |-> !appended_q[cand_record_q.grant.onu])
  `ELW_ASSERT(append_inside, clk_i, rst_ni, take |-> (cand_sum_q <= limit_i))

endmodule
