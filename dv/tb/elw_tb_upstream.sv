// Upstream framer model

module elw_tb_upstream
  import elw_pkg::*;
  import elw_tb_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input  logic          clk_core_i,
    input  logic          rst_core_ni,
    input  logic          clk_word_i,
    input  logic          rst_word_ni,
    input  frame_t        word_frame_i,
    input  word_t         word_count_i,
    output logic          tvalid_o,
    input  logic          tready_i,
    output logic   [63:0] tdata_o,
    output logic          tlast_o
);

  // Percentage of window cycles in which no new record is offered
  int unsigned gap_percent = 20;
  bit taken;
  bit overdue_reported;

  initial begin
    tvalid_o = 0;
    tdata_o = '0;
    tlast_o = 0;
    taken = 0;
    overdue_reported = 0;
  end

  // Collect the records of bursts whose time has passed
  always @(negedge clk_word_i) begin
    if (rst_word_ni && env != null && frame_seen) begin
      env.receivers[CHANNEL].collect_finished(absolute_word(word_frame_i, word_count_i), env.onus,
                                              env.tables, env.measure);
    end
  end

  // Note each record the DUT takes
  always @(posedge clk_core_i) begin
    if (rst_core_ni && tvalid_o && tready_i) begin
      taken = 1;
      env.receivers[CHANNEL].delivered++;
      model.upstream_record(CHANNEL, tdata_o);
      progress();
    end
  end

  // Offer records only inside the delivery window of the frame
  always @(negedge clk_core_i) begin
    longint unsigned since;
    if (!rst_core_ni) begin
      if (tvalid_o && env != null) env.receivers[CHANNEL].upstream.push_front(tdata_o);
      tvalid_o = 0;
      taken = 0;
    end else if (env != null) begin
      since = core_cycle - frame_start_cycle;
      if (taken) begin
        tvalid_o = 0;
        taken = 0;
      end
      if (tvalid_o && since >= REPORT_WINDOW_CLOSE && !overdue_reported) begin
        check(0, $sformatf("report port %0d held a record past the delivery window", CHANNEL));
        overdue_reported = 1;
      end
      if (!tvalid_o) overdue_reported = 0;
      if (!tvalid_o && frame_seen && since >= REPORT_WINDOW_OPEN && since < REPORT_LAST_START &&
          env.receivers[CHANNEL].upstream.size() > 0 && $urandom_range(
              99, 0
          ) >= gap_percent) begin
        tvalid_o = 1;
        tdata_o  = env.receivers[CHANNEL].upstream.pop_front();
        tlast_o  = 1'($urandom_range(1, 0));
      end
    end
  end

endmodule
