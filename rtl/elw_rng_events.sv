// Equalization event queue

module elw_rng_events
  import elw_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Receiver results, which cannot wait
    input logic      rx_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only quiet window results become events here
    input rx_event_t rx_event_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Held sources, served in this order
    input  logic    requeue_valid_i,
    input  onu_t    requeue_onu_i,
    input  rframe_t requeue_frame_i,
    output logic    requeue_ready_o,
    input  logic    plan_valid_i,
    input  event_t  plan_i,
    output logic    plan_ready_o,
    input  logic    update_valid_i,
    input  onu_t    update_onu_i,
    input  rframe_t update_frame_i,
    output logic    update_ready_o,

    output event_t event_o
);

  `include "elw_assert.svh"

  localparam int unsigned DEPTH = RANGING_EVENT_DEPTH;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  logic result_valid;
  event_t result;
  event_t requeue;
  event_t update;
  logic push_ready;
  logic push;
  event_t push_data;
  logic head_valid;
  event_t head;
  logic [LEVEL_W-1:0] level;

  // Build the result of a quiet window, carrying the channel in the top data bit
  assign result_valid = rx_valid_i &&
      (rx_event_i.kind == RX_RANGING || rx_event_i.kind == RX_SILENT_WINDOW);

  always_comb begin
    result = event_t'{
        valid: 1'b1,
        event_type: EVT_RANGING_RESULT,
        id: EVENT_ID_W'(rx_event_i.onu),
        frame: rx_event_i.frame,
        data: {1'(CHANNEL), rx_event_i.word}
    };
    if (rx_event_i.kind == RX_SILENT_WINDOW) begin
      result.event_type = EVT_RANGING_SILENT;
      result.data = {1'(CHANNEL), {WINDOW_LEN_W{1'b0}}};
    end
  end

  assign requeue = event_t'{
          valid: 1'b1,
          event_type: EVT_RANGING_REQUEUED,
          id: EVENT_ID_W'(requeue_onu_i),
          frame: requeue_frame_i,
          data: '0
      };

  assign update = event_t'{
          valid: 1'b1,
          event_type: EVT_EQD_UPDATE,
          id: EVENT_ID_W'(update_onu_i),
          frame: update_frame_i,
          data: '0
      };

  // Grant one source a cycle
  assign requeue_ready_o = push_ready && !result_valid;
  assign plan_ready_o = requeue_ready_o && !requeue_valid_i;
  assign update_ready_o = plan_ready_o && !plan_valid_i;
  assign push = result_valid || (push_ready && (requeue_valid_i || plan_valid_i || update_valid_i));

  always_comb begin
    if (result_valid) begin
      push_data = result;
    end else if (requeue_valid_i) begin
      push_data = requeue;
    end else if (plan_valid_i) begin
      push_data = plan_i;
    end else begin
      push_data = update;
    end
  end

  elw_fifo_sync #(
      .WIDTH($bits(event_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(push),
      .wr_ready_o(push_ready),
      .wr_data_i (push_data),
      .rd_valid_o(head_valid),
      .rd_ready_i(1'b1),
      .rd_data_o (head),
      .level_o   (level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_o <= '0;
    end else begin
      event_o <= head_valid ? head : '0;
    end
  end

  `ELW_ASSERT(result_kept, clk_i, rst_ni, result_valid |-> push_ready)
  `ELW_ASSERT_F(level_bound, clk_i, rst_ni, level <= LEVEL_W'(DEPTH))

endmodule
