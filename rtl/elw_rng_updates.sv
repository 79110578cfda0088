// EqD update queues

module elw_rng_updates
  import elw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Build frame of the receiver tick
    input rframe_t tick_frame_i,

    // Updates from the residual filter
    input  logic    filter_push_i,
    input  onu_t    filter_onu_i,
    input  eqd_t    filter_eqd_i,
    input  rframe_t filter_frame_i,
    output logic    filter_full_o,

    // Updates written by the host
    input  logic host_push_i,
    input  onu_t host_onu_i,
    input  eqd_t host_eqd_i,
    output logic host_full_o,

    // Oldest eligible update, shown before the build takes it
    output logic candidate_o,
    output onu_t candidate_onu_o,
    output eqd_t candidate_eqd_o,
    input  logic take_i,
    output logic taken_o,
    output logic settled_o
);

  `include "elw_assert.svh"

  localparam int unsigned STAMP_W = 16;

  // Update from the filter, eligible from the build at the tick of frame + 2
  typedef struct packed {
    onu_t onu;
    eqd_t eqd;
    rframe_t frame;
    logic [STAMP_W-1:0] stamp;
  } filter_update_t;

  // Update written by the host, eligible at the next build
  typedef struct packed {
    onu_t onu;
    eqd_t eqd;
    logic [STAMP_W-1:0] stamp;
  } host_update_t;

  logic [STAMP_W-1:0] stamp_q;
  filter_update_t filter_push_data;
  logic filter_empty;
  logic filter_head_valid;
  filter_update_t filter_head;
  logic filter_pop;
  host_update_t host_push_data;
  logic host_empty;
  logic host_head_valid;
  host_update_t host_head;
  logic host_pop;
  logic filter_eligible;
  logic filter_older;
  logic filter_pick;
  logic host_pick;

  // Stamp both queues from one counter
  assign filter_push_data = filter_update_t'{
          onu: filter_onu_i,
          eqd: filter_eqd_i,
          frame: filter_frame_i,
          stamp: stamp_q
      };

  assign host_push_data = host_update_t'{
          onu: host_onu_i,
          eqd: host_eqd_i,
          stamp: stamp_q + STAMP_W'(filter_push_i)
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q <= '0;
    end else begin
      stamp_q <= stamp_q + STAMP_W'(filter_push_i) + STAMP_W'(host_push_i);
    end
  end

  // Queue one filter update per ONU at most, since the filter ignores an ONU while its update waits
  elw_rng_queue #(
      .WIDTH($bits(filter_update_t)),
      .DEPTH(NUM_ONUS)
  ) u_filter_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_i      (filter_push_i),
      .push_data_i (filter_push_data),
      .full_o      (filter_full_o),
      .empty_o     (filter_empty),
      .head_valid_o(filter_head_valid),
      .head_o      (filter_head),
      .pop_i       (filter_pop)
  );

  elw_rng_queue #(
      .WIDTH($bits(host_update_t)),
      .DEPTH(EQD_QUEUE_DEPTH)
  ) u_host_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .push_i      (host_push_i),
      .push_data_i (host_push_data),
      .full_o      (host_full_o),
      .empty_o     (host_empty),
      .head_valid_o(host_head_valid),
      .head_o      (host_head),
      .pop_i       (host_pop)
  );

  // An update from a burst of frame F waits for the build at the tick of F + 2
  assign filter_eligible = filter_head_valid && $signed(
      tick_frame_i - filter_head.frame - 16'd2
  ) >= 0;
  assign filter_older = $signed(filter_head.stamp - host_head.stamp) < 0;

  // Pick the older head once both heads are known. The pick holds until the
  // build takes it, because a later push carries a younger stamp.
  always_comb begin
    filter_pick = 1'b0;
    host_pick   = 1'b0;
    if (filter_eligible && (!host_head_valid || filter_older)) begin
      filter_pick = host_head_valid || host_empty;
    end else if (host_head_valid) begin
      host_pick = filter_head_valid || filter_empty;
    end
  end

  assign candidate_o = filter_pick || host_pick;
  assign candidate_onu_o = filter_pick ? filter_head.onu : host_head.onu;
  assign candidate_eqd_o = filter_pick ? filter_head.eqd : host_head.eqd;

  // Pop the picked head
  assign filter_pop = take_i && filter_pick;
  assign host_pop = take_i && host_pick;
  assign taken_o = filter_pop || host_pop;
  assign settled_o = (filter_head_valid || filter_empty) && (host_head_valid || host_empty);

  `ELW_ASSERT(take_picked, clk_i, rst_ni, take_i |-> candidate_o)

endmodule
