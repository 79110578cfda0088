// Arming pipeline

module elw_brx_arm
  import elw_pkg::*;
  import elw_brx_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  position_t            now_i,
    input  logic                 head_valid_i,
    output logic                 head_ready_o,
    input  prefetch_t            head_i,
    input  logic      [SLOT_W:0] slots_used_i,
    input  update_t              update_i,
    input  notice_t              notice_i,
    output onu_t                 lookup_onu_o,
    output rframe_t              lookup_frame_o,
    input  logic                 lookup_tracked_i,
    input  residual_t            lookup_residual_i,
    output logic                 arm_write_o,
    output slot_t                arm_slot_o,
    output logic                 late_o
);

  `include "elw_assert.svh"

  logic [2:0] arming_count;
  logic first_valid_q;
  expect_rec_t first_record_q;
  logic [7:0] first_lead_q;
  logic second_valid_q;
  slot_t second_q;
  logic [7:0] second_rx_offset_q;
  logic [7:0] second_agc_offset_q;
  logic [7:0] second_cdr_offset_q;
  logic [OFFSET_W-1:0] second_earliest_q;
  logic third_valid_q;
  slot_t third_q;
  position_t third_earliest_q;
  logic arm_start;

  assign arm_start = head_valid_i && !precedes(
      now_i, head_i.arm
  ) && (32'(slots_used_i) + 32'(arming_count) < SLOTS);
  assign arming_count = 3'(first_valid_q) + 3'(second_valid_q) + 3'(third_valid_q);
  assign head_ready_o = arm_start;

  // Look up the residual and lay out the positions relative to the record frame
  slot_t first_slot;
  logic signed [OFFSET_W-1:0] first_earliest;

  assign lookup_onu_o   = first_record_q.onu;
  assign lookup_frame_o = first_record_q.frame;

  always_comb begin
    first_slot = '0;
    first_slot.burst.window = (first_record_q.kind == EXPECT_WINDOW);
    first_slot.burst.deactivated = first_record_q.deactivated;
    first_slot.burst.onu = first_record_q.onu;
    first_slot.burst.frame = first_record_q.frame;
    first_slot.burst.word = first_record_q.word;
    if (first_record_q.kind == EXPECT_WINDOW) begin
      first_slot.frozen = 1'b1;
      first_slot.last = first_record_q.length - 1'b1;
      first_earliest = OFFSET_W'(first_record_q.word);
    end else begin
      first_slot.tracked = lookup_tracked_i;
      first_slot.burst.residual = lookup_residual_i;
      first_slot.rx_pending = 1'b1;
      first_slot.agc_pending = 1'b1;
      first_slot.cdr_pending = 1'b1;
      first_earliest = OFFSET_W'(first_record_q.word) + OFFSET_W'(lookup_residual_i) -
          OFFSET_W'(first_lead_q) - OFFSET_W'(WINDOW_REACH);
    end
  end

  // Normalize every position of the record
  slot_t second_slot;

  always_comb begin
    logic signed [OFFSET_W-1:0] start;
    start = OFFSET_W'(second_q.burst.word);
    second_slot = follow(second_q, update_i, notice_i);
    second_slot.rx_decision =
        normalize(second_q.burst.frame, start - 1 - OFFSET_W'(second_rx_offset_q));
    second_slot.agc_decision =
        normalize(second_q.burst.frame, start - 1 - OFFSET_W'(second_agc_offset_q));
    second_slot.cdr_decision =
        normalize(second_q.burst.frame, start - 1 - OFFSET_W'(second_cdr_offset_q));
    if (second_q.burst.window) begin
      second_slot.open = normalize(second_q.burst.frame, start);
    end else begin
      second_slot.open  = normalize(second_q.burst.frame, start - OFFSET_W'(WINDOW_REACH));
      second_slot.close = normalize(second_q.burst.frame, start + OFFSET_W'(WINDOW_REACH));
    end
  end

  // Drop a record whose first strobe or window word has passed
  assign late_o = third_valid_q && precedes(third_earliest_q, now_i);
  assign arm_write_o = third_valid_q && !late_o;
  assign arm_slot_o = follow(third_q, update_i, notice_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q  <= 1'b0;
      second_valid_q <= 1'b0;
      third_valid_q  <= 1'b0;
    end else begin
      first_valid_q  <= arm_start;
      second_valid_q <= first_valid_q;
      third_valid_q  <= second_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arm_start) begin
      first_record_q <= head_i.record;
      first_lead_q   <= head_i.lead;
    end
    if (first_valid_q) begin
      second_q <= first_slot;
      second_rx_offset_q <= first_record_q.rx_reset_offset;
      second_agc_offset_q <= first_record_q.agc_reset_offset;
      second_cdr_offset_q <= first_record_q.cdr_lock_offset;
      second_earliest_q <= first_earliest;
    end
    if (second_valid_q) begin
      third_q <= second_slot;
      third_earliest_q <= normalize(second_q.burst.frame, second_earliest_q);
    end
  end

  // Flag a record that reaches its arming word with every slot taken
  logic arm_due;

  assign arm_due = head_valid_i && !precedes(now_i, head_i.arm);

  `ELW_ASSERT_F(slots_not_overbooked, clk_i, rst_ni, 32'(slots_used_i) + 32'(arming_count) <= SLOTS)
  `ELW_ASSERT(free_slot_at_arming, clk_i, rst_ni, arm_due |-> arm_start)

endmodule
