// Register block

module elw_regs
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [15:0] s_axil_awaddr_i,
    input  logic [ 2:0] s_axil_awprot_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    output logic [ 1:0] s_axil_bresp_o,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    input  logic [15:0] s_axil_araddr_i,
    input  logic [ 2:0] s_axil_arprot_i,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,

    // Time base
    input logic      frame_tick_i,
    input frame_t    tick_frame_i,
    input snapshot_t snapshot_i,
    input logic      word_up_i,
    input logic      timeline_restart_i,

    // Configuration and shadowed tables
    output config_t        config_o,
    output config_t        config_shadow_o,
    output onu_entry_t     onu_active_o    [    NUM_ONUS],
    output onu_entry_t     onu_shadow_o    [    NUM_ONUS],
    output profile_entry_t profile_active_o[NUM_PROFILES],
    output profile_entry_t profile_shadow_o[NUM_PROFILES],

    // Commit and frame schedule
    output frame_t                           rx_frame_o,
    output logic                             check_start_o,
    input  logic           [CHECK_PORTS-1:0] check_done_i,
    input  commit_status_e                   check_status_i[CHECK_PORTS],
    output logic                             commit_swap_o,
    output logic                             build_start_o,
    output frame_t                           build_frame_o,

    // Directed ranging
    output logic ranging_request_o,
    output onu_t ranging_onu_o,
    output logic ranging_channel_o,

    // Host table bus
    output table_req_t table_req_o,
    input  table_rsp_t table_rsp_i[TABLE_PORTS],

    // Events
    output event_t event_o
);

  `include "elw_assert.svh"

  localparam logic [31:0] BLOCK_ID = 32'h454C_5744;
  localparam logic [7:0] BLOCK_VERSION = 8'd1;
  localparam int unsigned PORT_W = $clog2(TABLE_PORTS);
  localparam int unsigned DEADLINE_MIN = 1000;
  localparam int unsigned DEADLINE_MAX = 70000;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Register offsets
  localparam logic [7:0] OFFSET_ID = 8'h00;
  localparam logic [7:0] OFFSET_BUILD = 8'h04;
  localparam logic [7:0] OFFSET_CONTROL = 8'h08;
  localparam logic [7:0] OFFSET_STATUS = 8'h0C;
  localparam logic [7:0] OFFSET_MAP_LEAD = 8'h10;
  localparam logic [7:0] OFFSET_MAP_DEADLINE = 8'h14;
  localparam logic [7:0] OFFSET_DRIFT_MARGIN = 8'h18;
  localparam logic [7:0] OFFSET_QUANTUM = 8'h1C;
  localparam logic [7:0] OFFSET_ROUND_LIMIT = 8'h20;
  localparam logic [7:0] OFFSET_AGE_LIMIT = 8'h24;
  localparam logic [7:0] OFFSET_FILTER_COUNT = 8'h28;
  localparam logic [7:0] OFFSET_FRONTHAUL_MARGIN = 8'h2C;
  localparam logic [7:0] OFFSET_REPORT_POLL = 8'h30;
  localparam logic [7:0] OFFSET_DISCOVERY = 8'h34;
  localparam logic [7:0] OFFSET_DISCOVERY_WINDOW = 8'h38;
  localparam logic [7:0] OFFSET_RANGING = 8'h3C;
  localparam logic [7:0] OFFSET_COMMIT = 8'h40;
  localparam logic [7:0] OFFSET_COMMIT_STATUS = 8'h44;
  localparam logic [7:0] OFFSET_FRAME = 8'h48;
  localparam logic [7:0] OFFSET_NEXT_FRAME = 8'h4C;
  localparam logic [7:0] OFFSET_IRQ_STATUS = 8'h50;
  localparam logic [7:0] OFFSET_IRQ_MASK = 8'h54;
  localparam logic [7:0] OFFSET_EVENT_LO = 8'h58;
  localparam logic [7:0] OFFSET_EVENT_HI = 8'h5C;
  localparam logic [7:0] OFFSET_EVENT_STATUS = 8'h60;
  localparam logic [7:0] OFFSET_TOD_SECONDS_LO = 8'h70;
  localparam logic [7:0] OFFSET_TOD_SECONDS_HI = 8'h74;
  localparam logic [7:0] OFFSET_TOD_NANOSECONDS = 8'h78;
  localparam logic [7:0] OFFSET_TOD_FRAME = 8'h7C;
  localparam logic [7:0] OFFSET_PPS_SECONDS_LO = 8'h80;
  localparam logic [7:0] OFFSET_PPS_SECONDS_HI = 8'h84;
  localparam logic [7:0] OFFSET_PPS_NANOSECONDS = 8'h88;
  localparam logic [7:0] OFFSET_PPS_COUNT = 8'h8C;

  localparam config_t CONFIG_RESET = '{
      enable: 1'b0,
      map_lead: LEAD_W'(4),
      map_deadline: DEADLINE_W'(60000),
      drift_margin: MARGIN_W'(1),
      quantum: QUANTUM_W'(64),
      round_limit: 4'd4,
      age_limit: '0,
      filter_count: FILTER_W'(4),
      fronthaul_margin: '0,
      report_interval: '0,
      report_grant_words: '0,
      discovery_enable: 1'b0,
      discovery_period: '0,
      discovery_offset: '0,
      discovery_length: '0,
      max_deferral: '0
  };

  typedef enum logic [2:0] {
    TARGET_UNMAPPED,
    TARGET_REGISTER,
    TARGET_PROFILE,
    TARGET_ONU,
    TARGET_TABLE
  } target_e;

  // Front end access
  logic                                      access_valid;
  logic                                      access_write;
  logic           [                    15:0] access_addr;
  logic           [                    31:0] access_wdata;
  logic                                      access_full_strobe;
  logic                                      access_done;
  logic           [                     1:0] access_resp;
  logic           [                    31:0] access_rdata;

  // Decode
  target_e                                   target;
  logic           [                     7:0] register_offset;
  table_e                                    table_id;
  logic                                      table_channel;
  logic           [                     9:0] table_index;
  logic           [                     1:0] table_word;
  logic           [              PORT_W-1:0] table_port;
  logic                                      table_read_only;
  logic                                      table_shadowed;
  logic           [$clog2(NUM_PROFILES)-1:0] profile_index;
  logic                                      profile_word;
  onu_t                                      onu_index;

  // Execution
  logic                                      local_access;
  logic                                      write_allowed;
  logic                                      register_write;
  logic                                      register_read;
  logic                                      register_refused;
  logic           [                    31:0] register_rdata;
  logic                                      lead_refused;
  logic                                      profile_write;
  logic                                      onu_write;
  logic           [                    31:0] profile_rdata;
  logic           [                    31:0] onu_rdata;
  logic                                      table_issue;
  table_req_t                                table_request;
  logic                                      table_busy;
  logic                                      table_done;
  logic                                      table_ok;
  logic           [                    31:0] table_rdata;

  // Registers
  config_t                                   config_written_q;
  config_t                                   config_q;
  logic                                      lead_refused_q;
  logic                                      lead_event_q;
  logic                                      ranging_request_q;
  onu_t                                      ranging_onu_q;
  logic                                      ranging_channel_q;
  logic           [              SEC_W-33:0] tod_seconds_high_q;
  logic           [                NS_W-1:0] tod_nanoseconds_q;
  logic                                      tod_valid_q;
  frame_t                                    tod_frame_q;
  logic           [              SEC_W-33:0] pps_seconds_high_q;
  logic           [                NS_W-1:0] pps_nanoseconds_q;
  logic           [                     7:0] pps_count_q;
  event_t                                    event_q;

  // Sequencer
  logic                                      commit_request;
  logic                                      commit_pending;
  commit_status_e                            commit_status;
  logic                                      commit_swap;
  event_t                                    commit_event;
  logic                                      profile_fail;
  frame_t                                    rx_frame;
  frame_t                                    next_frame;

  logic                                      unused_inputs;

  assign unused_inputs = ^{
    s_axil_awprot_i,
    s_axil_arprot_i,
    access_addr[1:0],
    snapshot_i.step_count,
    snapshot_i.word,
    snapshot_i.trim
  };

  // ---------------------------------------------------------------------------
  // AXI4-Lite front end
  // ---------------------------------------------------------------------------

  elw_regs_axi u_axi (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .s_axil_awvalid_i    (s_axil_awvalid_i),
      .s_axil_awready_o    (s_axil_awready_o),
      .s_axil_awaddr_i     (s_axil_awaddr_i),
      .s_axil_wvalid_i     (s_axil_wvalid_i),
      .s_axil_wready_o     (s_axil_wready_o),
      .s_axil_wdata_i      (s_axil_wdata_i),
      .s_axil_wstrb_i      (s_axil_wstrb_i),
      .s_axil_bvalid_o     (s_axil_bvalid_o),
      .s_axil_bready_i     (s_axil_bready_i),
      .s_axil_bresp_o      (s_axil_bresp_o),
      .s_axil_arvalid_i    (s_axil_arvalid_i),
      .s_axil_arready_o    (s_axil_arready_o),
      .s_axil_araddr_i     (s_axil_araddr_i),
      .s_axil_rvalid_o     (s_axil_rvalid_o),
      .s_axil_rready_i     (s_axil_rready_i),
      .s_axil_rdata_o      (s_axil_rdata_o),
      .s_axil_rresp_o      (s_axil_rresp_o),
      .access_valid_o      (access_valid),
      .access_write_o      (access_write),
      .access_addr_o       (access_addr),
      .access_wdata_o      (access_wdata),
      .access_full_strobe_o(access_full_strobe),
      .access_done_i       (access_done),
      .access_resp_i       (access_resp),
      .access_rdata_i      (access_rdata)
  );

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  assign register_offset = {access_addr[7:2], 2'b00};
  assign profile_index = access_addr[4:3];
  assign profile_word = access_addr[2];
  assign onu_index = access_addr[9:2];

  always_comb begin
    target = TARGET_UNMAPPED;
    table_id = TBL_EVENT;
    table_channel = 1'b0;
    table_index = '0;
    table_word = '0;
    table_port = PORT_W'(TPORT_EVT);
    table_read_only = 1'b0;
    table_shadowed = 1'b0;

    unique case (access_addr[15:12])
      // Control, status and event registers
      4'h0: begin
        if (access_addr[11:8] == 4'h0) begin
          case (register_offset)
            OFFSET_ID, OFFSET_BUILD, OFFSET_CONTROL, OFFSET_STATUS, OFFSET_MAP_LEAD,
            OFFSET_MAP_DEADLINE, OFFSET_DRIFT_MARGIN, OFFSET_QUANTUM, OFFSET_ROUND_LIMIT,
            OFFSET_AGE_LIMIT, OFFSET_FILTER_COUNT, OFFSET_FRONTHAUL_MARGIN, OFFSET_REPORT_POLL,
            OFFSET_DISCOVERY, OFFSET_DISCOVERY_WINDOW, OFFSET_RANGING, OFFSET_COMMIT,
            OFFSET_COMMIT_STATUS, OFFSET_FRAME, OFFSET_NEXT_FRAME, OFFSET_TOD_SECONDS_LO,
            OFFSET_TOD_SECONDS_HI, OFFSET_TOD_NANOSECONDS, OFFSET_TOD_FRAME,
            OFFSET_PPS_SECONDS_LO, OFFSET_PPS_SECONDS_HI, OFFSET_PPS_NANOSECONDS,
            OFFSET_PPS_COUNT: begin
              target = TARGET_REGISTER;
            end
            OFFSET_EVENT_LO: begin
              target = TARGET_TABLE;
              table_read_only = 1'b1;
            end
            OFFSET_EVENT_HI: begin
              target = TARGET_TABLE;
              table_word = 2'd1;
              table_read_only = 1'b1;
            end
            OFFSET_EVENT_STATUS: begin
              target = TARGET_TABLE;
              table_word = 2'd2;
              table_read_only = 1'b1;
            end
            OFFSET_IRQ_STATUS, OFFSET_IRQ_MASK: begin
              target = TARGET_TABLE;
              table_index = 10'd1;
              table_word = {1'b0, access_addr[2]};
            end
            default: begin
              target = TARGET_UNMAPPED;
            end
          endcase
        end
      end

      // Profile table and report counters
      4'h1: begin
        if (access_addr[11:5] == 7'h00) begin
          target = TARGET_PROFILE;
        end else if (access_addr[11:5] == 7'h08) begin
          target = TARGET_TABLE;
          table_id = TBL_COUNTERS;
          table_index = 10'(access_addr[4:2]);
          table_port = PORT_W'(TPORT_RPT);
          table_read_only = 1'b1;
        end else if (access_addr[11:10] == 2'd1) begin
          target = TARGET_TABLE;
          table_id = TBL_FRONTHAUL;
          table_index = 10'(access_addr[9:4]);
          table_word = access_addr[3:2];
          table_port = PORT_W'(TPORT_CTS);
          table_read_only = 1'b1;
        end
      end

      // ONU table and ONU statistics
      4'h2: begin
        if (access_addr[11:10] == 2'd0) begin
          target = TARGET_ONU;
        end else if (access_addr[11:10] == 2'd1 || access_addr[11:10] == 2'd2) begin
          target = TARGET_TABLE;
          table_id = TBL_ONU_STATS;
          table_index = 10'({access_addr[11], access_addr[9:2]});
          table_read_only = 1'b1;
        end
      end

      // Periodic and EqD tables per channel
      4'h3: begin
        target = TARGET_TABLE;
        table_channel = access_addr[10];
        if (!access_addr[11]) begin
          table_id = TBL_PERIODIC;
          table_index = 10'(access_addr[9:3]);
          table_word = {1'b0, access_addr[2]};
          table_port = PORT_W'(TPORT_PLC) + PORT_W'(access_addr[10]);
          table_shadowed = 1'b1;
        end else begin
          table_id = TBL_EQD;
          table_index = 10'(access_addr[9:2]);
          table_port = PORT_W'(TPORT_RNG) + PORT_W'(access_addr[10]);
        end
        if (access_addr[10] && NUM_CHANNELS == 1) begin
          target = TARGET_UNMAPPED;
        end
      end

      // Queue statistics
      4'h4, 4'h5, 4'h6, 4'h7: begin
        target = TARGET_TABLE;
        table_id = TBL_QUEUE_STATS;
        table_index = access_addr[13:4];
        table_word = access_addr[3:2];
        table_read_only = 1'b1;
      end

      // Service table
      4'h8, 4'h9, 4'hA, 4'hB: begin
        target = TARGET_TABLE;
        table_id = TBL_SERVICE;
        table_index = access_addr[13:4];
        table_word = access_addr[3:2];
        table_port = PORT_W'(TPORT_SLA);
        table_shadowed = 1'b1;
      end

      // Queue state
      4'hC, 4'hD, 4'hE, 4'hF: begin
        target = TARGET_TABLE;
        table_id = TBL_QUEUE_STATE;
        table_index = access_addr[13:4];
        table_word = access_addr[3:2];
        table_port = PORT_W'(TPORT_RPT);
        table_read_only = 1'b1;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------

  assign local_access = access_valid && !table_busy;
  assign write_allowed = local_access && access_write && access_full_strobe;
  assign register_write = write_allowed && (target == TARGET_REGISTER) && !register_refused;
  assign register_read = local_access && !access_write && (target == TARGET_REGISTER);
  assign profile_write = write_allowed && (target == TARGET_PROFILE) && !commit_pending;
  assign onu_write = write_allowed && (target == TARGET_ONU) && !commit_pending;

  // Refuse read-only targets, values out of range and shadow writes while pending
  always_comb begin
    register_refused = 1'b0;
    lead_refused = 1'b0;
    case (register_offset)
      OFFSET_CONTROL, OFFSET_QUANTUM, OFFSET_AGE_LIMIT, OFFSET_FRONTHAUL_MARGIN,
      OFFSET_REPORT_POLL, OFFSET_RANGING: begin
        register_refused = 1'b0;
      end
      OFFSET_MAP_DEADLINE: begin
        register_refused = (access_wdata[DEADLINE_W-1:0] < DEADLINE_W'(DEADLINE_MIN)) ||
            (access_wdata[DEADLINE_W-1:0] > DEADLINE_W'(DEADLINE_MAX));
      end
      OFFSET_MAP_LEAD: begin
        lead_refused = config_written_q.enable;
        register_refused = config_written_q.enable ||
            (access_wdata[LEAD_W-1:0] < LEAD_W'(MIN_LEAD)) ||
            (access_wdata[LEAD_W-1:0] > LEAD_W'(MAX_LEAD));
      end
      OFFSET_DRIFT_MARGIN: begin
        register_refused = (access_wdata[MARGIN_W-1:0] == '0);
      end
      OFFSET_ROUND_LIMIT: begin
        register_refused = (access_wdata[3:0] == '0) || (access_wdata[3:0] > 4'(MAX_ROUNDS));
      end
      OFFSET_FILTER_COUNT: begin
        register_refused = (access_wdata[FILTER_W-1:0] == '0);
      end
      OFFSET_DISCOVERY, OFFSET_DISCOVERY_WINDOW: begin
        register_refused = commit_pending;
      end
      OFFSET_COMMIT: begin
        register_refused = access_wdata[0] && commit_pending;
      end
      default: begin
        register_refused = 1'b1;
      end
    endcase
  end

  assign commit_request = register_write && (register_offset == OFFSET_COMMIT) && access_wdata[0];

  // Store host values
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_written_q <= CONFIG_RESET;
    end else if (register_write) begin
      case (register_offset)
        OFFSET_CONTROL: begin
          config_written_q.enable <= access_wdata[0];
        end
        OFFSET_MAP_LEAD: begin
          config_written_q.map_lead <= access_wdata[LEAD_W-1:0];
        end
        OFFSET_MAP_DEADLINE: begin
          config_written_q.map_deadline <= access_wdata[DEADLINE_W-1:0];
        end
        OFFSET_DRIFT_MARGIN: begin
          config_written_q.drift_margin <= access_wdata[MARGIN_W-1:0];
        end
        OFFSET_QUANTUM: begin
          config_written_q.quantum <= access_wdata[QUANTUM_W-1:0];
        end
        OFFSET_ROUND_LIMIT: begin
          config_written_q.round_limit <= access_wdata[3:0];
        end
        OFFSET_AGE_LIMIT: begin
          config_written_q.age_limit <= access_wdata[AGE_W-1:0];
        end
        OFFSET_FILTER_COUNT: begin
          config_written_q.filter_count <= access_wdata[FILTER_W-1:0];
        end
        OFFSET_FRONTHAUL_MARGIN: begin
          config_written_q.fronthaul_margin <= access_wdata[WORD_W-1:0];
        end
        OFFSET_REPORT_POLL: begin
          config_written_q.report_interval <= access_wdata[7:0];
          config_written_q.report_grant_words <= access_wdata[31:16];
        end
        OFFSET_DISCOVERY: begin
          config_written_q.discovery_enable <= access_wdata[0];
          config_written_q.discovery_period <= access_wdata[15:8];
          config_written_q.max_deferral <= access_wdata[18:16];
        end
        OFFSET_DISCOVERY_WINDOW: begin
          config_written_q.discovery_offset <= access_wdata[15:0];
          config_written_q.discovery_length <= access_wdata[31:16];
        end
        default: begin
        end
      endcase
    end
  end

  // Flag a refused lead until STATUS is read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_refused_q <= 1'b0;
    end else if (write_allowed && (target == TARGET_REGISTER) && lead_refused) begin
      lead_refused_q <= 1'b1;
    end else if (register_read && (register_offset == OFFSET_STATUS)) begin
      lead_refused_q <= 1'b0;
    end
  end

  // Pulse a ranging request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ranging_request_q <= 1'b0;
      ranging_onu_q <= '0;
      ranging_channel_q <= 1'b0;
    end else begin
      ranging_request_q <= register_write && (register_offset == OFFSET_RANGING);
      if (register_write && (register_offset == OFFSET_RANGING)) begin
        ranging_onu_q <= access_wdata[ONU_W-1:0];
        ranging_channel_q <= access_wdata[8];
      end
    end
  end

  assign ranging_request_o = ranging_request_q;
  assign ranging_onu_o = ranging_onu_q;
  assign ranging_channel_o = ranging_channel_q;

  // Latch a time group on its low word read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tod_seconds_high_q <= '0;
      tod_nanoseconds_q <= '0;
      tod_valid_q <= 1'b0;
      tod_frame_q <= '0;
      pps_seconds_high_q <= '0;
      pps_nanoseconds_q <= '0;
      pps_count_q <= '0;
    end else begin
      if (register_read && (register_offset == OFFSET_TOD_SECONDS_LO)) begin
        tod_seconds_high_q <= snapshot_i.seconds[SEC_W-1:32];
        tod_nanoseconds_q <= snapshot_i.nanoseconds;
        tod_valid_q <= snapshot_i.valid;
        tod_frame_q <= snapshot_i.frame;
      end
      if (register_read && (register_offset == OFFSET_PPS_SECONDS_LO)) begin
        pps_seconds_high_q <= snapshot_i.pps_seconds[SEC_W-1:32];
        pps_nanoseconds_q <= snapshot_i.pps_nanoseconds;
        pps_count_q <= snapshot_i.pps_count;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register reads
  // ---------------------------------------------------------------------------

  always_comb begin
    register_rdata = '0;
    case (register_offset)
      OFFSET_ID: register_rdata = BLOCK_ID;
      OFFSET_BUILD: register_rdata = {16'd0, BLOCK_VERSION, 6'd0, 2'(NUM_CHANNELS)};
      OFFSET_CONTROL: register_rdata = 32'(config_written_q.enable);
      OFFSET_STATUS: begin
        register_rdata = 32'({
          lead_refused_q, commit_pending, snapshot_i.valid, word_up_i, config_q.enable
        });
      end
      OFFSET_MAP_LEAD: register_rdata = 32'(config_written_q.map_lead);
      OFFSET_MAP_DEADLINE: register_rdata = 32'(config_written_q.map_deadline);
      OFFSET_DRIFT_MARGIN: register_rdata = 32'(config_written_q.drift_margin);
      OFFSET_QUANTUM: register_rdata = 32'(config_written_q.quantum);
      OFFSET_ROUND_LIMIT: register_rdata = 32'(config_written_q.round_limit);
      OFFSET_AGE_LIMIT: register_rdata = 32'(config_written_q.age_limit);
      OFFSET_FILTER_COUNT: register_rdata = 32'(config_written_q.filter_count);
      OFFSET_FRONTHAUL_MARGIN: register_rdata = 32'(config_written_q.fronthaul_margin);
      OFFSET_REPORT_POLL: begin
        register_rdata = {
          config_written_q.report_grant_words, 8'd0, config_written_q.report_interval
        };
      end
      OFFSET_DISCOVERY: begin
        register_rdata = {
          13'd0,
          config_written_q.max_deferral,
          config_written_q.discovery_period,
          7'd0,
          config_written_q.discovery_enable
        };
      end
      OFFSET_DISCOVERY_WINDOW: begin
        register_rdata = {config_written_q.discovery_length, config_written_q.discovery_offset};
      end
      OFFSET_COMMIT_STATUS: register_rdata = 32'(commit_status);
      OFFSET_FRAME: register_rdata = rx_frame;
      OFFSET_NEXT_FRAME: register_rdata = next_frame;
      OFFSET_TOD_SECONDS_LO: register_rdata = snapshot_i.seconds[31:0];
      OFFSET_TOD_SECONDS_HI: register_rdata = 32'(tod_seconds_high_q);
      OFFSET_TOD_NANOSECONDS: register_rdata = {tod_valid_q, 1'b0, tod_nanoseconds_q};
      OFFSET_TOD_FRAME: register_rdata = tod_frame_q;
      OFFSET_PPS_SECONDS_LO: register_rdata = snapshot_i.pps_seconds[31:0];
      OFFSET_PPS_SECONDS_HI: register_rdata = 32'(pps_seconds_high_q);
      OFFSET_PPS_NANOSECONDS: register_rdata = 32'(pps_nanoseconds_q);
      OFFSET_PPS_COUNT: register_rdata = 32'(pps_count_q);
      default: register_rdata = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Shadowed tables
  // ---------------------------------------------------------------------------

  elw_regs_tables u_tables (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .profile_write_i (profile_write),
      .profile_index_i (profile_index),
      .profile_word_i  (profile_word),
      .profile_rdata_o (profile_rdata),
      .onu_write_i     (onu_write),
      .onu_index_i     (onu_index),
      .onu_rdata_o     (onu_rdata),
      .wdata_i         (access_wdata),
      .commit_swap_i   (commit_swap),
      .profile_fail_o  (profile_fail),
      .onu_active_o    (onu_active_o),
      .onu_shadow_o    (onu_shadow_o),
      .profile_active_o(profile_active_o),
      .profile_shadow_o(profile_shadow_o)
  );

  // ---------------------------------------------------------------------------
  // Active configuration
  // ---------------------------------------------------------------------------

  // Take direct fields at the tick, shadowed fields at the swap and the lead while stopped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_q <= CONFIG_RESET;
    end else begin
      if (frame_tick_i) begin
        config_q.enable <= config_written_q.enable;
        config_q.map_deadline <= config_written_q.map_deadline;
        config_q.drift_margin <= config_written_q.drift_margin;
        config_q.quantum <= config_written_q.quantum;
        config_q.round_limit <= config_written_q.round_limit;
        config_q.age_limit <= config_written_q.age_limit;
        config_q.filter_count <= config_written_q.filter_count;
        config_q.fronthaul_margin <= config_written_q.fronthaul_margin;
        config_q.report_interval <= config_written_q.report_interval;
        config_q.report_grant_words <= config_written_q.report_grant_words;
      end
      if (!config_q.enable) begin
        config_q.map_lead <= config_written_q.map_lead;
      end
      if (commit_swap) begin
        config_q.discovery_enable <= config_written_q.discovery_enable;
        config_q.discovery_period <= config_written_q.discovery_period;
        config_q.max_deferral <= config_written_q.max_deferral;
        config_q.discovery_offset <= config_written_q.discovery_offset;
        config_q.discovery_length <= config_written_q.discovery_length;
      end
    end
  end

  assign config_o = config_q;
  assign config_shadow_o = config_written_q;

  // ---------------------------------------------------------------------------
  // Host table bus
  // ---------------------------------------------------------------------------

  assign table_issue = local_access && (target == TARGET_TABLE) &&
      (!access_write || (access_full_strobe && !table_read_only &&
                         !(table_shadowed && commit_pending)));

  always_comb begin
    table_request = '0;
    table_request.write = access_write;
    table_request.table_id = table_id;
    table_request.channel = table_channel;
    table_request.index = table_index;
    table_request.word = table_word;
    table_request.wdata = access_wdata;
  end

  elw_regs_bus u_bus (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .issue_i    (table_issue),
      .request_i  (table_request),
      .port_i     (table_port),
      .busy_o     (table_busy),
      .done_o     (table_done),
      .ok_o       (table_ok),
      .rdata_o    (table_rdata),
      .table_req_o(table_req_o),
      .table_rsp_i(table_rsp_i)
  );

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  always_comb begin
    access_done  = 1'b0;
    access_resp  = RESP_OKAY;
    access_rdata = '0;
    if (table_busy) begin
      access_done  = table_done;
      access_resp  = table_ok ? RESP_OKAY : RESP_SLVERR;
      access_rdata = (table_ok && !access_write) ? table_rdata : '0;
    end else if (access_valid) begin
      access_done = !table_issue;
      case (target)
        TARGET_REGISTER: begin
          if (access_write) begin
            access_resp = (access_full_strobe && !register_refused) ? RESP_OKAY : RESP_SLVERR;
          end else begin
            access_rdata = register_rdata;
          end
        end
        TARGET_PROFILE: begin
          if (access_write) begin
            access_resp = profile_write ? RESP_OKAY : RESP_SLVERR;
          end else begin
            access_rdata = profile_rdata;
          end
        end
        TARGET_ONU: begin
          if (access_write) begin
            access_resp = onu_write ? RESP_OKAY : RESP_SLVERR;
          end else begin
            access_rdata = onu_rdata;
          end
        end
        TARGET_TABLE: begin
          access_resp = RESP_SLVERR;
        end
        default: begin
          access_resp = RESP_DECERR;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Commit and frame sequencer
  // ---------------------------------------------------------------------------

  elw_regs_seq u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .frame_tick_i      (frame_tick_i),
      .tick_frame_i      (tick_frame_i),
      .word_up_i         (word_up_i),
      .timeline_restart_i(timeline_restart_i),
      .enable_i          (config_written_q.enable),
      .lead_i            (config_q.map_lead),
      .commit_request_i  (commit_request),
      .profile_fail_i    (profile_fail),
      .check_start_o     (check_start_o),
      .check_done_i      (check_done_i),
      .check_status_i    (check_status_i),
      .commit_pending_o  (commit_pending),
      .commit_status_o   (commit_status),
      .commit_swap_o     (commit_swap),
      .commit_event_o    (commit_event),
      .rx_frame_o        (rx_frame),
      .build_start_o     (build_start_o),
      .build_frame_o     (build_frame_o),
      .next_frame_o      (next_frame)
  );

  assign commit_swap_o = commit_swap;
  assign rx_frame_o = rx_frame;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  // Hold a lead refusal for one cycle when a commit event takes the bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_event_q <= 1'b0;
      event_q <= '0;
    end else begin
      event_q <= '0;
      if (commit_event.valid) begin
        event_q <= commit_event;
      end else if (lead_event_q) begin
        event_q.valid <= 1'b1;
        event_q.event_type <= EVT_LEAD_REFUSED;
        event_q.frame <= rframe_t'(rx_frame);
      end

      if (write_allowed && (target == TARGET_REGISTER) && lead_refused) begin
        lead_event_q <= 1'b1;
      end else if (!commit_event.valid) begin
        lead_event_q <= 1'b0;
      end
    end
  end

  assign event_o = event_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  logic lead_ok;
  logic active_lead_ok;
  logic rounds_ok;
  logic deadline_ok;

  assign lead_ok = (config_written_q.map_lead >= LEAD_W'(MIN_LEAD)) &&
      (config_written_q.map_lead <= LEAD_W'(MAX_LEAD));
  assign active_lead_ok = (config_q.map_lead >= LEAD_W'(MIN_LEAD)) &&
      (config_q.map_lead <= LEAD_W'(MAX_LEAD));
  assign rounds_ok = (config_written_q.round_limit != '0) &&
      (config_written_q.round_limit <= 4'(MAX_ROUNDS));
  assign deadline_ok = (config_written_q.map_deadline >= DEADLINE_W'(DEADLINE_MIN)) &&
      (config_written_q.map_deadline <= DEADLINE_W'(DEADLINE_MAX));

  `ELW_ASSERT_F(lead_in_range, clk_i, rst_ni, lead_ok)
  `ELW_ASSERT_F(active_lead_in_range, clk_i, rst_ni, active_lead_ok)
  `ELW_ASSERT_F(rounds_in_range, clk_i, rst_ni, rounds_ok)
  `ELW_ASSERT_F(deadline_in_range, clk_i, rst_ni, deadline_ok)
  `ELW_ASSERT_F(margin_in_range, clk_i, rst_ni, config_written_q.drift_margin != '0)
  `ELW_ASSERT_F(filter_in_range, clk_i, rst_ni, config_written_q.filter_count != '0)
  `ELW_ASSERT(one_access_path, clk_i, rst_ni, table_issue |-> !access_done)
  `ELW_ASSERT(ranging_pulse, clk_i, rst_ni, ranging_request_o |=> !ranging_request_o)
  `ELW_ASSERT_KNOWN(event_known, clk_i, rst_ni, event_o.valid)

endmodule
