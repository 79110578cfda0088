// Delimiter results

module elw_brx_result
  import elw_pkg::*;
  import elw_brx_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        core_up_i,
    input  logic        pulse_i,
    input  position_t   pulse_position_i,
    input  logic        select_valid_i,
    input  burst_t      select_slot_i,
    input  window_len_t select_into_i,
    input  logic        retire_i,
    input  logic        retire_reports_i,
    input  burst_t      retire_slot_i,
    input  logic        late_i,
    output logic        event_free_o,
    output onu_t        match_onu_o,
    output rframe_t     match_frame_o,
    input  logic        match_allowed_i,
    output update_t     update_o,
    output logic        rx_event_valid_o,
    input  logic        rx_event_ready_i,
    output rx_event_t   rx_event_o
);

  `include "elw_assert.svh"

  localparam int unsigned EVENT_DEPTH = 8;

  // Copy what the result needs, then work it out a cycle later
  typedef enum logic [1:0] {
    PULSE_UNEXPECTED,
    PULSE_MATCH,
    PULSE_RANGING
  } pulse_kind_e;

  typedef struct packed {
    logic        deactivated;
    onu_t        onu;
    rframe_t     frame;
    word_t       word;
    residual_t   residual;
    window_len_t into;
  } match_copy_t;

  logic matched_valid_q;
  pulse_kind_e matched_kind_q;
  match_copy_t matched_slot_q;
  position_t matched_position_q;
  logic pulse_event_valid_q;
  rx_event_t pulse_event_q;
  logic event_ready;

  assign event_free_o = event_ready && !pulse_event_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      matched_valid_q <= 1'b0;
      matched_kind_q  <= PULSE_UNEXPECTED;
    end else begin
      matched_valid_q <= pulse_i;
      if (!select_valid_i) begin
        matched_kind_q <= PULSE_UNEXPECTED;
      end else if (select_slot_i.window) begin
        matched_kind_q <= PULSE_RANGING;
      end else begin
        matched_kind_q <= PULSE_MATCH;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pulse_i) begin
      matched_slot_q.deactivated <= select_slot_i.deactivated;
      matched_slot_q.onu <= select_slot_i.onu;
      matched_slot_q.frame <= select_slot_i.frame;
      matched_slot_q.word <= select_slot_i.word;
      matched_slot_q.residual <= select_slot_i.residual;
      matched_slot_q.into <= select_into_i;
      matched_position_q <= pulse_position_i;
    end
  end

  // Saturate the measured residual to the field. A burst's pulse lies at most
  // four words into its window, so the low bits of the count are enough.
  logic signed [5:0] measured;
  residual_t measured_saturated;
  rx_event_t pulse_event;

  always_comb begin
    measured = 6'(matched_slot_q.into) - 6'(WINDOW_REACH) + 6'(matched_slot_q.residual);
    if (measured > 6'sd7) measured_saturated = 4'sd7;
    else if (measured < -6'sd8) measured_saturated = -4'sd8;
    else measured_saturated = RESIDUAL_W'(measured);

    pulse_event = '0;
    pulse_event.deactivated = matched_slot_q.deactivated;
    pulse_event.onu = matched_slot_q.onu;
    pulse_event.frame = matched_slot_q.frame;
    case (matched_kind_q)
      PULSE_MATCH: begin
        pulse_event.kind = RX_MATCH;
        pulse_event.word = WINDOW_LEN_W'(word_t'(matched_slot_q.word + word_t'(measured)));
        pulse_event.residual = measured_saturated;
      end
      PULSE_RANGING: begin
        pulse_event.kind = RX_RANGING;
        pulse_event.word = matched_slot_q.into;
      end
      default: begin
        pulse_event.kind = RX_UNEXPECTED;
        pulse_event.deactivated = 1'b0;
        pulse_event.onu = '0;
        pulse_event.frame = matched_position_q.frame;
        pulse_event.word = WINDOW_LEN_W'(matched_position_q.word);
      end
    endcase
  end

  assign match_onu_o = matched_slot_q.onu;
  assign match_frame_o = matched_slot_q.frame;
  assign update_o.valid = matched_valid_q && (matched_kind_q == PULSE_MATCH) && match_allowed_i;
  assign update_o.onu = matched_slot_q.onu;
  assign update_o.residual = measured_saturated;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_event_valid_q <= 1'b0;
    end else begin
      pulse_event_valid_q <= matched_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (matched_valid_q) begin
      pulse_event_q <= pulse_event;
    end
  end

  // Results are not kept while the core is down, since it would discard them
  rx_event_t retire_event;
  logic event_push;
  rx_event_t event_data;
  logic [31:0] late_count_q;
  logic [31:0] dropped_count_q;

  // Keep the missing burst's word to 16 bits, as a match's is
  word_t missing_word;

  assign missing_word = retire_slot_i.word + word_t'(retire_slot_i.residual);

  always_comb begin
    retire_event = '0;
    retire_event.kind = retire_slot_i.window ? RX_SILENT_WINDOW : RX_MISSING;
    retire_event.deactivated = retire_slot_i.deactivated;
    retire_event.onu = retire_slot_i.onu;
    retire_event.frame = retire_slot_i.frame;
    retire_event.word = WINDOW_LEN_W'(retire_slot_i.word);
    if (!retire_slot_i.window) begin
      retire_event.word = WINDOW_LEN_W'(missing_word);
    end
  end

  assign event_push = core_up_i && (pulse_event_valid_q || (retire_i && retire_reports_i));
  assign event_data = pulse_event_valid_q ? pulse_event_q : retire_event;

  elw_fifo_sync #(
      .WIDTH($bits(rx_event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (!core_up_i),
      .wr_valid_i(event_push),
      .wr_ready_o(event_ready),
      .wr_data_i (event_data),
      .rd_valid_o(rx_event_valid_o),
      .rd_ready_i(rx_event_ready_i),
      .rd_data_o (rx_event_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // The result buffer level is not needed, only its ready
      .level_o   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Count late records and lost results for the testbench
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_count_q <= '0;
      dropped_count_q <= '0;
    end else begin
      if (late_i) begin
        late_count_q <= late_count_q + 1'b1;
      end
      if (event_push && !event_ready) begin
        dropped_count_q <= dropped_count_q + 1'b1;
      end
    end
  end

  `ELW_ASSERT_STREAM(event_held, clk_i, rst_ni && core_up_i, rx_event_valid_o, rx_event_ready_i,
                     rx_event_o)

endmodule
