// Elwha-DBA shared definitions

package elw_pkg;

  // Block sizes
  localparam int unsigned NUM_QUEUES = 1024;
  localparam int unsigned NUM_ONUS = 256;
  localparam int unsigned MAX_GRANTS = 512;
  localparam int unsigned WORDS_PER_FRAME = 48600;
  localparam int unsigned CORE_CYCLES_PER_FRAME = 71875;
  localparam int unsigned NUM_PROFILES = 4;
  localparam int unsigned PERIODIC_ENTRIES = 128;
  localparam int unsigned MAP_RECORDS = 1024;
  localparam int unsigned MAX_EQD_PER_FRAME = 8;
  localparam int unsigned FH_QUEUES = 64;
  localparam int unsigned FH_REGIONS_PER_QUEUE = 4;
  localparam int unsigned BOOKING_HORIZON = 16;
  localparam int unsigned MAX_SPAN = 8192;
  localparam int unsigned MIN_LEAD = 2;
  localparam int unsigned MAX_LEAD = 8;
  localparam int unsigned MAX_ROUNDS = 8;
  localparam int unsigned EXPECTED_RECORDS = (MAX_LEAD + 2) * MAX_GRANTS;
  localparam int unsigned MAX_WINDOW_FRAMES = 6;

  // A directed window keeps the frames of the longest service interval beside a window free
  localparam int unsigned WINDOW_SPACING = 5;

  // Buffer depths and slot counts
  localparam int unsigned EVENT_FIFO_DEPTH = 64;
  localparam int unsigned BURST_SLOTS = 8;
  localparam int unsigned VERDICT_BUFFER_DEPTH = 16;
  localparam int unsigned CROSSING_FIFO_DEPTH = 16;
  localparam int unsigned RANGING_EVENT_DEPTH = 16;
  localparam int unsigned RESERVE_FIFO_DEPTH = 8;

  // Window plans reach from the receiver frame through the map lead, the
  // booking horizon and the frames of the longest window. The window tables
  // hold the frames from the one just passed to the end of that reach.
  localparam int unsigned PLAN_REACH = MAX_LEAD + BOOKING_HORIZON + MAX_WINDOW_FRAMES;
  localparam int unsigned PLAN_ENTRIES = 2 ** $clog2(PLAN_REACH + 2);

  // Largest array that the synthesis view of the RAM wrappers keeps in flops
  localparam int unsigned RAM_FLOP_MAX_BITS = 4096;

  // Field widths
  localparam int unsigned QUEUE_W = 10;
  localparam int unsigned ONU_W = 8;
  localparam int unsigned WORD_W = 16;
  localparam int unsigned FRAME_W = 32;
  localparam int unsigned RFRAME_W = 16;
  localparam int unsigned LEN_W = 16;
  localparam int unsigned GRANT_COUNT_W = 10;
  localparam int unsigned EQD_W = 18;
  localparam int unsigned PROFILE_W = 2;
  localparam int unsigned ENTRY_W = 7;
  localparam int unsigned LEAD_W = 4;
  localparam int unsigned BACKLOG_W = 32;
  localparam int unsigned DEMAND_W = 24;
  localparam int unsigned RATE_INT_W = 16;
  localparam int unsigned RATE_FRAC_W = 8;
  localparam int unsigned RATE_W = RATE_INT_W + RATE_FRAC_W;
  localparam int unsigned BURST_W = 16;
  localparam int unsigned CREDIT_W = BURST_W + RATE_FRAC_W;
  localparam int unsigned DEFICIT_W = 24;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned QUANTUM_W = 16;
  localparam int unsigned RESIDUAL_W = 4;
  localparam int unsigned RXBYTES_W = 19;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned REQ_BYTES_W = 32;
  localparam int unsigned SEC_W = 48;
  localparam int unsigned NS_W = 30;
  localparam int unsigned FRAC_W = 32;
  localparam int unsigned STEP_COUNT_W = 8;
  localparam int unsigned COUNTER_W = 48;
  localparam int unsigned EVENT_TYPE_W = 8;
  localparam int unsigned EVENT_ID_W = 16;
  localparam int unsigned DEADLINE_W = 17;
  localparam int unsigned MARGIN_W = 3;
  localparam int unsigned AGE_W = 8;
  localparam int unsigned FILTER_W = 4;
  localparam int unsigned PERIOD_LOG2_W = 3;
  localparam int unsigned PHASE_W = 7;
  localparam int unsigned WINDOW_LEN_W = 19;
  localparam int unsigned EVENT_DATA_W = 20;
  localparam int unsigned RANGING_QUEUE_DEPTH = 16;
  localparam int unsigned EQD_QUEUE_DEPTH = 256;
  localparam int unsigned MAX_WINDOW_WORDS = MAX_WINDOW_FRAMES * WORDS_PER_FRAME;
  localparam int unsigned RESERVE_W = 24;

  // Time base constants
  localparam logic [NS_W-1:0] NS_PER_SECOND = 30'd1_000_000_000;
  localparam logic [FRAC_W-1:0] WORD_INCREMENT_FRAC = 32'h926F_ABB8;
  localparam logic [1:0] WORD_INCREMENT_NS = 2'd2;
  localparam logic [FRAC_W-1:0] SLEW_STEP_FRAC = 32'h0040_0000;
  localparam logic [31:0] WORDS_PER_NS_Q32 = 32'h6388_6595;

  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [ONU_W-1:0] onu_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [FRAME_W-1:0] frame_t;
  typedef logic [RFRAME_W-1:0] rframe_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [WINDOW_LEN_W-1:0] window_len_t;
  typedef logic [EQD_W-1:0] eqd_t;
  typedef logic [PROFILE_W-1:0] profile_t;
  typedef logic [ENTRY_W-1:0] entry_index_t;

  // ---------------------------------------------------------------------------
  // Stream records
  // ---------------------------------------------------------------------------

  // Upstream framer records, one per beat
  typedef enum logic {
    UP_REPORT  = 1'b0,
    UP_ARRIVAL = 1'b1
  } up_kind_e;

  typedef enum logic [1:0] {
    ARRIVAL_RECEIVED = 2'd0,
    ARRIVAL_MISSING  = 2'd1,
    ARRIVAL_RUNT     = 2'd2,
    ARRIVAL_INVALID  = 2'd3
  } arrival_status_e;

  typedef struct packed {
    up_kind_e kind;
    queue_t queue;
    rframe_t frame;
    logic [4:0] reserved;
    logic [BACKLOG_W-1:0] backlog_bytes;
  } report_rec_t;

  typedef struct packed {
    up_kind_e kind;
    queue_t queue;
    rframe_t frame;
    arrival_status_e status;
    len_t granted_words;
    logic [RXBYTES_W-1:0] received_bytes;
  } arrival_rec_t;

  // Cooperative request, two beats
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    queue_t queue;
    logic [5:0] reserved;
    logic [REQ_BYTES_W-1:0] bytes;
  } coop_req0_t;

  typedef struct packed {
    logic [31:0] seconds;
    logic [1:0] reserved;
    logic [NS_W-1:0] nanoseconds;
  } coop_req1_t;

  typedef enum logic [3:0] {
    REASON_ADMITTED         = 4'd0,
    REASON_UNKNOWN_QUEUE    = 4'd1,
    REASON_MALFORMED        = 4'd2,
    REASON_TIME_INVALID     = 4'd3,
    REASON_TIME_STEPPED     = 4'd4,
    REASON_DEADLINE_PAST    = 4'd5,
    REASON_BEYOND_HORIZON   = 4'd6,
    REASON_NO_ROOM          = 4'd7,
    REASON_BLOCKED          = 4'd8,
    REASON_RATE_EXCEEDED    = 4'd9,
    REASON_BLOCKING_CHANGED = 4'd10
  } verdict_reason_e;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    queue_t queue;
    logic admit;
    verdict_reason_e reason;
    logic channel;
    rframe_t frame;
    word_t start_word;
  } verdict_rec_t;

  // Map records to the downstream framer
  typedef enum logic [3:0] {
    MAP_HEADER = 4'd1,
    MAP_GRANT  = 4'd2,
    MAP_EQD    = 4'd3,
    MAP_ABORT  = 4'd4
  } map_type_e;

  typedef enum logic [1:0] {
    MAP_NORMAL   = 2'd0,
    MAP_FALLBACK = 2'd1
  } map_kind_e;

  typedef struct packed {
    logic fixed;
    logic fronthaul;
    logic ranging;
    logic discovery;
    logic first;
  } grant_flags_t;

  typedef struct packed {
    map_type_e rec_type;
    map_kind_e kind;
    logic [14:0] reserved;
    logic [10:0] count;
    frame_t frame;
  } map_header_t;

  typedef struct packed {
    map_type_e rec_type;
    queue_t queue;
    onu_t onu;
    word_t start_word;
    len_t length;
    profile_t profile;
    grant_flags_t flags;
    logic [2:0] length_high;
  } map_grant_t;

  typedef struct packed {
    map_type_e rec_type;
    onu_t onu;
    eqd_t eqd;
    logic [1:0] reserved;
    frame_t effective_frame;
  } map_eqd_t;

  typedef struct packed {
    map_type_e rec_type;
    logic [27:0] reserved;
    frame_t frame;
  } map_abort_t;

  // Map buffer entry, the grant record plus its periodic entry index
  typedef struct packed {
    logic placeholder;
    entry_index_t entry;
    map_grant_t grant;
  } map_entry_t;

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    TIER_NONE        = 2'd0,
    TIER_NON_ASSURED = 2'd1,
    TIER_BEST_EFFORT = 2'd2,
    TIER_FRONTHAUL   = 2'd3
  } tier_e;

  typedef enum logic [1:0] {
    POLICY_CH0      = 2'd0,
    POLICY_CH1      = 2'd1,
    POLICY_BOTH_CH0 = 2'd2,
    POLICY_BOTH_CH1 = 2'd3
  } channel_policy_e;

  // Service entry, four host words, word 3 first
  typedef struct packed {
    logic valid;
    onu_t onu;
    tier_e tier;
    channel_policy_e policy;
    logic [WEIGHT_W-1:0] weight;
    logic [10:0] reserved3;
    logic [RATE_INT_W-1:0] fixed_rate;
    logic [BURST_W-1:0] burst_size;
    logic [7:0] reserved1;
    logic [RATE_W-1:0] assured_rate;
    logic [7:0] reserved0;
    logic [RATE_W-1:0] max_rate;
  } service_entry_t;

  typedef struct packed {
    logic active;
    logic [1:0] channels;
    profile_t profile;
  } onu_entry_t;

  // Burst profile, two host words, word 1 first
  typedef struct packed {
    logic [7:0]  reserved1;
    logic [7:0]  cdr_lock_offset;
    logic [7:0]  agc_reset_offset;
    logic [7:0]  rx_reset_offset;
    logic [11:0] reserved0;
    logic [3:0]  delimiter;
    logic [7:0]  preamble;
    logic [7:0]  guard;
  } profile_entry_t;

  // Burst overhead of a profile, twice the drift margin beside guard, preamble and delimiter
  localparam int unsigned PROFILE_OVERHEAD_W = 10;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the guard, preamble and delimiter of a profile take part
  function automatic logic [PROFILE_OVERHEAD_W-1:0] burst_overhead(
      input profile_entry_t profile, input logic [MARGIN_W-1:0] margin);
    return PROFILE_OVERHEAD_W'({margin, 1'b0}) + PROFILE_OVERHEAD_W'(profile.guard) +
        PROFILE_OVERHEAD_W'(profile.preamble) + PROFILE_OVERHEAD_W'(profile.delimiter);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef enum logic [1:0] {
    PERIODIC_UNUSED    = 2'd0,
    PERIODIC_FIXED     = 2'd1,
    PERIODIC_FRONTHAUL = 2'd2
  } periodic_kind_e;

  // Periodic entry, two host words, word 1 first
  typedef struct packed {
    periodic_kind_e kind;
    queue_t queue;
    logic [PERIOD_LOG2_W-1:0] period_log2;
    logic [PHASE_W-1:0] phase;
    onu_t onu;
    logic [1:0] reserved;
    word_t offset;
    len_t length;
  } periodic_entry_t;

  // Token bucket state per queue
  typedef struct packed {
    logic [CREDIT_W-1:0] credit;
    logic [CREDIT_W-1:0] fixed_credit;
    logic [CREDIT_W-1:0] allowance;
  } bucket_t;

  // ---------------------------------------------------------------------------
  // Configuration from elw_regs
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic enable;
    logic [LEAD_W-1:0] map_lead;
    logic [DEADLINE_W-1:0] map_deadline;
    logic [MARGIN_W-1:0] drift_margin;
    logic [QUANTUM_W-1:0] quantum;
    logic [3:0] round_limit;
    logic [AGE_W-1:0] age_limit;
    logic [FILTER_W-1:0] filter_count;
    logic [WORD_W-1:0] fronthaul_margin;
    logic [7:0] report_interval;
    logic [LEN_W-1:0] report_grant_words;
    logic discovery_enable;
    logic [7:0] discovery_period;
    word_t discovery_offset;
    window_len_t discovery_length;
    logic [2:0] max_deferral;
    word_t ranging_offset;
    len_t ranging_length;
  } config_t;

  // ---------------------------------------------------------------------------
  // Host table bus from elw_regs to the units that own tables
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    TBL_SERVICE     = 4'd0,
    TBL_ONU         = 4'd1,
    TBL_PROFILE     = 4'd2,
    TBL_PERIODIC    = 4'd3,
    TBL_EQD         = 4'd4,
    TBL_QUEUE_STATS = 4'd5,
    TBL_ONU_STATS   = 4'd6,
    TBL_QUEUE_STATE = 4'd7,
    TBL_FRONTHAUL   = 4'd8,
    TBL_EVENT       = 4'd9,
    TBL_COUNTERS    = 4'd10
  } table_e;

  // Table bus responders, one response port each
  localparam int unsigned TPORT_SLA = 0;
  localparam int unsigned TPORT_RPT = 1;
  localparam int unsigned TPORT_EVT = 2;
  localparam int unsigned TPORT_CTS = 3;
  localparam int unsigned TPORT_PLC = 4;
  localparam int unsigned TPORT_RNG = 6;
  localparam int unsigned TABLE_PORTS = 8;

  // Commit checkers, one status port each
  localparam int unsigned CHECK_SLA = 0;
  localparam int unsigned CHECK_PLC = 1;
  localparam int unsigned CHECK_PORTS = 3;

  typedef struct packed {
    logic valid;
    logic write;
    table_e table_id;
    logic channel;
    logic [9:0] index;
    logic [1:0] word;
    logic [31:0] wdata;
  } table_req_t;

  // A refused write changes nothing and ends with SLVERR
  typedef struct packed {
    logic ack;
    logic refused;
    logic [31:0] rdata;
  } table_rsp_t;

  typedef enum logic [3:0] {
    COMMIT_OK               = 4'd0,
    COMMIT_PENDING          = 4'd1,
    COMMIT_PERIODIC_ORDER   = 4'd2,
    COMMIT_PERIODIC_OVERLAP = 4'd3,
    COMMIT_CARRIED_TAIL     = 4'd4,
    COMMIT_SERVICE_RATE     = 4'd5,
    COMMIT_SERVICE_BURST    = 4'd6,
    COMMIT_ONU_RANGE        = 4'd7,
    COMMIT_PROFILE_OFFSET   = 4'd8,
    COMMIT_WINDOW_CAPACITY  = 4'd9,
    COMMIT_BUSY             = 4'd10
  } commit_status_e;

  // ---------------------------------------------------------------------------
  // Time
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [SEC_W-1:0]  seconds;
    logic [NS_W-1:0]   nanoseconds;
    logic [FRAC_W-1:0] fraction;
  } tod_t;

  typedef struct packed {
    logic valid;
    logic [STEP_COUNT_W-1:0] step_count;
    frame_t frame;
    word_t word;
    logic [SEC_W-1:0] seconds;
    logic [NS_W-1:0] nanoseconds;
    logic signed [31:0] trim;
    logic [SEC_W-1:0] pps_seconds;
    logic [NS_W-1:0] pps_nanoseconds;
    logic [7:0] pps_count;
  } snapshot_t;

  // ---------------------------------------------------------------------------
  // Core to word domain, expected arrivals
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    EXPECT_BURST  = 2'd0,
    EXPECT_WINDOW = 2'd1,
    EXPECT_EQD    = 2'd2
  } expect_kind_e;

  typedef struct packed {
    expect_kind_e kind;
    logic deactivated;
    onu_t onu;
    rframe_t frame;
    word_t word;
    window_len_t length;
    logic [7:0] rx_reset_offset;
    logic [7:0] agc_reset_offset;
    logic [7:0] cdr_lock_offset;
  } expect_rec_t;

  // Word to core domain, receiver results
  typedef enum logic [2:0] {
    RX_MATCH         = 3'd0,
    RX_MISSING       = 3'd1,
    RX_UNEXPECTED    = 3'd2,
    RX_RANGING       = 3'd3,
    RX_SILENT_WINDOW = 3'd4
  } rx_kind_e;

  typedef struct packed {
    rx_kind_e kind;
    logic deactivated;
    onu_t onu;
    rframe_t frame;
    logic [WINDOW_LEN_W-1:0] word;
    logic signed [RESIDUAL_W-1:0] residual;
  } rx_event_t;

  // ---------------------------------------------------------------------------
  // Allocation path
  // ---------------------------------------------------------------------------

  // Fixed read latencies of the allocator's side ports
  localparam int unsigned RPT_LATENCY = 4;
  localparam int unsigned SLA_LATENCY = 5;
  localparam int unsigned FH_LATENCY = 2;

  typedef struct packed {
    queue_t queue;
    len_t   words;
  } fixed_preload_t;

  typedef enum logic [1:0] {
    SLA_REFILL = 2'd0,
    SLA_DEBIT  = 2'd1,
    SLA_READ   = 2'd2
  } sla_op_e;

  // Bucket operation from the allocator
  typedef struct packed {
    sla_op_e op;
    queue_t queue;
    logic [LEN_W:0] general_words;
    logic [LEN_W:0] assured_words;
    logic [LEN_W:0] fixed_words;
    logic [LEN_W:0] refund_words;
  } sla_req_t;

  // Bucket result, integer words
  typedef struct packed {
    service_entry_t entry;
    logic [2:0] phase;
    logic [BURST_W-1:0] credit;
    logic [BURST_W-1:0] allowance;
    logic [BURST_W-1:0] fixed_credit;
  } sla_rsp_t;

  typedef struct packed {
    queue_t queue;
    logic [BURST_W-1:0] credit;
  } fh_mirror_t;

  typedef struct packed {
    logic   channel;
    queue_t queue;
    onu_t   onu;
    len_t   words;
    logic   last;
  } sweep_grant_t;

  typedef struct packed {
    queue_t queue;
    len_t   words;
  } refund_t;

  typedef struct packed {
    logic [DEMAND_W-1:0] capacity;
    logic [GRANT_COUNT_W:0] slots;
  } channel_budget_t;

  typedef struct packed {
    queue_t queue;
    logic granted;
    logic signed [LEN_W+1:0] words;
    rframe_t frame;
  } inflight_add_t;

  // Quiet window, opening at start in its frame and running length words
  typedef struct packed {
    logic        valid;
    logic        discovery;
    onu_t        onu;
    word_t       start;
    window_len_t length;
  } window_t;

  // Quiet slices of one frame: [0, tail_end) of a window opened earlier and
  // [open.start, open_end) of the window opening in the frame
  typedef struct packed {
    word_t   tail_end;
    word_t   open_end;
    window_t open;
  } frame_slices_t;

  // Slices of one planned frame, for booking blocks
  typedef struct packed {
    frame_t        frame;
    frame_slices_t slices;
  } window_plan_t;

  // Active fronthaul entry, sent after each commit, with guard, preamble and
  // delimiter of its ONU's profile in head
  typedef struct packed {
    logic last;
    entry_index_t index;
    periodic_entry_t entry;
    logic [9:0] head;
  } fh_entry_t;

  typedef enum logic [1:0] {
    COMMIT_NORMAL   = 2'd0,
    COMMIT_FALLBACK = 2'd1,
    COMMIT_LOST     = 2'd2
  } map_outcome_e;

  typedef struct packed {
    map_outcome_e outcome;
    frame_t frame;
  } map_commit_t;

  typedef struct packed {
    entry_index_t entry;
    frame_t frame;
  } booking_ref_t;

  typedef struct packed {
    queue_t queue;
    logic [COUNTER_W-1:0] bytes;
  } byte_count_t;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  typedef enum logic [EVENT_TYPE_W-1:0] {
    EVT_NONE             = 8'h00,
    EVT_COMMIT_DONE      = 8'h01,
    EVT_COMMIT_REFUSED   = 8'h02,
    EVT_LEAD_REFUSED     = 8'h03,
    EVT_MAP_FALLBACK     = 8'h10,
    EVT_MAP_LOST         = 8'h11,
    EVT_BUILD_OVERRUN    = 8'h12,
    EVT_FIXED_DROPPED    = 8'h13,
    EVT_GRANT_REFUNDED   = 8'h14,
    EVT_ITEM_SUSPENDED   = 8'h15,
    EVT_REPORT_DROPPED   = 8'h20,
    EVT_INFLIGHT_LOST    = 8'h21,
    EVT_MISSING_BURST    = 8'h30,
    EVT_UNEXPECTED_DELIM = 8'h31,
    EVT_EQD_UPDATE       = 8'h32,
    EVT_RANGING_RESULT   = 8'h33,
    EVT_WINDOW_DEFERRED  = 8'h34,
    EVT_WINDOW_FORCED    = 8'h35,
    EVT_RANGING_REQUEUED = 8'h36,
    EVT_RANGING_SILENT   = 8'h37,
    EVT_DEADLINE_MISS    = 8'h40,
    EVT_BOOKING_LOST     = 8'h41,
    EVT_TIMELINE_RESTART = 8'h50,
    EVT_TIME_STEP        = 8'h51
  } event_type_e;

  typedef struct packed {
    logic valid;
    event_type_e event_type;
    logic [EVENT_ID_W-1:0] id;
    rframe_t frame;
    logic [EVENT_DATA_W-1:0] data;
  } event_t;

  // Interrupt causes
  typedef enum int unsigned {
    IRQ_EVENT_FIFO    = 0,
    IRQ_EVENT_DROP    = 1,
    IRQ_COMMIT        = 2,
    IRQ_MAP_FALLBACK  = 3,
    IRQ_MAP_LOST      = 4,
    IRQ_MISSING_BURST = 5,
    IRQ_DEADLINE_MISS = 6,
    IRQ_TIME          = 7
  } irq_cause_e;
  localparam int unsigned NUM_IRQ = 8;

endpackage
