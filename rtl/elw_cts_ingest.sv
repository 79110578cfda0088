// Cooperative request ingest

module elw_cts_ingest
  import elw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Admission control
    input  logic open_i,
    output logic complete_o,

    // Request stream from the distributed unit
    input  logic        s_coop_tvalid_i,
    output logic        s_coop_tready_o,
    input  logic [63:0] s_coop_tdata_i,
    input  logic        s_coop_tlast_i,

    // Assembled request
    output logic                     request_valid_o,
    input  logic                     request_ready_i,
    output logic   [      TAG_W-1:0] request_tag_o,
    output queue_t                   request_queue_o,
    output logic   [REQ_BYTES_W-1:0] request_bytes_o,
    output logic   [           31:0] request_seconds_o,
    output logic   [       NS_W-1:0] request_nanoseconds_o,
    output logic                     request_malformed_o
);

  `include "elw_assert.svh"

  typedef enum logic [1:0] {
    INGEST_FIRST   = 2'd0,
    INGEST_SECOND  = 2'd1,
    INGEST_DISCARD = 2'd2
  } ingest_state_e;

  ingest_state_e state_q;
  ingest_state_e state_d;
  coop_req0_t first_q;
  coop_req0_t first_beat;
  coop_req1_t second_beat;
  logic output_free;
  logic beat;
  logic emit;
  logic emit_single;
  logic emit_malformed;
  logic first_bad;
  logic second_bad;

  assign first_beat = coop_req0_t'(s_coop_tdata_i);
  assign second_beat = coop_req1_t'(s_coop_tdata_i);
  assign output_free = !request_valid_o || request_ready_i;
  assign s_coop_tready_o = open_i && output_free;
  assign beat = s_coop_tvalid_i && s_coop_tready_o;

  // Check the fields of each beat
  assign first_bad = (first_q.reserved != '0) || (first_q.bytes == '0);
  assign second_bad = (second_beat.reserved != '0) || (second_beat.nanoseconds >= NS_PER_SECOND);

  // Follow the two-beat framing
  always_comb begin
    state_d = state_q;
    emit = 1'b0;
    emit_single = 1'b0;
    emit_malformed = 1'b0;

    unique case (state_q)
      INGEST_FIRST: begin
        if (beat) begin
          if (s_coop_tlast_i) begin
            emit = 1'b1;
            emit_single = 1'b1;
            emit_malformed = 1'b1;
          end else begin
            state_d = INGEST_SECOND;
          end
        end
      end

      INGEST_SECOND: begin
        if (beat) begin
          emit = 1'b1;
          if (s_coop_tlast_i) begin
            emit_malformed = first_bad || second_bad;
            state_d = INGEST_FIRST;
          end else begin
            emit_malformed = 1'b1;
            state_d = INGEST_DISCARD;
          end
        end
      end

      default: begin
        if (beat && s_coop_tlast_i) begin
          state_d = INGEST_FIRST;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= INGEST_FIRST;
      request_valid_o <= 1'b0;
    end else begin
      state_q <= state_d;
      if (emit) begin
        request_valid_o <= 1'b1;
      end else if (request_ready_i) begin
        request_valid_o <= 1'b0;
      end
    end
  end

  // Hold beat 0 and load the assembled request
  always_ff @(posedge clk_i) begin
    if (beat && (state_q == INGEST_FIRST)) begin
      first_q <= first_beat;
    end
    if (emit) begin
      request_malformed_o <= emit_malformed;
      request_seconds_o <= second_beat.seconds;
      request_nanoseconds_o <= second_beat.nanoseconds;
      if (emit_single) begin
        request_tag_o   <= first_beat.tag;
        request_queue_o <= first_beat.queue;
        request_bytes_o <= first_beat.bytes;
      end else begin
        request_tag_o   <= first_q.tag;
        request_queue_o <= first_q.queue;
        request_bytes_o <= first_q.bytes;
      end
    end
  end

  assign complete_o = emit;

  `ELW_ASSERT_STREAM(request_held, clk_i, rst_ni, request_valid_o, request_ready_i, {
                     request_tag_o, request_queue_o, request_malformed_o})
  `ELW_ASSERT_F(state_legal, clk_i, rst_ni, state_q != 2'd3)

endmodule
