// Armed slots and strobes

module elw_brx_slots
  import elw_pkg::*;
  import elw_brx_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   core_up_i,
    input  position_t              now_i,
    input  logic                   pulse_i,
    input  position_t              pulse_position_i,
    input  update_t                update_i,
    input  notice_t                notice_i,
    input  logic                   arm_write_i,
    input  slot_t                  arm_slot_i,
    output logic        [SLOT_W:0] slots_used_o,
    output logic                   select_valid_o,
    output burst_t                 select_slot_o,
    output window_len_t            select_into_o,
    input  logic                   event_free_i,
    output logic                   retire_o,
    output logic                   retire_reports_o,
    output burst_t                 retire_slot_o,
    output logic                   phy_rx_reset_o,
    output logic                   phy_agc_reset_o,
    output logic                   phy_cdr_lock_o
);

  `include "elw_assert.svh"

  // Head and tail wrap at the slot count
  if (SLOTS != 2 ** SLOT_W) begin : g_slots_check
    $error("the burst slot count must be a power of two");
  end

  slot_t slot_q[SLOTS];
  logic [SLOTS-1:0] slot_valid_q;
  logic [SLOT_W-1:0] head_q;
  logic [SLOT_W-1:0] tail_q;
  logic [SLOT_W:0] slots_used_q;
  logic [SLOTS-1:0] fire_rx;
  logic [SLOTS-1:0] fire_agc;
  logic [SLOTS-1:0] fire_cdr;
  logic [SLOTS-1:0] at_open;
  logic [SLOTS-1:0] window_end;
  logic [SLOTS-1:0] past_close;
  logic [SLOTS-1:0] candidate;
  position_t pulse_shifted[SLOTS];

  assign slots_used_o = slots_used_q;

  // Count the words of the open quiet window. Windows of a channel never
  // overlap, so one counter serves every slot, and it reads zero at the word
  // where a window opens.
  window_len_t window_elapsed_q;
  window_len_t window_into;
  logic window_opening;

  always_comb begin
    window_opening = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (at_open[i] && slot_q[i].burst.window) window_opening = 1'b1;
    end
  end

  assign window_into = window_opening ? '0 : window_elapsed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_elapsed_q <= '0;
    end else begin
      window_elapsed_q <= window_opening ? WINDOW_LEN_W'(1) : window_elapsed_q + 1'b1;
    end
  end

  // Compare each slot with the word shifted back by its residual
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      position_t now_shifted;
      now_shifted = shift(now_i, -(RESIDUAL_W + 1)'(slot_q[i].burst.residual));
      pulse_shifted[i] = shift(pulse_position_i, -(RESIDUAL_W + 1)'(slot_q[i].burst.residual));
      fire_rx[i] = slot_valid_q[i] && slot_q[i].rx_pending &&
          (slot_q[i].rx_decision == now_shifted);
      fire_agc[i] = slot_valid_q[i] && slot_q[i].agc_pending &&
          (slot_q[i].agc_decision == now_shifted);
      fire_cdr[i] = slot_valid_q[i] && slot_q[i].cdr_pending &&
          (slot_q[i].cdr_decision == now_shifted);
      at_open[i] = slot_valid_q[i] && (slot_q[i].open == pulse_shifted[i]);
      window_end[i] = (at_open[i] && slot_q[i].last == '0) ||
          (slot_q[i].opened && window_elapsed_q >= slot_q[i].last);
      past_close[i] = slot_valid_q[i] &&
          (slot_q[i].burst.window ? window_end[i] : !precedes(pulse_shifted[i], slot_q[i].close));
      candidate[i] = slot_valid_q[i] && !slot_q[i].closed && !slot_q[i].matched &&
          (slot_q[i].opened || at_open[i]);
    end
  end

  // Give a pulse to the oldest open window that contains it
  logic [SLOT_W-1:0] select_index;

  always_comb begin
    select_valid_o = 1'b0;
    select_index   = '0;
    for (int k = 0; k < SLOTS; k++) begin
      logic [SLOT_W-1:0] index;
      index = head_q + SLOT_W'(k);
      if (!select_valid_o && candidate[index]) begin
        select_valid_o = 1'b1;
        select_index   = index;
      end
    end
  end

  assign select_slot_o = slot_q[select_index].burst;

  word_t select_distance;

  assign select_distance = distance(slot_q[select_index].open, pulse_shifted[select_index]);
  assign select_into_o = slot_q[select_index].burst.window ? window_into :
      WINDOW_LEN_W'(select_distance);

  // Retire the head slot once its window is over. A residual that moves back
  // after arming can carry a strobe word into the past, so a closed window
  // retires its slot whatever strobes are left.
  logic head_window;
  logic head_closed;
  logic head_matched;
  logic head_strobing;
  logic head_done;

  assign head_window = slot_q[head_q].burst.window;
  assign head_closed = slot_q[head_q].closed;
  assign head_matched = slot_q[head_q].matched;
  assign head_strobing = slot_q[head_q].rx_pending || slot_q[head_q].agc_pending ||
      slot_q[head_q].cdr_pending;
  assign head_done = slot_valid_q[head_q] && (head_closed || (head_matched && !head_strobing));
  assign retire_reports_o = head_window ? !slot_q[head_q].hit : !head_matched;
  assign retire_o = head_done && (!retire_reports_o || !core_up_i || event_free_i);

  assign retire_slot_o = slot_q[head_q].burst;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      slots_used_q <= '0;
      phy_rx_reset_o <= 1'b0;
      phy_agc_reset_o <= 1'b0;
      phy_cdr_lock_o <= 1'b0;
    end else begin
      phy_rx_reset_o  <= |fire_rx;
      phy_agc_reset_o <= |fire_agc;
      phy_cdr_lock_o  <= |fire_cdr;
      if (arm_write_i) begin
        slot_valid_q[tail_q] <= 1'b1;
        tail_q <= tail_q + 1'b1;
      end
      if (retire_o) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      slots_used_q <= slots_used_q + (SLOT_W + 1)'(arm_write_i) - (SLOT_W + 1)'(retire_o);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SLOTS; i++) begin
      slot_q[i] <= follow(slot_q[i], update_i, notice_i);
      if (fire_rx[i]) slot_q[i].rx_pending <= 1'b0;
      if (fire_agc[i]) slot_q[i].agc_pending <= 1'b0;
      if (fire_cdr[i]) slot_q[i].cdr_pending <= 1'b0;

      // Freeze the residual at the first strobe or window word
      if (fire_rx[i] || fire_agc[i] || fire_cdr[i] || at_open[i]) begin
        slot_q[i].frozen <= 1'b1;
      end
      if (at_open[i]) slot_q[i].opened <= 1'b1;
      if (past_close[i]) slot_q[i].closed <= 1'b1;
      if (pulse_i && select_valid_o && select_index == SLOT_W'(i)) begin
        if (slot_q[i].burst.window) slot_q[i].hit <= 1'b1;
        else slot_q[i].matched <= 1'b1;
      end
    end
    if (arm_write_i) begin
      slot_q[tail_q] <= arm_slot_i;
    end
  end

  // Check that one quiet window at most is open
  logic [SLOTS-1:0] window_open;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      window_open[i] = slot_valid_q[i] && slot_q[i].burst.window && !slot_q[i].closed &&
          (slot_q[i].opened || at_open[i]);
    end
  end

  `ELW_ASSERT_F(one_window_open, clk_i, rst_ni, $onehot0(window_open))
  `ELW_ASSERT_F(slots_in_range, clk_i, rst_ni, slots_used_q <= (SLOT_W + 1)'(SLOTS))
  `ELW_ASSERT_F(free_slot_written, clk_i, rst_ni, !(arm_write_i && slot_valid_q[tail_q]))

endmodule
