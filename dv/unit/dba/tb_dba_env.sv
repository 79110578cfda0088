// Allocator test environment

module tb_dba_env
  import elw_pkg::*;
  import tb_dba_pkg::*;
#(
    parameter int NUM_CHANNELS = 1,
    parameter int NUM_QUEUES_P = 1024,
    parameter int BUILDS = 12,
    parameter string NAME = "single"
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   passed,
    output int   failed
);

  timeunit 1ns; timeprecision 1ps;

  localparam int REFUND_PORTS = 2 * NUM_CHANNELS;
  localparam int TIMEOUT = 60000;
  localparam int BUDGET_CYCLES = 18000;

  localparam int KIND_RANDOM = 0;
  localparam int KIND_TIGHT = 1;
  localparam int KIND_POLL = 2;
  localparam int KIND_WORST = 3;
  localparam int KIND_ROUNDS = 4;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic rst_n;
  config_t cfg;
  onu_entry_t onu_table[NUM_ONUS];
  profile_entry_t profile_table[NUM_PROFILES];
  logic build_start;
  frame_t build_frame;
  logic timeline_restart;
  logic [NUM_QUEUES_P-1:0] queue_active;
  logic [NUM_CHANNELS-1:0] preload_valid;
  logic [NUM_CHANNELS-1:0] preload_ready;
  fixed_preload_t preload[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] budget_valid;
  channel_budget_t budget[NUM_CHANNELS];
  logic [NUM_ONUS-1:0] blocked_onus[NUM_CHANNELS];
  logic [NUM_ONUS-1:0] held_onus[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0][8:0] quiet_ahead;
  logic [NUM_CHANNELS-1:0] quiet_frame;
  logic rpt_lock;
  logic demand_request;
  queue_t demand_queue;
  logic [DEMAND_W-1:0] demand_words;
  logic inflight_add_valid;
  inflight_add_t inflight_add;
  logic sla_busy;
  logic restart_busy;
  logic sla_request;
  sla_req_t sla_request_data;
  logic [1:0] sla_interval_log2;
  logic [NUM_CHANNELS-1:0] window_plan_valid;
  window_plan_t window_plan[NUM_CHANNELS];
  logic sla_response;
  sla_rsp_t sla_response_data;
  logic fh_query;
  queue_t fh_query_queue;
  logic [LEN_W:0] fh_debit_words;
  logic fh_mirror_valid;
  fh_mirror_t fh_mirror;
  logic [NUM_CHANNELS-1:0] sweep_valid;
  logic [NUM_CHANNELS-1:0] sweep_ready;
  sweep_grant_t sweep[NUM_CHANNELS];
  logic [REFUND_PORTS-1:0] refund_valid;
  logic [REFUND_PORTS-1:0] refund_ready;
  refund_t refund[REFUND_PORTS];
  event_t event_bus;

  elw_dba #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_QUEUES_P(NUM_QUEUES_P)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .config_i            (cfg),
      .onu_active_i        (onu_table),
      .profile_active_i    (profile_table),
      .build_start_i       (build_start),
      .build_frame_i       (build_frame),
      .timeline_restart_i  (timeline_restart),
      .queue_active_i      (queue_active),
      .preload_valid_i     (preload_valid),
      .preload_ready_o     (preload_ready),
      .preload_i           (preload),
      .budget_valid_i      (budget_valid),
      .budget_i            (budget),
      .blocked_onus_i      (blocked_onus),
      .held_onus_i         (held_onus),
      .quiet_frame_i       (quiet_frame),
      .window_plan_valid_i (window_plan_valid),
      .window_plan_i       (window_plan),
      .quiet_ahead_o       (quiet_ahead),
      .rpt_lock_o          (rpt_lock),
      .demand_request_o    (demand_request),
      .demand_queue_o      (demand_queue),
      .demand_words_i      (demand_words),
      .inflight_add_valid_o(inflight_add_valid),
      .inflight_add_o      (inflight_add),
      .sla_busy_i          (sla_busy || restart_busy),
      .sla_request_o       (sla_request),
      .sla_request_data_o  (sla_request_data),
      .sla_interval_log2_i (sla_interval_log2),
      .sla_response_i      (sla_response),
      .sla_response_data_i (sla_response_data),
      .fh_query_o          (fh_query),
      .fh_query_queue_o    (fh_query_queue),
      .fh_debit_words_i    (fh_debit_words),
      .fh_mirror_valid_o   (fh_mirror_valid),
      .fh_mirror_o         (fh_mirror),
      .sweep_valid_o       (sweep_valid),
      .sweep_ready_i       (sweep_ready),
      .sweep_o             (sweep),
      .refund_valid_i      (refund_valid),
      .refund_ready_o      (refund_ready),
      .refund_i            (refund),
      .event_o             (event_bus)
  );

  // ---------------------------------------------------------------------------
  // Scenario state
  // ---------------------------------------------------------------------------

  dba_model model;
  service_entry_t entry[NUM_QUEUES_P];
  word_bucket_t bucket[NUM_QUEUES_P];
  int demand[NUM_QUEUES_P];
  int sealed[NUM_QUEUES_P];
  int refund_pending[NUM_QUEUES_P];
  preload_t preloads[2][$];
  channel_budget_t budget_value[2];
  logic [NUM_ONUS-1:0] blocked_value[2];
  logic [NUM_ONUS-1:0] held_value[2];
  bit quiet_value[2];
  int interval_value;
  int plan_percent;
  int advanced_builds;
  frame_t frame_next;

  // Traffic knobs
  int ready_percent;
  int preload_percent;
  int refund_percent;
  int busy_cycles;
  int budget_delay;

  // Checking state of the current build
  bit build_open;
  bit check_budget;
  bit sweep_seen;
  bit sweep_closed;
  int build_errors;
  longint cycle;
  longint build_start_cycle;
  longint build_end_cycle;
  longint lock_rise_cycle;
  int refill_index;
  int demand_index;
  int debit_index;
  int terminators;
  int worst_cycles;
  logic sla_last_request;
  queue_t sla_last_queue;

  // Restart state: the refunds the sweep has read, the cut window from the restart to the next
  // build start, and the phase in which an armed restart fires
  int refund_swept[NUM_QUEUES_P];
  logic cut_window;
  logic cut_after;
  int restart_busy_left;
  logic restart_pulse;
  logic restart_fire;
  bit restart_armed;
  int restart_phase;
  int restart_skip;

  // Report one mismatch of the current build
  function automatic void mismatch(string what);
    build_errors++;
    if (build_errors <= 8) begin
      $display("%s: cycle %0d mismatch: %s", NAME, cycle, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle counter and lock timing
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rpt_lock && lock_rise_cycle < 0) begin
      lock_rise_cycle <= cycle;
    end else if (!rpt_lock) begin
      lock_rise_cycle <= -1;
    end
  end

  // ---------------------------------------------------------------------------
  // Timeline restart: a pulse from the test or an armed restart that fires in a phase of the
  // build, the cut window, and the bucket unit busy with its reset
  // ---------------------------------------------------------------------------

  localparam int PHASE_BUDGET = 0;
  localparam int PHASE_PRELOAD = 1;
  localparam int PHASE_ASSURED = 2;
  localparam int PHASE_ROUNDS = 3;
  localparam int PHASE_HOLD = 4;
  localparam int PHASE_SWEEP = 5;
  localparam int PHASES = 6;

  localparam int STATE_LOAD = 2;
  localparam int STATE_ASSURED = 3;
  localparam int STATE_SCAN = 4;
  localparam int STATE_DRAIN = 5;
  localparam int STATE_HOLD = 6;
  localparam int STATE_SWEEP = 7;

  int plc_state[2];

  // Tell the phase of the build from the sequencer state and the placement neighbour
  function automatic bit in_phase(int phase);
    int state;
    state = int'(u_dut.u_ctrl.state_q);
    case (phase)
      PHASE_BUDGET: return state == STATE_LOAD && plc_state[0] == 2;
      PHASE_PRELOAD: return state == STATE_LOAD && plc_state[0] == 1;
      PHASE_ASSURED: return state == STATE_ASSURED;
      PHASE_ROUNDS: return state == STATE_SCAN || state == STATE_DRAIN;
      PHASE_HOLD: return state == STATE_HOLD;
      default: return state == STATE_SWEEP;
    endcase
  endfunction

  function automatic string phase_name(int phase);
    case (phase)
      PHASE_BUDGET: return "budget wait";
      PHASE_PRELOAD: return "preload";
      PHASE_ASSURED: return "assured pass";
      PHASE_ROUNDS: return "rounds";
      PHASE_HOLD: return "hold";
      default: return "final sweep";
    endcase
  endfunction

  always_comb begin
    restart_fire = restart_armed && (restart_skip == 0) && in_phase(restart_phase);
  end

  assign timeline_restart = restart_pulse || restart_fire;
  assign cut_window = rst_n && (cut_after || timeline_restart);
  assign restart_busy = restart_busy_left > 0;

  always @(posedge clk) begin
    if (restart_armed && in_phase(restart_phase)) begin
      if (restart_skip == 0) begin
        restart_armed <= 1'b0;
      end else begin
        restart_skip <= restart_skip - 1;
      end
    end
    if (!rst_n) begin
      cut_after <= 1'b0;
      restart_busy_left <= 0;
    end else begin
      if (build_start) begin
        cut_after <= 1'b0;
      end else if (timeline_restart) begin
        cut_after <= 1'b1;
      end
      if (timeline_restart) begin
        restart_busy_left <= NUM_QUEUES_P + 4;
      end else if (restart_busy_left > 0) begin
        restart_busy_left <= restart_busy_left - 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Placement neighbour: fixed preload, budget and sweep sink
  // ---------------------------------------------------------------------------

  int plc_request;
  int plc_served;
  int plc_index[2];
  int plc_delay[2];
  sweep_grant_t got_beats[2][$];

  always @(posedge clk) begin
    // Drop the build at a reset, and the cut build at a restart, as placement does
    if (!rst_n || timeline_restart) begin
      preload_valid <= '0;
      budget_valid <= '0;
      sweep_ready <= '0;
      plc_served <= plc_request;
      for (int c = 0; c < 2; c++) begin
        plc_state[c] <= 0;
      end
    end else begin
      budget_valid <= '0;
      if (plc_served != plc_request) begin
        plc_served <= plc_request;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        case (plc_state[c])
          0: begin
            if (plc_served != plc_request) begin
              plc_index[c] <= 0;
              plc_state[c] <= 1;
              blocked_onus[c] <= '1;

              // Equalization settles the held ONUs before placement starts
              held_onus[c] <= held_value[c];
            end
          end
          1: begin
            int next;
            next = plc_index[c];
            if (preload_valid[c] && preload_ready[c]) begin
              next = plc_index[c] + 1;
              plc_index[c] <= next;
            end
            if (!preload_valid[c] || preload_ready[c]) begin
              if (next < preloads[c].size() && $urandom_range(99) < preload_percent) begin
                preload_valid[c] <= 1'b1;
                preload[c].queue <= queue_t'(preloads[c][next].queue);
                preload[c].words <= len_t'(preloads[c][next].words);
              end else begin
                preload_valid[c] <= 1'b0;
              end
            end
            if (next >= preloads[c].size()) begin
              plc_state[c] <= 2;
              plc_delay[c] <= (budget_delay > 0) ? budget_delay : $urandom_range(4);
            end
          end
          default: begin
            if (plc_delay[c] == 0) begin
              budget_valid[c] <= 1'b1;
              budget[c] <= budget_value[c];
              blocked_onus[c] <= blocked_value[c];
              plc_state[c] <= 0;
            end else begin
              plc_delay[c] <= plc_delay[c] - 1;
            end
          end
        endcase

        // Accept sweep beats with random ready
        sweep_ready[c] <= $urandom_range(99) < ready_percent;
        if (sweep_valid[c] && cut_window) begin
          mismatch("sweep record offered after a restart");
        end
        if (sweep_valid[c] && sweep_ready[c]) begin
          if (!build_open) begin
            mismatch("sweep beat outside a build");
          end
          got_beats[c].push_back(sweep[c]);
          if (sweep[c].last) begin
            terminators++;
            if (terminators == NUM_CHANNELS) begin
              build_end_cycle = cycle;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Report ingest neighbour: demand after RPT_LATENCY, in-flight adds
  // ---------------------------------------------------------------------------

  logic [DEMAND_W-1:0] demand_pipe[RPT_LATENCY];
  inflight_add_t got_inflight[$];

  always @(posedge clk) begin
    demand_pipe[0] <= demand_request ? DEMAND_W'(demand[int'(demand_queue)%NUM_QUEUES_P]) : 'x;
    for (int k = 1; k < RPT_LATENCY; k++) begin
      demand_pipe[k] <= demand_pipe[k-1];
    end
    if (rst_n && demand_request) begin
      if (!rpt_lock || lock_rise_cycle < 0 || cycle - lock_rise_cycle < 8) begin
        mismatch("demand request within 8 cycles of the lock");
      end
      if (demand_index >= model.refill_order.size() ||
          int'(demand_queue) != model.refill_order[demand_index]) begin
        mismatch($sformatf("demand request for queue %0d out of order", demand_queue));
      end
      demand_index++;
    end
    if (rst_n && inflight_add_valid) begin
      if (cut_window) begin
        mismatch("in-flight add after a restart");
      end
      if (!rpt_lock) begin
        mismatch("in-flight add without the lock");
      end
      got_inflight.push_back(inflight_add);
    end
  end

  assign demand_words = demand_pipe[RPT_LATENCY-1];

  // ---------------------------------------------------------------------------
  // Bucket neighbour: refill and debit after SLA_LATENCY
  // ---------------------------------------------------------------------------

  logic sla_valid_pipe[SLA_LATENCY];
  sla_rsp_t sla_data_pipe[SLA_LATENCY];

  always @(posedge clk) begin
    sla_rsp_t rsp;
    rsp = 'x;

    // Collect accepted refunds until the sweep takes them
    if (!rst_n) begin
      foreach (refund_pending[q]) begin
        refund_pending[q] = 0;
      end
    end else begin
      for (int k = 0; k < REFUND_PORTS; k++) begin
        if (refund_valid[k] && refund_ready[k]) begin
          int q;
          q = int'(refund[k].queue);
          if (sweep_seen && !sweep_closed) begin
            mismatch("refund accepted during the sweep");
          end
          refund_pending[q] = min2(refund_pending[q] + int'(refund[k].words), WORDS_MAX);
        end
      end
    end

    if (rst_n && sla_request) begin
      int q;
      bit in_order;
      q = int'(sla_request_data.queue);
      if (sla_busy || restart_busy) begin
        mismatch("bucket request while the bucket unit is busy");
      end
      if (cut_window && !timeline_restart) begin
        mismatch($sformatf("bucket request for queue %0d after a restart", q));
      end
      if (sla_last_request && sla_last_queue == sla_request_data.queue) begin
        mismatch($sformatf("two bucket requests for queue %0d in a row", q));
      end
      rsp = '0;

      // Drop a request of the restart cycle, whose bucket write the bucket reset overwrites and
      // whose refund stays
      if (timeline_restart) begin
        rsp.entry = entry[q];
      end else if (sla_request_data.op == SLA_REFILL) begin
        in_order = refill_index < model.refill_order.size();
        if (!in_order || q != model.refill_order[refill_index]) begin
          mismatch($sformatf("refill of queue %0d out of order", q));
        end
        refill_index++;
        if (entry[q].valid) begin
          bucket_refill(bucket[q], entry[q], int'(sla_interval_log2));
          rsp.entry = entry[q];
          // Give each queue the phase of its index
          rsp.phase = 3'(q);
          rsp.credit = BURST_W'(bucket[q].credit >> 8);
          rsp.allowance = BURST_W'(bucket[q].allowance >> 8);
          rsp.fixed_credit = BURST_W'(bucket[q].fixed_credit >> 8);
        end
      end else if (sla_request_data.op == SLA_DEBIT) begin
        debit_t d;
        if (!sweep_seen) begin
          sweep_seen = 1'b1;
          model.run_sweep(refund_pending, sealed);
          foreach (refund_pending[k]) begin
            refund_swept[k]   = refund_pending[k];
            refund_pending[k] = 0;
          end
        end
        if (q != debit_index) begin
          mismatch($sformatf("debit of queue %0d out of order, expected %0d", q, debit_index));
        end else begin
          d = model.debit[q];
          if (int'(sla_request_data.general_words) != d.general ||
              int'(sla_request_data.assured_words) != d.assured ||
              int'(sla_request_data.fixed_words) != d.fixed ||
              int'(sla_request_data.refund_words) != d.refund) begin
            mismatch($sformatf(
                     "debit of queue %0d got %0d %0d %0d %0d expected %0d %0d %0d %0d",
                     q,
                     sla_request_data.general_words,
                     sla_request_data.assured_words,
                     sla_request_data.fixed_words,
                     sla_request_data.refund_words,
                     d.general,
                     d.assured,
                     d.fixed,
                     d.refund
                     ));
          end
        end
        if (debit_index == NUM_QUEUES_P - 1) begin
          sweep_closed = 1'b1;
        end
        debit_index++;
        d.general = int'(sla_request_data.general_words);
        d.assured = int'(sla_request_data.assured_words);
        d.fixed   = int'(sla_request_data.fixed_words);
        d.refund  = int'(sla_request_data.refund_words);
        bucket_debit(bucket[q], entry[q], d, int'(sla_interval_log2));
        rsp.entry = entry[q];
        rsp.phase = 3'(q);
        rsp.credit = BURST_W'(bucket[q].credit >> 8);
        rsp.allowance = BURST_W'(bucket[q].allowance >> 8);
        rsp.fixed_credit = BURST_W'(bucket[q].fixed_credit >> 8);
      end else begin
        mismatch("unexpected bucket operation");
      end
    end
    // Reset every bucket at a restart as the bucket unit does, busy meanwhile, and keep the
    // refunds of the queues that the cut sweep has not debited
    if (rst_n && timeline_restart) begin
      foreach (bucket[k]) begin
        bucket_reset(bucket[k], entry[k]);
      end
      if (sweep_seen && !sweep_closed) begin
        for (int k = debit_index; k < NUM_QUEUES_P; k++) begin
          refund_pending[k] = min2(refund_pending[k] + refund_swept[k], WORDS_MAX);
        end
      end
      sweep_closed = 1'b1;
    end

    sla_last_request <= rst_n && sla_request;
    sla_last_queue <= sla_request_data.queue;
    sla_valid_pipe[0] <= rst_n && sla_request;
    sla_data_pipe[0] <= rsp;
    for (int k = 1; k < SLA_LATENCY; k++) begin
      sla_valid_pipe[k] <= rst_n && sla_valid_pipe[k-1];
      sla_data_pipe[k]  <= sla_data_pipe[k-1];
    end
  end

  assign sla_response = sla_valid_pipe[SLA_LATENCY-1];
  assign sla_response_data = sla_data_pipe[SLA_LATENCY-1];

  // ---------------------------------------------------------------------------
  // Cooperative neighbour: sealed words after FH_LATENCY, credit mirror
  // ---------------------------------------------------------------------------

  logic [LEN_W:0] fh_pipe[FH_LATENCY];
  int got_queries[$];
  fh_mirror_t got_mirrors[$];

  always @(posedge clk) begin
    fh_pipe[0] <= fh_query ? (LEN_W + 1)'(sealed[int'(fh_query_queue)%NUM_QUEUES_P]) : 'x;
    for (int k = 1; k < FH_LATENCY; k++) begin
      fh_pipe[k] <= fh_pipe[k-1];
    end
    if (rst_n && fh_query) begin
      if (cut_window) begin
        mismatch("fronthaul query after a restart");
      end
      if (!build_open) begin
        mismatch("fronthaul query outside a build");
      end
      got_queries.push_back(int'(fh_query_queue));
    end
    if (rst_n && event_bus.valid) begin
      mismatch("the allocator raised an event");
    end
    if (rst_n && fh_mirror_valid) begin
      if (cut_window) begin
        mismatch("credit mirror after a restart");
      end
      got_mirrors.push_back(fh_mirror);
    end
  end

  assign fh_debit_words = fh_pipe[FH_LATENCY-1];

  // ---------------------------------------------------------------------------
  // Refund sources
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      refund_valid <= '0;
    end else begin
      for (int k = 0; k < REFUND_PORTS; k++) begin
        if (!refund_valid[k] || refund_ready[k]) begin
          if ($urandom_range(999) < refund_percent) begin
            refund_valid[k] <= 1'b1;
            refund[k].queue <= queue_t'($urandom_range(NUM_QUEUES_P - 1));
            refund[k].words <= len_t'($urandom_range(1, 400));
          end else begin
            refund_valid[k] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table and traffic generation
  // ---------------------------------------------------------------------------

  // Draw one service entry that passes the commit checks
  function automatic service_entry_t random_entry(onu_t o, bit worst);
    service_entry_t e;
    int extra;
    int rate;
    e = '0;
    e.onu = o;
    if (worst) begin
      e.valid = 1'b1;
      e.policy = channel_policy_e'($urandom_range(2, 3));
      e.weight = 8'd1;
      e.burst_size = 16'hFFFF;
      e.max_rate = 24'hFFFF00;
      return e;
    end
    e.valid = $urandom_range(99) < 88;
    case ($urandom_range(
        19
    ))
      0, 1, 2: e.tier = TIER_NONE;
      3, 4, 5, 6, 7, 8: e.tier = TIER_NON_ASSURED;
      9, 10, 11, 12, 13, 14, 15: e.tier = TIER_BEST_EFFORT;
      default: e.tier = TIER_FRONTHAUL;
    endcase
    e.policy = channel_policy_e'($urandom_range(3));
    e.weight = ($urandom_range(9) == 0) ? 8'd0 : 8'($urandom_range(1, 255));
    e.fixed_rate = ($urandom_range(2) == 0) ? 16'($urandom_range(1, 300)) : '0;
    e.assured_rate = ($urandom_range(3) == 0) ? 24'($urandom_range(1, 120 * 256)) : '0;
    extra = $urandom_range(4000 * 256);
    rate = int'(e.fixed_rate) * 256 + int'(e.assured_rate) + extra;
    e.max_rate = 24'(min2(rate, 24'hFFFFFF));
    e.burst_size = 16'(min2(int'(e.max_rate) / 256 + 600 + $urandom_range(6000), 65535));
    return e;
  endfunction

  // Draw ONU and profile tables and a service table with contiguous ONU ranges
  task automatic random_tables(bit scattered, bit worst);
    int q;
    int o;
    for (int p = 0; p < NUM_PROFILES; p++) begin
      profile_table[p] = '0;
      profile_table[p].guard = worst ? 8'd4 : 8'($urandom_range(2, 64));
      profile_table[p].preamble = worst ? 8'd8 : 8'($urandom_range(2, 200));
      profile_table[p].delimiter = worst ? 4'd2 : 4'($urandom_range(15));
    end
    for (int k = 0; k < NUM_ONUS; k++) begin
      onu_table[k].active  = worst || ($urandom_range(99) < 90);
      onu_table[k].profile = profile_t'($urandom_range(NUM_PROFILES - 1));
      if (worst) begin
        onu_table[k].channels = (NUM_CHANNELS == 1) ? 2'b01 : 2'b11;
      end else if (NUM_CHANNELS == 1) begin
        onu_table[k].channels = ($urandom_range(19) == 0) ? 2'b00 : 2'b01;
      end else begin
        onu_table[k].channels = 2'($urandom_range(1, 3));
      end
    end
    q = 0;
    o = 0;
    while (q < NUM_QUEUES_P) begin
      int count;
      count = worst ? 4 : $urandom_range(1, (NUM_QUEUES_P < 64) ? 3 : 7);
      for (int k = 0; k < count && q < NUM_QUEUES_P; k++) begin
        onu_t owner;
        owner = scattered ? onu_t'($urandom_range((NUM_QUEUES_P < 64) ? 3 : 255)) : onu_t'(o);
        entry[q] = random_entry(owner, worst);
        if (worst) begin
          entry[q].tier = (q % 4 == 3) ? TIER_BEST_EFFORT : TIER_NON_ASSURED;
          entry[q].assured_rate = (q % 4 >= 2) ? 24'd256 : 24'd0;
        end
        bucket_reset(bucket[q], entry[q]);
        q++;
      end
      o = (o + 1) % NUM_ONUS;
    end
  endtask

  // Change part of the service table as a commit would, resetting those buckets
  task automatic random_commit();
    for (int q = 0; q < NUM_QUEUES_P; q++) begin
      if ($urandom_range(9) == 0) begin
        entry[q] = random_entry(entry[q].onu, 1'b0);
        bucket_reset(bucket[q], entry[q]);
      end
    end
    if ($urandom_range(3) == 0) begin
      int k;
      k = $urandom_range(NUM_ONUS - 1);
      onu_table[k].active = !onu_table[k].active;
    end
  endtask

  // Draw the configuration, demand, preloads, budgets and sealed words of one build
  task automatic random_build(int kind);
    interval_value = (kind == KIND_WORST) ? 0 : $urandom_range(3);
    plan_percent = (kind == KIND_WORST) ? 0 : 40;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.drift_margin = 3'($urandom_range(1, 7));
    cfg.quantum = ($urandom_range(1) == 0) ? 16'($urandom_range(1, 40)) :
        16'($urandom_range(1, 3000));
    cfg.round_limit = 4'($urandom_range(1, 8));
    if (kind == KIND_POLL || $urandom_range(3) == 0) begin
      cfg.report_interval = 8'($urandom_range(1, 6));
      cfg.report_grant_words = 16'($urandom_range(0, 300));
    end
    if (kind == KIND_ROUNDS) begin
      cfg.quantum = 16'($urandom_range(1, 3));
      cfg.round_limit = 4'($urandom_range(1, 8));
    end
    if (kind == KIND_WORST) begin
      cfg.drift_margin = 3'd1;
      cfg.quantum = 16'd1;
      cfg.round_limit = 4'd8;
      cfg.report_interval = '0;
    end

    for (int q = 0; q < NUM_QUEUES_P; q++) begin
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: demand[q] = 0;
        4, 5, 6, 7: demand[q] = $urandom_range(1, 3000);
        8: demand[q] = $urandom_range(3000, 70000);
        default: demand[q] = (1 << DEMAND_W) - 1;
      endcase
      if (kind == KIND_POLL && $urandom_range(1) == 0) begin
        demand[q] = 0;
      end
      if (kind == KIND_ROUNDS) begin
        demand[q] = (q % 9 != 4) ? 0 : $urandom_range(1, 1200);
      end
      if (kind == KIND_WORST) begin
        demand[q] = (1 << DEMAND_W) - 1;
      end
      sealed[q] = ($urandom_range(1) == 0) ? $urandom_range(1, 500) : 0;
    end

    for (int c = 0; c < 2; c++) begin
      int entries;
      preloads[c].delete();
      entries = (kind == KIND_WORST) ? PERIODIC_ENTRIES :
          $urandom_range((NUM_QUEUES_P < 64) ? 4 : 40);
      for (int k = 0; k < entries; k++) begin
        preload_t p;
        p.queue = $urandom_range(NUM_QUEUES_P - 1);
        p.words = (kind == KIND_WORST) ? 1 : $urandom_range(1, 600);
        preloads[c].push_back(p);
      end
      case (kind)
        KIND_TIGHT: begin
          budget_value[c].capacity = DEMAND_W'($urandom_range(3000));
          budget_value[c].slots = 11'($urandom_range(12));
        end
        KIND_ROUNDS: begin
          budget_value[c].capacity = DEMAND_W'($urandom_range(20000, 56000));
          budget_value[c].slots = 11'(MAX_GRANTS);
        end
        KIND_WORST: begin
          budget_value[c].capacity = DEMAND_W'(56000);
          budget_value[c].slots = 11'(MAX_GRANTS);
        end
        default: begin
          budget_value[c].capacity = ($urandom_range(5) == 0) ? DEMAND_W'($urandom_range(2000)) :
              DEMAND_W'($urandom_range(2000, 56000));
          budget_value[c].slots = ($urandom_range(5) == 0) ? 11'($urandom_range(30)) :
              11'($urandom_range(30, MAX_GRANTS));
        end
      endcase
      blocked_value[c] = '0;
      held_value[c] = '0;
      quiet_value[c] = (kind != KIND_WORST) && (c < NUM_CHANNELS) && ($urandom_range(2) == 0);
      if (kind != KIND_WORST) begin
        for (int k = 0; k < 6; k++) begin
          blocked_value[c][$urandom_range(NUM_ONUS-1)] = 1'b1;
          if (c < NUM_CHANNELS) held_value[c][$urandom_range(NUM_ONUS-1)] = 1'b1;
        end
        if (NUM_QUEUES_P < 64 && $urandom_range(3) == 0) begin
          blocked_value[c][$urandom_range(3)] = 1'b1;
        end
        if (NUM_QUEUES_P < 64 && c < NUM_CHANNELS && $urandom_range(1) == 0) begin
          held_value[c][$urandom_range(3)] = 1'b1;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // One build from start pulse to the last terminator
  // ---------------------------------------------------------------------------

  task automatic prepare_model();
    model.frame = frame_next;
    model.cfg = cfg;
    model.interval_log2 = interval_value;
    model.onu = onu_table;
    model.profile = profile_table;
    for (int q = 0; q < NUM_QUEUES_P; q++) begin
      model.entry[q]  = entry[q];
      model.bucket[q] = bucket[q];
      model.demand[q] = demand[q];
    end
    for (int c = 0; c < 2; c++) begin
      model.capacity[c] = int'(budget_value[c].capacity);
      model.slots[c] = int'(budget_value[c].slots);
      model.quiet[c] = quiet_value[c];
      for (int o = 0; o < NUM_ONUS; o++) begin
        model.blocked[c][o] = blocked_value[c][o];
        model.held[c][o] = held_value[c][o];
      end
    end
    model.run_passes(preloads);
    if (model.advance[0] != 0 || model.advance[1] != 0) begin
      advanced_builds++;
    end
  endtask

  task automatic open_build();
    build_errors = 0;
    refill_index = 0;
    demand_index = 0;
    debit_index  = 0;
    terminators  = 0;
    got_beats[0].delete();
    got_beats[1].delete();
    got_inflight.delete();
    got_queries.delete();
    got_mirrors.delete();
    sweep_seen   = 1'b0;
    sweep_closed = 1'b0;
    build_open   = 1'b1;
  endtask

  // Pulse the build start and hand the preloads to the placement neighbours
  task automatic start_build(bit commit);
    for (int q = 0; q < NUM_QUEUES_P; q++) begin
      queue_active[q] = entry[q].valid && onu_table[entry[q].onu].active;
    end
    prepare_model();
    open_build();
    if (commit) begin
      sla_busy <= 1'b1;
    end
    @(posedge clk);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      quiet_frame[c] <= quiet_value[c];
    end
    sla_interval_log2 <= 2'(interval_value);
    build_start <= 1'b1;
    build_frame <= frame_next;
    plc_request++;
    @(posedge clk);
    build_start <= 1'b0;
    build_start_cycle = cycle;
    if (commit) begin
      fork
        begin
          repeat (busy_cycles) @(posedge clk);
          sla_busy <= 1'b0;
        end
      join_none
    end
    fork
      send_plans(frame_next);
    join_none
  endtask

  // Plan windows 16 frames ahead while the build runs, as the window planner does
  task automatic send_plans(frame_t build);
    repeat ((NUM_QUEUES_P < 64) ? $urandom_range(5, 15) : $urandom_range(20, 300)) @(posedge clk);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int frames;
      if ($urandom_range(99) >= plan_percent) continue;
      frames = $urandom_range(1, 3);
      for (int j = 0; j < frames; j++) begin
        send_plan(c, build + frame_t'(16 + j), j == 0);
      end
    end
  endtask

  task automatic send_plan(int c, frame_t f, bit opening);
    window_plan_t beat;
    beat = '0;
    beat.frame = f;
    beat.slices.open.valid = opening;
    beat.slices.open_end = opening ? word_t'(WORDS_PER_FRAME) : '0;
    beat.slices.tail_end = opening ? '0 : word_t'(WORDS_PER_FRAME);
    @(posedge clk);
    window_plan_valid[c] <= 1'b1;
    window_plan[c] <= beat;
    model.plan(c, f);
    @(posedge clk);
    window_plan_valid[c] <= 1'b0;
  endtask

  // Wait for the terminators and check that nothing is left over
  task automatic finish_build(string label);
    int waited;
    int cycles;
    waited = 0;
    while (terminators < NUM_CHANNELS && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    repeat (12) @(posedge clk);
    if (terminators < NUM_CHANNELS) begin
      mismatch("build did not finish");
    end
    compare_collected();
    if (debit_index != NUM_QUEUES_P) begin
      mismatch($sformatf("%0d debits of %0d", debit_index, NUM_QUEUES_P));
    end
    if (refill_index != NUM_QUEUES_P || demand_index != NUM_QUEUES_P) begin
      mismatch($sformatf("%0d refills and %0d demand reads", refill_index, demand_index));
    end
    if (rpt_lock) begin
      mismatch("lock still held after the sweep");
    end
    cycles = int'(build_end_cycle - build_start_cycle);
    if (cycles > worst_cycles) begin
      worst_cycles = cycles;
    end
    if (check_budget && NUM_QUEUES_P == NUM_QUEUES && cycles > BUDGET_CYCLES) begin
      mismatch($sformatf("build took %0d cycles against %0d", cycles, BUDGET_CYCLES));
    end
    build_open = 1'b0;
    if (build_errors == 0) begin
      passed++;
      $display("%s: %s frame %0d passed, %0d cycles, %0d and %0d rounds, %0d beats, %0d adds",
               NAME, label, frame_next, cycles, model.rounds_run[0], model.rounds_run[1],
               got_beats[0].size() + got_beats[1].size(), got_inflight.size());
    end else begin
      failed++;
      $display("%s: %s frame %0d failed with %0d mismatches", NAME, label, frame_next,
               build_errors);
    end
    frame_next++;
  endtask

  // Compare what the neighbours collected with the model, item by item
  task automatic compare_collected();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (got_beats[c].size() != model.beats[c].size()) begin
        mismatch($sformatf(
                 "channel %0d sent %0d of %0d beats", c, got_beats[c].size(), model.beats[c].size()
                 ));
      end
      for (int k = 0; k < got_beats[c].size() && k < model.beats[c].size(); k++) begin
        if (got_beats[c][k] != model.beats[c][k]) begin
          mismatch(
              $sformatf(
              "channel %0d beat %0d got %p expected %p", c, k, got_beats[c][k], model.beats[c][k]));
        end
      end
    end
    if (got_inflight.size() != model.inflight.size()) begin
      mismatch($sformatf("%0d of %0d in-flight adds", got_inflight.size(), model.inflight.size()));
    end
    for (int k = 0; k < got_inflight.size() && k < model.inflight.size(); k++) begin
      inflight_t e;
      e = model.inflight[k];
      if (int'(got_inflight[k].queue) != e.queue || got_inflight[k].granted != e.granted ||
          int'($signed(
              got_inflight[k].words
          )) != e.words || int'(got_inflight[k].frame) != e.frame) begin
        mismatch($sformatf(
                 "in-flight add %0d got queue %0d granted %0d words %0d expected %0d %0d %0d",
                 k,
                 got_inflight[k].queue,
                 got_inflight[k].granted,
                 $signed(
                     got_inflight[k].words
                 ),
                 e.queue,
                 e.granted,
                 e.words
                 ));
      end
    end
    if (got_queries.size() != model.query_order.size()) begin
      mismatch($sformatf(
               "%0d of %0d fronthaul queries", got_queries.size(), model.query_order.size()));
    end
    for (int k = 0; k < got_queries.size() && k < model.query_order.size(); k++) begin
      if (got_queries[k] != model.query_order[k]) begin
        mismatch($sformatf(
                 "query %0d for queue %0d expected %0d", k, got_queries[k], model.query_order[k]));
      end
    end
    if (got_mirrors.size() != model.mirror.size()) begin
      mismatch($sformatf("%0d of %0d mirrors", got_mirrors.size(), model.mirror.size()));
    end
    for (int k = 0; k < got_mirrors.size() && k < model.mirror.size(); k++) begin
      if (int'(got_mirrors[k].queue) != model.mirror[k].queue ||
          int'(got_mirrors[k].credit) != model.mirror[k].credit) begin
        mismatch($sformatf(
                 "mirror %0d got queue %0d credit %0d expected %0d %0d",
                 k,
                 got_mirrors[k].queue,
                 got_mirrors[k].credit,
                 model.mirror[k].queue,
                 model.mirror[k].credit
                 ));
      end
    end
  endtask

  // Pulse the reset and let the neighbours and the model start over
  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    model.reset();
    build_open = 1'b0;
    sla_busy <= 1'b0;
    rst_n <= 1'b1;
  endtask

  task automatic pulse_restart();
    @(posedge clk);
    restart_pulse <= 1'b1;
    @(posedge clk);
    restart_pulse <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Window story, with the expected values worked out by hand from the specification
  // ---------------------------------------------------------------------------

  // Queues 0 and 1 have an assured rate of 1,000 words, a maximum rate of 3,000 and a burst
  // size of 3,000. A window planned at the first build quiets frame F + 16 on their home
  // channel. With k = 1 both are served 2,000 words at F + 15, none at F + 16 and 2,000 at
  // F + 17. With k = 2 and F even, queue 0 is served 4,000 words at F + 14 and F + 18 and
  // none at F + 16, while queue 1 keeps its 2,000 words at every odd frame.
  localparam int STORY_BUILDS = 20;
  localparam int STORY_QUEUES = 2;
  localparam int STORY_RATE = 1000;
  localparam int STORY_FIRST = 2000;

  function automatic int story_words(int interval_log2, int q, int b);
    int k;
    k = 1 << interval_log2;
    if (((b - q) % k) != 0) return 0;
    if (b == 16) return 0;
    if (b < k) return STORY_RATE * (b + 1);
    if (b == 16 - k || b == 16 + k) return 2 * k * STORY_RATE;
    return k * STORY_RATE;
  endfunction

  function automatic service_entry_t story_entry(channel_policy_e policy);
    service_entry_t e;
    e = '0;
    e.valid = 1'b1;
    e.tier = TIER_NONE;
    e.policy = policy;
    e.weight = 8'd1;
    e.assured_rate = 24'(STORY_RATE * 256);
    e.max_rate = 24'(3 * STORY_RATE * 256);
    e.burst_size = 16'(3 * STORY_RATE);
    return e;
  endfunction

  // One ONU with both story queues, all other entries invalid
  task automatic story_tables();
    for (int p = 0; p < NUM_PROFILES; p++) begin
      profile_table[p] = '0;
      profile_table[p].guard = 8'd4;
      profile_table[p].preamble = 8'd8;
      profile_table[p].delimiter = 4'd2;
    end
    for (int k = 0; k < NUM_ONUS; k++) begin
      onu_table[k] = '0;
    end
    onu_table[0].active   = 1'b1;
    onu_table[0].channels = (NUM_CHANNELS == 1) ? 2'b01 : 2'b11;
    for (int q = 0; q < NUM_QUEUES_P; q++) begin
      entry[q] = '0;
    end
    for (int q = 0; q < STORY_QUEUES; q++) begin
      entry[q] = story_entry((NUM_CHANNELS == 1) ? POLICY_CH0 : POLICY_CH1);
    end
    for (int q = 0; q < NUM_QUEUES_P; q++) begin
      bucket_reset(bucket[q], entry[q]);
    end
  endtask

  // Set the demand, budget and quiet channels of one story build
  task automatic story_build(int b);
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.drift_margin = 3'd1;
    cfg.quantum = 16'd1;
    cfg.round_limit = 4'd1;
    for (int q = 0; q < NUM_QUEUES_P; q++) begin
      demand[q] = (q < STORY_QUEUES) ? 50000 : 0;
      sealed[q] = 0;
    end
    for (int c = 0; c < 2; c++) begin
      preloads[c].delete();
      blocked_value[c] = '0;
      held_value[c] = '0;
      budget_value[c].capacity = DEMAND_W'(56000);
      budget_value[c].slots = 11'(MAX_GRANTS);
      quiet_value[c] = (b == 16) && (c == NUM_CHANNELS - 1);
    end
  endtask

  // Compare the words granted with the hand-worked values
  task automatic story_check(int interval_log2, int b);
    int errors;
    errors = 0;
    for (int q = 0; q < STORY_QUEUES; q++) begin
      int words;
      words = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        foreach (got_beats[c][k]) begin
          if (!got_beats[c][k].last && int'(got_beats[c][k].queue) == q) begin
            words += int'(got_beats[c][k].words);
          end
        end
      end
      if (words != story_words(interval_log2, q, b)) begin
        errors++;
        $display("%s: story of k = %0d build %0d queue %0d got %0d words, expected %0d", NAME,
                 1 << interval_log2, b, q, words, story_words(interval_log2, q, b));
      end
    end
    if (errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("%s: window story of k = %0d build %0d failed", NAME, 1 << interval_log2, b);
    end
  endtask

  // Serve two queues around a one-frame window, from reset
  task automatic run_window_story(int interval_log2);
    $display("%s: window story of k = %0d from frame %0d", NAME, 1 << interval_log2, STORY_FIRST);
    apply_reset();
    repeat (NUM_QUEUES_P + 20) @(posedge clk);
    story_tables();
    ready_percent  = 100;
    refund_percent = 0;
    plan_percent   = 0;
    interval_value = interval_log2;
    frame_next     = frame_t'(STORY_FIRST);
    for (int b = 0; b < STORY_BUILDS; b++) begin
      story_build(b);
      start_build(1'b0);
      if (b == 0) begin
        send_plan(NUM_CHANNELS - 1, frame_t'(STORY_FIRST + 16), 1'b1);
      end
      finish_build("window story");
      story_check(interval_log2, b);
      repeat (10) @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  localparam int EVENT_NONE = 0;
  localparam int EVENT_RESTART_BEFORE = 1;
  localparam int EVENT_RESTART_CUT = 2;
  localparam int EVENT_RESET_BEFORE = 3;
  localparam int EVENT_RESET_DURING = 4;

  localparam int TABLES_KEEP = 0;
  localparam int TABLES_CONTIGUOUS = 1;
  localparam int TABLES_SCATTERED = 2;
  localparam int TABLES_WORST = 3;

  typedef struct {
    int kind;
    bit commit;
    int event_kind;
    int tables;
    int frame;
    int phase;
    string label;
  } step_t;

  step_t plan[$];

  function automatic void add_step(int kind, bit commit, int event_kind, int tables, int frame,
                                   string label);
    step_t step;
    step.kind = kind;
    step.commit = commit;
    step.event_kind = event_kind;
    step.tables = tables;
    step.frame = frame;
    step.phase = 0;
    step.label = label;
    plan.push_back(step);
  endfunction

  // Cut a build of the given kind by a restart in one phase, then build from the cleared state
  function automatic void add_cut(int kind, int phase);
    add_step(kind, 1'b0, EVENT_RESTART_CUT, TABLES_KEEP, 0, "");
    plan[$].phase = phase;
  endfunction

  // Cycles to stay in a phase before the restart fires
  function automatic int phase_skip(int phase);
    case (phase)
      PHASE_BUDGET: return $urandom_range(100);
      PHASE_PRELOAD: return $urandom_range(40);
      PHASE_ASSURED, PHASE_SWEEP: return $urandom_range(NUM_QUEUES_P);
      PHASE_ROUNDS: return $urandom_range((NUM_QUEUES_P < 64) ? 4 : 100);
      default: return 0;
    endcase
  endfunction

  // Start a build, let the armed restart cut it, and check that the first build of the new
  // timeline grants from the cleared state within the cycle budget
  task automatic run_cut(step_t step, int index);
    int waited;
    int next_kind;
    int cut_errors;
    string phase;
    phase = phase_name(step.phase);
    random_build(step.kind);
    if (step.phase == PHASE_PRELOAD) begin
      preload_percent = 10;
      while (preloads[0].size() < 12) begin
        preloads[0].push_back('{queue: $urandom_range(NUM_QUEUES_P - 1), words: 100});
      end
    end
    if (step.phase == PHASE_BUDGET) begin
      budget_delay = 400;
    end
    restart_phase = step.phase;
    restart_skip  = phase_skip(step.phase);
    restart_armed = 1'b1;
    start_build(1'b0);

    // Wait for the restart, and drop the cut build
    waited = 0;
    while (restart_armed && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (restart_armed) begin
      restart_armed = 1'b0;
      mismatch($sformatf("the build never reached its %s", phase));
      pulse_restart();
    end
    $display("%s: restart in the %s of frame %0d, %0d cycles after its start", NAME, phase,
             frame_next, int'(cycle - build_start_cycle));
    model.restart();
    build_open = 1'b0;
    preload_percent = 70;
    budget_delay = 0;

    // Start the first build of the new timeline while the allocator clears its state
    repeat ($urandom_range(3, 12)) @(posedge clk);
    next_kind = (step.kind == KIND_WORST) ? KIND_WORST : (index % 2 == 0) ? KIND_POLL : KIND_ROUNDS;
    frame_next = frame_t'($urandom_range(2, 6));
    random_build(next_kind);
    check_budget = 1'b1;
    cut_errors   = build_errors;
    start_build(1'b0);
    build_errors += cut_errors;
    finish_build($sformatf("after a restart in the %s", phase));
    check_budget = 1'b0;
    repeat ($urandom_range(1, 40)) @(posedge clk);
  endtask

  // Run one step of the plan, which is one build unless a reset cuts it short
  task automatic run_step(step_t step, int index);
    if (step.tables != TABLES_KEEP) begin
      random_tables(step.tables == TABLES_SCATTERED, step.tables == TABLES_WORST);
    end
    if (step.event_kind == EVENT_RESET_BEFORE) begin
      apply_reset();
      repeat (NUM_QUEUES_P + 20) @(posedge clk);
    end
    if (step.event_kind == EVENT_RESTART_BEFORE) begin
      pulse_restart();
      model.restart();
    end
    if (step.frame != 0) begin
      frame_next = frame_t'(step.frame);
    end
    if (step.commit && step.kind != KIND_WORST) begin
      random_commit();
    end
    ready_percent  = (step.kind == KIND_WORST || index % 3 == 0) ? 100 : $urandom_range(30, 100);
    refund_percent = (step.kind == KIND_WORST) ? 0 : 20;
    if (step.event_kind == EVENT_RESTART_CUT) begin
      run_cut(step, index);
      return;
    end

    random_build(step.kind);
    start_build(step.commit);
    if (step.event_kind == EVENT_RESET_DURING) begin
      repeat ($urandom_range(50, 1500)) @(posedge clk);
      apply_reset();
      $display("%s: reset applied during frame %0d", NAME, frame_next);
      frame_next += 5;
      return;
    end
    finish_build(step.label);
    repeat ($urandom_range(1, 40)) @(posedge clk);
  endtask

  initial begin
    model = new(NUM_QUEUES_P, NUM_CHANNELS);
    done = 1'b0;
    passed = 0;
    failed = 0;
    cycle = 0;
    lock_rise_cycle = -1;
    worst_cycles = 0;
    advanced_builds = 0;
    interval_value = 0;
    plan_percent = 40;
    window_plan_valid = '0;
    sla_interval_log2 = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) window_plan[c] = '0;
    rst_n = 1'b0;
    build_start = 1'b0;
    build_frame = '0;
    quiet_frame = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) held_onus[c] = '0;
    for (int c = 0; c < 2; c++) held_value[c] = '0;
    model.held_served = 0;
    restart_pulse = 1'b0;
    restart_armed = 1'b0;
    restart_phase = 0;
    restart_skip = 0;
    check_budget = 1'b0;
    budget_delay = 0;
    sla_busy = 1'b0;
    ready_percent = 80;
    preload_percent = 70;
    refund_percent = 20;
    busy_cycles = NUM_QUEUES_P;
    build_open = 1'b0;
    frame_next = 32'd1000;
    plc_request = 0;
    cfg = '0;

    // Start the first build while the memories are still being cleared
    add_step(KIND_RANDOM, 1'b0, EVENT_NONE, TABLES_CONTIGUOUS, 0, "build during clear");

    // Random builds back to back, some after a commit
    for (int b = 0; b < BUILDS; b++) begin
      add_step(KIND_RANDOM, b % 4 == 3, EVENT_NONE, TABLES_KEEP, 0, "random");
    end

    // Tight budgets, several granting rounds, and idle queues polled
    for (int b = 0; b < BUILDS / 2; b++) begin
      add_step(KIND_TIGHT, 1'b0, EVENT_NONE, TABLES_KEEP, 0, "tight");
    end
    for (int b = 0; b < BUILDS / 2; b++) begin
      add_step(KIND_ROUNDS, 1'b0, EVENT_NONE, TABLES_KEEP, 0, "rounds");
    end
    for (int b = 0; b < BUILDS / 2; b++) begin
      add_step(KIND_POLL, 1'b0, EVENT_NONE, TABLES_KEEP, 0, "poll");
    end

    // Queues of one ONU spread over the table
    for (int b = 0; b < BUILDS / 2; b++) begin
      add_step(b % 2 == 0 ? KIND_TIGHT : KIND_RANDOM, 1'b0, EVENT_NONE,
               (b == 0) ? TABLES_SCATTERED : TABLES_KEEP, 0, "scattered");
    end

    // Timeline restart between builds, then in every phase of a build
    add_step(KIND_POLL, 1'b0, EVENT_RESTART_BEFORE, TABLES_CONTIGUOUS, 3, "after restart");
    for (int phase = 0; phase < PHASES; phase++) begin
      add_cut((phase == PHASE_ROUNDS) ? KIND_ROUNDS : KIND_RANDOM, phase);
      add_cut(KIND_POLL, phase);
    end
    add_step(KIND_POLL, 1'b0, EVENT_NONE, TABLES_KEEP, 1, "after restart");

    // Reset in the middle of a build, then carry on
    add_step(KIND_RANDOM, 1'b0, EVENT_RESET_DURING, TABLES_KEEP, 0, "");
    add_step(KIND_RANDOM, 1'b0, EVENT_NONE, TABLES_KEEP, 0, "after reset");
    add_step(KIND_TIGHT, 1'b0, EVENT_NONE, TABLES_KEEP, 0, "after reset");

    // Worst case for the cycle budget from cleared deficits, also behind a commit
    add_step(KIND_WORST, 1'b0, EVENT_RESET_BEFORE, TABLES_WORST, 0, "worst case");
    add_step(KIND_WORST, 1'b1, EVENT_NONE, TABLES_KEEP, 0, "worst case after commit");
    add_cut(KIND_WORST, PHASE_SWEEP);
    add_cut(KIND_WORST, PHASE_BUDGET);

    wait (start);
    $display("%s: %0d channels, %0d queues, %0d steps", NAME, NUM_CHANNELS, NUM_QUEUES_P,
             plan.size());
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    foreach (plan[k]) begin
      if (plan[k].kind == KIND_WORST && plan[k].event_kind == EVENT_RESET_BEFORE) begin
        worst_cycles = 0;
      end
      run_step(plan[k], k);
    end

    $display("%s: %0d random builds served queues in advance of a window", NAME, advanced_builds);
    $display("%s: %0d queues served in advance of an assured hold", NAME, model.held_served);
    if (model.held_served > 0) begin
      passed++;
    end else begin
      failed++;
      $display("%s: no queue was served in advance of an assured hold", NAME);
    end
    run_window_story(0);
    run_window_story(1);

    $display("%s: longest worst-case build %0d cycles against %0d", NAME, worst_cycles,
             BUDGET_CYCLES);
    if (NUM_QUEUES_P == NUM_QUEUES && worst_cycles > BUDGET_CYCLES) begin
      failed++;
      $display("%s: cycle budget failed", NAME);
    end else begin
      passed++;
      $display("%s: cycle budget passed", NAME);
    end

    done = 1'b1;
  end

endmodule
