// Allocator pass pipeline

module elw_dba_pass
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1,
    parameter int unsigned NUM_QUEUES_P = NUM_QUEUES,
    localparam int unsigned INDEX_W = $clog2(NUM_QUEUES_P),
    localparam int unsigned OVERHEAD_W = 10
) (
    input logic clk_i,
    input logic rst_ni,

    // Build settings
    input frame_t                        frame_i,
    input logic       [   QUANTUM_W-1:0] quantum_i,
    input logic       [             7:0] poll_interval_i,
    input len_t                          poll_words_i,
    input logic       [  OVERHEAD_W-1:0] overhead_i     [NUM_PROFILES],
    input onu_entry_t                    onu_active_i   [    NUM_ONUS],
    input logic       [    NUM_ONUS-1:0] blocked_onus_i [NUM_CHANNELS],
    input logic       [    NUM_ONUS-1:0] held_onus_i    [NUM_CHANNELS],
    input logic       [NUM_CHANNELS-1:0] quiet_frame_i,

    // Refill and assured pass
    input  logic                             assured_start_i,
    input  logic     [     INDEX_W-1:0]      assured_first_i,
    input  logic     [             1:0]      interval_log2_i,
    input  logic     [NUM_CHANNELS-1:0][2:0] advance_i,
    output logic                             fixed_read_o,
    output logic     [     INDEX_W-1:0]      fixed_queue_o,
    input  logic     [         LEN_W:0]      fixed_words_i,
    output logic                             last_read_o,
    output logic     [     INDEX_W-1:0]      last_queue_o,
    input  frame_t                           last_frame_i,
    input  logic                             last_never_i,
    output logic                             demand_request_o,
    output queue_t                           demand_queue_o,
    input  logic     [    DEMAND_W-1:0]      demand_words_i,
    output logic                             sla_request_o,
    output sla_req_t                         sla_request_data_o,
    input  logic                             sla_response_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The refill pass has no use for the fixed credit or the entry rates
    input  sla_rsp_t                         sla_response_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             shortfall_o,
    output logic     [     INDEX_W-1:0]      shortfall_queue_o,

    // Rounds
    input  logic               round_issue_i,
    input  logic [INDEX_W-1:0] round_queue_i,
    input  logic               last_round_i,
    output logic               granted_o,
    output logic [INDEX_W-1:0] granted_queue_o,

    // Active bitmap updates
    output logic               update_valid_o,
    output logic               update_set_o,
    output logic               update_tier_o,
    output logic [INDEX_W-1:0] update_queue_o,

    // Grant unit
    output logic                               grant_valid_o,
    output onu_t                               grant_onu_o,
    output len_t                               grant_want_o,
    output logic [  OVERHEAD_W-1:0]            grant_overhead_o,
    output logic [NUM_CHANNELS-1:0]            grant_allowed_o,
    output logic                               grant_home_o,
    output logic [NUM_CHANNELS-1:0]            grant_resident_o,
    input  logic                               grant_valid_i,
    input  logic [NUM_CHANNELS-1:0][LEN_W-1:0] grant_words_i,

    // Final sweep reads
    input  logic                               sweep_read_i,
    input  logic [     INDEX_W-1:0]            sweep_queue_i,
    output logic [NUM_CHANNELS-1:0][LEN_W-1:0] sweep_dynamic_o,
    output logic [     BURST_W-1:0]            sweep_assured_o,
    output onu_t                               sweep_onu_o,
    output logic                               sweep_fronthaul_o,

    // Build abort and clear of the deficits
    input logic               abort_i,
    input logic               clear_i,
    input logic [INDEX_W-1:0] clear_queue_i,

    output logic busy_o
);

  `include "elw_assert.svh"

  localparam int unsigned SUM_W = LEN_W + 1;
  localparam logic [DEFICIT_W-1:0] DEFICIT_MAX = '1;

  // Per-queue build state
  typedef struct packed {
    logic [NUM_CHANNELS-1:0][LEN_W-1:0] dynamic;
    logic [DEMAND_W-1:0] demand;
    logic [BURST_W-1:0] credit;
    logic [BURST_W-1:0] assured;
    onu_t onu;
    logic [DEFICIT_W-1:0] quantum;
    logic [OVERHEAD_W-1:0] overhead;
    tier_e tier;
    logic home;
    logic [NUM_CHANNELS-1:0] allowed;
  } queue_state_t;

  // ---------------------------------------------------------------------------
  // Refill and assured pass front end
  // ---------------------------------------------------------------------------

  // The refill response lands SLA_LATENCY stages after the bucket request and the demand
  // one stage earlier. Each table read is issued so that its data is registered before it
  // is used. The advance, the assured request, the poll raise and the credit cap take one
  // stage each after the response.
  localparam int unsigned REQUEST_STAGE = 1;
  localparam int unsigned RESPONSE_STAGE = REQUEST_STAGE + SLA_LATENCY;
  localparam int unsigned DEMAND_STAGE = RESPONSE_STAGE - 1;
  localparam int unsigned DEMAND_ISSUE_STAGE = DEMAND_STAGE - RPT_LATENCY;
  localparam int unsigned FIXED_READ_STAGE = DEMAND_STAGE - 2;
  localparam int unsigned LAST_READ_STAGE = DEMAND_STAGE - 3;
  localparam int unsigned FRONT_STAGES = RESPONSE_STAGE + 6;
  localparam int unsigned ADVANCE_W = RATE_W + 3;
  localparam int unsigned ALLOWANCE_W = ADVANCE_W - RATE_FRAC_W + 1;

  logic issue_q;
  logic [INDEX_W-1:0] issue_queue_q;
  logic [INDEX_W:0] issue_left_q;

  logic [FRONT_STAGES:0] stage_valid;
  logic [INDEX_W-1:0] stage_queue[FRONT_STAGES+1];
  logic [FRONT_STAGES:1] stage_valid_q;
  logic [INDEX_W-1:0] stage_queue_q[1:FRONT_STAGES];

  frame_t last_frame_q;
  logic last_never_q;
  frame_t age_q;
  logic never_q;
  logic [LEN_W:0] fixed_q;

  logic [DEMAND_W-1:0] a3_demand_q;
  logic a3_poll_q;
  logic [DEMAND_W-1:0] a4_demand_q;
  logic a4_poll_q;
  logic a4_in_phase_q;
  logic [RATE_W-1:0] a4_rate_q;
  logic [BURST_W-1:0] a4_credit_q;
  logic [BURST_W-1:0] a4_allowance_q;
  logic a4_entry_valid_q;
  onu_t a4_onu_index_q;
  tier_e a4_tier_q;
  channel_policy_e a4_policy_q;
  logic [DEFICIT_W-1:0] a4_product_low_q;
  logic [15:0] a4_product_high_q;
  onu_entry_t a4_onu_q;
  logic [NUM_CHANNELS-1:0] a4_blocked_q;
  logic a4_held_q;
  logic b_served_q;
  logic b_poll_q;
  logic [DEMAND_W-1:0] b_demand_q;
  queue_state_t b_state_q;
  logic [ADVANCE_W-1:0] b_part_low_q;
  logic [ADVANCE_W-1:0] b_part_high_q;
  logic c_served_q;
  logic c_poll_q;
  logic [DEMAND_W-1:0] c_demand_q;
  queue_state_t c_state_q;
  logic [ADVANCE_W-RATE_FRAC_W-1:0] c_advance_q;
  logic d_served_q;
  logic d_poll_q;
  logic [DEMAND_W-1:0] d_demand_q;
  queue_state_t d_state_q;
  len_t d_allowance_q;
  logic e_served_q;
  logic e_poll_q;
  queue_state_t e_state_q;
  len_t e_request_q;
  logic a5_valid;
  logic [INDEX_W-1:0] a5_queue;
  len_t a5_request_q;
  logic a5_serve_q;
  queue_state_t a5_state_q;

  logic [DEMAND_W:0] demand_less_fixed;
  logic response_in_phase;
  logic served;
  logic [2:0] advance_step;
  logic [ALLOWANCE_W-1:0] advanced_allowance;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the whole words of the advance count
  logic [ADVANCE_W-1:0] advance_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] phase_mask_q;
  logic [NUM_CHANNELS-1:0] quiet_q;
  logic [NUM_CHANNELS-1:0][2:0] advance_q;
  logic [2:0] held_step_q;
  logic [2:0] window_step;
  logic [BURST_W-1:0] response_credit;
  logic [BURST_W-1:0] response_allowance;
  onu_entry_t response_onu;
  len_t poll_request;
  logic [NUM_CHANNELS-1:0] allowed;
  logic home;
  queue_state_t refill_state;
  len_t refill_want;

  // Walk every queue once from the assured start pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
      issue_queue_q <= '0;
      issue_left_q <= '0;
    end else if (abort_i) begin
      issue_q <= 1'b0;
    end else if (assured_start_i) begin
      issue_q <= 1'b1;
      issue_queue_q <= assured_first_i;
      issue_left_q <= (INDEX_W + 1)'(NUM_QUEUES_P - 1);
    end else if (issue_q) begin
      issue_queue_q <= issue_queue_q + 1'b1;
      issue_left_q  <= issue_left_q - 1'b1;
      if (issue_left_q == '0) begin
        issue_q <= 1'b0;
      end
    end
  end

  // Carry each queue down the front end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= abort_i ? '0 : stage_valid[FRONT_STAGES-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 1; k <= FRONT_STAGES; k++) begin
      stage_queue_q[k] <= stage_queue[k-1];
    end
  end

  always_comb begin
    stage_valid[0] = issue_q;
    stage_queue[0] = issue_queue_q;
    for (int k = 1; k <= FRONT_STAGES; k++) begin
      stage_valid[k] = stage_valid_q[k];
      stage_queue[k] = stage_queue_q[k];
    end
  end

  // Request the bucket and the other reads in their own stages. A refill in the restart cycle is
  // overwritten by the bucket reset that follows.
  assign sla_request_o = stage_valid[REQUEST_STAGE];
  assign last_read_o = stage_valid[LAST_READ_STAGE];
  assign last_queue_o = stage_queue[LAST_READ_STAGE];
  assign fixed_read_o = stage_valid[FIXED_READ_STAGE];
  assign fixed_queue_o = stage_queue[FIXED_READ_STAGE];
  assign demand_request_o = stage_valid[DEMAND_ISSUE_STAGE];
  assign demand_queue_o = queue_t'(stage_queue[DEMAND_ISSUE_STAGE]);

  always_comb begin
    sla_request_data_o = '0;
    sla_request_data_o.op = SLA_REFILL;
    sla_request_data_o.queue = queue_t'(stage_queue[REQUEST_STAGE]);
  end

  // Register the table reads
  always_ff @(posedge clk_i) begin
    last_frame_q <= last_frame_i;
    last_never_q <= last_never_i;
    fixed_q <= fixed_words_i;
  end

  // Age of the last grant
  always_ff @(posedge clk_i) begin
    age_q   <= frame_i - last_frame_q;
    never_q <= last_never_q;
  end

  // Dynamic demand and poll decision
  assign demand_less_fixed = {1'b0, demand_words_i} - (DEMAND_W + 1)'(fixed_q);

  always_ff @(posedge clk_i) begin
    a3_demand_q <= demand_less_fixed[DEMAND_W] ? '0 : demand_less_fixed[DEMAND_W-1:0];
    a3_poll_q   <= (poll_interval_i != '0) && (never_q || (age_q >= frame_t'(poll_interval_i)));
  end

  // Phase test, ONU lookup and the two halves of the quantum product
  assign response_credit = sla_response_data_i.credit;
  assign response_allowance = sla_response_data_i.allowance;
  assign response_onu = onu_active_i[sla_response_data_i.entry.onu];
  assign response_in_phase = ((3'(frame_i) ^ sla_response_data_i.phase) & phase_mask_q) == '0;

  always_ff @(posedge clk_i) begin
    a4_demand_q <= a3_demand_q;
    a4_poll_q <= a3_poll_q;
    a4_in_phase_q <= response_in_phase;
    a4_rate_q <= sla_response_data_i.entry.assured_rate;
    a4_credit_q <= response_credit;
    a4_allowance_q <= response_allowance;
    a4_entry_valid_q <= sla_response_data_i.entry.valid;
    a4_onu_index_q <= sla_response_data_i.entry.onu;
    a4_tier_q <= sla_response_data_i.entry.tier;
    a4_policy_q <= sla_response_data_i.entry.policy;
    a4_product_low_q <= DEFICIT_W'(16'(sla_response_data_i.entry.weight) * 16'(quantum_i[7:0]));
    a4_product_high_q <= 16'(sla_response_data_i.entry.weight) * 16'(quantum_i[QUANTUM_W-1:8]);
    a4_onu_q <= response_onu;
    a4_held_q <= 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      a4_blocked_q[c] <= blocked_onus_i[c][sla_response_data_i.entry.onu];
      if (held_onus_i[c][sla_response_data_i.entry.onu]) begin
        a4_held_q <= 1'b1;
      end
    end
  end

  // Channel eligibility, and service in phase outside the home channel's slices
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      allowed[c] = a4_entry_valid_q && a4_onu_q.active && a4_onu_q.channels[c] && !a4_blocked_q[c];
      if (NUM_CHANNELS > 1) begin
        case (a4_policy_q)
          POLICY_CH0: allowed[c] = allowed[c] && (c == 0);
          POLICY_CH1: allowed[c] = allowed[c] && (c == 1);
          default: ;
        endcase
      end
    end
    home = (NUM_CHANNELS > 1) && (a4_policy_q == POLICY_CH1 || a4_policy_q == POLICY_BOTH_CH1);
    served = a4_entry_valid_q && (a4_tier_q != TIER_FRONTHAUL) && a4_in_phase_q &&
        !(home ? quiet_q[NUM_CHANNELS-1] : quiet_q[0]);
    window_step = home ? advance_q[NUM_CHANNELS-1] : advance_q[0];

    // Serve a held ONU's frame T + k in advance, as a quiet frame of its own
    advance_step = !served ? '0 : (window_step == '0 && a4_held_q) ? held_step_q : window_step;
  end

  // Gather the refill state of the queue for the write-back
  always_comb begin
    refill_state = '0;
    refill_state.demand = a4_demand_q;
    refill_state.credit = a4_credit_q;
    refill_state.assured = a4_allowance_q;
    refill_state.onu = a4_onu_index_q;
    refill_state.quantum = a4_product_low_q + {a4_product_high_q, 8'h00};
    refill_state.overhead = overhead_i[a4_onu_q.profile];
    refill_state.tier = a4_entry_valid_q ? a4_tier_q : TIER_NONE;
    refill_state.home = home;
    refill_state.allowed = allowed;
  end

  // Multiply the assured rate by the advance in frames, from two partial sums
  always_ff @(posedge clk_i) begin
    b_served_q <= served;
    b_poll_q <= a4_poll_q && served;
    b_demand_q <= a4_demand_q;
    b_state_q <= refill_state;
    b_part_low_q <= (advance_step[0] ? ADVANCE_W'(a4_rate_q) : '0) +
        (advance_step[1] ? ADVANCE_W'(a4_rate_q) << 1 : '0);
    b_part_high_q <= advance_step[2] ? ADVANCE_W'(a4_rate_q) << 2 : '0;
  end

  assign advance_sum = b_part_low_q + b_part_high_q;

  always_ff @(posedge clk_i) begin
    c_served_q <= b_served_q;
    c_poll_q <= b_poll_q;
    c_demand_q <= b_demand_q;
    c_state_q <= b_state_q;
    c_advance_q <= advance_sum[ADVANCE_W-1:RATE_FRAC_W];
  end

  // Add the whole words of the advance to the whole words of the allowance, saturating
  assign advanced_allowance = (ALLOWANCE_W)'(c_state_q.assured) + (ALLOWANCE_W)'(c_advance_q);

  always_ff @(posedge clk_i) begin
    d_served_q <= c_served_q;
    d_poll_q <= c_poll_q;
    d_demand_q <= c_demand_q;
    d_state_q <= c_state_q;
    d_allowance_q <= (advanced_allowance[ALLOWANCE_W-1:LEN_W] != '0) ? '1 :
        advanced_allowance[LEN_W-1:0];
  end

  // Assured request
  always_ff @(posedge clk_i) begin
    e_served_q <= d_served_q;
    e_poll_q <= d_poll_q;
    e_state_q <= d_state_q;
    e_request_q <= (d_demand_q < DEMAND_W'(d_allowance_q)) ? LEN_W'(d_demand_q) : d_allowance_q;
  end

  // Poll grant
  assign poll_request = (e_poll_q && poll_words_i > e_request_q) ? poll_words_i : e_request_q;

  always_ff @(posedge clk_i) begin
    a5_request_q <= poll_request;
    a5_serve_q   <= e_served_q;
    a5_state_q   <= e_state_q;
  end

  assign a5_valid = stage_valid[FRONT_STAGES];
  assign a5_queue = stage_queue[FRONT_STAGES];

  // Cap the request at the credit
  assign refill_want = !a5_serve_q ? '0 :
      (a5_request_q < a5_state_q.credit) ? a5_request_q : a5_state_q.credit;

  // ---------------------------------------------------------------------------
  // Round front end
  // ---------------------------------------------------------------------------

  logic r1_valid_q;
  logic [INDEX_W-1:0] r1_queue_q;
  logic r2_valid_q;
  logic [INDEX_W-1:0] r2_queue_q;
  queue_state_t r2_state_q;
  logic [DEFICIT_W-1:0] r2_deficit_q;
  logic r3_valid_q;
  logic [INDEX_W-1:0] r3_queue_q;
  queue_state_t r3_state_q;
  logic [DEFICIT_W-1:0] r3_deficit_q;
  len_t r3_limit_q;
  logic r3_live_q;

  queue_state_t state_read;
  logic [DEFICIT_W-1:0] deficit_read;
  logic [DEFICIT_W:0] deficit_sum;
  logic round_live;
  len_t round_want;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      r3_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= round_issue_i && !abort_i;
      r2_valid_q <= r1_valid_q && !abort_i;
      r3_valid_q <= r2_valid_q && !abort_i;
    end
  end

  // Register the state and deficit reads
  always_ff @(posedge clk_i) begin
    r1_queue_q   <= round_queue_i;
    r2_queue_q   <= r1_queue_q;
    r2_state_q   <= state_read;
    r2_deficit_q <= deficit_read;
  end

  // Take the smaller of demand and credit, and add the quantum to the deficit, saturating
  assign deficit_sum = {1'b0, r2_deficit_q} + {1'b0, r2_state_q.quantum};
  assign round_live = (|r2_state_q.allowed) && (r2_state_q.demand != '0) &&
      (r2_state_q.credit != '0);

  always_ff @(posedge clk_i) begin
    r3_queue_q <= r2_queue_q;
    r3_state_q <= r2_state_q;
    r3_limit_q <= (r2_state_q.demand < DEMAND_W'(r2_state_q.credit)) ?
        LEN_W'(r2_state_q.demand) : r2_state_q.credit;
    r3_live_q <= round_live;
    if (!round_live) begin
      r3_deficit_q <= r2_deficit_q;
    end else begin
      r3_deficit_q <= deficit_sum[DEFICIT_W] ? DEFICIT_MAX : deficit_sum[DEFICIT_W-1:0];
    end
  end

  // Want the least of deficit, demand and credit
  assign round_want = !r3_live_q ? '0 :
      (r3_deficit_q < DEFICIT_W'(r3_limit_q)) ? LEN_W'(r3_deficit_q) : r3_limit_q;

  // ---------------------------------------------------------------------------
  // Grant request and delay line
  // ---------------------------------------------------------------------------

  localparam int unsigned DELAY = 3;

  logic req_valid_q;
  logic req_round_q;
  logic [INDEX_W-1:0] req_queue_q;
  len_t req_want_q;
  queue_state_t req_state_q;
  logic [DEFICIT_W-1:0] req_deficit_q;

  logic [DELAY-1:0] delay_valid_q;
  logic delay_round_q[DELAY];
  logic [INDEX_W-1:0] delay_queue_q[DELAY];
  len_t delay_want_q[DELAY];
  queue_state_t delay_state_q[DELAY];
  logic [DEFICIT_W-1:0] delay_deficit_q[DELAY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q   <= 1'b0;
      req_round_q   <= 1'b0;
      delay_valid_q <= '0;
    end else begin
      req_valid_q   <= (a5_valid || r3_valid_q) && !abort_i;
      req_round_q   <= r3_valid_q && !abort_i;
      delay_valid_q <= abort_i ? '0 : {delay_valid_q[DELAY-2:0], req_valid_q};
    end
  end

  // Take the request from whichever front end is running
  always_ff @(posedge clk_i) begin
    if (r3_valid_q) begin
      req_queue_q <= r3_queue_q;
      req_want_q <= round_want;
      req_state_q <= r3_state_q;
      req_deficit_q <= r3_deficit_q;
    end else begin
      req_queue_q <= a5_queue;
      req_want_q <= refill_want;
      req_state_q <= a5_state_q;
      req_deficit_q <= '0;
    end
  end

  assign grant_valid_o = req_valid_q;
  assign grant_onu_o = req_state_q.onu;
  assign grant_want_o = req_want_q;
  assign grant_overhead_o = req_state_q.overhead;
  assign grant_allowed_o = req_state_q.allowed;
  assign grant_home_o = req_state_q.home;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      grant_resident_o[c] = req_state_q.dynamic[c] != '0;
    end
  end

  // Carry the queue alongside the grant unit
  always_ff @(posedge clk_i) begin
    delay_round_q[0] <= req_round_q;
    delay_queue_q[0] <= req_queue_q;
    delay_want_q[0] <= req_want_q;
    delay_state_q[0] <= req_state_q;
    delay_deficit_q[0] <= req_deficit_q;
    for (int k = 1; k < DELAY; k++) begin
      delay_round_q[k] <= delay_round_q[k-1];
      delay_queue_q[k] <= delay_queue_q[k-1];
      delay_want_q[k] <= delay_want_q[k-1];
      delay_state_q[k] <= delay_state_q[k-1];
      delay_deficit_q[k] <= delay_deficit_q[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Write-back
  // ---------------------------------------------------------------------------

  logic b1_valid_q;
  logic b1_round_q;
  logic [INDEX_W-1:0] b1_queue_q;
  len_t b1_want_q;
  queue_state_t b1_state_q;
  logic [DEFICIT_W-1:0] b1_deficit_q;
  logic [SUM_W-1:0] b1_total_q;

  logic b2_valid_q;
  logic b2_round_q;
  logic [INDEX_W-1:0] b2_queue_q;
  queue_state_t b2_state_q;
  logic [DEFICIT_W-1:0] b2_deficit_q;
  logic b2_demand_left_q;
  logic b2_credit_left_q;
  logic b2_shortfall_q;
  logic b2_granted_q;

  logic [INDEX_W-1:0] last_queue;
  logic quiet_home;
  logic [SUM_W-1:0] total;
  queue_state_t summed_state;
  queue_state_t remaining_state;
  logic round_tier;

  assign last_queue = delay_queue_q[DELAY-1];

  // Hold the quiet channels of frame T, the phase mask and the advances for the pass. The
  // advances come from a register that loads with the same start pulse, so they are read a
  // cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
      phase_mask_q <= '0;
      advance_q <= '0;
      held_step_q <= '0;
    end else begin
      if (assured_start_i) begin
        quiet_q <= quiet_frame_i;
        phase_mask_q <= ~(3'b111 << interval_log2_i);
        held_step_q <= (interval_log2_i == 2'd3) ? '0 : 3'(1) << interval_log2_i;
      end
      if (issue_q) begin
        advance_q <= advance_i;
      end
    end
  end

  assign quiet_home = (NUM_CHANNELS > 1 && b1_state_q.home) ? quiet_q[NUM_CHANNELS-1] : quiet_q[0];

  // Add up the granted words
  always_comb begin
    total = '0;
    summed_state = delay_state_q[DELAY-1];
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      total = total + SUM_W'(grant_words_i[c]);
      summed_state.dynamic[c] = delay_state_q[DELAY-1].dynamic[c] + grant_words_i[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q <= 1'b0;
      b2_valid_q <= 1'b0;
    end else begin
      b1_valid_q <= delay_valid_q[DELAY-1] && !abort_i;
      b2_valid_q <= b1_valid_q && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    b1_round_q <= delay_round_q[DELAY-1];
    b1_queue_q <= last_queue;
    b1_want_q <= delay_want_q[DELAY-1];
    b1_state_q <= summed_state;
    b1_deficit_q <= delay_deficit_q[DELAY-1];
    b1_total_q <= total;
  end

  // Take the grant off demand, credit and deficit
  always_comb begin
    remaining_state = b1_state_q;
    remaining_state.demand = (b1_state_q.demand > DEMAND_W'(b1_total_q)) ?
        b1_state_q.demand - DEMAND_W'(b1_total_q) : '0;
    remaining_state.credit = b1_state_q.credit - BURST_W'(b1_total_q);
    if (!b1_round_q) begin
      remaining_state.assured = (b1_total_q < SUM_W'(b1_state_q.assured)) ?
          BURST_W'(b1_total_q) : b1_state_q.assured;
    end
  end

  always_ff @(posedge clk_i) begin
    b2_round_q <= b1_round_q;
    b2_queue_q <= b1_queue_q;
    b2_state_q <= remaining_state;
    b2_deficit_q <= b1_deficit_q - DEFICIT_W'(b1_total_q);
    b2_demand_left_q <= b1_state_q.demand > DEMAND_W'(b1_total_q);
    b2_credit_left_q <= SUM_W'(b1_state_q.credit) > b1_total_q;
    b2_shortfall_q <= !b1_round_q && !quiet_home && (|b1_state_q.allowed) &&
        (SUM_W'(b1_want_q) > b1_total_q);
    b2_granted_q <= b1_total_q != '0;
  end

  // Write-back signals
  queue_state_t state_write;
  logic deficit_write;
  logic [DEFICIT_W-1:0] deficit_write_data;
  logic [INDEX_W-1:0] deficit_write_queue;
  logic round_tier_member;
  logic state_read_enable;
  logic [INDEX_W-1:0] state_read_queue;

  assign state_write = b2_state_q;
  assign round_tier_member = b2_state_q.tier == TIER_NON_ASSURED ||
      b2_state_q.tier == TIER_BEST_EFFORT;
  assign round_tier = b2_state_q.tier == TIER_BEST_EFFORT;

  // Clear the deficit at once when the demand runs out, as the next round of the tier would
  always_comb begin
    deficit_write = 1'b0;
    deficit_write_data = '0;
    deficit_write_queue = b2_queue_q;
    if (clear_i) begin
      deficit_write = 1'b1;
      deficit_write_queue = clear_queue_i;
    end else if (b2_valid_q && b2_round_q) begin
      deficit_write = 1'b1;
      deficit_write_data = (!b2_demand_left_q && !last_round_i) ? '0 : b2_deficit_q;
    end else if (b2_valid_q && round_tier_member && !b2_demand_left_q) begin
      deficit_write = 1'b1;
    end
  end

  assign update_valid_o = b2_valid_q && round_tier_member &&
      (b2_round_q ? !(b2_demand_left_q && b2_credit_left_q) :
                    ((|b2_state_q.allowed) && b2_demand_left_q && b2_credit_left_q));
  assign update_set_o = !b2_round_q;
  assign update_tier_o = round_tier;
  assign update_queue_o = b2_queue_q;

  assign shortfall_o = b2_valid_q && b2_shortfall_q;
  assign shortfall_queue_o = b2_queue_q;
  assign granted_o = b2_valid_q && b2_round_q && b2_granted_q;
  assign granted_queue_o = b2_queue_q;

  // ---------------------------------------------------------------------------
  // State memories
  // ---------------------------------------------------------------------------

  assign state_read_enable = round_issue_i || sweep_read_i;
  assign state_read_queue = sweep_read_i ? sweep_queue_i : round_queue_i;

  elw_ram_1r1w #(
      .WIDTH($bits(queue_state_t)),
      .DEPTH(NUM_QUEUES_P)
  ) u_state_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (state_read_enable),
      .raddr_i(state_read_queue),
      .rdata_o(state_read),
      .write_i(b2_valid_q),
      .waddr_i(b2_queue_q),
      .wdata_i(state_write)
  );

  elw_ram_1r1w #(
      .WIDTH(DEFICIT_W),
      .DEPTH(NUM_QUEUES_P)
  ) u_deficit_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (round_issue_i),
      .raddr_i(round_queue_i),
      .rdata_o(deficit_read),
      .write_i(deficit_write),
      .waddr_i(deficit_write_queue),
      .wdata_i(deficit_write_data)
  );

  assign sweep_dynamic_o = state_read.dynamic;
  assign sweep_assured_o = state_read.assured;
  assign sweep_onu_o = state_read.onu;
  assign sweep_fronthaul_o = state_read.tier == TIER_FRONTHAUL;

  assign busy_o = issue_q || (|stage_valid_q) ||
      r1_valid_q || r2_valid_q || r3_valid_q || req_valid_q || (|delay_valid_q) || b1_valid_q ||
      b2_valid_q;

  // Pipeline alignment
  `ELW_ASSERT(refill_response_aligned, clk_i, rst_ni,
              stage_valid[RESPONSE_STAGE] |-> sla_response_i)
  `ELW_ASSERT(grant_result_aligned, clk_i, rst_ni, delay_valid_q[DELAY-1] == grant_valid_i)
  `ELW_ASSERT(one_front_end, clk_i, rst_ni, !(a5_valid && r3_valid_q))
  `ELW_ASSERT(round_not_in_refill, clk_i, rst_ni, round_issue_i |-> !(issue_q || stage_valid_q[1]))
  `ELW_ASSERT(sweep_read_alone, clk_i, rst_ni, sweep_read_i |-> !(round_issue_i || busy_o))
  `ELW_ASSERT(clear_alone, clk_i, rst_ni, clear_i |-> !busy_o)
  `ELW_ASSERT(start_when_idle, clk_i, rst_ni, assured_start_i |-> !busy_o)

  // Flatten the held sets, since Verilator samples no unpacked element for $stable
  logic [NUM_CHANNELS-1:0][NUM_ONUS-1:0] held_all;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) held_all[c] = held_onus_i[c];
  end

  `ELW_ASSERT(held_stable_in_pass, clk_i, rst_ni, busy_o |-> $stable(held_all))
  `ELW_ASSERT_F(grant_within_credit, clk_i, rst_ni,
                !b1_valid_q || (b1_total_q <= SUM_W'(b1_state_q.credit)))
  `ELW_ASSERT_F(grant_within_want, clk_i, rst_ni, !b1_valid_q || (b1_total_q <= SUM_W'(b1_want_q)))
  `ELW_ASSERT_KNOWN(request_known, clk_i, rst_ni, {demand_request_o, sla_request_o})

endmodule
