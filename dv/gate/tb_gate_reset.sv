// Gate-level reset check

`timescale 1ps / 1ps

module tb_gate_reset #(
    parameter int unsigned NUM_CHANNELS = 1
);

  localparam int unsigned CORE_HIGH = 870;
  localparam int unsigned CORE_LOW = 869;
  localparam int unsigned WORD_HALF = 1286;
  localparam int unsigned START_CYCLES = 4;
  localparam int unsigned RESET_CYCLES = 20;
  localparam int unsigned CHECK_CYCLES = 2000;
  localparam int unsigned CORE_CONTROLS = 8 + 2 * NUM_CHANNELS;
  localparam int unsigned WORD_CONTROLS = 1 + 3 * NUM_CHANNELS;
  localparam int unsigned PAYLOADS = 9;

  logic clk_core;
  logic clk_word;
  logic rst_core_n;
  logic rst_word_n;

  // Inputs, every valid low and every ready high
  logic [NUM_CHANNELS-1:0] zero_channels;
  logic [NUM_CHANNELS-1:0] one_channels;
  logic [NUM_CHANNELS*64-1:0] zero_records;

  // Control outputs
  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [NUM_CHANNELS-1:0] s_report_tready;
  logic s_coop_tready;
  logic m_verdict_tvalid;
  logic [NUM_CHANNELS-1:0] m_grant_tvalid;
  logic [NUM_CHANNELS-1:0] phy_rx_reset;
  logic [NUM_CHANNELS-1:0] phy_agc_reset;
  logic [NUM_CHANNELS-1:0] phy_cdr_lock;
  logic frame_start;
  logic irq;

  // Payload outputs, reported but not counted
  logic [1:0] s_axil_bresp;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic [63:0] m_verdict_tdata;
  logic m_verdict_tlast;
  logic [NUM_CHANNELS*64-1:0] m_grant_tdata;
  logic [NUM_CHANNELS-1:0] m_grant_tlast;
  logic [31:0] word_frame;
  logic [15:0] word_count;

  logic [PAYLOADS-1:0] payload_unknown;
  logic [CORE_CONTROLS-1:0] core_controls;
  logic [WORD_CONTROLS-1:0] word_controls;
  logic [CORE_CONTROLS-1:0] core_unknown;
  logic [WORD_CONTROLS-1:0] word_unknown;
  logic checking;
  int unsigned start_unknown;
  int unsigned passed;
  int unsigned failed;

  assign zero_channels = '0;
  assign one_channels = '1;
  assign zero_records = '0;

  // Run both clocks from time zero
  initial begin
    clk_core = 1'b0;
    forever begin
      #(CORE_LOW) clk_core = 1'b1;
      #(CORE_HIGH) clk_core = 1'b0;
    end
  end

  initial begin
    clk_word = 1'b0;
    forever begin
      #(WORD_HALF) clk_word = 1'b1;
      #(WORD_HALF) clk_word = 1'b0;
    end
  end

  elw_top u_dut (
      .clk_core_i            (clk_core),
      .rst_core_ni           (rst_core_n),
      .clk_word_i            (clk_word),
      .rst_word_ni           (rst_word_n),
      .s_axil_awvalid_i      (1'b0),
      .s_axil_awready_o      (s_axil_awready),
      .s_axil_awaddr_i       (16'd0),
      .s_axil_awprot_i       (3'd0),
      .s_axil_wvalid_i       (1'b0),
      .s_axil_wready_o       (s_axil_wready),
      .s_axil_wdata_i        (32'd0),
      .s_axil_wstrb_i        (4'd0),
      .s_axil_bvalid_o       (s_axil_bvalid),
      .s_axil_bready_i       (1'b1),
      .s_axil_bresp_o        (s_axil_bresp),
      .s_axil_arvalid_i      (1'b0),
      .s_axil_arready_o      (s_axil_arready),
      .s_axil_araddr_i       (16'd0),
      .s_axil_arprot_i       (3'd0),
      .s_axil_rvalid_o       (s_axil_rvalid),
      .s_axil_rready_i       (1'b1),
      .s_axil_rdata_o        (s_axil_rdata),
      .s_axil_rresp_o        (s_axil_rresp),
      .s_report_tvalid_i     (zero_channels),
      .s_report_tready_o     (s_report_tready),
      .s_report_tdata_i      (zero_records),
      .s_report_tlast_i      (zero_channels),
      .s_coop_tvalid_i       (1'b0),
      .s_coop_tready_o       (s_coop_tready),
      .s_coop_tdata_i        (64'd0),
      .s_coop_tlast_i        (1'b0),
      .m_verdict_tvalid_o    (m_verdict_tvalid),
      .m_verdict_tready_i    (1'b1),
      .m_verdict_tdata_o     (m_verdict_tdata),
      .m_verdict_tlast_o     (m_verdict_tlast),
      .m_grant_tvalid_o      (m_grant_tvalid),
      .m_grant_tready_i      (one_channels),
      .m_grant_tdata_o       (m_grant_tdata),
      .m_grant_tlast_o       (m_grant_tlast),
      .phy_rx_reset_o        (phy_rx_reset),
      .phy_agc_reset_o       (phy_agc_reset),
      .phy_cdr_lock_o        (phy_cdr_lock),
      .phy_delimiter_i       (zero_channels),
      .pps_i                 (1'b0),
      .tod_load_valid_i      (1'b0),
      .tod_load_seconds_i    (48'd0),
      .tod_load_nanoseconds_i(30'd0),
      .tod_step_valid_i      (1'b0),
      .tod_step_ns_i         (32'd0),
      .tod_slew_valid_i      (1'b0),
      .tod_slew_ns_i         (32'd0),
      .tod_trim_valid_i      (1'b0),
      .tod_trim_i            (32'd0),
      .frame_start_o         (frame_start),
      .word_frame_o          (word_frame),
      .word_count_o          (word_count),
      .irq_o                 (irq)
  );

  assign core_controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    s_report_tready,
    s_coop_tready,
    m_verdict_tvalid,
    m_grant_tvalid,
    irq
  };
  assign word_controls = {phy_rx_reset, phy_agc_reset, phy_cdr_lock, frame_start};

  // Collect the control outputs that are ever unknown while checking
  always @(negedge clk_core) begin
    if (checking) begin
      for (int i = 0; i < CORE_CONTROLS; i++) begin
        if (core_controls[i] !== 1'b0 && core_controls[i] !== 1'b1) begin
          core_unknown[i] = 1'b1;
        end
      end
    end
  end

  always @(negedge clk_word) begin
    if (checking) begin
      for (int i = 0; i < WORD_CONTROLS; i++) begin
        if (word_controls[i] !== 1'b0 && word_controls[i] !== 1'b1) begin
          word_unknown[i] = 1'b1;
        end
      end
    end
  end

  // Note the payload outputs that are ever unknown while checking
  always @(negedge clk_core) begin
    if (checking) begin
      payload_unknown[0] |= $isunknown(s_axil_bresp);
      payload_unknown[1] |= $isunknown(s_axil_rdata);
      payload_unknown[2] |= $isunknown(s_axil_rresp);
      payload_unknown[3] |= $isunknown(m_verdict_tdata);
      payload_unknown[4] |= $isunknown(m_verdict_tlast);
      payload_unknown[5] |= $isunknown(m_grant_tdata);
      payload_unknown[6] |= $isunknown(m_grant_tlast);
    end
  end

  always @(negedge clk_word) begin
    if (checking) begin
      payload_unknown[7] |= $isunknown(word_frame);
      payload_unknown[8] |= $isunknown(word_count);
    end
  end

  // Report a payload output, which is only meaningful with its valid
  task automatic note(input string name, input logic unknown);
    if (unknown) $display("payload %s unknown after reset, not counted", name);
    else $display("payload %s known after reset, not counted", name);
  endtask

  // Count one check per control output
  task automatic count(input string name, input logic unknown);
    if (unknown) begin
      $display("FAIL %s was unknown after reset", name);
      failed++;
    end else begin
      $display("pass %s known after reset", name);
      passed++;
    end
  endtask

  // Start from X, hold both resets, release them and watch the controls
  initial begin
    passed = 0;
    failed = 0;
    checking = 1'b0;
    core_unknown = '0;
    word_unknown = '0;
    payload_unknown = '0;

    // Show that the netlist starts from X before any reset
    rst_core_n = 1'b1;
    rst_word_n = 1'b1;
    $display("gate reset: running %0d core cycles from X before any reset", START_CYCLES);
    $fflush;
    repeat (START_CYCLES) @(negedge clk_core);
    start_unknown = 0;
    for (int i = 0; i < CORE_CONTROLS; i++) start_unknown += $isunknown(core_controls[i]);
    for (int i = 0; i < WORD_CONTROLS; i++) start_unknown += $isunknown(word_controls[i]);
    if (start_unknown > 0) begin
      $display("pass netlist starts from X, %0d control outputs unknown before reset",
               start_unknown);
      passed++;
    end else begin
      $display("FAIL netlist starts from X, every control output known before reset");
      failed++;
    end

    rst_core_n = 1'b0;
    rst_word_n = 1'b0;
    $display("gate reset: holding both resets for %0d core cycles", RESET_CYCLES);
    $fflush;
    repeat (RESET_CYCLES) @(posedge clk_core);
    #1;
    rst_core_n = 1'b1;
    rst_word_n = 1'b1;
    $display("gate reset: released, checking %0d core cycles", CHECK_CYCLES);
    $fflush;
    checking = 1'b1;
    for (int quarter = 1; quarter <= 4; quarter++) begin
      repeat (CHECK_CYCLES / 4) @(posedge clk_core);
      $display("gate reset: %0d of %0d core cycles checked", quarter * CHECK_CYCLES / 4,
               CHECK_CYCLES);
      $fflush;
    end
    checking = 1'b0;

    count("s_axil_awready_o", core_unknown[CORE_CONTROLS-1]);
    count("s_axil_wready_o", core_unknown[CORE_CONTROLS-2]);
    count("s_axil_bvalid_o", core_unknown[CORE_CONTROLS-3]);
    count("s_axil_arready_o", core_unknown[CORE_CONTROLS-4]);
    count("s_axil_rvalid_o", core_unknown[CORE_CONTROLS-5]);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      count($sformatf("s_report_tready_o[%0d]", c), core_unknown[3+NUM_CHANNELS+c]);
      count($sformatf("m_grant_tvalid_o[%0d]", c), core_unknown[1+c]);
      count($sformatf("phy_rx_reset_o[%0d]", c), word_unknown[1+2*NUM_CHANNELS+c]);
      count($sformatf("phy_agc_reset_o[%0d]", c), word_unknown[1+NUM_CHANNELS+c]);
      count($sformatf("phy_cdr_lock_o[%0d]", c), word_unknown[1+c]);
    end
    count("s_coop_tready_o", core_unknown[2+NUM_CHANNELS]);
    count("m_verdict_tvalid_o", core_unknown[1+NUM_CHANNELS]);
    count("irq_o", core_unknown[0]);
    count("frame_start_o", word_unknown[0]);
    note("s_axil_bresp_o", payload_unknown[0]);
    note("s_axil_rdata_o", payload_unknown[1]);
    note("s_axil_rresp_o", payload_unknown[2]);
    note("m_verdict_tdata_o", payload_unknown[3]);
    note("m_verdict_tlast_o", payload_unknown[4]);
    note("m_grant_tdata_o", payload_unknown[5]);
    note("m_grant_tlast_o", payload_unknown[6]);
    note("word_frame_o", payload_unknown[7]);
    note("word_count_o", payload_unknown[8]);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
