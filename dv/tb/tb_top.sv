// Elwha-DBA top-level testbench

`timescale 1ps / 1ps

module tb_top
  import elw_pkg::*;
  import elw_model_pkg::*;
  import elw_tb_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1
);

  // Core clock 1,739 ps, word clock 2,572 ps
  localparam int unsigned CORE_HIGH = 870;
  localparam int unsigned CORE_LOW = 869;
  localparam int unsigned WORD_HALF = 1286;
  localparam int unsigned RESET_SYNC_CYCLES = 2;

  logic clk_core;
  logic clk_word;
  logic rst_core_n;
  logic rst_word_n;

  // AXI4-Lite
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [15:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [15:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  // Streams
  logic [NUM_CHANNELS-1:0] s_report_tvalid;
  logic [NUM_CHANNELS-1:0] s_report_tready;
  logic [NUM_CHANNELS-1:0][63:0] s_report_tdata;
  logic [NUM_CHANNELS-1:0] s_report_tlast;
  logic s_coop_tvalid;
  logic s_coop_tready;
  logic [63:0] s_coop_tdata;
  logic s_coop_tlast;
  logic m_verdict_tvalid;
  logic m_verdict_tready;
  logic [63:0] m_verdict_tdata;
  logic m_verdict_tlast;
  logic [NUM_CHANNELS-1:0] m_grant_tvalid;
  logic [NUM_CHANNELS-1:0] m_grant_tready;
  logic [NUM_CHANNELS-1:0][63:0] m_grant_tdata;
  logic [NUM_CHANNELS-1:0] m_grant_tlast;

  // PHY
  logic [NUM_CHANNELS-1:0] phy_rx_reset;
  logic [NUM_CHANNELS-1:0] phy_agc_reset;
  logic [NUM_CHANNELS-1:0] phy_cdr_lock;
  logic [NUM_CHANNELS-1:0] phy_delimiter;

  // Time
  logic pps;
  logic tod_load_valid;
  logic [SEC_W-1:0] tod_load_seconds;
  logic [NS_W-1:0] tod_load_nanoseconds;
  logic tod_step_valid;
  logic signed [31:0] tod_step_ns;
  logic tod_slew_valid;
  logic signed [31:0] tod_slew_ns;
  logic tod_trim_valid;
  logic signed [31:0] tod_trim;
  logic frame_start;
  frame_t word_frame;
  word_t word_count;
  logic irq;

  // Run settings
  string test_name;
  int unsigned seed;
  longint unsigned watchdog_cycles;
  bit ending;

  // Timeline restarts that found a replay scan waiting or running, counted by the cover module
  int unsigned replay_restarts[TB_CHANNELS];

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------

  initial begin
    clk_core = 0;
    forever begin
      #(CORE_LOW) clk_core = 1;
      #(CORE_HIGH) clk_core = 0;
    end
  end

  initial begin
    clk_word = 0;
    forever begin
      #(WORD_HALF) clk_word = 1;
      #(WORD_HALF) clk_word = 0;
    end
  end

  always @(posedge clk_core) core_cycle++;

  // Follow the core's timeline restart, so that a held beat can be timed to its cycle. Both are
  // read at the falling edge, where the cycle count and the restart are stable. The netlist keeps
  // no such net, so at gate level no restart is seen and the tests that time one fail.
`ifndef ELW_GATE
  always @(u_dut.timeline_restart) restart_now = (u_dut.timeline_restart === 1'b1);
`endif

  bit restart_before;

  always @(negedge clk_core) begin
    if (rst_core_n && restart_now && !restart_before) begin
      restart_cycle = core_cycle;
      restarts_seen++;
    end
    restart_before = restart_now;
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  elw_top #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .clk_core_i            (clk_core),
      .rst_core_ni           (rst_core_n),
      .clk_word_i            (clk_word),
      .rst_word_ni           (rst_word_n),
      .s_axil_awvalid_i      (s_axil_awvalid),
      .s_axil_awready_o      (s_axil_awready),
      .s_axil_awaddr_i       (s_axil_awaddr),
      .s_axil_awprot_i       (s_axil_awprot),
      .s_axil_wvalid_i       (s_axil_wvalid),
      .s_axil_wready_o       (s_axil_wready),
      .s_axil_wdata_i        (s_axil_wdata),
      .s_axil_wstrb_i        (s_axil_wstrb),
      .s_axil_bvalid_o       (s_axil_bvalid),
      .s_axil_bready_i       (s_axil_bready),
      .s_axil_bresp_o        (s_axil_bresp),
      .s_axil_arvalid_i      (s_axil_arvalid),
      .s_axil_arready_o      (s_axil_arready),
      .s_axil_araddr_i       (s_axil_araddr),
      .s_axil_arprot_i       (s_axil_arprot),
      .s_axil_rvalid_o       (s_axil_rvalid),
      .s_axil_rready_i       (s_axil_rready),
      .s_axil_rdata_o        (s_axil_rdata),
      .s_axil_rresp_o        (s_axil_rresp),
      .s_report_tvalid_i     (s_report_tvalid),
      .s_report_tready_o     (s_report_tready),
      .s_report_tdata_i      (s_report_tdata),
      .s_report_tlast_i      (s_report_tlast),
      .s_coop_tvalid_i       (s_coop_tvalid),
      .s_coop_tready_o       (s_coop_tready),
      .s_coop_tdata_i        (s_coop_tdata),
      .s_coop_tlast_i        (s_coop_tlast),
      .m_verdict_tvalid_o    (m_verdict_tvalid),
      .m_verdict_tready_i    (m_verdict_tready),
      .m_verdict_tdata_o     (m_verdict_tdata),
      .m_verdict_tlast_o     (m_verdict_tlast),
      .m_grant_tvalid_o      (m_grant_tvalid),
      .m_grant_tready_i      (m_grant_tready),
      .m_grant_tdata_o       (m_grant_tdata),
      .m_grant_tlast_o       (m_grant_tlast),
      .phy_rx_reset_o        (phy_rx_reset),
      .phy_agc_reset_o       (phy_agc_reset),
      .phy_cdr_lock_o        (phy_cdr_lock),
      .phy_delimiter_i       (phy_delimiter),
      .pps_i                 (pps),
      .tod_load_valid_i      (tod_load_valid),
      .tod_load_seconds_i    (tod_load_seconds),
      .tod_load_nanoseconds_i(tod_load_nanoseconds),
      .tod_step_valid_i      (tod_step_valid),
      .tod_step_ns_i         (tod_step_ns),
      .tod_slew_valid_i      (tod_slew_valid),
      .tod_slew_ns_i         (tod_slew_ns),
      .tod_trim_valid_i      (tod_trim_valid),
      .tod_trim_i            (tod_trim),
      .frame_start_o         (frame_start),
      .word_frame_o          (word_frame),
      .word_count_o          (word_count),
      .irq_o                 (irq)
  );

  // ---------------------------------------------------------------------------
  // Outside devices
  // ---------------------------------------------------------------------------

  elw_tb_axil_host u_host (
      .clk_i       (clk_core),
      .word_count_i(word_count),
      .awvalid_o   (s_axil_awvalid),
      .awready_i   (s_axil_awready),
      .awaddr_o    (s_axil_awaddr),
      .awprot_o    (s_axil_awprot),
      .wvalid_o    (s_axil_wvalid),
      .wready_i    (s_axil_wready),
      .wdata_o     (s_axil_wdata),
      .wstrb_o     (s_axil_wstrb),
      .bvalid_i    (s_axil_bvalid),
      .bready_o    (s_axil_bready),
      .bresp_i     (s_axil_bresp),
      .arvalid_o   (s_axil_arvalid),
      .arready_i   (s_axil_arready),
      .araddr_o    (s_axil_araddr),
      .arprot_o    (s_axil_arprot),
      .rvalid_i    (s_axil_rvalid),
      .rready_o    (s_axil_rready),
      .rdata_i     (s_axil_rdata),
      .rresp_i     (s_axil_rresp)
  );

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    elw_tb_downstream #(
        .CHANNEL(c)
    ) u_downstream (
        .clk_i   (clk_core),
        .rst_ni  (rst_core_n),
        .tvalid_i(m_grant_tvalid[c]),
        .tready_o(m_grant_tready[c]),
        .tdata_i (m_grant_tdata[c]),
        .tlast_i (m_grant_tlast[c])
    );

    elw_tb_upstream #(
        .CHANNEL(c)
    ) u_upstream (
        .clk_core_i  (clk_core),
        .rst_core_ni (rst_core_n),
        .clk_word_i  (clk_word),
        .rst_word_ni (rst_word_n),
        .word_frame_i(word_frame),
        .word_count_i(word_count),
        .tvalid_o    (s_report_tvalid[c]),
        .tready_i    (s_report_tready[c]),
        .tdata_o     (s_report_tdata[c]),
        .tlast_o     (s_report_tlast[c])
    );

    elw_tb_phy #(
        .CHANNEL(c)
    ) u_phy (
        .clk_i       (clk_word),
        .rst_ni      (rst_word_n),
        .word_frame_i(word_frame),
        .word_count_i(word_count),
        .rx_reset_i  (phy_rx_reset[c]),
        .agc_reset_i (phy_agc_reset[c]),
        .cdr_lock_i  (phy_cdr_lock[c]),
        .delimiter_o (phy_delimiter[c])
    );

    elw_tb_axis_check #(
        .WIDTH(65),
        .NAME ("grant stream")
    ) u_grant_check (
        .clk_i    (clk_core),
        .rst_ni   (rst_core_n),
        .valid_i  (m_grant_tvalid[c]),
        .ready_i  (m_grant_tready[c]),
        .payload_i({m_grant_tlast[c], m_grant_tdata[c]})
    );
  end

  elw_tb_du u_du (
      .clk_i                 (clk_core),
      .rst_ni                (rst_core_n),
      .request_tvalid_o      (s_coop_tvalid),
      .request_tready_i      (s_coop_tready),
      .request_tdata_o       (s_coop_tdata),
      .request_tlast_o       (s_coop_tlast),
      .verdict_tvalid_i      (m_verdict_tvalid),
      .verdict_tready_o      (m_verdict_tready),
      .verdict_tdata_i       (m_verdict_tdata),
      .verdict_tlast_i       (m_verdict_tlast),
      .clk_word_i            (clk_word),
      .rst_word_ni           (rst_word_n),
      .word_frame_i          (word_frame),
      .word_count_i          (word_count),
      .pps_i                 (pps),
      .tod_load_valid_i      (tod_load_valid),
      .tod_load_seconds_i    (tod_load_seconds),
      .tod_load_nanoseconds_i(tod_load_nanoseconds),
      .tod_step_valid_i      (tod_step_valid),
      .tod_step_ns_i         (tod_step_ns),
      .tod_slew_valid_i      (tod_slew_valid),
      .tod_slew_ns_i         (tod_slew_ns),
      .tod_trim_valid_i      (tod_trim_valid),
      .tod_trim_i            (tod_trim)
  );

  elw_tb_time u_time (
      .clk_i             (clk_word),
      .pps_o             (pps),
      .load_valid_o      (tod_load_valid),
      .load_seconds_o    (tod_load_seconds),
      .load_nanoseconds_o(tod_load_nanoseconds),
      .step_valid_o      (tod_step_valid),
      .step_ns_o         (tod_step_ns),
      .slew_valid_o      (tod_slew_valid),
      .slew_ns_o         (tod_slew_ns),
      .trim_valid_o      (tod_trim_valid),
      .trim_o            (tod_trim)
  );

  // ---------------------------------------------------------------------------
  // Stream rules on the remaining DUT outputs
  // ---------------------------------------------------------------------------

  elw_tb_axis_check #(
      .WIDTH(65),
      .NAME ("verdict stream")
  ) u_verdict_check (
      .clk_i    (clk_core),
      .rst_ni   (rst_core_n),
      .valid_i  (m_verdict_tvalid),
      .ready_i  (m_verdict_tready),
      .payload_i({m_verdict_tlast, m_verdict_tdata})
  );

  elw_tb_axis_check #(
      .WIDTH(2),
      .NAME ("write response")
  ) u_bresp_check (
      .clk_i    (clk_core),
      .rst_ni   (rst_core_n),
      .valid_i  (s_axil_bvalid),
      .ready_i  (s_axil_bready),
      .payload_i(s_axil_bresp)
  );

  elw_tb_axis_check #(
      .WIDTH(34),
      .NAME ("read data")
  ) u_rdata_check (
      .clk_i    (clk_core),
      .rst_ni   (rst_core_n),
      .valid_i  (s_axil_rvalid),
      .ready_i  (s_axil_rready),
      .payload_i({s_axil_rresp, s_axil_rdata})
  );

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  // Leave the cover points out of the gate-level bench. They probe RTL
  // hierarchy that the netlist does not keep, and that build collects no
  // coverage.
`ifndef ELW_GATE
  elw_tb_cover #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_cover (
      .clk_core_i      (clk_core),
      .clk_word_i      (clk_word),
      .rst_core_ni     (rst_core_n),
      .rst_word_ni     (rst_word_n),
      .grant_tvalid_i  (m_grant_tvalid),
      .grant_tready_i  (m_grant_tready),
      .grant_tdata_i   (m_grant_tdata),
      .grant_tlast_i   (m_grant_tlast),
      .request_tvalid_i(s_coop_tvalid),
      .request_tready_i(s_coop_tready),
      .request_tlast_i (s_coop_tlast),
      .verdict_tvalid_i(m_verdict_tvalid),
      .verdict_tready_i(m_verdict_tready),
      .verdict_tdata_i (m_verdict_tdata),
      .tod_step_valid_i(tod_step_valid),
      .word_frame_i    (word_frame)
  );
