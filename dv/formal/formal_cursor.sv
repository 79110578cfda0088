// Gap-filling proof harness

module formal_cursor
  import elw_pkg::*;
#(
    localparam int unsigned POS_W = LEN_W + 2,
    localparam int unsigned GAP_INDEX_W = $clog2(PERIODIC_ENTRIES + 3),
    localparam int unsigned SWEEP_INDEX_W = $clog2(MAX_GRANTS),
    localparam int unsigned EXTRA_W = LEN_W - 3
) (
    input logic clk_i,

    // Free inputs
    input logic                             start_i,
    input logic                             abort_i,
    input logic         [GRANT_COUNT_W-1:0] record_total_i,
    input logic         [  GAP_INDEX_W-1:0] gap_count_i,
    input logic         [GRANT_COUNT_W-1:0] record_base_i,
    input logic         [     MARGIN_W-1:0] margin_i,
    input logic         [      EXTRA_W-1:0] extra_i       [NUM_PROFILES],
    input onu_entry_t                       onu_active_i  [    NUM_ONUS],
    input logic         [     NUM_ONUS-1:0] appended_i,
    input sweep_grant_t                     sweep_rdata_i,
    input logic         [        POS_W-1:0] gap_start_i,
    input logic         [        POS_W-1:0] gap_length_i,
    input logic                             out_ready_i,
    input logic                             refund_ready_i
);

  `include "elw_formal.svh"

  // Hold reset for the first cycle
  logic rst_n;

  initial rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // Costs of any profile, pre being the margin and a free overhead below an eighth of the length
  // range, which holds the largest guard, preamble and delimiter at full size
  logic [POS_W-1:0] margin;
  logic [POS_W-1:0] pre[NUM_PROFILES];
  logic [POS_W-1:0] ovh[NUM_PROFILES];

  assign margin = POS_W'(margin_i);

  always_comb begin
    for (int p = 0; p < NUM_PROFILES; p++) begin
      pre[p] = margin + POS_W'(extra_i[p]);
      ovh[p] = pre[p] + margin;
    end
  end

  // Cursor, with the sweep buffer and gap list read as free data under the rules of its checker
  logic sweep_read;
  logic [SWEEP_INDEX_W-1:0] sweep_addr;
  logic gap_read;
  logic [GAP_INDEX_W-1:0] gap_addr;
  logic out_valid;
  map_grant_t out_record;
  logic done;

  elw_plc_cursor u_cursor (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .start_i       (start_i),
      .abort_i       (abort_i),
      .record_total_i(record_total_i),
      .gap_count_i   (gap_count_i),
      .record_base_i (record_base_i),
      .margin_i      (margin),
      .pre_i         (pre),
      .ovh_i         (ovh),
      .onu_active_i  (onu_active_i),
      .appended_i    (appended_i),
      .sweep_read_o  (sweep_read),
      .sweep_addr_o  (sweep_addr),
      .sweep_rdata_i (sweep_rdata_i),
      .gap_read_o    (gap_read),
      .gap_addr_o    (gap_addr),
      .gap_start_i   (gap_start_i),
      .gap_length_i  (gap_length_i),
      .out_valid_o   (out_valid),
      .out_ready_i   (out_ready_i),
      .out_o         (out_record),
      .refund_valid_o(),
      .refund_ready_i(refund_ready_i),
      .refund_o      (),
      .done_o        (done)
  );

  // The build's record base stays within the map, as the appends count it
  always_comb begin
    assume (!start_i || (record_base_i <= GRANT_COUNT_W'(MAX_GRANTS)));
  end

  // Properties
  elw_plc_cursor_props u_cursor_props (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .start_i           (start_i),
      .abort_i           (abort_i),
      .record_total_i    (record_total_i),
      .gap_count_i       (gap_count_i),
      .margin_i          (margin),
      .pre_i             (pre),
      .ovh_i             (ovh),
      .sweep_read_o      (sweep_read),
      .sweep_rdata_i     (sweep_rdata_i),
      .gap_read_o        (gap_read),
      .gap_addr_o        (gap_addr),
      .gap_start_i       (gap_start_i),
      .gap_length_i      (gap_length_i),
      .out_valid_o       (out_valid),
      .out_ready_i       (out_ready_i),
      .out_o             (out_record),
      .done_o            (done),
      .cursor_running_i  (u_cursor.running_q),
      .gap_next_i        (u_cursor.gap_addr_q),
      .gap_pending_i     (u_cursor.gap_read_q),
      .gap_level_i       (u_cursor.gap_level),
      .gap_read_ptr_i    (u_cursor.u_gap_fifo.read_ptr_q),
      .gap_write_ptr_i   (u_cursor.u_gap_fifo.write_ptr_q),
      .gap_storage_i     (u_cursor.u_gap_fifo.storage_q),
      .gap_open_i        (u_cursor.gap_open_q),
      .cursor_i          (u_cursor.cursor_q),
      .left_i            (u_cursor.left_q),
      .burst_open_i      (u_cursor.burst_open_q),
      .refund_mode_i     (u_cursor.refund_mode_q),
      .head_valid_i      (u_cursor.head_valid_q),
      .head_fix_i        (u_cursor.head_fix_q),
      .head_i            (u_cursor.head_q),
      .record_level_i    (u_cursor.record_level),
      .record_inflight_i (u_cursor.record_inflight_q),
      .record_read_i     (u_cursor.record_read_q),
      .fetched_valid_i   (u_cursor.fetched_valid_q),
      .record_read_ptr_i (u_cursor.u_record_fifo.read_ptr_q),
      .record_write_ptr_i(u_cursor.u_record_fifo.write_ptr_q),
      .record_storage_i  (u_cursor.u_record_fifo.storage_q),
      .have_last_i       (u_cursor.have_last_q),
      .last_onu_i        (u_cursor.last_onu_q)
  );

  // Show a split record, a continued burst and a second gap in use
  logic record;
  logic records_q;

  assign record = rst_n && out_valid && out_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_n || start_i || abort_i) begin
      records_q <= 1'b0;
    end else if (record) begin
      records_q <= 1'b1;
    end
  end

  cover_record :
  cover property (@(posedge clk_i) record);
  cover_continued :
  cover property (@(posedge clk_i) record && !out_record.flags.first);
  cover_second_burst :
  cover property (@(posedge clk_i) record && out_record.flags.first && records_q);

endmodule
