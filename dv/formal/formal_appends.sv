// Appends pass proof harness

module formal_appends
  import elw_pkg::*;
#(
    localparam int unsigned POS_W = LEN_W + 2,
    localparam int unsigned RL_DEPTH = PERIODIC_ENTRIES + 2,
    localparam int unsigned RL_INDEX_W = $clog2(RL_DEPTH),
    localparam int unsigned SWEEP_INDEX_W = $clog2(MAX_GRANTS),
    localparam int unsigned TOTAL_W = LEN_W + 1
) (
    input logic clk_i,

    // Free inputs
    input logic                           start_i,
    input logic                           abort_i,
    input logic       [   RL_INDEX_W-1:0] item_count_i,
    input logic       [        POS_W-1:0] limit_i,
    input logic       [        POS_W-1:0] ovh_max_i,
    input logic       [GRANT_COUNT_W-1:0] record_base_i,
    input map_entry_t                     list_record_i[RL_DEPTH],
    input logic       [        POS_W-1:0] list_start_i [RL_DEPTH],
    input logic       [        POS_W-1:0] list_end_i   [RL_DEPTH],
    input logic       [      TOTAL_W-1:0] onu_total_i,
    input logic       [SWEEP_INDEX_W-1:0] onu_first_i,
    input logic       [GRANT_COUNT_W-1:0] onu_count_i,
    input logic       [     NUM_ONUS-1:0] present_i
);

  `include "elw_formal.svh"

  // Hold reset for the first cycle
  logic rst_n;

  initial rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // Reserved list, count and limit, any of them at each start and held through the pass as the
  // reserve leaves them
  map_entry_t list_record_q[RL_DEPTH];
  logic [POS_W-1:0] list_start_q[RL_DEPTH];
  logic [POS_W-1:0] list_end_q[RL_DEPTH];
  logic [RL_INDEX_W-1:0] count_q;
  logic [POS_W-1:0] limit_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      list_record_q <= list_record_i;
      list_start_q <= list_start_i;
      list_end_q <= list_end_i;
      count_q <= item_count_i;
      limit_q <= limit_i;
    end
  end

  always_comb begin
    assume (!start_i || (32'(item_count_i) <= RL_DEPTH));
  end

  // Read the list one cycle after the request, as the list RAM does
  logic rl_read;
  logic [RL_INDEX_W-1:0] rl_read_addr;
  map_entry_t rl_record_q;
  logic [POS_W-1:0] rl_start_q;
  logic [POS_W-1:0] rl_end_q;

  always_ff @(posedge clk_i) begin
    if (rl_read) begin
      rl_record_q <= list_record_q[rl_read_addr];
      rl_start_q <= list_start_q[rl_read_addr];
      rl_end_q <= list_end_q[rl_read_addr];
    end
  end

  // Appends pass
  logic rl_write;
  logic [RL_INDEX_W-1:0] rl_write_addr;
  map_entry_t rl_record;
  logic [POS_W-1:0] rl_start;
  logic [POS_W-1:0] rl_end;
  logic gap_write;

  elw_plc_appends u_appends (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .start_i        (start_i),
      .abort_i        (abort_i),
      .item_count_i   (start_i ? item_count_i : count_q),
      .limit_i        (start_i ? limit_i : limit_q),
      .ovh_max_i      (ovh_max_i),
      .record_base_i  (record_base_i),
      .rl_read_o      (rl_read),
      .rl_read_addr_o (rl_read_addr),
      .rl_record_i    (rl_record_q),
      .rl_start_i     (rl_start_q),
      .rl_end_i       (rl_end_q),
      .rl_write_o     (rl_write),
      .rl_write_addr_o(rl_write_addr),
      .rl_record_o    (rl_record),
      .rl_start_o     (rl_start),
      .rl_end_o       (rl_end),
      .rl_appended_o  (),
      .rl_first_o     (),
      .rl_count_o     (),
      .onu_read_o     (),
      .onu_addr_o     (),
      .onu_total_i    (onu_total_i),
      .onu_first_i    (onu_first_i),
      .onu_count_i    (onu_count_i),
      .present_i      (present_i),
      .appended_o     (),
      .gap_write_o    (gap_write),
      .gap_addr_o     (),
      .gap_start_o    (),
      .gap_length_o   (),
      .gap_count_o    (),
      .record_count_o (),
      .done_o         ()
  );

  // Properties
  elw_plc_appends_props u_appends_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .start_i        (start_i),
      .abort_i        (abort_i),
      .item_count_i   (start_i ? item_count_i : count_q),
      .limit_i        (start_i ? limit_i : limit_q),
      .rl_read_o      (rl_read),
      .rl_read_addr_o (rl_read_addr),
      .rl_record_i    (rl_record_q),
      .rl_start_i     (rl_start_q),
      .rl_end_i       (rl_end_q),
      .rl_write_o     (rl_write),
      .rl_write_addr_o(rl_write_addr),
      .rl_record_o    (rl_record),
      .rl_start_o     (rl_start),
      .rl_end_o       (rl_end),
      .passing_i      (u_appends.state_q != '0),
      .reading_i      (u_appends.state_q == 2'd1),
      .finish_i       (u_appends.finish_q),
      .done_last_i    (u_appends.done_last_q),
      .read_valid_i   (u_appends.read_valid_q),
      .read_addr_i    (u_appends.read_addr_q),
      .item_valid_i   (u_appends.item_valid_q),
      .item_index_i   (u_appends.item_index_q),
      .item_record_i  (u_appends.item_record_q),
      .item_start_i   (u_appends.item_start_q),
      .item_end_i     (u_appends.item_end_q),
      .cand_valid_i   (u_appends.cand_valid_q),
      .cand_last_i    (u_appends.cand_last_q),
      .cand_index_i   (u_appends.cand_index_q),
      .cand_record_i  (u_appends.cand_record_q),
      .cand_start_i   (u_appends.cand_start_q),
      .cand_end_i     (u_appends.cand_end_q),
      .cand_sum_i     (u_appends.cand_sum_q),
      .cand_next_i    (u_appends.cand_next_q)
  );

  // Keep the list read so far equal to the list of the pass
  logic list_kept;

  always_comb begin
    list_kept = 1'b1;
    for (int i = 0; i < RL_DEPTH; i++) begin
      if ((i < 32'(u_appends_props.reads_q)) &&
          ((u_appends_props.read_record_q[i] != list_record_q[i]) ||
           (u_appends_props.read_start_q[i] != list_start_q[i]) ||
           (u_appends_props.read_end_q[i] != list_end_q[i]))) begin
        list_kept = 1'b0;
      end
    end
    if (u_appends_props.read_back_q &&
        ((rl_record_q != list_record_q[u_appends_props.read_index_q]) ||
         (rl_start_q != list_start_q[u_appends_props.read_index_q]) ||
         (rl_end_q != list_end_q[u_appends_props.read_index_q]))) begin
      list_kept = 1'b0;
    end
    if (u_appends_props.passing_q && (32'(count_q) > RL_DEPTH)) list_kept = 1'b0;
  end

  `ELW_INVARIANT(state_appends_list, clk_i, rst_n, list_kept)

  // Show an item extended by appended words and followed by another item
  cover_extended :
  cover property (@(posedge clk_i) rst_n && rl_write && u_appends.done_appended_q &&
                  u_appends_props.have_prev_q);

endmodule
