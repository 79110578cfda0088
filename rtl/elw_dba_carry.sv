// Allocator assured carry

module elw_dba_carry
  import elw_pkg::*;
#(
    parameter int unsigned NUM_QUEUES_P = NUM_QUEUES,
    localparam int unsigned INDEX_W = $clog2(NUM_QUEUES_P)
) (
    input logic clk_i,
    input logic rst_ni,

    input frame_t frame_i,

    // Read one queue's carry, and in the final sweep raise it by the words one cycle later
    input logic               read_i,
    input logic               read_raise_i,
    input logic [INDEX_W-1:0] read_queue_i,
    input len_t               raise_words_i,

    // Carry in force for the build, five cycles after the read
    output logic               extra_valid_o,
    output logic [BURST_W-1:0] extra_o,

    // Reset and restart clear
    input logic               clear_i,
    input logic [INDEX_W-1:0] clear_queue_i
);

  `include "elw_assert.svh"

  // A carry lasts for the eight builds after the frame of its last shortfall
  localparam int unsigned CARRY_BUILDS = 8;
  localparam int unsigned FORWARDS = 3;

  typedef struct packed {
    len_t   words;
    frame_t frame;
  } carry_t;

  // Read, register, add, select, write and hold stages
  logic s1_valid_q;
  logic s1_raise_q;
  logic [INDEX_W-1:0] s1_queue_q;

  logic s2_valid_q;
  logic s2_write_q;
  logic [INDEX_W-1:0] s2_queue_q;
  carry_t s2_stored_q;
  len_t s2_words_q;
  logic [FORWARDS-1:0] s2_match_q;

  logic s3_valid_q;
  logic s3_write_q;
  logic [INDEX_W-1:0] s3_queue_q;
  frame_t s3_age_q;
  len_t s3_carry_q;
  logic [LEN_W:0] s3_sum_q;
  len_t s3_words_q;

  logic s4_valid_q;
  logic s4_write_q;
  logic [INDEX_W-1:0] s4_queue_q;
  carry_t s4_carry_q;
  logic [BURST_W-1:0] s4_extra_q;

  logic s5_valid_q;
  logic [BURST_W-1:0] s5_extra_q;

  logic [FORWARDS-1:1] written_valid_q;
  logic [INDEX_W-1:0] written_queue_q[1:FORWARDS-1];
  carry_t written_carry_q[1:FORWARDS-1];

  carry_t ram_read_data;
  carry_t stored;
  logic lasting;
  logic ram_write;
  logic [INDEX_W-1:0] ram_write_queue;
  carry_t ram_write_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_raise_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_write_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s3_write_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s4_write_q <= 1'b0;
      s5_valid_q <= 1'b0;
      written_valid_q <= '0;
    end else begin
      s1_valid_q <= read_i;
      s1_raise_q <= read_i && read_raise_i;
      s2_valid_q <= s1_valid_q;
      s2_write_q <= s1_raise_q && (raise_words_i != '0);
      s3_valid_q <= s2_valid_q;
      s3_write_q <= s2_write_q;
      s4_valid_q <= s3_valid_q;
      s4_write_q <= s3_write_q;
      s5_valid_q <= s4_valid_q;
      written_valid_q[1] <= s4_write_q;
      for (int k = 2; k < FORWARDS; k++) begin
        written_valid_q[k] <= written_valid_q[k-1];
      end
    end
  end

  // Match the read against the raises ahead that it misses, while the RAM answers
  always_ff @(posedge clk_i) begin
    s1_queue_q <= read_queue_i;
    s2_queue_q <= s1_queue_q;
    s2_stored_q <= ram_read_data;
    s2_words_q <= raise_words_i;
    s2_match_q[0] <= s3_write_q && (s3_queue_q == s1_queue_q);
    s2_match_q[1] <= s4_write_q && (s4_queue_q == s1_queue_q);
    s2_match_q[2] <= written_valid_q[1] && (written_queue_q[1] == s1_queue_q);
  end

  // Take the newest carry of the queue
  always_comb begin
    stored = s2_stored_q;
    for (int k = FORWARDS - 1; k >= 0; k--) begin
      if (s2_match_q[k]) begin
        stored = (k == 0) ? s4_carry_q : written_carry_q[k];
      end
    end
  end

  // Age the carry and add the new shortfall
  always_ff @(posedge clk_i) begin
    s3_queue_q <= s2_queue_q;
    s3_age_q   <= frame_i - stored.frame;
    s3_carry_q <= stored.words;
    s3_sum_q   <= {1'b0, stored.words} + {1'b0, s2_words_q};
    s3_words_q <= s2_words_q;
  end

  // Keep the carry for builds T + 1 to T + 8 and restart the eight builds on a raise
  assign lasting = (s3_age_q != '0) && (s3_age_q <= frame_t'(CARRY_BUILDS));

  always_ff @(posedge clk_i) begin
    s4_queue_q <= s3_queue_q;
    s4_extra_q <= lasting ? s3_carry_q : '0;
    s4_carry_q.frame <= frame_i;
    if (!lasting) begin
      s4_carry_q.words <= s3_words_q;
    end else begin
      s4_carry_q.words <= s3_sum_q[LEN_W] ? '1 : s3_sum_q[LEN_W-1:0];
    end
  end

  // Hold the extra words for the bucket request and the raises for forwarding
  always_ff @(posedge clk_i) begin
    s5_extra_q <= s4_extra_q;
    written_queue_q[1] <= s4_queue_q;
    written_carry_q[1] <= s4_carry_q;
    for (int k = 2; k < FORWARDS; k++) begin
      written_queue_q[k] <= written_queue_q[k-1];
      written_carry_q[k] <= written_carry_q[k-1];
    end
  end

  assign extra_valid_o = s5_valid_q;
  assign extra_o = s5_extra_q;

  // ---------------------------------------------------------------------------
  // Carry RAM
  // ---------------------------------------------------------------------------

  assign ram_write = clear_i || s4_write_q;
  assign ram_write_queue = clear_i ? clear_queue_i : s4_queue_q;
  assign ram_write_data = clear_i ? '0 : s4_carry_q;

  elw_ram_1r1w #(
      .WIDTH($bits(carry_t)),
      .DEPTH(NUM_QUEUES_P)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (read_i),
      .raddr_i(read_queue_i),
      .rdata_o(ram_read_data),
      .write_i(ram_write),
      .waddr_i(ram_write_queue),
      .wdata_i(ram_write_data)
  );

  // Two reads of one queue are at least two cycles apart, as with the buckets
  `ELW_ASSERT(read_queues_apart, clk_i, rst_ni,
              (read_i && s1_valid_q) |-> (read_queue_i != s1_queue_q))
  `ELW_ASSERT(clear_alone, clk_i, rst_ni,
              clear_i |-> !(read_i || s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q))
  `ELW_ASSERT_KNOWN(extra_known, clk_i, rst_ni, extra_valid_o)

endmodule
