// Burst-mode PHY model

module elw_tb_phy
  import elw_pkg::*;
  import elw_tb_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  frame_t word_frame_i,
    input  word_t  word_count_i,
    input  logic   rx_reset_i,
    input  logic   agc_reset_i,
    input  logic   cdr_lock_i,
    output logic   delimiter_o
);

  // A test may ask for one extra pulse in a given word after the word reset ends
  int unsigned pulse_after_release;
  int unsigned words_since_release;

  initial begin
    delimiter_o = 0;
    pulse_after_release = 0;
    words_since_release = 0;
  end

  always @(negedge clk_i) begin
    longint unsigned now;
    delimiter_o = 0;
    if (!rst_ni) words_since_release = 0;
    else if (words_since_release < 1000) words_since_release++;
    if (rst_ni && env != null) begin
      now = absolute_word(word_frame_i, word_count_i);

      // Record and check the strobes of this word
      if (rx_reset_i === 1'b1) env.receivers[CHANNEL].strobes_seen[0]++;
      if (agc_reset_i === 1'b1) env.receivers[CHANNEL].strobes_seen[1]++;
      if (cdr_lock_i === 1'b1) env.receivers[CHANNEL].strobes_seen[2]++;
      if (frame_seen) begin
        env.receivers[CHANNEL].strobe_word(now, rx_reset_i === 1'b1, agc_reset_i === 1'b1,
                                           cdr_lock_i === 1'b1, env.measure);
      end

      // Raise the delimiter of a burst arriving in this word
      if (frame_seen && env.receivers[CHANNEL].delimiter_due(now)) delimiter_o = 1;
      if (frame_seen && env.onus.answer_due(CHANNEL, now)) delimiter_o = 1;
      if (pulse_after_release != 0 && words_since_release == pulse_after_release) begin
        delimiter_o = 1;
        pulse_after_release = 0;
      end
      if (delimiter_o) begin
        env.receivers[CHANNEL].pulses++;
        if (verbose) begin
          info($sformatf(
               "channel %0d delimiter at word %0d of frame %0d", CHANNEL, word_count_i, word_frame_i
               ));
        end
        model.delimiter(CHANNEL, word_frame_i, word_count_i);
      end
    end
  end

endmodule