`endif

  // Expected-arrival writes and replay state of channel 0, for the tests that time a reset by the
  // replay. The netlist keeps neither, so at gate level they stay low and such a test fails.
  logic replay_write;
  logic replay_busy;
`ifndef ELW_GATE
  assign replay_write = u_dut.g_channel[0].expect_write_valid &&
      u_dut.g_channel[0].expect_write_ready;
  assign replay_busy = u_dut.g_channel[0].u_map.u_replay.buffer_busy_o != '0;
`else
  assign replay_write = 1'b0;
  assign replay_busy  = 1'b0;
`endif

  // ---------------------------------------------------------------------------
  // Ports stay quiet while their domain is in reset
  // ---------------------------------------------------------------------------

  int unsigned core_release_cycles;
  int unsigned word_release_cycles;
  int unsigned core_reset_cycles;
  int unsigned word_reset_cycles;
  bit core_loud;
  bit word_loud;
  string core_loud_ports;
  bit core_reset_seen;
  bit word_reset_seen;

  // Flops with random initial state see no reset edge at time zero, so the check starts at the
  // second clock edge in reset
  always @(posedge clk_core) begin
    if (!rst_core_n) begin
      core_release_cycles = 0;
      if (core_reset_cycles < 2) core_reset_cycles++;
      core_reset_seen = 1;
    end else if (core_release_cycles <= RESET_SYNC_CYCLES) begin
      core_release_cycles++;
    end
    if (rst_core_n && core_release_cycles > RESET_SYNC_CYCLES - 1) core_reset_cycles = 0;
    if (core_reset_cycles < 2 && !rst_core_n) begin
      core_loud_ports = "";
    end else if (!rst_core_n || core_release_cycles <= RESET_SYNC_CYCLES - 1) begin
      if ((|s_report_tready) !== 1'b0) core_loud_ports = {core_loud_ports, " s_report_tready"};
      if ((|m_grant_tvalid) !== 1'b0) core_loud_ports = {core_loud_ports, " m_grant_tvalid"};
      if (s_coop_tready !== 1'b0) core_loud_ports = {core_loud_ports, " s_coop_tready"};
      if (m_verdict_tvalid !== 1'b0) core_loud_ports = {core_loud_ports, " m_verdict_tvalid"};
      if (s_axil_awready !== 1'b0) core_loud_ports = {core_loud_ports, " awready"};
      if (s_axil_wready !== 1'b0) core_loud_ports = {core_loud_ports, " wready"};
      if (s_axil_arready !== 1'b0) core_loud_ports = {core_loud_ports, " arready"};
      if (s_axil_bvalid !== 1'b0) core_loud_ports = {core_loud_ports, " bvalid"};
      if (s_axil_rvalid !== 1'b0) core_loud_ports = {core_loud_ports, " rvalid"};
      if (core_loud_ports != "") begin
        if (!core_loud) begin
          info($sformatf(
               "core port active %0d cycles after the core reset pin rose:%s",
               core_release_cycles,
               core_loud_ports
               ));
        end
        core_loud = 1;
        core_loud_ports = "";
      end
    end else if (core_reset_seen) begin
      check(!core_loud, "core ports quiet during core reset");
      core_loud = 0;
      core_reset_seen = 0;
    end
  end

  always @(posedge clk_word) begin
    if (!rst_word_n) begin
      word_release_cycles = 0;
      if (word_reset_cycles < 2) word_reset_cycles++;
      word_reset_seen = 1;
    end else if (word_release_cycles <= RESET_SYNC_CYCLES) begin
      word_release_cycles++;
    end
    if (rst_word_n && word_release_cycles > RESET_SYNC_CYCLES - 1) word_reset_cycles = 0;
    if (word_reset_cycles < 2 && !rst_word_n) begin
    end else if (!rst_word_n || word_release_cycles <= RESET_SYNC_CYCLES - 1) begin
      if ((|phy_rx_reset) !== 1'b0 || (|phy_agc_reset) !== 1'b0 || (|phy_cdr_lock) !== 1'b0) begin
        word_loud = 1;
      end
    end else if (word_reset_seen) begin
      check(!word_loud, "PHY strobes low during word reset");
      word_loud = 0;
      word_reset_seen = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // No frame start while the word domain is in reset or in its release
  // ---------------------------------------------------------------------------

  bit frame_start_check;
  bit frame_start_watched;
  bit frame_start_loud;
  int unsigned frame_start_release;
  int unsigned frame_start_resets;

  // Count release cycles here, because the timeline block below updates its own count at the
  // same edge
  always @(negedge clk_word) begin
    if (!rst_word_n) frame_start_release = 0;
    else if (frame_start_release <= RESET_SYNC_CYCLES) frame_start_release++;
    if (frame_start_check && (!rst_word_n || frame_start_release < RESET_SYNC_CYCLES)) begin
      frame_start_watched = 1;
      if (frame_start !== 1'b0 && !frame_start_loud) begin
        info($sformatf(
             "frame_start_o is %b %0d word cycles after the word reset pin rose",
             frame_start,
             frame_start_release
             ));
        frame_start_loud = 1;
      end
    end else if (frame_start_watched) begin
      check(!frame_start_loud, "frame_start_o low during word reset and its release");
      frame_start_resets++;
      frame_start_watched = 0;
      frame_start_loud = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Word timeline and frame ticks
  // ---------------------------------------------------------------------------

  bit timeline_known;
  bit timeline_broken;
  bit tick_pending;
  frame_t previous_frame;
  word_t previous_word;
  int unsigned words_since_release;

  always @(negedge clk_word) begin
    if (!rst_word_n) begin
      timeline_known = 0;
      words_since_release = 0;
    end else begin
      word_now = absolute_word(word_frame, word_count);
      if (words_since_release < 1000) words_since_release++;
      if (verbose && words_since_release <= 6) begin
        info($sformatf(
             "word cycle %0d after release: frame_start %b, frame %0d, word %0d",
             words_since_release,
             frame_start,
             word_frame,
             word_count
             ));
      end

      // Follow the counters from the first frame start
      if (timeline_known) begin
        if (!((word_frame == previous_frame && word_count == previous_word + 1) ||
              (word_frame == previous_frame + 1 && word_count == 0 &&
               previous_word == WORDS_PER_FRAME - 1))) begin
          if (!timeline_broken) begin
            check(0, $sformatf(
                  "word timeline jumped from %0d:%0d to %0d:%0d",
                  previous_frame,
                  previous_word,
                  word_frame,
                  word_count
                  ));
          end
          timeline_broken = 1;
        end
        if (frame_start !== (word_count == 0)) begin
          check(0, $sformatf("frame_start_o is %b in word %0d", frame_start, word_count));
        end
      end

      // Expect word 0 of frame 0 in the first cycle after the two release cycles, the first of
      // which is the one the pin rises in
      if (!frame_seen && words_since_release == RESET_SYNC_CYCLES) begin
        check(frame_start === 1'b1 && word_frame == 0 && word_count == 0, $sformatf(
              "first cycle after word reset shows frame_start_o %b at %0d:%0d",
              frame_start,
              word_frame,
              word_count
              ));
      end

      // Start a frame once the word domain is out of reset
      if (frame_start === 1'b1 && words_since_release >= RESET_SYNC_CYCLES &&
          (!frame_seen || word_frame != current_frame)) begin
        if (frame_seen) begin
          check(!timeline_broken, $sformatf("word timeline of frame %0d", current_frame));
        end
        timeline_broken = 0;
        frame_seen = 1;
        current_frame = word_frame;
        frame_starts++;
        frame_start_cycle = core_cycle;
        tick_pending = 1;
        timeline_known = 1;
      end
      previous_frame = word_frame;
      previous_word  = word_count;
    end
  end

  // Settle the maps and tick the model once the frame tick has passed
  always @(negedge clk_core) begin
    if (tick_pending && core_cycle >= frame_start_cycle + TICK_SETTLE) begin
      tick_pending = 0;
      if (rst_core_n && env != null) begin
        env.frame_tick(current_frame);
        progress();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------

  always @(posedge clk_core) begin
    if (!ending && watchdog_cycles != 0 && core_cycle > last_progress + watchdog_cycles) begin
      check(0, $sformatf("watchdog: no progress for %0d core cycles", watchdog_cycles));
      end_test();
    end
  end

  // ---------------------------------------------------------------------------
  // Sequences and tests
  // ---------------------------------------------------------------------------

  // Keep the tests as methods of one class, so Verilator compiles each test as a function of
  // its own. Module tasks are inlined into their caller, and the initial block below would
  // otherwise hold every test and grow too large to compile at normal optimization.
  class elw_tests;

    `include "elw_tb_sequences.svh"
    `include "test_smoke.svh"
    `include "test_registers.svh"
    `include "test_load.svh"
    `include "test_drift.svh"
    `include "test_stall.svh"
    `include "test_resets.svh"
    `include "test_corners.svh"
    `include "test_assured.svh"
    `include "test_coop.svh"
    `include "test_coop_load.svh"
    `include "test_coop_time.svh"
    `include "elw_tb_grants.svh"
    `include "test_bonded.svh"
    `include "test_poll.svh"
    `include "test_assured_all.svh"
    `include "test_fixed_credit.svh"
    `include "test_cycles.svh"
    `include "test_service_burst.svh"
    `include "test_map_full.svh"
    `include "test_windows.svh"
    `include "test_ranging.svh"
    `include "test_window_assured.svh"
    `include "test_window_capacity.svh"
    `include "test_commit_frame.svh"
    `include "test_commit_wrap.svh"
    `include "test_commit_restart.svh"
    `include "test_map_lead.svh"
    `include "test_eqd_events.svh"
    `include "test_eqd_fronthaul.svh"
    `include "test_restart_replay.svh"
    `include "test_eqd_assured.svh"
    `include "test_coop_sweep.svh"
    `include "test_readback.svh"
    `include "test_eqd_queue.svh"
    `include "test_restart_build.svh"
    `include "test_restart_deadline.svh"
    `include "test_reset_replay.svh"
    `include "test_restart_slot.svh"
    `include "test_fallback_bookings.svh"
    `include "test_commit_powerup.svh"
    `include "test_frame_wrap.svh"
    `include "test_restart_fallback.svh"
    `include "test_slot_credit.svh"

    // Run one test by name
    task automatic run(string name);
      case (name)
        "smoke": test_smoke();
        "registers": test_registers();
        "load": test_load();
        "drift": test_drift();
        "stall": test_stall();
        "resets": test_resets();
        "replay_restart": test_replay_restart();
        "corners": test_corners();
        "assured": test_assured();
        "bonded": test_bonded();
        "poll": test_poll();
        "assured_all": test_assured_all();
        "fixed_credit": test_fixed_credit();
        "cycles": test_cycles();
        "service_burst": test_service_burst();
        "map_full": test_map_full();
        "coop": test_coop();
        "coop_latency": test_coop_latency();
        "coop_rate": test_coop_rate();
        "coop_window": test_coop_window();
        "coop_load": test_coop_load();
        "coop_step": test_coop_step();
        "coop_reset": test_coop_reset();
        "window_forced": test_window_forced();
        "discovery_spread": test_discovery_spread();
        "window_boundary": test_window_boundary();
        "ranging_requeue": test_ranging_requeue();
        "ranging_queue": test_ranging_queue();
        "window_assured": test_window_assured();
        "window_capacity": test_window_capacity();
        "window_sequence": test_window_sequence();
        "commit_region": test_commit_region();
        "commit_crossing": test_commit_crossing();
        "commit_profile": test_commit_profile();
        "commit_wrap": test_commit_wrap();
        "coop_margin": test_coop_margin();
        "ranging_reenable": test_ranging_reenable();
        "window_slots": test_window_slots();
        "commit_early_swap": test_commit_early_swap();
        "commit_eqd_restart": test_commit_eqd_restart();
        "map_lead": test_map_lead();
        "eqd_notice": test_eqd_notice();
        "event_order": test_event_order();
        "eqd_fronthaul": test_eqd_fronthaul();
        "restart_lastbeat": test_restart_lastbeat();
        "refund_first_sweep": test_refund_first_sweep();
        "eqd_assured": test_eqd_assured();
        "coop_sweep": test_coop_sweep();
        "fronthaul_table": test_fronthaul_table();
        "register_readback": test_register_readback();
        "eqd_queue": test_eqd_queue();
        "restart_build": test_restart_build();
        "restart_deadline": test_restart_deadline();
        "reset_replay": test_reset_replay();
        "restart_slot": test_restart_slot();
        "fallback_bookings": test_fallback_bookings();
        "commit_powerup": test_commit_powerup();
        "frame_wrap": test_frame_wrap();
        "restart_fallback": test_restart_fallback();
        "slot_credit": test_slot_credit();
        default: check(0, $sformatf("unknown test %s", name));
      endcase
    endtask

  endclass

  elw_tests tests;

  task automatic end_test();
    ending = 1;
    info($sformatf("host: %0d writes, %0d reads", u_host.writes_done, u_host.reads_done));
    for (int c = 0; c < NUM_CHANNELS; c++) env.receivers[c].report(env.sinks[c].maps_seen);
    env.measure.report();
    env.coop.report();
    info($sformatf("test %s done after %0d core cycles", test_name, core_cycle));
    $finish;
  endtask

  initial begin
    // Give both reset pins a falling edge, so the asynchronous resets act from the start
    rst_core_n = 1;
    rst_word_n = 1;
    #100;
    rst_core_n = 0;
    rst_word_n = 0;
    ending = 0;
    tick_pending = 0;
    timeline_known = 0;
    timeline_broken = 0;
    core_loud = 0;
    core_loud_ports = "";
    word_loud = 0;
    core_reset_seen = 0;
    word_reset_seen = 0;
    core_release_cycles = 0;
    word_release_cycles = 0;
    core_reset_cycles = 0;
    word_reset_cycles = 0;
    words_since_release = 0;
    checks_passed = 0;
    checks_failed = 0;
    core_cycle = 0;
    last_progress = 0;
    frame_seen = 0;
    ticks_done = 0;
    frame_starts = 0;
    replay_restarts = '{default: 0};
    restart_now = 0;
    restart_cycle = 0;
    restarts_seen = 0;
    restart_before = 0;
    num_channels = NUM_CHANNELS;

    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 300_000;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    info($sformatf("test %s, %0d channel(s), seed %0d", test_name, NUM_CHANNELS, seed));

    model = new(NUM_CHANNELS);
    env   = new;

    tests = new;
    tests.reset_both();
    tests.run(test_name);
    check(checks_passed > 0, "test made at least one check");
    end_test();
  end

  final begin
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
  end

endmodule
