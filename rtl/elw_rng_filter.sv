// Residual filter per ONU

module elw_rng_filter
  import elw_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   clear_i,
    input logic    [FILTER_W-1:0] filter_count_i,
    input rframe_t                rx_frame_i,

    // Matched residuals, one per cycle at most
    input logic                         residual_valid_i,
    input onu_t                         residual_onu_i,
    input rframe_t                      residual_frame_i,
    input logic signed [RESIDUAL_W-1:0] residual_i,

    // Update taken into a build (effective frame) or queued by the host
    input  logic    control_valid_i,
    output logic    control_ready_o,
    input  logic    control_take_i,
    input  onu_t    control_onu_i,
    input  rframe_t control_frame_i,

    // Filter reached its count
    output logic                         complete_valid_o,
    output onu_t                         complete_onu_o,
    output rframe_t                      complete_frame_o,
    output logic signed [RESIDUAL_W-1:0] complete_residual_o,

    output logic busy_o
);

  `include "elw_assert.svh"

  typedef enum logic [1:0] {
    OP_SWEEP,
    OP_RESIDUAL,
    OP_TAKE,
    OP_HOST
  } filter_op_e;

  // One ONU's filter and hold state
  typedef struct packed {
    logic [FILTER_W-1:0] count;
    logic signed [RESIDUAL_W-1:0] previous;
    logic queued;
    logic effective_valid;
    rframe_t effective_frame;
  } onu_state_t;

  // Clear sweep
  logic clearing_q;
  onu_t clear_onu_q;

  // Issue stage
  filter_op_e issue_op;
  onu_t issue_onu;
  onu_t sweep_onu_q;

  // Update stage
  logic stage_valid_q;
  filter_op_e stage_op_q;
  onu_t stage_onu_q;
  rframe_t stage_frame_q;
  logic signed [RESIDUAL_W-1:0] stage_residual_q;
  onu_state_t read_state;
  onu_state_t old_state;
  onu_state_t new_state;
  logic last_valid_q;
  onu_t last_onu_q;
  onu_state_t last_state_q;
  logic older;
  logic passed;
  logic [FILTER_W-1:0] next_count;
  logic complete;
  logic write;
  onu_t write_onu;
  onu_state_t write_state;

  assign busy_o = clearing_q;
  assign control_ready_o = !clearing_q && !residual_valid_i;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  // Give residuals the slot, because they cannot wait, and age out old effective
  // frames in idle cycles
  always_comb begin
    if (residual_valid_i) begin
      issue_op  = OP_RESIDUAL;
      issue_onu = residual_onu_i;
    end else if (control_valid_i) begin
      issue_op  = control_take_i ? OP_TAKE : OP_HOST;
      issue_onu = control_onu_i;
    end else begin
      issue_op  = OP_SWEEP;
      issue_onu = sweep_onu_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q <= 1'b1;
      clear_onu_q <= '0;
      sweep_onu_q <= '0;
      stage_valid_q <= 1'b0;
    end else if (clear_i) begin
      clearing_q <= 1'b1;
      clear_onu_q <= '0;
      stage_valid_q <= 1'b0;
    end else if (clearing_q) begin
      clear_onu_q <= clear_onu_q + 1'b1;
      if (clear_onu_q == onu_t'(NUM_ONUS - 1)) begin
        clearing_q <= 1'b0;
      end
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= 1'b1;
      if (issue_op == OP_SWEEP) begin
        sweep_onu_q <= sweep_onu_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stage_op_q <= issue_op;
    stage_onu_q <= issue_onu;
    stage_frame_q <= residual_valid_i ? residual_frame_i : control_frame_i;
    stage_residual_q <= residual_i;
  end

  elw_ram_1r1w #(
      .WIDTH($bits(onu_state_t)),
      .DEPTH(NUM_ONUS)
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (!clearing_q && !clear_i),
      .raddr_i(issue_onu),
      .rdata_o(read_state),
      .write_i(write),
      .waddr_i(write_onu),
      .wdata_i(write_state)
  );

  // ---------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------

  // Forward the previous write, which the read in the same cycle missed
  assign old_state = (last_valid_q && last_onu_q == stage_onu_q) ? last_state_q : read_state;

  // Ignore residuals while an update waits and from bursts before its effective frame
  assign older = old_state.effective_valid && $signed(
      stage_frame_q - old_state.effective_frame
  ) < 0;
  assign passed = old_state.effective_valid && $signed(rx_frame_i - old_state.effective_frame) >= 2;

  always_comb begin
    if (stage_residual_q == '0) begin
      next_count = '0;
    end else if (stage_residual_q == old_state.previous && old_state.count != '1) begin
      next_count = old_state.count + 1'b1;
    end else if (stage_residual_q == old_state.previous) begin
      next_count = old_state.count;
    end else begin
      next_count = FILTER_W'(1);
    end
  end

  always_comb begin
    new_state = old_state;
    complete  = 1'b0;
    unique case (stage_op_q)
      OP_RESIDUAL: begin
        if (!old_state.queued && !older) begin
          new_state.previous = stage_residual_q;
          new_state.count = next_count;
          if (next_count != '0 && next_count >= filter_count_i) begin
            new_state.count = '0;
            new_state.queued = 1'b1;
            complete = 1'b1;
          end
        end
      end
      OP_TAKE: begin
        new_state.queued = 1'b0;
        new_state.effective_valid = 1'b1;
        new_state.effective_frame = stage_frame_q;
      end
      OP_HOST: begin
        new_state.queued = 1'b1;
      end
      default: begin
        if (passed) begin
          new_state.effective_valid = 1'b0;
        end
      end
    endcase
  end

  assign write = clearing_q || (stage_valid_q && !clear_i);
  assign write_onu = clearing_q ? clear_onu_q : stage_onu_q;
  assign write_state = clearing_q ? '0 : new_state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      complete_valid_o <= 1'b0;
    end else begin
      last_valid_q <= stage_valid_q && !clearing_q && !clear_i;
      complete_valid_o <= stage_valid_q && complete && !clearing_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    last_onu_q <= stage_onu_q;
    last_state_q <= new_state;
    complete_onu_o <= stage_onu_q;
    complete_frame_o <= stage_frame_q;
    complete_residual_o <= stage_residual_q;
  end

  `ELW_ASSERT(control_held, clk_i, rst_ni,
              (control_valid_i && !control_ready_o) |=> control_valid_i)

endmodule
