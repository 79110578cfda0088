// Gate-level reset check

`timescale 1ps / 1ps

module tb_gate_reset #(
    parameter int unsigned NUM_CHANNELS = 1
);

  localparam int unsigned CORE_HIGH = 870;
  localparam int unsigned CORE_LOW = 869;
  localparam int unsigned WORD_HALF = 1286;
  localparam int unsigned RESET_CYCLES = 20;
  localparam int unsigned CHECK_CYCLES = 2000;
  localparam int unsigned CORE_CONTROLS = 8 + 2 * NUM_CHANNELS;
  localparam int unsigned WORD_CONTROLS = 1 + 3 * NUM_CHANNELS;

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

  // Payload outputs, left unchecked
  logic [1:0] s_axil_bresp;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic [63:0] m_verdict_tdata;
  logic m_verdict_tlast;
  logic [NUM_CHANNELS*64-1:0] m_grant_tdata;
  logic [NUM_CHANNELS-1:0] m_grant_tlast;
  logic [31:0] word_frame;
  logic [15:0] word_count;

  logic [CORE_CONTROLS-1:0] core_controls;
  logic [WORD_CONTROLS-1:0] word_controls;
  logic [CORE_CONTROLS-1:0] core_unknown;
  logic [WORD_CONTROLS-1:0] word_unknown;
  logic checking;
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
    rst_core_n = 1'b0;
    rst_word_n = 1'b0;
    $display("gate reset: holding both resets for %0d core cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk_core);
    #1;
    rst_core_n = 1'b1;
    rst_word_n = 1'b1;
    $display("gate reset: released, checking %0d core cycles", CHECK_CYCLES);
    checking = 1'b1;
    repeat (CHECK_CYCLES) @(posedge clk_core);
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
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
