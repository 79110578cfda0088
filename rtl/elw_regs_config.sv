// Host registers

module elw_regs_config
  import elw_pkg::*;
  import elw_regs_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Register access
    input  logic        write_i,
    input  logic        read_i,
    input  logic [ 7:0] register_offset_i,
    input  logic [31:0] access_wdata_i,
    output logic        register_refused_o,
    output logic        lead_refusal_o,
    output logic        commit_request_o,
    output logic [31:0] register_rdata_o,

    // Status sources
    input snapshot_t      snapshot_i,
    input logic           word_up_i,
    input logic           frame_tick_i,
    input logic           commit_swap_i,
    input logic           commit_pending_i,
    input commit_status_e commit_status_i,
    input frame_t         rx_frame_i,
    input frame_t         next_frame_i,
    input frame_t         commit_frame_i,

    // Quiet window counters
    input logic [15:0] window_deferred_i[NUM_CHANNELS],
    input logic [15:0] window_forced_i  [NUM_CHANNELS],
    input logic [15:0] items_suspended_i[NUM_CHANNELS],

    // Configuration
    output config_t config_o,
    output config_t config_written_o,

    // Directed ranging
    input  logic [NUM_CHANNELS-1:0] ranging_full_i,
    output logic                    ranging_wait_o,
    output logic                    ranging_request_o,
    output onu_t                    ranging_onu_o,
    output logic                    ranging_channel_o
);

  `include "elw_assert.svh"

  localparam int unsigned SETTLE_W = $clog2(RANGING_SETTLE + 1);

  logic                   register_write;
  logic                   register_refused;
  logic                   lead_refused;
  logic    [        31:0] register_rdata;

  config_t                config_written_q;
  config_t                config_q;
  logic                   lead_refused_q;
  logic    [        31:0] deferred_word;
  logic    [        31:0] forced_word;
  logic    [        31:0] suspended_word;

  logic                   ranging_full;
  logic                   ranging_wait;
  logic                   ranging_write;
  logic                   request_full;
  logic    [SETTLE_W-1:0] ranging_settle_q   [NUM_CHANNELS];
  logic                   ranging_request_q;
  onu_t                   ranging_onu_q;
  logic                   ranging_channel_q;

  logic    [  SEC_W-33:0] tod_seconds_high_q;
  logic    [    NS_W-1:0] tod_nanoseconds_q;
  logic                   tod_valid_q;
  frame_t                 tod_frame_q;
  logic    [  SEC_W-33:0] pps_seconds_high_q;
  logic    [    NS_W-1:0] pps_nanoseconds_q;
  logic    [         7:0] pps_count_q;

  logic                   unused_inputs;

  assign unused_inputs = ^{snapshot_i.step_count, snapshot_i.word, snapshot_i.trim};

  assign register_write = write_i && !register_refused;
  assign register_refused_o = register_refused;
  assign lead_refusal_o = write_i && lead_refused;

  // Look up the full flag and the settle time of the written channel
  always_comb begin
    ranging_full = 1'b1;
    ranging_wait = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (access_wdata_i[8] == 1'(c)) begin
        ranging_full = ranging_full_i[c];
        ranging_wait = (ranging_settle_q[c] != '0);
      end
    end
  end

  assign ranging_wait_o = (register_offset_i == OFFSET_RANGING) && ranging_wait;

  // Refuse read-only targets, values out of range and shadow writes while pending
  always_comb begin
    register_refused = 1'b0;
    lead_refused = 1'b0;
    case (register_offset_i)
      OFFSET_CONTROL, OFFSET_QUANTUM, OFFSET_AGE_LIMIT, OFFSET_FRONTHAUL_MARGIN: begin
        register_refused = 1'b0;
      end
      OFFSET_RANGING: begin
        register_refused = ranging_full;
      end
      OFFSET_MAP_DEADLINE: begin
        register_refused = (access_wdata_i[DEADLINE_W-1:0] < DEADLINE_W'(DEADLINE_MIN)) ||
            (access_wdata_i[DEADLINE_W-1:0] > DEADLINE_W'(DEADLINE_MAX));
      end
      OFFSET_MAP_LEAD: begin
        lead_refused = config_written_q.enable;
        register_refused = config_written_q.enable ||
            (access_wdata_i[LEAD_W-1:0] < LEAD_W'(MIN_LEAD)) ||
            (access_wdata_i[LEAD_W-1:0] > LEAD_W'(MAX_LEAD));
      end
      OFFSET_DRIFT_MARGIN: begin
        register_refused = (access_wdata_i[MARGIN_W-1:0] == '0);
      end
      OFFSET_ROUND_LIMIT: begin
        register_refused = (access_wdata_i[3:0] == '0) || (access_wdata_i[3:0] > 4'(MAX_ROUNDS));
      end
      OFFSET_FILTER_COUNT: begin
        register_refused = (access_wdata_i[FILTER_W-1:0] == '0);
      end
      OFFSET_DISCOVERY, OFFSET_REPORT_POLL: begin
        register_refused = commit_pending_i;
      end
      OFFSET_DISCOVERY_WINDOW, OFFSET_RANGING_WINDOW: begin
        register_refused = commit_pending_i ||
            (access_wdata_i[WORD_W-1:0] >= WORD_W'(WORDS_PER_FRAME));
      end
      OFFSET_DISCOVERY_LENGTH: begin
        register_refused = commit_pending_i ||
            (access_wdata_i[WINDOW_LEN_W-1:0] > WINDOW_LEN_W'(MAX_WINDOW_WORDS));
      end
      OFFSET_COMMIT: begin
        register_refused = access_wdata_i[0] && commit_pending_i;
      end
      default: begin
        register_refused = 1'b1;
      end
    endcase
  end

  assign commit_request_o = register_write && (register_offset_i == OFFSET_COMMIT) && access_wdata_i[0];

  // Store host values
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_written_q <= CONFIG_RESET;
    end else if (register_write) begin
      case (register_offset_i)
        OFFSET_CONTROL: begin
          config_written_q.enable <= access_wdata_i[0];
        end
        OFFSET_MAP_LEAD: begin
          config_written_q.map_lead <= access_wdata_i[LEAD_W-1:0];
        end
        OFFSET_MAP_DEADLINE: begin
          config_written_q.map_deadline <= access_wdata_i[DEADLINE_W-1:0];
        end
        OFFSET_DRIFT_MARGIN: begin
          config_written_q.drift_margin <= access_wdata_i[MARGIN_W-1:0];
        end
        OFFSET_QUANTUM: begin
          config_written_q.quantum <= access_wdata_i[QUANTUM_W-1:0];
        end
        OFFSET_ROUND_LIMIT: begin
          config_written_q.round_limit <= access_wdata_i[3:0];
        end
        OFFSET_AGE_LIMIT: begin
          config_written_q.age_limit <= access_wdata_i[AGE_W-1:0];
        end
        OFFSET_FILTER_COUNT: begin
          config_written_q.filter_count <= access_wdata_i[FILTER_W-1:0];
        end
        OFFSET_FRONTHAUL_MARGIN: begin
          config_written_q.fronthaul_margin <= access_wdata_i[WORD_W-1:0];
        end
        OFFSET_REPORT_POLL: begin
          config_written_q.report_interval <= access_wdata_i[7:0];
          config_written_q.report_grant_words <= access_wdata_i[31:16];
        end
        OFFSET_DISCOVERY: begin
          config_written_q.discovery_enable <= access_wdata_i[0];
          config_written_q.discovery_period <= access_wdata_i[15:8];
          config_written_q.max_deferral <= access_wdata_i[18:16];
        end
        OFFSET_DISCOVERY_WINDOW: begin
          config_written_q.discovery_offset <= access_wdata_i[WORD_W-1:0];
        end
        OFFSET_DISCOVERY_LENGTH: begin
          config_written_q.discovery_length <= access_wdata_i[WINDOW_LEN_W-1:0];
        end
        OFFSET_RANGING_WINDOW: begin
          config_written_q.ranging_offset <= access_wdata_i[WORD_W-1:0];
          config_written_q.ranging_length <= access_wdata_i[31:16];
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
    end else if (write_i && lead_refused) begin
      lead_refused_q <= 1'b1;
    end else if (read_i && (register_offset_i == OFFSET_STATUS)) begin
      lead_refused_q <= 1'b0;
    end
  end

  assign ranging_write = register_write && (register_offset_i == OFFSET_RANGING);

  // Pulse a ranging request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ranging_request_q <= 1'b0;
      ranging_onu_q <= '0;
      ranging_channel_q <= 1'b0;
    end else begin
      ranging_request_q <= ranging_write;
      if (ranging_write) begin
        ranging_onu_q <= access_wdata_i[ONU_W-1:0];
        ranging_channel_q <= access_wdata_i[8];
      end
    end
  end

  // Hold the next write of a channel until its full flag counts the request. The flag follows
  // the request pulse by a few cycles, and a write decided in between could overfill the queue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        ranging_settle_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (ranging_write && (access_wdata_i[8] == 1'(c))) begin
          ranging_settle_q[c] <= SETTLE_W'(RANGING_SETTLE);
        end else if (ranging_settle_q[c] != '0) begin
          ranging_settle_q[c] <= ranging_settle_q[c] - 1'b1;
        end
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
      if (read_i && (register_offset_i == OFFSET_TOD_SECONDS_LO)) begin
        tod_seconds_high_q <= snapshot_i.seconds[SEC_W-1:32];
        tod_nanoseconds_q <= snapshot_i.nanoseconds;
        tod_valid_q <= snapshot_i.valid;
        tod_frame_q <= snapshot_i.frame;
      end
      if (read_i && (register_offset_i == OFFSET_PPS_SECONDS_LO)) begin
        pps_seconds_high_q <= snapshot_i.pps_seconds[SEC_W-1:32];
        pps_nanoseconds_q <= snapshot_i.pps_nanoseconds;
        pps_count_q <= snapshot_i.pps_count;
      end
    end
  end

  // Pack the channel counters, channel 1 reading 0 in the single build
  always_comb begin
    deferred_word  = '0;
    forced_word    = '0;
    suspended_word = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      deferred_word[16*c+:16]  = window_deferred_i[c];
      forced_word[16*c+:16]    = window_forced_i[c];
      suspended_word[16*c+:16] = items_suspended_i[c];
    end
  end

  // Select the register read
  always_comb begin
    register_rdata = '0;
    case (register_offset_i)
      OFFSET_ID: register_rdata = BLOCK_ID;
      OFFSET_BUILD: register_rdata = {16'd0, BLOCK_VERSION, 6'd0, 2'(NUM_CHANNELS)};
      OFFSET_CONTROL: register_rdata = 32'(config_written_q.enable);
      OFFSET_STATUS: begin
        register_rdata = 32'({
          lead_refused_q, commit_pending_i, snapshot_i.valid, word_up_i, config_q.enable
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
      OFFSET_DISCOVERY_WINDOW: register_rdata = 32'(config_written_q.discovery_offset);
      OFFSET_DISCOVERY_LENGTH: register_rdata = 32'(config_written_q.discovery_length);
      OFFSET_RANGING_WINDOW: begin
        register_rdata = {config_written_q.ranging_length, config_written_q.ranging_offset};
      end
      OFFSET_WINDOW_DEFERRED: register_rdata = deferred_word;
      OFFSET_WINDOW_FORCED: register_rdata = forced_word;
      OFFSET_ITEMS_SUSPENDED: register_rdata = suspended_word;
      OFFSET_COMMIT_STATUS: register_rdata = 32'(commit_status_i);
      OFFSET_FRAME: register_rdata = rx_frame_i;
      OFFSET_NEXT_FRAME: register_rdata = next_frame_i;
      OFFSET_COMMIT_FRAME: register_rdata = commit_frame_i;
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

  assign register_rdata_o = register_rdata;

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
      end
      if (!config_q.enable) begin
        config_q.map_lead <= config_written_q.map_lead;
      end
      if (commit_swap_i) begin
        config_q.discovery_enable <= config_written_q.discovery_enable;
        config_q.discovery_period <= config_written_q.discovery_period;
        config_q.max_deferral <= config_written_q.max_deferral;
        config_q.discovery_offset <= config_written_q.discovery_offset;
        config_q.discovery_length <= config_written_q.discovery_length;
        config_q.ranging_offset <= config_written_q.ranging_offset;
        config_q.ranging_length <= config_written_q.ranging_length;
        config_q.report_interval <= config_written_q.report_interval;
        config_q.report_grant_words <= config_written_q.report_grant_words;
      end
    end
  end

  assign config_o = config_q;
  assign config_written_o = config_written_q;

  // Checks

  // Find the full flag of the pulsed channel
  always_comb begin
    request_full = 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (ranging_channel_q == 1'(c)) begin
        request_full = ranging_full_i[c];
      end
    end
  end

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
  `ELW_ASSERT(ranging_pulse, clk_i, rst_ni, ranging_request_o |=> !ranging_request_o)
  `ELW_ASSERT_F(discovery_offset_in_range, clk_i, rst_ni,
                config_written_q.discovery_offset < WORD_W'(WORDS_PER_FRAME))
  `ELW_ASSERT_F(ranging_offset_in_range, clk_i, rst_ni,
                config_written_q.ranging_offset < WORD_W'(WORDS_PER_FRAME))
  `ELW_ASSERT_F(discovery_length_in_range, clk_i, rst_ni,
                config_written_q.discovery_length <= WINDOW_LEN_W'(MAX_WINDOW_WORDS))
  `ELW_ASSERT(request_not_full, clk_i, rst_ni, ranging_request_o |-> !request_full)

endmodule
