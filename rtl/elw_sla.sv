// Service table and token buckets

module elw_sla
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Window, poll and margin settings and the profiles for the window capacity check
    input config_t        config_shadow_i,
    input profile_entry_t profile_shadow_i[NUM_PROFILES],

    // ONU tables
    input onu_entry_t onu_active_i[NUM_ONUS],
    input onu_entry_t onu_shadow_i[NUM_ONUS],

    // Timeline restart
    input logic timeline_restart_i,

    // Commit
    input  logic                            check_start_i,
    output logic                            check_done_o,
    output commit_status_e                  check_status_o,
    input  logic                            commit_swap_i,
    output logic           [NUM_QUEUES-1:0] queue_active_o,
    output logic                            busy_o,

    // Fixed entry lengths from the periodic checks
    input logic fixed_valid_i,
    output logic fixed_ready_o,
    input queue_t fixed_queue_i,
    input len_t fixed_length_i,
    input logic fixed_done_i,
    input logic [$clog2(PERIODIC_ENTRIES):0] periodic_used_i[NUM_CHANNELS],
    input logic [RESERVE_W-1:0] periodic_reserve_i[NUM_CHANNELS],
    input logic [NUM_CHANNELS-1:0] periodic_done_i,

    // Bucket operations from the allocator
    input  logic                         request_i,
    input  sla_req_t                     request_data_i,
    output logic     [         1:0]      interval_log2_o,
    output logic     [NUM_ONUS-1:0][3:0] assured_phases_o,
    output logic                         response_o,
    output sla_rsp_t                     response_data_o,

    // Host table and events
    /* verilator lint_off UNUSEDSIGNAL */
    // The service table has one channel
    input  table_req_t table_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output table_rsp_t table_rsp_o,
    output event_t     event_o
);

  `include "elw_assert.svh"

  // Service interval of the active tables and of the last check
  logic [1:0] interval_log2_q;
  logic [1:0] check_interval_log2;

  localparam int unsigned SERVICE_W = $bits(service_entry_t);
  localparam int unsigned BUCKET_W = $bits(bucket_t);
  localparam int unsigned SUM_W = CREDIT_W + 3;

  typedef enum logic [2:0] {
    MODE_CLEAR,
    MODE_IDLE,
    MODE_HOST,
    MODE_CHECK,
    MODE_COPY,
    MODE_RESTART
  } sla_mode_e;

  // Scale integer words to the 8-bit fraction of a bucket
  function automatic logic signed [SUM_W-1:0] scale_words(logic [LEN_W:0] words);
    return $signed(SUM_W'({words, RATE_FRAC_W'(0)}));
  endfunction

  // Hold a bucket sum within 0 and the cap
  function automatic logic [CREDIT_W-1:0] clamp(logic signed [SUM_W-1:0] sum,
                                                logic [CREDIT_W-1:0] cap);
    if (sum < 0) begin
      return '0;
    end else if (sum > $signed(SUM_W'(cap))) begin
      return cap;
    end else begin
      return sum[CREDIT_W-1:0];
    end
  endfunction

  // Hold a bucket sum at 0 and above
  function automatic logic [CREDIT_W-1:0] floor_zero(logic signed [SUM_W-1:0] sum);
    return (sum < 0) ? '0 : sum[CREDIT_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Mode sequencing
  // ---------------------------------------------------------------------------

  sla_mode_e       mode_q;
  queue_t          sweep_addr_q;
  logic            sweep_last;
  logic            copy_write_q;
  logic            active_bank_q;
  logic            first_commit_q;
  logic            swap_pending_q;
  logic            restart_pending_q;
  logic            check_pending_q;
  logic            check_begin;
  logic            check_reads_done_q;
  logic            check_drained;
  logic            check_read;
  logic            check_idle;
  logic            host_start;
  logic            host_write_q;
  logic            table_busy_q;
  logic            ack_q;
  logic            apply_valid_q;
  logic            fixed_take;
  logic            phase_write;
  logic      [2:0] phase_written;
  logic            bucket_idle;

  assign sweep_last = (sweep_addr_q == queue_t'(NUM_QUEUES - 1));
  assign check_drained = check_reads_done_q && check_idle && fixed_done_i;

  // Begin a waiting check only when no swap or restart goes before it
  assign check_begin = (mode_q == MODE_IDLE) && !swap_pending_q && !restart_pending_q &&
      check_pending_q;

  // Serve a host access only when no commit or restart work waits
  assign host_start = (mode_q == MODE_IDLE) && !swap_pending_q && !restart_pending_q &&
      !check_pending_q && table_req_i.valid && (table_req_i.table_id == TBL_SERVICE) &&
      !table_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= MODE_CLEAR;
      sweep_addr_q <= '0;
      copy_write_q <= 1'b0;
      active_bank_q <= 1'b0;
      first_commit_q <= 1'b1;
      check_reads_done_q <= 1'b0;
      host_write_q <= 1'b0;
    end else begin
      unique case (mode_q)
        // Sweep once, clearing every entry after reset or resetting every bucket after a restart
        MODE_CLEAR, MODE_RESTART: begin
          sweep_addr_q <= sweep_addr_q + 1'b1;
          if (sweep_last) begin
            mode_q <= MODE_IDLE;
          end
        end
        MODE_IDLE: begin
          sweep_addr_q <= '0;
          copy_write_q <= 1'b0;
          check_reads_done_q <= 1'b0;
          // Let bucket requests in flight write before the copy sweep takes the write port
          if (swap_pending_q) begin
            if (bucket_idle) begin
              mode_q <= MODE_COPY;
              active_bank_q <= !active_bank_q;
            end
          end else if (restart_pending_q) begin
            if (bucket_idle) begin
              mode_q <= MODE_RESTART;
            end
          end else if (check_begin) begin
            mode_q <= MODE_CHECK;
          end else if (host_start) begin
            mode_q <= MODE_HOST;
            host_write_q <= table_req_i.write;
          end
        end
        MODE_HOST: begin
          mode_q <= MODE_IDLE;
        end
        MODE_CHECK: begin
          if (!check_reads_done_q) begin
            if (!fixed_take) begin
              sweep_addr_q <= sweep_addr_q + 1'b1;
              check_reads_done_q <= sweep_last;
            end
          end else if (check_drained) begin
            mode_q <= MODE_IDLE;
          end
        end
        // Read both banks, then write the shadow, so each entry takes two cycles on its one port
        MODE_COPY: begin
          copy_write_q <= !copy_write_q;
          if (copy_write_q) begin
            sweep_addr_q <= sweep_addr_q + 1'b1;
            if (sweep_last) begin
              mode_q <= MODE_IDLE;
              first_commit_q <= 1'b0;
            end
          end
        end
        default: begin
          mode_q <= MODE_IDLE;
        end
      endcase
    end
  end

  // Take the service interval of the checked tables at the swap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interval_log2_q <= '0;
    end else if (commit_swap_i) begin
      interval_log2_q <= check_interval_log2;
    end
  end

  assign interval_log2_o = interval_log2_q;

  // Hold commit and restart requests until the current access finishes. A restart that comes
  // while its bucket reset runs starts the reset again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_pending_q    <= 1'b0;
      restart_pending_q <= 1'b0;
      check_pending_q   <= 1'b0;
    end else begin
      if (timeline_restart_i) begin
        restart_pending_q <= 1'b1;
      end else if ((mode_q == MODE_IDLE) && !swap_pending_q && bucket_idle) begin
        restart_pending_q <= 1'b0;
      end

      if (commit_swap_i) begin
        swap_pending_q <= 1'b1;
      end else if ((mode_q == MODE_IDLE) && bucket_idle) begin
        swap_pending_q <= 1'b0;
      end

      if (check_start_i) begin
        check_pending_q <= 1'b1;
      end else if (check_begin) begin
        check_pending_q <= 1'b0;
      end
    end
  end

  // The last bucket initialization lands one cycle after the copy or restart sweep
  assign busy_o = commit_swap_i || swap_pending_q || restart_pending_q || (mode_q == MODE_CLEAR) ||
      (mode_q == MODE_COPY) || (mode_q == MODE_RESTART) || apply_valid_q;

  // ---------------------------------------------------------------------------
  // Service banks
  // ---------------------------------------------------------------------------

  logic                           active_req;
  queue_t                         active_addr;
  logic                           shadow_req;
  logic                           shadow_write;
  queue_t                         shadow_addr;
  logic           [SERVICE_W-1:0] shadow_wdata;
  logic           [SERVICE_W-1:0] bank_rdata   [2];
  service_entry_t                 active_entry;
  service_entry_t                 shadow_entry;
  logic           [SERVICE_W-1:0] host_merged;

  // Merge one host word into the shadow entry and store no reserved bits
  always_comb begin
    service_entry_t merged;
    merged = shadow_entry;
    for (int k = 0; k < SERVICE_W / 32; k++) begin
      if (table_req_i.word == 2'(k)) begin
        merged[32*k+:32] = table_req_i.wdata;
      end
    end
    merged.reserved3 = '0;
    merged.reserved1 = '0;
    merged.reserved0 = '0;
    host_merged = merged;
  end

  // Drive the active port
  always_comb begin
    active_req  = request_i;
    active_addr = request_data_i.queue;
    if (mode_q == MODE_COPY) begin
      active_req  = !copy_write_q;
      active_addr = sweep_addr_q;
    end else if (mode_q == MODE_RESTART) begin
      active_req  = 1'b1;
      active_addr = sweep_addr_q;
    end
  end

  // Drive the shadow port
  always_comb begin
    shadow_req   = 1'b0;
    shadow_write = 1'b0;
    shadow_addr  = table_req_i.index;
    shadow_wdata = host_merged;
    unique case (mode_q)
      MODE_IDLE: begin
        shadow_req = host_start;
      end
      MODE_HOST: begin
        shadow_req   = host_write_q;
        shadow_write = host_write_q;
      end
      MODE_CHECK: begin
        shadow_req  = fixed_take || !check_reads_done_q;
        shadow_addr = fixed_take ? fixed_queue_i : sweep_addr_q;
      end
      MODE_COPY: begin
        shadow_req   = 1'b1;
        shadow_write = copy_write_q;
        shadow_addr  = sweep_addr_q;
        shadow_wdata = active_entry;
      end
      default: begin
      end
    endcase
  end

  // Map roles onto banks
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic                   is_active;
    logic                   bank_req;
    logic                   bank_write;
    queue_t                 bank_addr;
    logic   [SERVICE_W-1:0] bank_wdata;

    assign is_active = (active_bank_q == 1'(b));

    always_comb begin
      if (mode_q == MODE_CLEAR) begin
        bank_req   = 1'b1;
        bank_write = 1'b1;
        bank_addr  = sweep_addr_q;
        bank_wdata = '0;
      end else if (is_active) begin
        bank_req   = active_req;
        bank_write = 1'b0;
        bank_addr  = active_addr;
        bank_wdata = '0;
      end else begin
        bank_req   = shadow_req;
        bank_write = shadow_write;
        bank_addr  = shadow_addr;
        bank_wdata = shadow_wdata;
      end
    end

    elw_ram_1rw #(
        .WIDTH(SERVICE_W),
        .DEPTH(NUM_QUEUES)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req),
        .write_i(bank_write),
        .addr_i (bank_addr),
        .wdata_i(bank_wdata),
        .rdata_o(bank_rdata[b])
    );
  end : g_bank

  assign active_entry = service_entry_t'(bank_rdata[active_bank_q]);
  assign shadow_entry = service_entry_t'(bank_rdata[!active_bank_q]);

  // ---------------------------------------------------------------------------
  // Host access
  // ---------------------------------------------------------------------------

  logic [31:0] rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_busy_q <= 1'b0;
      ack_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      if (host_start) begin
        table_busy_q <= 1'b1;
      end else if (ack_q) begin
        table_busy_q <= 1'b0;
      end

      ack_q <= (mode_q == MODE_HOST);
      if (mode_q == MODE_HOST) begin
        rdata_q <= host_write_q ? '0 : shadow_entry[32*table_req_i.word+:32];
      end
    end
  end

  assign table_rsp_o.ack = ack_q;
  assign table_rsp_o.rdata = rdata_q;
  assign table_rsp_o.refused = 1'b0;

  // ---------------------------------------------------------------------------
  // Commit check
  // ---------------------------------------------------------------------------

  // Read the burst size of a fixed entry's queue ahead of the sweep
  assign fixed_take = (mode_q == MODE_CHECK) && fixed_valid_i;
  assign fixed_ready_o = fixed_take;
  assign check_read = (mode_q == MODE_CHECK) && !check_reads_done_q && !fixed_take;

  elw_sla_check #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .config_shadow_i   (config_shadow_i),
      .onu_shadow_i      (onu_shadow_i),
      .profile_shadow_i  (profile_shadow_i),
      .start_i           (check_start_i),
      .clean_i           (check_begin),
      .entry_read_i      (check_read),
      .fixed_read_i      (fixed_take),
      .finish_i          ((mode_q == MODE_CHECK) && check_drained),
      .entry_i           (shadow_entry),
      .fixed_length_i    (fixed_length_i),
      .periodic_used_i   (periodic_used_i),
      .periodic_reserve_i(periodic_reserve_i),
      .periodic_done_i   (periodic_done_i),
      .done_o            (check_done_o),
      .status_o          (check_status_o),
      .interval_log2_o   (check_interval_log2),
      .idle_o            (check_idle),
      .phase_write_o     (phase_write),
      .phase_o           (phase_written)
  );

  // ---------------------------------------------------------------------------
  // Phase banks
  // ---------------------------------------------------------------------------

  // The check writes the phase of every entry into the shadow bank, and the banks swap with the
  // service banks, so the pass reads the phases of the tables in force. Each bank word holds the
  // phases of eight neighbouring queues, which gives a shape that has a macro.
  localparam int unsigned PHASE_GROUP = 8;
  localparam int unsigned PHASE_SLOT_W = $clog2(PHASE_GROUP);
  localparam int unsigned PHASE_WORDS = NUM_QUEUES / PHASE_GROUP;
  localparam int unsigned PHASE_WORD_W = 3 * PHASE_GROUP;
  localparam int unsigned PHASE_ADDR_W = (PHASE_WORDS > 1) ? $clog2(PHASE_WORDS) : 1;
  // Each bank alone stays under the flop limit, so count both banks to choose macros
  localparam bit PHASE_ON_MACROS = 2 * 3 * NUM_QUEUES > RAM_FLOP_MAX_BITS;

  if (PHASE_WORDS * PHASE_GROUP != NUM_QUEUES) begin : g_phase_check
    $error("the phase banks need a multiple of eight queues");
  end

  queue_t                         phase_addr_q;
  logic   [ PHASE_GROUP-2:0][2:0] phase_group_q;
  logic   [PHASE_WORD_W-1:0]      phase_word;
  logic                           phase_group_last;
  logic   [PHASE_ADDR_W-1:0]      phase_raddr;
  logic   [PHASE_ADDR_W-1:0]      phase_waddr;
  logic   [PHASE_SLOT_W-1:0]      phase_slot_q;
  logic   [ PHASE_GROUP-1:0][2:0] phase_rdata      [2];
  logic   [             2:0]      phase_read;

  always_ff @(posedge clk_i) begin
    phase_addr_q <= sweep_addr_q;
  end

  // Write a bank word when the last queue of its group arrives. The sweep writes every queue
  // once in index order, so the shift register then holds the seven queues before it.
  always_ff @(posedge clk_i) begin
    if (phase_write) begin
      phase_group_q <= {phase_written, phase_group_q[PHASE_GROUP-2:1]};
    end
  end

  assign phase_group_last = (phase_addr_q[PHASE_SLOT_W-1:0] == '1);
  assign phase_word = (mode_q == MODE_CLEAR) ? '0 : {phase_written, phase_group_q};
  assign phase_waddr = (mode_q == MODE_CLEAR) ? PHASE_ADDR_W'(sweep_addr_q >> PHASE_SLOT_W) :
      PHASE_ADDR_W'(phase_addr_q >> PHASE_SLOT_W);
  assign phase_raddr = PHASE_ADDR_W'(request_data_i.queue >> PHASE_SLOT_W);

  for (genvar b = 0; b < 2; b++) begin : g_phase_bank
    logic phase_write_bank;

    assign phase_write_bank = (mode_q == MODE_CLEAR) ||
        (phase_write && phase_group_last && (active_bank_q != 1'(b)));

    elw_ram_1r1w #(
        .WIDTH    (PHASE_WORD_W),
        .DEPTH    (PHASE_WORDS),
        .ON_MACROS(PHASE_ON_MACROS)
    ) u_phase_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .read_i (request_i),
        .raddr_i(phase_raddr),
        .rdata_o(phase_rdata[b]),
        .write_i(phase_write_bank),
        .waddr_i(phase_waddr),
        .wdata_i(phase_word)
    );
  end : g_phase_bank

  // Pick the queue of the read from the active word
  always_ff @(posedge clk_i) begin
    phase_slot_q <= PHASE_SLOT_W'(request_data_i.queue);
  end

  assign phase_read = phase_rdata[active_bank_q][phase_slot_q];

  // ---------------------------------------------------------------------------
  // Assured phases of each ONU
  // ---------------------------------------------------------------------------

  // Bit p of an ONU is set when one of its assured queues has phase p modulo 4. The sets swap
  // with the phase banks, so equalization reads the phases of the tables in force.
  logic [NUM_ONUS-1:0][3:0] assured_phases_q[2];
  logic phase_assured;

  assign phase_assured = phase_write && shadow_entry.valid &&
      (shadow_entry.tier != TIER_FRONTHAUL) && (shadow_entry.assured_rate != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assured_phases_q[0] <= '0;
      assured_phases_q[1] <= '0;
    end else begin
      // Clear the shadow set as the check begins
      if (check_begin) begin
        assured_phases_q[!active_bank_q] <= '0;
      end

      // Note each assured entry's phase
      if (phase_assured) begin
        assured_phases_q[!active_bank_q][shadow_entry.onu][phase_written[1:0]] <= 1'b1;
      end
    end
  end

  assign assured_phases_o = assured_phases_q[active_bank_q];

  // ---------------------------------------------------------------------------
  // Copy sweep results
  // ---------------------------------------------------------------------------

  queue_t                  apply_addr_q;
  logic                    apply_entry_valid_q;
  onu_t                    apply_onu_q;
  logic   [   BURST_W-1:0] apply_burst_q;
  logic                    apply_init_q;
  logic                    restart_read_q;
  logic                    restart_apply_q;
  queue_t                  restart_addr_q;
  logic   [NUM_QUEUES-1:0] queue_active_q;

  // Compare old and new entries, and reset every bucket after a restart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_read_q <= 1'b0;
      restart_apply_q <= 1'b0;
      apply_valid_q <= 1'b0;
      apply_init_q <= 1'b0;
    end else begin
      restart_read_q <= mode_q == MODE_RESTART;
      restart_apply_q <= restart_read_q;
      apply_valid_q <= ((mode_q == MODE_COPY) && copy_write_q) || restart_read_q;
      apply_init_q <= restart_read_q || first_commit_q || (active_entry != shadow_entry);
    end
  end

  always_ff @(posedge clk_i) begin
    restart_addr_q <= sweep_addr_q;
    apply_addr_q <= restart_read_q ? restart_addr_q : sweep_addr_q;
    apply_entry_valid_q <= active_entry.valid;
    apply_onu_q <= active_entry.onu;
    apply_burst_q <= active_entry.burst_size;
  end

  // Recompute the active queues at a commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_active_q <= '0;
    end else if (apply_valid_q && !restart_apply_q) begin
      queue_active_q[apply_addr_q] <= apply_entry_valid_q && onu_active_i[apply_onu_q].active;
    end
  end

  assign queue_active_o = queue_active_q;

  // ---------------------------------------------------------------------------
  // Token buckets
  // ---------------------------------------------------------------------------

  // Read, delta, sum and clamp stages, and the three writes that a later read can miss
  localparam int unsigned FORWARDS = 3;

  typedef struct packed {
    logic signed [SUM_W-1:0] credit;
    logic signed [SUM_W-1:0] fixed_credit;
    logic signed [SUM_W-1:0] allowance;
  } bucket_sum_t;

  logic                          q1_valid_q;
  sla_req_t                      q1_request_q;
  logic           [CREDIT_W-1:0] q4_interval_cap_q;
  logic                          q2_valid_q;
  logic           [         2:0] q2_phase_q;
  logic           [         2:0] q3_phase_q;
  logic           [         2:0] q4_phase_q;
  sla_req_t                      q2_request_q;
  service_entry_t                q2_entry_q;
  bucket_t                       q2_bucket_q;
  logic                          q3_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Past the delta stage the request carries only its queue, its operation and the checked words
  sla_req_t                      q3_request_q;
  /* verilator lint_on UNUSEDSIGNAL */
  service_entry_t                q3_entry_q;
  bucket_t                       q3_bucket_q;
  bucket_sum_t                   q3_delta_q;
  logic           [FORWARDS-1:0] q3_match_q;
  logic                          q4_valid_q;
  sla_op_e                       q4_op_q;
  queue_t                        q4_queue_q;
  service_entry_t                q4_entry_q;
  bucket_sum_t                   q4_sum_q;

  logic           [BUCKET_W-1:0] bucket_rdata;
  logic                          bucket_write;
  queue_t                        bucket_waddr;
  bucket_t                       bucket_wdata;
  logic                          request_write;
  logic           [FORWARDS-1:0] written_valid_q;
  queue_t                        written_queue_q   [FORWARDS];
  bucket_t                       written_bucket_q  [FORWARDS];
  bucket_sum_t                   delta;
  bucket_t                       bucket;
  bucket_t                       updated;
  logic           [CREDIT_W-1:0] cap;
  logic           [ BURST_W+2:0] interval_cap;
  logic                          refill_skipped;

  logic                          response_q;
  sla_rsp_t                      response_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q1_valid_q <= 1'b0;
      q2_valid_q <= 1'b0;
      q3_valid_q <= 1'b0;
      q4_valid_q <= 1'b0;
      q4_op_q <= SLA_READ;
    end else begin
      q1_valid_q <= request_i;
      q2_valid_q <= q1_valid_q;
      q3_valid_q <= q2_valid_q;
      q4_valid_q <= q3_valid_q;
      q4_op_q <= q3_request_q.op;
    end
  end

  assign bucket_idle = !(q1_valid_q || q2_valid_q || q3_valid_q || q4_valid_q);

  // Register the bucket and the entry read
  always_ff @(posedge clk_i) begin
    q1_request_q <= request_data_i;
    q2_request_q <= q1_request_q;
    q2_entry_q   <= active_entry;
    q2_bucket_q  <= bucket_t'(bucket_rdata);
    q2_phase_q   <= phase_read;
  end

  // Form the change of each field from the entry or the request
  always_comb begin
    delta = '0;
    unique case (q2_request_q.op)
      SLA_REFILL: begin
        delta.credit = $signed(SUM_W'(q2_entry_q.max_rate)) -
            $signed(SUM_W'({q2_entry_q.fixed_rate, RATE_FRAC_W'(0)}));
        delta.fixed_credit = $signed(SUM_W'({q2_entry_q.fixed_rate, RATE_FRAC_W'(0)}));
        delta.allowance = $signed(SUM_W'(q2_entry_q.assured_rate));
      end
      SLA_DEBIT: begin
        delta.credit = scale_words(q2_request_q.refund_words) -
            scale_words(q2_request_q.general_words);
        delta.fixed_credit = -scale_words(q2_request_q.fixed_words);
        delta.allowance = scale_words(q2_request_q.refund_words) -
            scale_words(q2_request_q.assured_words);
      end
      default: begin
      end
    endcase
  end

  // Match the read against the writes it missed, newest first
  always_ff @(posedge clk_i) begin
    q3_request_q <= q2_request_q;
    q3_entry_q <= q2_entry_q;
    q3_phase_q <= q2_phase_q;
    q3_bucket_q <= q2_bucket_q;
    q3_delta_q <= delta;
    q3_match_q[0] <= request_write && (q4_queue_q == q2_request_q.queue);
    for (int k = 1; k < FORWARDS; k++) begin
      q3_match_q[k] <= written_valid_q[k-1] && (written_queue_q[k-1] == q2_request_q.queue);
    end
  end

  always_comb begin
    bucket = q3_bucket_q;
    for (int k = FORWARDS - 1; k >= 0; k--) begin
      if (q3_match_q[k]) begin
        bucket = written_bucket_q[k];
      end
    end
  end

  // Scale the cap of the general credit and the allowance by the service interval, within the
  // bucket width
  assign interval_cap = (BURST_W + 3)'(q3_entry_q.burst_size) << interval_log2_q;

  // Add the change to the newest bucket
  always_ff @(posedge clk_i) begin
    q4_interval_cap_q <= (interval_cap[BURST_W+2:BURST_W] != '0) ? {{BURST_W{1'b1}}, RATE_FRAC_W'(0)} :
        {interval_cap[BURST_W-1:0], RATE_FRAC_W'(0)};
    q4_queue_q <= q3_request_q.queue;
    q4_entry_q <= q3_entry_q;
    q4_phase_q <= q3_phase_q;
    q4_sum_q.credit <= $signed(SUM_W'(bucket.credit)) + q3_delta_q.credit;
    q4_sum_q.fixed_credit <= $signed(SUM_W'(bucket.fixed_credit)) + q3_delta_q.fixed_credit;
    q4_sum_q.allowance <= $signed(SUM_W'(bucket.allowance)) + q3_delta_q.allowance;
  end

  // Clamp the sums and write the bucket back
  assign cap = {q4_entry_q.burst_size, RATE_FRAC_W'(0)};
  assign refill_skipped = (q4_op_q == SLA_REFILL) && !q4_entry_q.valid;

  always_comb begin
    updated.credit = clamp(q4_sum_q.credit, q4_interval_cap_q);
    updated.allowance = clamp(q4_sum_q.allowance, q4_interval_cap_q);
    updated.fixed_credit = (q4_op_q == SLA_DEBIT) ? floor_zero(q4_sum_q.fixed_credit) :
        clamp(q4_sum_q.fixed_credit, cap);
    if (q4_op_q == SLA_READ) begin
      updated.credit = q4_sum_q.credit[CREDIT_W-1:0];
      updated.allowance = q4_sum_q.allowance[CREDIT_W-1:0];
      updated.fixed_credit = q4_sum_q.fixed_credit[CREDIT_W-1:0];
    end
  end

  assign request_write = q4_valid_q && (q4_op_q != SLA_READ) && !refill_skipped;

  // Share the bucket write port
  always_comb begin
    bucket_write = 1'b0;
    bucket_waddr = q4_queue_q;
    bucket_wdata = updated;
    if (mode_q == MODE_CLEAR) begin
      bucket_write = 1'b1;
      bucket_waddr = sweep_addr_q;
      bucket_wdata = '0;
    end else if (apply_valid_q) begin
      bucket_write = apply_init_q;
      bucket_waddr = apply_addr_q;
      bucket_wdata = '0;
      bucket_wdata.fixed_credit = {apply_burst_q, RATE_FRAC_W'(0)};
    end else begin
      bucket_write = request_write;
    end
  end

  elw_ram_1r1w #(
      .WIDTH(BUCKET_W),
      .DEPTH(NUM_QUEUES)
  ) u_bucket_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (request_i),
      .raddr_i(request_data_i.queue),
      .rdata_o(bucket_rdata),
      .write_i(bucket_write),
      .waddr_i(bucket_waddr),
      .wdata_i(bucket_wdata)
  );

  // Keep the last request writes for forwarding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_valid_q <= '0;
    end else begin
      written_valid_q <= {written_valid_q[FORWARDS-2:0], request_write};
    end
  end

  always_ff @(posedge clk_i) begin
    written_queue_q[0]  <= q4_queue_q;
    written_bucket_q[0] <= updated;
    for (int k = 1; k < FORWARDS; k++) begin
      written_queue_q[k]  <= written_queue_q[k-1];
      written_bucket_q[k] <= written_bucket_q[k-1];
    end
  end

  // Respond with integer words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_q <= 1'b0;
      response_data_q <= '0;
    end else begin
      response_q <= q4_valid_q;
      if (q4_valid_q) begin
        if (refill_skipped) begin
          response_data_q <= '0;
        end else begin
          response_data_q.entry <= q4_entry_q;
          response_data_q.phase <= q4_phase_q;
          response_data_q.credit <= updated.credit[CREDIT_W-1:RATE_FRAC_W];
          response_data_q.allowance <= updated.allowance[CREDIT_W-1:RATE_FRAC_W];
          response_data_q.fixed_credit <= updated.fixed_credit[CREDIT_W-1:RATE_FRAC_W];
        end
      end
    end
  end

  assign response_o = response_q;
  assign response_data_o = response_data_q;
  assign event_o = '0;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  logic debit_checked;
  logic [LEN_W:0] credit_words;

  // Fronthaul words are admitted against a mirror, so only debits without a refund bound them
  assign debit_checked = q3_valid_q && (q3_request_q.op == SLA_DEBIT) &&
      ((q3_entry_q.tier != TIER_FRONTHAUL) || (q3_request_q.refund_words == '0));
  assign credit_words = (LEN_W + 1)'(bucket.credit[CREDIT_W-1:RATE_FRAC_W]);

  `ELW_ASSERT_F(debit_within_credit, clk_i, rst_ni,
                !debit_checked || (q3_request_q.general_words <= credit_words))
  `ELW_ASSERT(request_queues_apart, clk_i, rst_ni,
              (request_i && q1_valid_q) |-> (request_data_i.queue != q1_request_q.queue))
  `ELW_ASSERT_F(copy_after_requests, clk_i, rst_ni,
                !((mode_q == MODE_COPY) && (q1_valid_q || q2_valid_q || q3_valid_q || q4_valid_q)))
  `ELW_ASSERT_F(
      restart_after_requests, clk_i, rst_ni,
      !((mode_q == MODE_RESTART) && (q1_valid_q || q2_valid_q || q3_valid_q || q4_valid_q)))
  `ELW_ASSERT(phase_write_follows_read, clk_i, rst_ni, check_read |=> phase_write)
  `ELW_ASSERT(phase_write_needs_read, clk_i, rst_ni, !check_read |=> !phase_write)
  `ELW_ASSERT(request_not_busy, clk_i, rst_ni, request_i |-> !busy_o)
  `ELW_ASSERT(response_latency, clk_i, rst_ni, request_i |-> ##SLA_LATENCY response_o)
  `ELW_ASSERT(check_kept_until_begun, clk_i, rst_ni,
              (check_pending_q && !check_begin) |=> check_pending_q)
  `ELW_ASSERT(check_begun_runs, clk_i, rst_ni, check_begin |=> (mode_q == MODE_CHECK))
  `ELW_ASSERT(swap_not_checking, clk_i, rst_ni, commit_swap_i |-> (mode_q != MODE_CHECK))
  `ELW_ASSERT(phase_in_check, clk_i, rst_ni, phase_write |-> (mode_q == MODE_CHECK))
  `ELW_ASSERT(table_ack_pulse, clk_i, rst_ni, ack_q |=> !ack_q)
  `ELW_ASSERT_F(table_ack_has_request, clk_i, rst_ni, !ack_q || table_busy_q)
  `ELW_ASSERT_F(check_done_idle, clk_i, rst_ni, !(check_done_o && (mode_q == MODE_CHECK)))
  `ELW_ASSERT_KNOWN(outputs_known, clk_i, rst_ni, {
                    check_done_o, busy_o, response_o, table_rsp_o.ack})

endmodule
