// Quiet window planner

module elw_rng_window
  import elw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input logic        enable_i,
    input logic        discovery_enable_i,
    input logic  [7:0] discovery_period_i,
    input word_t       discovery_offset_i,
    input window_len_t discovery_length_i,
    input logic        timeline_restart_i,

    // Directed ranging requests
    input logic ranging_request_i,
    input onu_t ranging_onu_i,

    // Planning at each build
    input  logic         plan_start_i,
    input  frame_t       plan_frame_i,
    output logic         plan_done_o,
    output window_t      window_this_o,
    output window_t      window_next_o,
    output logic         window_plan_valid_o,
    output window_plan_t window_plan_o
);

  `include "elw_assert.svh"

  localparam int unsigned PLAN_ENTRIES = 32;
  localparam int unsigned PLAN_W = $clog2(PLAN_ENTRIES);

  typedef enum logic [2:0] {
    PLAN_IDLE,
    PLAN_READ_NEXT,
    PLAN_TAKE_NEXT,
    PLAN_WRITE
  } plan_state_e;

  plan_state_e state_q;
  logic [PLAN_W-1:0] frame_index_q;
  frame_t planned_q;
  logic discovery_behind_q;
  logic [PLAN_ENTRIES-1:0] written_q;
  logic read;
  logic [PLAN_W-1:0] read_index;
  window_t read_data;
  logic write;
  logic [PLAN_W-1:0] write_index;
  window_t plan;
  logic enable_q;
  logic discovery_enable_q;
  logic armed_q;
  frame_t next_discovery_q;
  logic discovery_due;
  logic ranging_valid;
  onu_t ranging_onu;
  logic ranging_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // A full request FIFO simply drops the request
  logic ranging_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [4:0] ranging_level;

  // ---------------------------------------------------------------------------
  // Plan table, indexed by the low frame bits
  // ---------------------------------------------------------------------------

  elw_ram_1r1w #(
      .WIDTH($bits(window_t)),
      .DEPTH(PLAN_ENTRIES)
  ) u_plans (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (read),
      .raddr_i(read_index),
      .rdata_o(read_data),
      .write_i(write),
      .waddr_i(write_index),
      .wdata_i(plan)
  );

  always_comb begin
    read = 1'b0;
    read_index = frame_index_q;
    if (plan_start_i) begin
      read = 1'b1;
      read_index = plan_frame_i[PLAN_W-1:0];
    end else if (state_q == PLAN_READ_NEXT) begin
      read = 1'b1;
      read_index = frame_index_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Window choice for frame T + BOOKING_HORIZON
  // ---------------------------------------------------------------------------

  assign discovery_due = discovery_enable_i && (armed_q || discovery_behind_q);

  always_comb begin
    plan = '0;
    ranging_pop = 1'b0;
    if (discovery_length_i != '0) begin
      if (discovery_due) begin
        plan.valid = 1'b1;
        plan.discovery = 1'b1;
      end else if (ranging_valid) begin
        plan.valid = 1'b1;
        plan.onu = ranging_onu;
        ranging_pop = (state_q == PLAN_WRITE);
      end
    end
    if (plan.valid) begin
      plan.start  = discovery_offset_i;
      plan.length = discovery_length_i;
    end
  end

  assign write = (state_q == PLAN_WRITE);
  assign write_index = planned_q[PLAN_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PLAN_IDLE;
      written_q <= '0;
      enable_q <= 1'b0;
      discovery_enable_q <= 1'b0;
      armed_q <= 1'b0;
      next_discovery_q <= '0;
      discovery_behind_q <= 1'b0;
      window_plan_valid_o <= 1'b0;
      plan_done_o <= 1'b0;
    end else begin
      enable_q <= enable_i;
      discovery_enable_q <= discovery_enable_i;
      window_plan_valid_o <= 1'b0;
      plan_done_o <= 1'b0;

      unique case (state_q)
        PLAN_IDLE: begin
          if (plan_start_i) begin
            state_q <= PLAN_READ_NEXT;
          end
        end
        PLAN_READ_NEXT: state_q <= PLAN_TAKE_NEXT;
        // Compare the planned frame with the discovery frame a cycle ahead of the write
        PLAN_TAKE_NEXT: begin
          discovery_behind_q <= $signed(planned_q - next_discovery_q) >= 0;
          state_q <= PLAN_WRITE;
        end
        PLAN_WRITE: begin
          written_q[write_index] <= 1'b1;
          window_plan_valid_o <= plan.valid;
          plan_done_o <= 1'b1;
          if (plan.valid && plan.discovery) begin
            armed_q <= 1'b0;
            next_discovery_q <= planned_q + frame_t'(discovery_period_i);
          end
          state_q <= PLAN_IDLE;
        end
        default: state_q <= PLAN_IDLE;
      endcase

      // Forget every plan when building starts again on a new timeline
      if ((enable_i && !enable_q) || timeline_restart_i) begin
        written_q <= '0;
        armed_q   <= 1'b1;
        state_q   <= PLAN_IDLE;
      end
      if (discovery_enable_i && !discovery_enable_q) begin
        armed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (plan_start_i) begin
      frame_index_q <= plan_frame_i[PLAN_W-1:0];
      planned_q <= plan_frame_i + frame_t'(BOOKING_HORIZON);
    end
    if (state_q == PLAN_READ_NEXT) begin
      window_this_o <= written_q[frame_index_q] ? read_data : '0;
    end
    if (state_q == PLAN_TAKE_NEXT) begin
      window_next_o <= written_q[frame_index_q+1'b1] ? read_data : '0;
    end
    if (state_q == PLAN_WRITE) begin
      window_plan_o <= '0;
      window_plan_o.frame <= planned_q;
      window_plan_o.slices.open <= plan;
      window_plan_o.slices.open_end <= plan.start + word_t'(plan.length);
    end
  end

  // ---------------------------------------------------------------------------
  // Ranging requests, oldest first
  // ---------------------------------------------------------------------------

  // A request beyond the sixteen that wait is dropped

  elw_fifo_sync #(
      .WIDTH($bits(onu_t)),
      .DEPTH(16)
  ) u_ranging (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (1'b0),
      .wr_valid_i(ranging_request_i),
      .wr_ready_o(ranging_ready),
      .wr_data_i (ranging_onu_i),
      .rd_valid_o(ranging_valid),
      .rd_ready_i(ranging_pop),
      .rd_data_o (ranging_onu),
      .level_o   (ranging_level)
  );

  `ELW_ASSERT(plan_when_idle, clk_i, rst_ni, plan_start_i |-> (state_q == PLAN_IDLE))
  `ELW_ASSERT_F(ranging_level_bound, clk_i, rst_ni, ranging_level <= 5'd16)

endmodule
