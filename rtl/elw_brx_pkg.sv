// Burst receiver control definitions

package elw_brx_pkg;
  import elw_pkg::*;

  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned SLOTS = BURST_SLOTS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned OFFSET_W = 19;
  localparam logic signed [OFFSET_W-1:0] FRAME_WORDS = OFFSET_W'(WORDS_PER_FRAME);
  localparam int unsigned WINDOW_REACH = 2;

  // Records are armed this many words ahead of their first strobe. The lead
  // covers the arming pipeline, the window reach and a residual of -8.
  // Commit checks keep strobe offsets inside each burst's overhead, so the
  // arming words of successive records never run backwards.
  localparam int unsigned ARM_LEAD = 20;

  typedef struct packed {
    rframe_t frame;
    word_t   word;
  } position_t;

  typedef struct packed {
    expect_rec_t record;
    logic [7:0]  lead;
    position_t   arm;
  } prefetch_t;

  typedef logic signed [RESIDUAL_W-1:0] residual_t;

  // Residual measured by a match
  typedef struct packed {
    logic      valid;
    onu_t      onu;
    residual_t residual;
  } update_t;

  // EqD notice from the replay
  typedef struct packed {
    logic    valid;
    onu_t    onu;
    rframe_t frame;
  } notice_t;

  // Burst or window of a slot, as its results report it
  typedef struct packed {
    logic      window;
    logic      deactivated;
    onu_t      onu;
    rframe_t   frame;
    word_t     word;
    residual_t residual;
  } burst_t;

  // Strobe and window positions are kept for a zero residual and shifted by
  // the slot's residual when compared, so a slot follows its ONU's tracked
  // residual until the word before its first strobe. A quiet window may run
  // through six frames, so it keeps its last word as a count from its start
  // instead of a close position.
  typedef struct packed {
    burst_t      burst;
    logic        tracked;
    logic        frozen;
    position_t   rx_decision;
    position_t   agc_decision;
    position_t   cdr_decision;
    position_t   open;
    position_t   close;
    window_len_t last;
    logic        rx_pending;
    logic        agc_pending;
    logic        cdr_pending;
    logic        opened;
    logic        closed;
    logic        matched;
    logic        hit;
  } slot_t;

  // Position arithmetic on the 16-bit frame field. Offsets run from one frame
  // back to the largest start word plus the window reach, inside the next frame.
  function automatic position_t normalize(rframe_t frame, logic signed [OFFSET_W-1:0] offset);
    position_t result;
    if (offset < 0) begin
      result.frame = frame - 1'b1;
      result.word  = word_t'(offset + FRAME_WORDS);
    end else if (offset < FRAME_WORDS) begin
      result.frame = frame;
      result.word  = word_t'(offset);
    end else begin
      result.frame = frame + 1'b1;
      result.word  = word_t'(offset - FRAME_WORDS);
    end
    return result;
  endfunction

  function automatic position_t shift(position_t base, logic signed [RESIDUAL_W:0] delta);
    return normalize(base.frame, OFFSET_W'(base.word) + OFFSET_W'(delta));
  endfunction

  // True when a lies before b in serial order
  function automatic logic precedes(position_t a, position_t b);
    rframe_t difference = a.frame - b.frame;
    if (difference == '0) begin
      return a.word < b.word;
    end
    return difference[RFRAME_W-1];
  endfunction

  function automatic logic frame_before(rframe_t a, rframe_t b);
    rframe_t difference = a - b;
    return difference[RFRAME_W-1];
  endfunction

  // Words from one position to a later one at most a frame away
  function automatic word_t distance(position_t from, position_t to);
    logic [WORD_W:0] span = {1'b0, to.word} - {1'b0, from.word};
    if (from.frame != to.frame) begin
      span = span + (WORD_W + 1)'(WORDS_PER_FRAME);
    end
    return word_t'(span);
  endfunction

  // Follow a residual update or an EqD notice until the residual is frozen
  function automatic slot_t follow(slot_t slot, update_t update, notice_t notice);
    slot_t result = slot;
    if (!slot.frozen && !slot.burst.window) begin
      if (update.valid && slot.tracked && slot.burst.onu == update.onu) begin
        result.burst.residual = update.residual;
      end
      if (notice.valid && slot.burst.onu == notice.onu) begin
        if (frame_before(slot.burst.frame, notice.frame)) begin
          result.tracked = 1'b0;
        end else begin
          result.burst.residual = '0;
        end
      end
    end
    return result;
  endfunction

endpackage
