// Allocator final sweep

module elw_dba_sweep
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1,
    parameter int unsigned NUM_QUEUES_P = NUM_QUEUES,
    localparam int unsigned INDEX_W = $clog2(NUM_QUEUES_P)
) (
    input logic clk_i,
    input logic rst_ni,

    input frame_t frame_i,
    input logic   start_i,
    input logic   abort_i,

    // Per-queue reads, data one cycle later
    output logic                               read_o,
    output logic [     INDEX_W-1:0]            read_queue_o,
    input  logic [NUM_CHANNELS-1:0][LEN_W-1:0] dynamic_i,
    input  logic [     BURST_W-1:0]            assured_i,
    input  onu_t                               onu_i,
    input  logic                               fronthaul_i,
    input  logic [         LEN_W:0]            fixed_words_i,
    input  logic [         LEN_W:0]            refund_words_i,

    // Sealed fronthaul words
    output logic                 fh_query_o,
    output queue_t               fh_query_queue_o,
    input  logic       [LEN_W:0] fh_debit_words_i,
    output logic                 fh_mirror_valid_o,
    output fh_mirror_t           fh_mirror_o,

    // Bucket debit
    output logic     sla_request_o,
    output sla_req_t sla_request_data_o,
    input  logic     sla_response_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the credit after the debit feeds the fronthaul mirror
    input  sla_rsp_t sla_response_data_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Words in flight
    output logic          inflight_add_valid_o,
    output inflight_add_t inflight_add_o,

    // Dynamic grants to placement
    output logic         [NUM_CHANNELS-1:0] sweep_valid_o,
    input  logic         [NUM_CHANNELS-1:0] sweep_ready_i,
    output sweep_grant_t                    sweep_o      [NUM_CHANNELS],

    // Last grant frames
    input  logic                 last_read_i,
    input  logic   [INDEX_W-1:0] last_read_queue_i,
    output frame_t               last_frame_o,
    output logic                 last_never_o,
    input  logic                 clear_i,
    input  logic   [INDEX_W-1:0] clear_queue_i,

    output logic drained_o,
    output logic done_o
);

  `include "elw_assert.svh"

  localparam int unsigned FIFO_DEPTH = 6;
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned WORDS_W = LEN_W + 1;
  localparam int unsigned TOTAL_W = LEN_W + 2;
  localparam int unsigned GROSS_W = LEN_W + 3;
  localparam int unsigned DELTA_W = LEN_W + 2;
  localparam logic [WORDS_W-1:0] WORDS_MAX = '1;
  localparam logic signed [GROSS_W:0] DELTA_MAX = (GROSS_W + 1)'((1 << (DELTA_W - 1)) - 1);

  typedef struct packed {
    logic   never;
    frame_t frame;
  } last_grant_t;

  logic walk_q;
  logic [INDEX_W-1:0] walk_queue_q;
  logic walk_end_q;
  logic room;
  logic fire;
  logic [NUM_CHANNELS-1:0] fifo_push;
  logic [NUM_CHANNELS-1:0] fifo_ready;
  logic [NUM_CHANNELS-1:0] fifo_empty;
  logic [LEVEL_W-1:0] fifo_level[NUM_CHANNELS];
  sweep_grant_t beat[NUM_CHANNELS];

  logic request_valid_q;
  logic request_last_q;
  logic [INDEX_W-1:0] request_queue_q;

  logic read_valid_q;
  logic read_last_q;
  logic [INDEX_W-1:0] read_queue_q;

  logic s1_valid_q;
  logic s1_last_q;
  logic [INDEX_W-1:0] s1_queue_q;
  logic [NUM_CHANNELS-1:0][LEN_W-1:0] s1_dynamic_q;
  logic [BURST_W-1:0] s1_assured_q;
  onu_t s1_onu_q;
  logic s1_fronthaul_q;
  logic [WORDS_W-1:0] s1_fixed_q;
  logic [WORDS_W-1:0] s1_refund_q;

  logic s2_valid_q;
  logic [INDEX_W-1:0] s2_queue_q;
  logic [TOTAL_W-1:0] s2_dynamic_q;
  logic [BURST_W-1:0] s2_assured_q;
  logic [WORDS_W-1:0] s2_fixed_q;
  logic [WORDS_W-1:0] s2_refund_q;
  logic s2_fronthaul_q;

  logic s3_valid_q;
  logic [INDEX_W-1:0] s3_queue_q;
  logic [TOTAL_W-1:0] s3_dynamic_q;
  logic [TOTAL_W-1:0] s3_base_q;
  logic [BURST_W-1:0] s3_assured_q;
  logic [WORDS_W-1:0] s3_fixed_q;
  logic [WORDS_W-1:0] s3_refund_q;
  logic s3_fronthaul_q;

  logic s4_valid_q;
  logic [INDEX_W-1:0] s4_queue_q;
  logic [GROSS_W-1:0] s4_general_q;
  logic [GROSS_W-1:0] s4_gross_q;
  logic [BURST_W-1:0] s4_assured_q;
  logic [WORDS_W-1:0] s4_fixed_q;
  logic [WORDS_W-1:0] s4_refund_q;

  logic s5_valid_q;
  logic [INDEX_W-1:0] s5_queue_q;
  logic s5_granted_q;
  logic s5_changed_q;
  logic [DELTA_W-1:0] s5_delta_q;

  logic [SLA_LATENCY:1] debit_valid_q;
  logic [INDEX_W-1:0] debit_queue_q[1:SLA_LATENCY];

  logic mirror_valid_q;
  fh_mirror_t mirror_q;

  logic [TOTAL_W-1:0] dynamic_total;
  logic [WORDS_W-1:0] sealed;
  logic signed [GROSS_W:0] delta;

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------

  // Issue a queue only when every channel FIFO has room for it and the three ahead
  always_comb begin
    room = 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic [LEVEL_W:0] claimed;
      claimed = (LEVEL_W + 1)'(fifo_level[c]) + (LEVEL_W + 1)'(s1_valid_q) +
          (LEVEL_W + 1)'(read_valid_q) + (LEVEL_W + 1)'(request_valid_q);
      if (claimed >= (LEVEL_W + 1)'(FIFO_DEPTH)) begin
        room = 1'b0;
      end
    end
  end

  assign fire = walk_q && room;

  // Read from registers, because the read selects the address of every allocator RAM
  assign read_o = request_valid_q && !request_last_q;
  assign read_queue_o = request_queue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= 1'b0;
      walk_queue_q <= '0;
      walk_end_q <= 1'b0;
    end else if (abort_i) begin
      walk_q <= 1'b0;
      walk_end_q <= 1'b0;
    end else if (start_i) begin
      walk_q <= 1'b1;
      walk_queue_q <= '0;
      walk_end_q <= 1'b0;
    end else if (fire) begin
      if (walk_end_q) begin
        walk_q <= 1'b0;
        walk_end_q <= 1'b0;
      end else begin
        walk_queue_q <= walk_queue_q + 1'b1;
        walk_end_q   <= walk_queue_q == INDEX_W'(NUM_QUEUES_P - 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sweep beats and fronthaul query
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
      request_last_q <= 1'b0;
      read_valid_q <= 1'b0;
      read_last_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s1_last_q <= 1'b0;
    end else begin
      request_valid_q <= fire && !abort_i;
      request_last_q <= fire && walk_end_q && !abort_i;
      read_valid_q <= request_valid_q && !abort_i;
      read_last_q <= request_last_q && !abort_i;
      s1_valid_q <= read_valid_q && !abort_i;
      s1_last_q <= read_last_q && !abort_i;
    end
  end

  // Register the reads before they fan out
  always_ff @(posedge clk_i) begin
    request_queue_q <= walk_queue_q;
    read_queue_q <= request_queue_q;
    s1_queue_q <= read_queue_q;
    s1_dynamic_q <= dynamic_i;
    s1_assured_q <= assured_i;
    s1_onu_q <= onu_i;
    s1_fronthaul_q <= fronthaul_i;
    s1_fixed_q <= fixed_words_i;
    s1_refund_q <= refund_words_i;
  end

  // Close every channel with a terminator after the last queue
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      beat[c].channel = 1'(c);
      beat[c].queue = s1_last_q ? '0 : queue_t'(s1_queue_q);
      beat[c].onu = s1_last_q ? '0 : s1_onu_q;
      beat[c].words = s1_last_q ? '0 : s1_dynamic_q[c];
      beat[c].last = s1_last_q;
      fifo_push[c] = s1_valid_q && (s1_last_q || s1_dynamic_q[c] != '0) && !abort_i;
    end
  end

  // Flush the records of a cut build, which placement no longer takes
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    logic fifo_valid;

    elw_fifo_sync #(
        .WIDTH($bits(sweep_grant_t)),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .flush_i   (abort_i),
        .wr_valid_i(fifo_push[c]),
        .wr_ready_o(fifo_ready[c]),
        .wr_data_i (beat[c]),
        .rd_valid_o(fifo_valid),
        .rd_ready_i(sweep_ready_i[c]),
        .rd_data_o (sweep_o[c]),
        .level_o   (fifo_level[c])
    );

    sweep_grant_t held_q;
    logic waiting_q;

    assign sweep_valid_o[c] = fifo_valid && !abort_i;
    assign fifo_empty[c] = fifo_level[c] == '0;

    // Compare against a registered copy, because Verilator mis-samples $stable inside a
    // generate loop
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waiting_q <= 1'b0;
      end else begin
        waiting_q <= sweep_valid_o[c] && !sweep_ready_i[c] && !abort_i;
      end
    end

    always_ff @(posedge clk_i) begin
      held_q <= sweep_o[c];
    end

    `ELW_ASSERT(push_has_room, clk_i, rst_ni, fifo_push[c] |-> fifo_ready[c])
    `ELW_ASSERT(sweep_held, clk_i, rst_ni,
                (waiting_q && !abort_i) |-> (sweep_valid_o[c] && sweep_o[c] == held_q))
  end

  assign fh_query_o = s1_valid_q && !s1_last_q && s1_fronthaul_q && !abort_i;
  assign fh_query_queue_o = queue_t'(s1_queue_q);

  always_comb begin
    dynamic_total = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      dynamic_total = dynamic_total + TOTAL_W'(s1_dynamic_q[c]);
    end
  end

  // ---------------------------------------------------------------------------
  // Debit and in-flight words
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !s1_last_q && !abort_i;
      s3_valid_q <= s2_valid_q && !abort_i;
      s4_valid_q <= s3_valid_q && !abort_i;
      s5_valid_q <= s4_valid_q && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_queue_q <= s1_queue_q;
    s2_dynamic_q <= dynamic_total;
    s2_assured_q <= s1_assured_q;
    s2_fixed_q <= s1_fixed_q;
    s2_refund_q <= s1_refund_q;
    s2_fronthaul_q <= s1_fronthaul_q;
  end

  // Add the fixed words
  always_ff @(posedge clk_i) begin
    s3_queue_q <= s2_queue_q;
    s3_dynamic_q <= s2_dynamic_q;
    s3_base_q <= s2_dynamic_q + TOTAL_W'(s2_fixed_q);
    s3_assured_q <= s2_assured_q;
    s3_fixed_q <= s2_fixed_q;
    s3_refund_q <= s2_refund_q;
    s3_fronthaul_q <= s2_fronthaul_q;
  end

  // Add the sealed fronthaul words, answered two cycles after the query
  assign sealed = s3_fronthaul_q ? fh_debit_words_i : '0;

  always_ff @(posedge clk_i) begin
    s4_queue_q   <= s3_queue_q;
    s4_general_q <= GROSS_W'(s3_dynamic_q) + GROSS_W'(sealed);
    s4_gross_q   <= GROSS_W'(s3_base_q) + GROSS_W'(sealed);
    s4_assured_q <= s3_assured_q;
    s4_fixed_q   <= s3_fixed_q;
    s4_refund_q  <= s3_refund_q;
  end

  // Debit the bucket once. A debit that leaves in the restart cycle is not gated by the restart,
  // which would put the restart on the bucket address path. The bucket reset that follows the
  // restart overwrites it.
  assign sla_request_o = s4_valid_q;

  always_comb begin
    sla_request_data_o = '0;
    sla_request_data_o.op = SLA_DEBIT;
    sla_request_data_o.queue = queue_t'(s4_queue_q);
    sla_request_data_o.general_words = (s4_general_q > GROSS_W'(WORDS_MAX)) ? WORDS_MAX :
        WORDS_W'(s4_general_q);
    sla_request_data_o.assured_words = WORDS_W'(s4_assured_q);
    sla_request_data_o.fixed_words = s4_fixed_q;
    sla_request_data_o.refund_words = s4_refund_q;
  end

  // Net the refunds against the gross words, saturating to the signed field
  assign delta = $signed({1'b0, s4_gross_q}) - $signed({3'b000, s4_refund_q});

  always_ff @(posedge clk_i) begin
    s5_queue_q   <= s4_queue_q;
    s5_granted_q <= s4_gross_q != '0;
    s5_changed_q <= (s4_gross_q != '0) || (s4_refund_q != '0);
    s5_delta_q   <= (delta > DELTA_MAX) ? DELTA_W'(DELTA_MAX) : DELTA_W'(delta);
  end

  // ---------------------------------------------------------------------------
  // In-flight add and last grant frame
  // ---------------------------------------------------------------------------

  assign inflight_add_valid_o = s5_valid_q && s5_changed_q && !abort_i;

  always_comb begin
    inflight_add_o.queue   = queue_t'(s5_queue_q);
    inflight_add_o.granted = s5_granted_q;
    inflight_add_o.words   = s5_delta_q;
    inflight_add_o.frame   = frame_i[RFRAME_W-1:0];
  end

  last_grant_t last_write_data;
  logic last_write;
  logic [INDEX_W-1:0] last_write_queue;
  last_grant_t last_read_data;

  assign last_write = clear_i || (s5_valid_q && s5_granted_q && !abort_i);
  assign last_write_queue = clear_i ? clear_queue_i : s5_queue_q;
  assign last_write_data = clear_i ? '{never: 1'b1, frame: '0} : '{never: 1'b0, frame: frame_i};

  elw_ram_1r1w #(
      .WIDTH($bits(last_grant_t)),
      .DEPTH(NUM_QUEUES_P)
  ) u_last_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (last_read_i),
      .raddr_i(last_read_queue_i),
      .rdata_o(last_read_data),
      .write_i(last_write),
      .waddr_i(last_write_queue),
      .wdata_i(last_write_data)
  );

  assign last_frame_o = last_read_data.frame;
  assign last_never_o = last_read_data.never;

  // ---------------------------------------------------------------------------
  // Fronthaul credit mirror after the debit response
  // ---------------------------------------------------------------------------

  // Return the credit of every queue, because a queue of any tier may take a fronthaul slot at
  // the next commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      debit_valid_q  <= '0;
      mirror_valid_q <= 1'b0;
    end else begin
      debit_valid_q[1] <= s4_valid_q && !abort_i;
      for (int k = 2; k <= SLA_LATENCY; k++) begin
        debit_valid_q[k] <= debit_valid_q[k-1] && !abort_i;
      end
      mirror_valid_q <= debit_valid_q[SLA_LATENCY] && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    debit_queue_q[1] <= s4_queue_q;
    for (int k = 2; k <= SLA_LATENCY; k++) begin
      debit_queue_q[k] <= debit_queue_q[k-1];
    end
    mirror_q.queue  <= queue_t'(debit_queue_q[SLA_LATENCY]);
    mirror_q.credit <= sla_response_data_i.credit;
  end

  assign fh_mirror_valid_o = mirror_valid_q && !abort_i;
  assign fh_mirror_o = mirror_q;

  assign drained_o = !walk_q && !request_valid_q && !read_valid_q && !s1_valid_q &&
      !s2_valid_q && !s3_valid_q && !s4_valid_q && !s5_valid_q && !(|debit_valid_q) &&
      !mirror_valid_q && !start_i;
  assign done_o = drained_o && (&fifo_empty);

  // Pipeline alignment
  `ELW_ASSERT(debit_response_aligned, clk_i, rst_ni, debit_valid_q[SLA_LATENCY] |-> sla_response_i)
  `ELW_ASSERT(start_when_idle, clk_i, rst_ni, start_i |-> !walk_q)
  `ELW_ASSERT(clear_when_idle, clk_i, rst_ni, clear_i |-> !(walk_q || s5_valid_q))
  `ELW_ASSERT_F(terminator_only_at_end, clk_i, rst_ni, !walk_end_q || walk_q)
  `ELW_ASSERT_KNOWN(inflight_known, clk_i, rst_ni, {inflight_add_valid_o, fh_mirror_valid_o})

endmodule
