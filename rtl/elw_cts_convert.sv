// Deadline conversion

module elw_cts_convert
  import elw_pkg::*;
#(
    localparam int unsigned WORDS_W = LEN_W + 1,
    localparam int unsigned LIMIT_W = 19
) (
    input logic clk_i,
    input logic rst_ni,

    // Time
    /* verilator lint_off UNUSEDSIGNAL */
    // The PPS capture and the upper seconds of the snapshot are not needed here
    input snapshot_t snapshot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      step_pending_i,
    input logic      timeline_restart_i,
    input logic      time_blocked_i,
    input word_t     margin_i,

    // Assembled request
    input  logic                     request_valid_i,
    output logic                     request_ready_o,
    input  logic   [      TAG_W-1:0] request_tag_i,
    input  queue_t                   request_queue_i,
    input  logic   [REQ_BYTES_W-1:0] request_bytes_i,
    input  logic   [           31:0] request_seconds_i,
    input  logic   [       NS_W-1:0] request_nanoseconds_i,
    input  logic                     request_malformed_i,

    // Converted request
    output logic                          converted_valid_o,
    input  logic                          converted_ready_i,
    output logic            [  TAG_W-1:0] converted_tag_o,
    output queue_t                        converted_queue_o,
    output verdict_reason_e               converted_reason_o,
    output logic            [WORDS_W-1:0] converted_words_o,
    output frame_t                        converted_frame_o,
    output logic signed     [LIMIT_W-1:0] converted_limit_o [4],
    output logic                          busy_o
);

  `include "elw_assert.svh"

  localparam int unsigned STAGES = 24;
  localparam int unsigned MULT_W = 33;
  localparam int unsigned PRODUCT_W = 2 * MULT_W;
  localparam int unsigned DELTA_W = 34;
  localparam int unsigned COUNT_W = 30;
  localparam int unsigned REQ_WORDS_W = REQ_BYTES_W - 2;
  localparam int unsigned X_STAGES = 8;
  localparam int unsigned X_QUOTIENT_W = 2 * X_STAGES;
  localparam int unsigned X_W = X_QUOTIENT_W + WORD_W;
  localparam int unsigned W_STAGES = 7;
  localparam int unsigned W_QUOTIENT_W = 2 * W_STAGES;
  localparam int unsigned W_DIVIDEND_W = W_QUOTIENT_W + WORD_W;
  localparam logic signed [MULT_W-1:0] RATE = $signed({1'b0, WORDS_PER_NS_Q32});
  localparam logic signed [DELTA_W-1:0] HORIZON_NS = DELTA_W'(64'd2147483648);
  localparam logic signed [DELTA_W-1:0] NS_PER_SECOND_WIDE = DELTA_W'(NS_PER_SECOND);

  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    queue_t                  queue;
    logic                    malformed;
    logic                    time_invalid;
    logic                    stepped;
    logic                    past;
    logic                    beyond;
    logic [STEP_COUNT_W-1:0] step_count;
    logic [REQ_WORDS_W-1:0]  words;
  } carry_t;

  logic                           advance;
  logic        [        STAGES:1] valid_q;
  carry_t                         carry_q           [1:STAGES];
  carry_t                         entry_carry;
  logic        [            31:0] entry_seconds;
  logic signed [          NS_W:0] entry_nanoseconds;
  logic        [   REQ_BYTES_W:0] entry_bytes;

  // Snapshot values carried until they are used
  frame_t                         frame_q           [    1:14];
  word_t                          word_q            [    1:11];
  word_t                          margin_q          [    1:12];

  logic        [            31:0] s1_seconds_q;
  logic signed [          NS_W:0] s1_nanoseconds_q;
  logic signed [            31:0] s1_trim_q;
  logic signed [     DELTA_W-1:0] s2_delta_q;
  logic                           s2_before_q;
  logic                           s2_far_q;
  logic signed [      MULT_W-1:0] delta_q           [     3:8];
  logic signed [     DELTA_W-1:0] second_scale;
  logic                           late;
  logic                           early;
  logic signed [      MULT_W-1:0] s8_rate_q;
  logic        [            30:0] s12_sum_q;
  logic signed [            31:0] s13_offset_q;
  logic        [         X_W-1:0] s14_dividend_q;
  logic        [             1:0] s14_back_q;
  frame_t                         base_q            [   15:22];
  logic signed [            16:0] s23_limit_q;
  frame_t                         s23_frame_q;
  frame_t                         s24_frame_q;
  logic signed [     LIMIT_W-1:0] s24_limit_q       [       4];
  logic        [     WORDS_W-1:0] s24_words_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the integer part of each Q32 product is kept
  logic signed [   PRODUCT_W-1:0] ratio_product;
  logic signed [   PRODUCT_W-1:0] adjust_product;
  logic signed [   PRODUCT_W-1:0] count_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [X_QUOTIENT_W-1:0] frames;
  word_t                          frame_remainder;
  logic        [W_QUOTIENT_W-1:0] words_frames;
  word_t                          words_remainder;
  logic        [W_QUOTIENT_W-1:0] words_frames_q    [    9:23];
  word_t                          words_remainder_q [    9:22];

  assign advance = !valid_q[STAGES] || converted_ready_i;
  assign request_ready_o = advance;
  assign busy_o = |valid_q;

  // Take the deadline apart from the latest snapshot
  assign entry_seconds = request_seconds_i - snapshot_i.seconds[31:0];
  assign entry_nanoseconds = $signed(
      {1'b0, request_nanoseconds_i}
  ) - $signed(
      {1'b0, snapshot_i.nanoseconds}
  );
  assign entry_bytes = {1'b0, request_bytes_i} + (REQ_BYTES_W + 1)'(7);

  always_comb begin
    entry_carry.tag = request_tag_i;
    entry_carry.queue = request_queue_i;
    entry_carry.malformed = request_malformed_i;
    entry_carry.time_invalid = !snapshot_i.valid || time_blocked_i;
    entry_carry.stepped = step_pending_i;
    entry_carry.past = 1'b0;
    entry_carry.beyond = 1'b0;
    entry_carry.step_count = snapshot_i.step_count;
    entry_carry.words = REQ_WORDS_W'(entry_bytes >> 3);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[STAGES-1:1], request_valid_i};
    end
  end

  // Shift the carried fields and note steps and restarts while converting
  always_ff @(posedge clk_i) begin
    carry_t next;

    next = advance ? entry_carry : carry_q[1];
    next.stepped = next.stepped || step_pending_i;
    next.time_invalid = next.time_invalid || timeline_restart_i;
    carry_q[1] <= next;

    for (int k = 2; k <= STAGES; k++) begin
      next = advance ? carry_q[k-1] : carry_q[k];
      next.stepped = next.stepped || step_pending_i;
      next.time_invalid = next.time_invalid || timeline_restart_i;
      if (advance && (k == 3)) begin
        next.past   = early;
        next.beyond = late;
      end
      carry_q[k] <= next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      frame_q[1]  <= snapshot_i.frame;
      word_q[1]   <= snapshot_i.word;
      margin_q[1] <= margin_i;
      for (int k = 2; k <= 14; k++) begin
        frame_q[k] <= frame_q[k-1];
      end
      for (int k = 2; k <= 11; k++) begin
        word_q[k] <= word_q[k-1];
      end
      for (int k = 2; k <= 12; k++) begin
        margin_q[k] <= margin_q[k-1];
      end
    end
  end

  // Differences of seconds and nanoseconds
  always_ff @(posedge clk_i) begin
    if (advance) begin
      s1_seconds_q <= entry_seconds;
      s1_nanoseconds_q <= entry_nanoseconds;
      s1_trim_q <= snapshot_i.trim;
    end
  end

  // Distance in ns, exact up to three whole seconds
  always_comb begin
    unique case (s1_seconds_q[1:0])
      2'd0: second_scale = '0;
      2'd1: second_scale = NS_PER_SECOND_WIDE;
      2'd2: second_scale = NS_PER_SECOND_WIDE + NS_PER_SECOND_WIDE;
      default: second_scale = NS_PER_SECOND_WIDE + NS_PER_SECOND_WIDE + NS_PER_SECOND_WIDE;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      s2_delta_q <= second_scale + DELTA_W'(s1_nanoseconds_q);
      s2_before_q <= s1_seconds_q[31];
      s2_far_q <= !s1_seconds_q[31] && (s1_seconds_q[30:2] != '0);
    end
  end

  // Past and horizon checks
  assign early = s2_before_q || (!s2_far_q && s2_delta_q[DELTA_W-1]);
  assign late  = !early && (s2_far_q || (s2_delta_q > HORIZON_NS));

  always_ff @(posedge clk_i) begin
    if (advance) begin
      delta_q[3] <= (early || late) ? '0 : $signed({1'b0, s2_delta_q[31:0]});
      for (int k = 4; k <= 8; k++) begin
        delta_q[k] <= delta_q[k-1];
      end
    end
  end

  // Trim times the word rate
  elw_cts_multiply #(
      .WIDTH(MULT_W)
  ) u_ratio (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (advance),
      .valid_i  (valid_q[1]),
      .a_i      (MULT_W'(s1_trim_q)),
      .b_i      (RATE),
      .product_o(ratio_product)
  );

  // First-order correction of the rate
  elw_cts_multiply #(
      .WIDTH(MULT_W)
  ) u_adjust (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (advance),
      .valid_i  (valid_q[4]),
      .a_i      (RATE),
      .b_i      (MULT_W'($signed(ratio_product[63:32]))),
      .product_o(adjust_product)
  );

  // Corrected words per ns
  always_ff @(posedge clk_i) begin
    if (advance) begin
      s8_rate_q <= RATE - MULT_W'($signed(adjust_product[63:32]));
    end
  end

  // Distance in words
  elw_cts_multiply #(
      .WIDTH(MULT_W)
  ) u_count (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (advance),
      .valid_i  (valid_q[8]),
      .a_i      (delta_q[8]),
      .b_i      (s8_rate_q),
      .product_o(count_product)
  );

  // Add the snapshot word and take off the margin. A negative result is moved
  // back into range by one or two frames, because the margin may exceed a frame.
  always_ff @(posedge clk_i) begin
    if (advance) begin
      s12_sum_q <= 31'(word_q[11]) + 31'(count_product[32+COUNT_W-1:32]);
      s13_offset_q <= $signed({1'b0, s12_sum_q}) - $signed({16'b0, margin_q[12]});
      if (s13_offset_q < -$signed(32'(WORDS_PER_FRAME))) begin
        s14_dividend_q <= X_W'(s13_offset_q + $signed(32'(2 * WORDS_PER_FRAME)));
        s14_back_q <= 2'd2;
      end else if (s13_offset_q < 0) begin
        s14_dividend_q <= X_W'(s13_offset_q + $signed(32'(WORDS_PER_FRAME)));
        s14_back_q <= 2'd1;
      end else begin
        s14_dividend_q <= X_W'(s13_offset_q);
        s14_back_q <= 2'd0;
      end
    end
  end

  // Frames and words of the deadline
  elw_cts_divide #(
      .STAGES(X_STAGES)
  ) u_deadline (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (advance),
      .valid_i    (valid_q[14]),
      .dividend_i (s14_dividend_q),
      .quotient_o (frames),
      .remainder_o(frame_remainder)
  );

  always_ff @(posedge clk_i) begin
    if (advance) begin
      base_q[15] <= frame_q[14] - frame_t'(s14_back_q);
      for (int k = 16; k <= 22; k++) begin
        base_q[k] <= base_q[k-1];
      end
    end
  end

  // Frames and words of the request length
  elw_cts_divide #(
      .STAGES(W_STAGES)
  ) u_words (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (advance),
      .valid_i    (valid_q[1]),
      .dividend_i (W_DIVIDEND_W'(carry_q[1].words)),
      .quotient_o (words_frames),
      .remainder_o(words_remainder)
  );

  always_ff @(posedge clk_i) begin
    if (advance) begin
      words_frames_q[9] <= words_frames;
      words_remainder_q[9] <= words_remainder;
      for (int k = 10; k <= 23; k++) begin
        words_frames_q[k] <= words_frames_q[k-1];
      end
      for (int k = 10; k <= 22; k++) begin
        words_remainder_q[k] <= words_remainder_q[k-1];
      end
    end
  end

  // Deadline frame and deadline word less the request's remainder
  always_ff @(posedge clk_i) begin
    if (advance) begin
      s23_frame_q <= base_q[22] + frame_t'(frames);
      s23_limit_q <= $signed({1'b0, frame_remainder}) - $signed({1'b0, words_remainder_q[22]});
    end
  end

  // Take off the request's whole frames and form the four limits
  always_ff @(posedge clk_i) begin
    if (advance) begin
      s24_frame_q <= s23_frame_q - frame_t'(words_frames_q[23]);
      for (int c = 0; c < 4; c++) begin
        s24_limit_q[c] <= LIMIT_W'(s23_limit_q) + LIMIT_W'(c * WORDS_PER_FRAME);
      end
      if (carry_q[23].words > REQ_WORDS_W'(2 ** LEN_W - 1)) begin
        s24_words_q <= WORDS_W'(2 ** LEN_W);
      end else begin
        s24_words_q <= WORDS_W'(carry_q[23].words);
      end
    end
  end

  // Give the first failing reason of this part of the check order
  always_comb begin
    if (carry_q[STAGES].malformed) begin
      converted_reason_o = REASON_MALFORMED;
    end else if (carry_q[STAGES].time_invalid) begin
      converted_reason_o = REASON_TIME_INVALID;
    end else if (carry_q[STAGES].stepped ||
                 (carry_q[STAGES].step_count != snapshot_i.step_count)) begin
      converted_reason_o = REASON_TIME_STEPPED;
    end else if (carry_q[STAGES].past) begin
      converted_reason_o = REASON_DEADLINE_PAST;
    end else if (carry_q[STAGES].beyond) begin
      converted_reason_o = REASON_BEYOND_HORIZON;
    end else begin
      converted_reason_o = REASON_ADMITTED;
    end
  end

  assign converted_valid_o = valid_q[STAGES];
  assign converted_tag_o   = carry_q[STAGES].tag;
  assign converted_queue_o = carry_q[STAGES].queue;
  assign converted_words_o = s24_words_q;
  assign converted_frame_o = s24_frame_q;
  assign converted_limit_o = s24_limit_q;

  `ELW_ASSERT_STREAM(converted_held, clk_i, rst_ni, converted_valid_o, converted_ready_i, {
                     converted_tag_o, converted_queue_o, converted_frame_o})
  `ELW_ASSERT(count_in_range, clk_i, rst_ni,
              valid_q[11] |-> (count_product[PRODUCT_W-1:32+COUNT_W] == '0))

endmodule
