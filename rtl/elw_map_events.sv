// Map events

module elw_map_events
  import elw_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic overrun_i,
    input logic lost_now_i,
    input rframe_t live_frame_i,
    input logic fallback_commit_i,
    input rframe_t emit_frame_i,
    output event_t event_o
);

  `include "elw_assert.svh"

  // Raise one event per cycle, an overrun first
  logic overrun_pending_q;
  rframe_t overrun_frame_q;
  logic lost_pending_q;
  rframe_t lost_frame_q;
  logic fallback_pending_q;
  rframe_t fallback_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_pending_q <= 1'b0;
      lost_pending_q <= 1'b0;
      fallback_pending_q <= 1'b0;
      event_o <= '0;
    end else begin
      event_o <= '0;
      if (overrun_pending_q) begin
        event_o <= event_t'{
            valid: 1'b1,
            event_type: EVT_BUILD_OVERRUN,
            id: EVENT_ID_W'(CHANNEL),
            frame: overrun_frame_q,
            data: '0
        };
        overrun_pending_q <= 1'b0;
      end else if (lost_pending_q) begin
        event_o <= event_t'{
            valid: 1'b1,
            event_type: EVT_MAP_LOST,
            id: EVENT_ID_W'(CHANNEL),
            frame: lost_frame_q,
            data: '0
        };
        lost_pending_q <= 1'b0;
      end else if (fallback_pending_q) begin
        event_o <= event_t'{
            valid: 1'b1,
            event_type: EVT_MAP_FALLBACK,
            id: EVENT_ID_W'(CHANNEL),
            frame: fallback_frame_q,
            data: '0
        };
        fallback_pending_q <= 1'b0;
      end

      if (overrun_i) begin
        overrun_pending_q <= 1'b1;
      end
      if (lost_now_i) begin
        lost_pending_q <= 1'b1;
      end
      if (fallback_commit_i) begin
        fallback_pending_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (overrun_i) begin
      overrun_frame_q <= live_frame_i;
    end
    if (lost_now_i) begin
      lost_frame_q <= live_frame_i;
    end
    if (fallback_commit_i) begin
      fallback_frame_q <= emit_frame_i;
    end
  end

  `ELW_ASSERT_KNOWN(event_known, clk_i, rst_ni, event_o.valid)

endmodule
