// Register block unit test

module tb_regs;
  import elw_pkg::*;
  import elw_regs_pkg::RANGING_SETTLE;
  import elw_regs_pkg::COMMIT_FRAMES_AHEAD;

  // Register map
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_BUILD = 16'h0004;
  localparam logic [15:0] ADDR_CONTROL = 16'h0008;
  localparam logic [15:0] ADDR_STATUS = 16'h000C;
  localparam logic [15:0] ADDR_MAP_LEAD = 16'h0010;
  localparam logic [15:0] ADDR_MAP_DEADLINE = 16'h0014;
  localparam logic [15:0] ADDR_DRIFT_MARGIN = 16'h0018;
  localparam logic [15:0] ADDR_QUANTUM = 16'h001C;
  localparam logic [15:0] ADDR_ROUND_LIMIT = 16'h0020;
  localparam logic [15:0] ADDR_AGE_LIMIT = 16'h0024;
  localparam logic [15:0] ADDR_FILTER_COUNT = 16'h0028;
  localparam logic [15:0] ADDR_FRONTHAUL_MARGIN = 16'h002C;
  localparam logic [15:0] ADDR_REPORT_POLL = 16'h0030;
  localparam logic [15:0] ADDR_DISCOVERY = 16'h0034;
  localparam logic [15:0] ADDR_DISCOVERY_WINDOW = 16'h0038;
  localparam logic [15:0] ADDR_RANGING = 16'h003C;
  localparam logic [15:0] ADDR_COMMIT = 16'h0040;
  localparam logic [15:0] ADDR_COMMIT_STATUS = 16'h0044;
  localparam logic [15:0] ADDR_FRAME = 16'h0048;
  localparam logic [15:0] ADDR_NEXT_FRAME = 16'h004C;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0050;
  localparam logic [15:0] ADDR_IRQ_MASK = 16'h0054;
  localparam logic [15:0] ADDR_EVENT_LO = 16'h0058;
  localparam logic [15:0] ADDR_EVENT_HI = 16'h005C;
  localparam logic [15:0] ADDR_EVENT_STATUS = 16'h0060;
  localparam logic [15:0] ADDR_DISCOVERY_LENGTH = 16'h0064;
  localparam logic [15:0] ADDR_RANGING_WINDOW = 16'h0068;
  localparam logic [15:0] ADDR_EVENT_DATA = 16'h006C;
  localparam logic [15:0] ADDR_TOD_SECONDS_LO = 16'h0070;
  localparam logic [15:0] ADDR_TOD_SECONDS_HI = 16'h0074;
  localparam logic [15:0] ADDR_TOD_NANOSECONDS = 16'h0078;
  localparam logic [15:0] ADDR_TOD_FRAME = 16'h007C;
  localparam logic [15:0] ADDR_PPS_SECONDS_LO = 16'h0080;
  localparam logic [15:0] ADDR_PPS_SECONDS_HI = 16'h0084;
  localparam logic [15:0] ADDR_PPS_NANOSECONDS = 16'h0088;
  localparam logic [15:0] ADDR_PPS_COUNT = 16'h008C;
  localparam logic [15:0] ADDR_WINDOW_DEFERRED = 16'h0090;
  localparam logic [15:0] ADDR_WINDOW_FORCED = 16'h0094;
  localparam logic [15:0] ADDR_ITEMS_SUSPENDED = 16'h0098;
  localparam logic [15:0] ADDR_COMMIT_FRAME = 16'h009C;

  // Table windows
  localparam logic [15:0] BASE_PROFILE = 16'h1000;
  localparam logic [15:0] BASE_COUNTERS = 16'h1100;
  localparam logic [15:0] BASE_ONU = 16'h2000;
  localparam logic [15:0] BASE_ONU_STATS = 16'h2400;
  localparam logic [15:0] BASE_PERIODIC0 = 16'h3000;
  localparam logic [15:0] BASE_PERIODIC1 = 16'h3400;
  localparam logic [15:0] BASE_EQD0 = 16'h3800;
  localparam logic [15:0] BASE_EQD1 = 16'h3C00;
  localparam logic [15:0] BASE_QUEUE_STATS = 16'h4000;
  localparam logic [15:0] BASE_SERVICE = 16'h8000;
  localparam logic [15:0] BASE_QUEUE_STATE = 16'hC000;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  // Marker entries of the shadowed tables
  localparam int MARK_ONU = 200;
  localparam int MARK_PROFILE = 3;
  localparam logic [9:0] MARK_QUEUE = 10'd1000;
  localparam logic [9:0] MARK_ENTRY = 10'd100;

  localparam int OWNER_RANDOM = 0;
  localparam int OWNER_SLOW = 1;
  localparam int OWNER_NEVER = 2;
  localparam int OWNER_REFUSE = 3;

  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset_value;
    logic [31:0] fields;
  } register_t;

  typedef struct {
    string       name;
    logic [15:0] base;
    int          entries;
    int          words;
    bit          writable;
    table_e      table_id;
    logic        channel;
  } window_t;

  typedef struct {
    longint     cycle;
    table_req_t req;
  } request_log_t;

  typedef struct {
    longint cycle;
    event_t evt;
  } event_log_t;

  // What the scheduler sees of each shadowed table at a build start
  typedef struct {
    frame_t      frame;
    onu_entry_t  onu;
    logic [7:0]  rx_reset_offset;
    logic [31:0] service;
    logic [31:0] periodic;
    logic [18:0] discovery_length;
    logic [15:0] report_grant_words;
  } bank_view_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and shared inputs
  // ---------------------------------------------------------------------------

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  longint                           cycle = 0;

  logic                             frame_tick;
  frame_t                           tick_frame;
  snapshot_t                        snapshot;
  logic                             word_up;
  logic                             timeline_restart;

  logic           [CHECK_PORTS-1:0] check_done;
  commit_status_e                   check_status                   [CHECK_PORTS];
  int                               check_delay                    [CHECK_PORTS];
  commit_status_e                   check_result                   [CHECK_PORTS];

  int                               owner_mode                     [TABLE_PORTS];
  int                               owner_delay                    [TABLE_PORTS];
  int                               owner_served                   [TABLE_PORTS];
  int                               owner_abandoned                [TABLE_PORTS];
  int                               owner_errors                   [TABLE_PORTS];
  int                               single_served                  [TABLE_PORTS];
  int                               single_abandoned               [TABLE_PORTS];
  int                               single_errors                  [TABLE_PORTS];

  logic           [           15:0] window_deferred                [          2];
  logic           [           15:0] window_forced                  [          2];
  logic           [           15:0] items_suspended                [          2];
  int                               queue_latency = RANGING_SETTLE;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Dual-channel block
  // ---------------------------------------------------------------------------

  tb_regs_axil_if dual (
      .clk  (clk),
      .rst_n(rst_n)
  );

  config_t              dual_config;
  config_t              dual_config_shadow;
  onu_entry_t           dual_onu_active      [    NUM_ONUS];
  onu_entry_t           dual_onu_shadow      [    NUM_ONUS];
  profile_entry_t       dual_profile_active  [NUM_PROFILES];
  profile_entry_t       dual_profile_shadow  [NUM_PROFILES];
  frame_t               dual_rx_frame;
  logic                 dual_check_start;
  frame_t               dual_check_frame;
  logic                 dual_commit_accepted;
  frame_t               dual_commit_frame;
  logic                 dual_commit_swap;
  logic                 dual_build_start;
  frame_t               dual_build_frame;
  logic                 dual_ranging_request;
  onu_t                 dual_ranging_onu;
  logic                 dual_ranging_channel;
  logic           [1:0] dual_ranging_full;
  table_req_t           dual_req;
  table_rsp_t           dual_rsp             [ TABLE_PORTS];
  event_t               dual_event;

  elw_regs #(
      .NUM_CHANNELS(2)
  ) u_dual (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .s_axil_awvalid_i  (dual.awvalid),
      .s_axil_awready_o  (dual.awready),
      .s_axil_awaddr_i   (dual.awaddr),
      .s_axil_awprot_i   (dual.awprot),
      .s_axil_wvalid_i   (dual.wvalid),
      .s_axil_wready_o   (dual.wready),
      .s_axil_wdata_i    (dual.wdata),
      .s_axil_wstrb_i    (dual.wstrb),
      .s_axil_bvalid_o   (dual.bvalid),
      .s_axil_bready_i   (dual.bready),
      .s_axil_bresp_o    (dual.bresp),
      .s_axil_arvalid_i  (dual.arvalid),
      .s_axil_arready_o  (dual.arready),
      .s_axil_araddr_i   (dual.araddr),
      .s_axil_arprot_i   (dual.arprot),
      .s_axil_rvalid_o   (dual.rvalid),
      .s_axil_rready_i   (dual.rready),
      .s_axil_rdata_o    (dual.rdata),
      .s_axil_rresp_o    (dual.rresp),
      .frame_tick_i      (frame_tick),
      .tick_frame_i      (tick_frame),
      .snapshot_i        (snapshot),
      .word_up_i         (word_up),
      .timeline_restart_i(timeline_restart),
      .config_o          (dual_config),
      .config_shadow_o   (dual_config_shadow),
      .onu_active_o      (dual_onu_active),
      .onu_shadow_o      (dual_onu_shadow),
      .profile_active_o  (dual_profile_active),
      .profile_shadow_o  (dual_profile_shadow),
      .rx_frame_o        (dual_rx_frame),
      .check_start_o     (dual_check_start),
      .check_frame_o     (dual_check_frame),
      .check_done_i      (check_done),
      .check_status_i    (check_status),
      .commit_accepted_o (dual_commit_accepted),
      .commit_frame_o    (dual_commit_frame),
      .commit_swap_o     (dual_commit_swap),
      .build_start_o     (dual_build_start),
      .build_frame_o     (dual_build_frame),
      .ranging_full_i    (dual_ranging_full),
      .ranging_request_o (dual_ranging_request),
      .ranging_onu_o     (dual_ranging_onu),
      .ranging_channel_o (dual_ranging_channel),
      .window_deferred_i (window_deferred),
      .window_forced_i   (window_forced),
      .items_suspended_i (items_suspended),
      .table_req_o       (dual_req),
      .table_rsp_i       (dual_rsp),
      .event_o           (dual_event)
  );

  tb_regs_ranging_queue #(
      .CHANNELS(2)
  ) u_dual_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .request_i(dual_ranging_request),
      .channel_i(dual_ranging_channel),
      .latency_i(queue_latency),
      .full_o   (dual_ranging_full)
  );

  for (genvar p = 0; p < TABLE_PORTS; p++) begin : g_dual_owner
    tb_regs_owner #(
        .PORT(p)
    ) u_owner (
        .clk         (clk),
        .rst_n       (rst_n),
        .mode_i      (owner_mode[p]),
        .slow_delay_i(owner_delay[p]),
        .req         (dual_req),
        .rsp         (dual_rsp[p]),
        .swap_i      (dual_commit_swap),
        .served_o    (owner_served[p]),
        .abandoned_o (owner_abandoned[p]),
        .errors_o    (owner_errors[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Single-channel block
  // ---------------------------------------------------------------------------

  tb_regs_axil_if single (
      .clk  (clk),
      .rst_n(rst_n)
  );

  config_t                          single_config;
  config_t                          single_config_shadow;
  onu_entry_t                       single_onu_active      [    NUM_ONUS];
  onu_entry_t                       single_onu_shadow      [    NUM_ONUS];
  profile_entry_t                   single_profile_active  [NUM_PROFILES];
  profile_entry_t                   single_profile_shadow  [NUM_PROFILES];
  frame_t                           single_rx_frame;
  logic                             single_check_start;
  frame_t                           single_check_frame;
  logic                             single_commit_accepted;
  frame_t                           single_commit_frame;
  logic           [CHECK_PORTS-1:0] single_check_done;
  commit_status_e                   single_check_status    [ CHECK_PORTS];
  logic                             single_commit_swap;
  logic                             single_build_start;
  frame_t                           single_build_frame;
  logic                             single_ranging_request;
  onu_t                             single_ranging_onu;
  logic                             single_ranging_channel;
  logic                             single_ranging_full;
  logic           [           15:0] single_window_deferred [           1];
  logic           [           15:0] single_window_forced   [           1];
  logic           [           15:0] single_items_suspended [           1];
  table_req_t                       single_req;
  table_rsp_t                       single_rsp             [ TABLE_PORTS];
  event_t                           single_event;

  // Give the single build the channel 0 counters
  assign single_window_deferred[0] = window_deferred[0];
  assign single_window_forced[0] = window_forced[0];
  assign single_items_suspended[0] = items_suspended[0];

  // Tie every checker of the single build to done and OK
  assign single_check_done = '1;
  for (genvar k = 0; k < CHECK_PORTS; k++) begin : g_single_check
    assign single_check_status[k] = COMMIT_OK;
  end

  elw_regs #(
      .NUM_CHANNELS(1)
  ) u_single (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .s_axil_awvalid_i  (single.awvalid),
      .s_axil_awready_o  (single.awready),
      .s_axil_awaddr_i   (single.awaddr),
      .s_axil_awprot_i   (single.awprot),
      .s_axil_wvalid_i   (single.wvalid),
      .s_axil_wready_o   (single.wready),
      .s_axil_wdata_i    (single.wdata),
      .s_axil_wstrb_i    (single.wstrb),
      .s_axil_bvalid_o   (single.bvalid),
      .s_axil_bready_i   (single.bready),
      .s_axil_bresp_o    (single.bresp),
      .s_axil_arvalid_i  (single.arvalid),
      .s_axil_arready_o  (single.arready),
      .s_axil_araddr_i   (single.araddr),
      .s_axil_arprot_i   (single.arprot),
      .s_axil_rvalid_o   (single.rvalid),
      .s_axil_rready_i   (single.rready),
      .s_axil_rdata_o    (single.rdata),
      .s_axil_rresp_o    (single.rresp),
      .frame_tick_i      (frame_tick),
      .tick_frame_i      (tick_frame),
      .snapshot_i        (snapshot),
      .word_up_i         (word_up),
      .timeline_restart_i(timeline_restart),
      .config_o          (single_config),
      .config_shadow_o   (single_config_shadow),
      .onu_active_o      (single_onu_active),
      .onu_shadow_o      (single_onu_shadow),
      .profile_active_o  (single_profile_active),
      .profile_shadow_o  (single_profile_shadow),
      .rx_frame_o        (single_rx_frame),
      .check_start_o     (single_check_start),
      .check_frame_o     (single_check_frame),
      .check_done_i      (single_check_done),
      .check_status_i    (single_check_status),
      .commit_accepted_o (single_commit_accepted),
      .commit_frame_o    (single_commit_frame),
      .commit_swap_o     (single_commit_swap),
      .build_start_o     (single_build_start),
      .build_frame_o     (single_build_frame),
      .ranging_full_i    (single_ranging_full),
      .ranging_request_o (single_ranging_request),
      .ranging_onu_o     (single_ranging_onu),
      .ranging_channel_o (single_ranging_channel),
      .window_deferred_i (single_window_deferred),
      .window_forced_i   (single_window_forced),
      .items_suspended_i (single_items_suspended),
      .table_req_o       (single_req),
      .table_rsp_i       (single_rsp),
      .event_o           (single_event)
  );

  tb_regs_ranging_queue #(
      .CHANNELS(1)
  ) u_single_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .request_i(single_ranging_request),
      .channel_i(single_ranging_channel),
      .latency_i(queue_latency),
      .full_o   (single_ranging_full)
  );

  for (genvar p = 0; p < TABLE_PORTS; p++) begin : g_single_owner
    tb_regs_owner #(
        .PORT(p)
    ) u_owner (
        .clk         (clk),
        .rst_n       (rst_n),
        .mode_i      (OWNER_RANDOM),
        .slow_delay_i(0),
        .req         (single_req),
        .rsp         (single_rsp[p]),
        .swap_i      (single_commit_swap),
        .served_o    (single_served[p]),
        .abandoned_o (single_abandoned[p]),
        .errors_o    (single_errors[p])
    );
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  int passed = 0;
  int failed = 0;
  int test_failed_at_start = 0;
  string test_name = "";

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("  FAIL [%s] cycle %0d: %s", test_name, cycle, what);
    end
  endfunction

  task automatic begin_test(string name);
    test_name = name;
    test_failed_at_start = failed;
    $display("test %s: running", name);
  endtask

  task automatic end_test();
    string verdict = (failed == test_failed_at_start) ? "ok" : "FAILED";
    $display("test %s: %s", test_name, verdict);
  endtask

  // ---------------------------------------------------------------------------
  // Commit checkers
  // ---------------------------------------------------------------------------

  // Hold done low for the configured time and show a failing code while busy
  for (genvar k = 0; k < CHECK_PORTS; k++) begin : g_checker
    int remaining;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        check_done[k] <= 1'b1;
        check_status[k] <= COMMIT_OK;
        remaining <= 0;
      end else if (dual_check_start) begin
        check_done[k] <= 1'b0;
        check_status[k] <= COMMIT_SERVICE_RATE;
        remaining <= check_delay[k];
      end else if (!check_done[k]) begin
        if (remaining == 0) begin
          check_done[k]   <= 1'b1;
          check_status[k] <= check_result[k];
        end else begin
          remaining <= remaining - 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  request_log_t table_log[$];
  event_log_t event_log[$];
  longint tick_cycles[$];
  longint swap_cycles[$];
  longint build_cycles[$];
  frame_t build_frames[$];
  longint check_start_cycles[$];
  frame_t check_frames[$];
  longint accept_cycles[$];
  longint accept_end_cycles[$];
  bank_view_t bank_log[$];
  frame_t monitor_next_frame = '0;
  bit checks_busy = 0;
  frame_t busy_check_frame = '0;
  logic accepted_previous = 1'b0;
  logic swap_previous = 1'b0;
  logic restart_previous = 1'b0;
  logic swap_accepted_log[$];
  frame_t accepted_frame_previous = '0;
  longint ranging_cycles[$];
  onu_t ranging_onus[$];
  logic ranging_channels[$];
  int monitor_errors = 0;
  logic previous_request_valid = 1'b0;
  logic tick_previous1 = 1'b0;

  // Schedule model of the frame sequencer
  bit model_enable = 0;
  int model_lead = 4;
  bit model_restart = 1;
  bit model_built = 0;
  bit model_swapped = 0;
  bit model_tick_seen = 0;
  frame_t model_tick_frame = '0;
  frame_t model_last_build = '0;
  frame_t model_lead_frame;
  longint expected_build_cycle[$];
  frame_t expected_build_frame[$];
  int builds_checked = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      previous_request_valid <= 1'b0;
      tick_previous1 <= 1'b0;
      model_restart = 1;
      model_built = 0;
      model_swapped = 0;
      model_tick_seen = 0;
      monitor_next_frame = '0;
      checks_busy = 0;
      accepted_previous = 1'b0;
      swap_previous = 1'b0;
      restart_previous = 1'b0;
      expected_build_cycle.delete();
      expected_build_frame.delete();
    end else begin
      tick_previous1 <= frame_tick;

      // Log new table requests
      previous_request_valid <= dual_req.valid;
      if (dual_req.valid && !previous_request_valid) table_log.push_back('{cycle, dual_req});

      if (dual_event.valid) event_log.push_back('{cycle, dual_event});
      if (frame_tick) tick_cycles.push_back(cycle);

      // Take E from NEXT_FRAME at each check start and hold it until the checkers finish
      if (checks_busy && !dual_check_start && (&check_done)) checks_busy = 0;
      if (checks_busy && dual_check_frame != busy_check_frame) begin
        monitor_errors++;
        $display("  FAIL [%s] cycle %0d: check_frame moved while the checks ran", test_name, cycle);
      end
      if (dual_check_start) begin
        check_start_cycles.push_back(cycle);
        check_frames.push_back(dual_check_frame);
        if (checks_busy) begin
          monitor_errors++;
          $display("  FAIL [%s] cycle %0d: checks started again before they finished", test_name,
                   cycle);
        end
        if (dual_check_frame != monitor_next_frame + frame_t'(COMMIT_FRAMES_AHEAD)) begin
          monitor_errors++;
          $display("  FAIL [%s] cycle %0d: check_frame %0d, expected NEXT_FRAME %0d + %0d",
                   test_name, cycle, dual_check_frame, monitor_next_frame, COMMIT_FRAMES_AHEAD);
        end
        checks_busy = 1;
        busy_check_frame = dual_check_frame;
      end

      // Accept one cycle after a tick and hold E until the cycle after the swap at E. Any
      // other swap, and a restart, clear E, so the acceptance falls with them.
      if (dual_commit_swap && dual_commit_accepted && !accepted_previous) begin
        monitor_errors++;
        $display("  FAIL [%s] cycle %0d: commit_accepted rose at a swap", test_name, cycle);
      end
      if (dual_commit_swap) swap_accepted_log.push_back(dual_commit_accepted);
      if (dual_commit_accepted && !accepted_previous) begin
        accept_cycles.push_back(cycle);
        if (!tick_previous1) begin
          monitor_errors++;
          $display("  FAIL [%s] cycle %0d: commit accepted without a tick one cycle before",
                   test_name, cycle);
        end
      end
      if (!dual_commit_accepted && accepted_previous) begin
        accept_end_cycles.push_back(cycle);
        if (!swap_previous && !dual_commit_swap && !restart_previous) begin
          monitor_errors++;
          $display("  FAIL [%s] cycle %0d: commit_accepted fell without a swap or a restart",
                   test_name, cycle);
        end
      end
      if (dual_commit_accepted && accepted_previous && dual_commit_frame != accepted_frame_previous)
          begin
        monitor_errors++;
        $display("  FAIL [%s] cycle %0d: commit_frame moved while accepted", test_name, cycle);
      end
      accepted_previous = dual_commit_accepted;
      accepted_frame_previous = dual_commit_frame;
      swap_previous = dual_commit_swap;
      restart_previous = timeline_restart;
      if (dual_ranging_request) begin
        ranging_cycles.push_back(cycle);
        ranging_onus.push_back(dual_ranging_onu);
        ranging_channels.push_back(dual_ranging_channel);
      end

      // Swap exactly one cycle after a tick
      if (dual_commit_swap) begin
        swap_cycles.push_back(cycle);
        if (!tick_previous1) begin
          monitor_errors++;
          $display("  FAIL [%s] cycle %0d: commit_swap without a tick one cycle before", test_name,
                   cycle);
        end
      end

      // Build two cycles after a tick, at the frame the schedule gives. A restart builds R + L
      // unless a frame at or after R + L was built since the last timeline restart. After a swap
      // without an acceptance it skips the frame after the last one built. Decide one cycle after
      // the tick, where a swap at that tick shows.
      if (timeline_restart) begin
        model_restart = 1;
        model_built   = 0;
      end
      if (dual_commit_swap && !dual_commit_accepted) model_swapped = 1;
      if (model_tick_seen) begin
        model_tick_seen = 0;
        if (model_enable && word_up) begin
          model_lead_frame = model_tick_frame + frame_t'(model_lead);
          if (model_restart && model_swapped && model_built &&
              (model_last_build + 1 - model_lead_frame) < 32'h8000_0000) begin
            model_last_build = model_last_build + 2;
          end else if (model_restart && !(model_built &&
                                          (model_last_build - model_lead_frame) < 32'h8000_0000))
              begin
            model_last_build = model_lead_frame;
          end else begin
            model_last_build = model_last_build + 1;
          end
          expected_build_cycle.push_back(cycle + 1);
          expected_build_frame.push_back(model_last_build);
          model_restart = 0;
          model_built   = 1;
          model_swapped = 0;
        end else begin
          model_restart = 1;
        end
      end
      if (frame_tick) begin
        model_tick_seen  = 1;
        model_tick_frame = tick_frame;
      end

      if (dual_build_start) begin
        build_cycles.push_back(cycle);
        build_frames.push_back(dual_build_frame);
        bank_log.push_back(bank_view());
        monitor_next_frame = dual_build_frame + 1;
      end
      begin
        if (expected_build_cycle.size() > 0 && expected_build_cycle[0] == cycle) begin
          if (!dual_build_start || dual_build_frame != expected_build_frame[0]) begin
            monitor_errors++;
            $display("  FAIL [%s] cycle %0d: expected build of frame %0d, saw start %0b frame %0d",
                     test_name, cycle, expected_build_frame[0], dual_build_start, dual_build_frame);
          end
          builds_checked++;
          void'(expected_build_cycle.pop_front());
          void'(expected_build_frame.pop_front());
        end else if (dual_build_start) begin
          monitor_errors++;
          $display("  FAIL [%s] cycle %0d: unexpected build of frame %0d", test_name, cycle,
                   dual_build_frame);
        end
      end
    end
  end

  // Sample the active banks the scheduler reads
  function automatic bank_view_t bank_view();
    bank_view_t view;
    view.frame = dual_build_frame;
    view.onu = dual_onu_active[MARK_ONU];
    view.rx_reset_offset = dual_profile_active[MARK_PROFILE].rx_reset_offset;
    view.service =
        g_dual_owner[TPORT_SLA].u_owner.active_value(TBL_SERVICE, 1'b0, MARK_QUEUE, 2'd0);
    view.periodic =
        g_dual_owner[TPORT_PLC+1].u_owner.active_value(TBL_PERIODIC, 1'b1, MARK_ENTRY, 2'd1);
    view.discovery_length = dual_config.discovery_length;
    view.report_grant_words = dual_config.report_grant_words;
    return view;
  endfunction

  // One write and one read at a time on each bus
  always @(posedge clk) begin
    if (rst_n) begin
      if (dual.bvalid && dual.awvalid && dual.awready) begin
        monitor_errors++;
        $display("  FAIL [%s] cycle %0d: write address taken while a response waits", test_name,
                 cycle);
      end
      if (dual.rvalid && dual.arvalid && dual.arready) begin
        monitor_errors++;
        $display("  FAIL [%s] cycle %0d: read address taken while a response waits", test_name,
                 cycle);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic write_expect(logic [15:0] addr, logic [31:0] data, logic [1:0] expected,
                              string what, logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    dual.write(addr, data, resp, strb);
    check(resp === expected, $sformatf(
          "%s: write 0x%04h resp %0d, expected %0d", what, addr, resp, expected));
  endtask

  task automatic read_expect(logic [15:0] addr, logic [31:0] expected, logic [31:0] mask,
                             string what, logic [1:0] expected_resp = OKAY);
    logic [31:0] data;
    logic [ 1:0] resp;
    dual.read(addr, data, resp);
    check(resp === expected_resp, $sformatf(
          "%s: read 0x%04h resp %0d, expected %0d", what, addr, resp, expected_resp));
    if (expected_resp == OKAY) begin
      check((data & mask) === (expected & mask), $sformatf(
            "%s: read 0x%04h data 0x%08h, expected 0x%08h under mask 0x%08h",
            what,
            addr,
            data,
            expected,
            mask
            ));
    end
  endtask

  task automatic read_value(logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    dual.read(addr, data, resp);
    check(resp === OKAY, $sformatf("read 0x%04h resp %0d", addr, resp));
  endtask

  task automatic single_write_expect(logic [15:0] addr, logic [31:0] data, logic [1:0] expected,
                                     string what);
    logic [1:0] resp;
    single.write(addr, data, resp);
    check(resp === expected, $sformatf(
          "%s: single write 0x%04h resp %0d, expected %0d", what, addr, resp, expected));
  endtask

  task automatic single_read_expect(logic [15:0] addr, logic [31:0] expected, logic [31:0] mask,
                                    string what, logic [1:0] expected_resp = OKAY);
    logic [31:0] data;
    logic [ 1:0] resp;
    single.read(addr, data, resp);
    check(resp === expected_resp, $sformatf(
          "%s: single read 0x%04h resp %0d, expected %0d", what, addr, resp, expected_resp));
    if (expected_resp == OKAY) begin
      check((data & mask) === (expected & mask), $sformatf(
            "%s: single read 0x%04h data 0x%08h, expected 0x%08h", what, addr, data, expected));
    end
  endtask

  // Pulse one frame tick and leave the sequencer time to act
  task automatic tick(frame_t frame, int gap = 8);
    frame_tick <= 1'b1;
    tick_frame <= frame;
    @(posedge clk);
    frame_tick <= 1'b0;
    wait_cycles(gap);
  endtask

  task automatic set_owners(int mode, int delay = 0);
    for (int p = 0; p < TABLE_PORTS; p++) begin
      owner_mode[p]  = mode;
      owner_delay[p] = delay;
    end
  endtask

  task automatic set_checkers(int delay, commit_status_e result = COMMIT_OK);
    for (int k = 0; k < CHECK_PORTS; k++) begin
      check_delay[k]  = delay;
      check_result[k] = result;
    end
  endtask

  // Reset both blocks and every model
  task automatic reset_blocks();
    rst_n <= 1'b0;
    dual.clear();
    single.clear();
    dual.response_delay = 0;
    dual.channel_skew = 0;
    single.response_delay = 0;
    single.channel_skew = 0;
    frame_tick <= 1'b0;
    tick_frame <= '0;
    timeline_restart <= 1'b0;
    word_up <= 1'b1;
    window_deferred = '{16'd0, 16'd0};
    window_forced   = '{16'd0, 16'd0};
    items_suspended = '{16'd0, 16'd0};
    queue_latency   = RANGING_SETTLE;
    set_owners(OWNER_RANDOM);
    set_checkers(4);
    model_enable = 0;
    model_lead   = 4;
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);
    table_log.delete();
    event_log.delete();
    swap_cycles.delete();
    build_cycles.delete();
    build_frames.delete();
    check_start_cycles.delete();
    check_frames.delete();
    accept_cycles.delete();
    accept_end_cycles.delete();
    bank_log.delete();
    ranging_cycles.delete();
    ranging_onus.delete();
    ranging_channels.delete();
    tick_cycles.delete();
  endtask

  function automatic bit has_event(event_type_e kind, logic [15:0] id, logic check_frame = 1'b0,
                                   rframe_t frame = '0);
    foreach (event_log[i]) begin
      if (event_log[i].evt.event_type == kind && event_log[i].evt.id == id &&
          (!check_frame || event_log[i].evt.frame == frame)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic int count_events(event_type_e kind);
    int count = 0;
    foreach (event_log[i]) if (event_log[i].evt.event_type == kind) count++;
    return count;
  endfunction

  function automatic logic [31:0] owner_default(int port, table_e id, logic channel,
                                                logic [9:0] index, logic [1:0] word);
    return {4'hA, 4'(port), 4'(id), 3'd0, channel, word, index, 4'h5};
  endfunction

  function automatic logic [31:0] profile_word(profile_entry_t entry, int word);
    logic [63:0] bits = entry;
    return word == 0 ? bits[31:0] : bits[63:32];
  endfunction

  // Registers written directly, with their reset values and fields
  register_t rw_registers[$] = '{
      '{ADDR_CONTROL, 32'd0, 32'h0000_0001},
      '{ADDR_MAP_LEAD, 32'd4, 32'h0000_000F},
      '{ADDR_MAP_DEADLINE, 32'd60000, 32'h0001_FFFF},
      '{ADDR_DRIFT_MARGIN, 32'd1, 32'h0000_0007},
      '{ADDR_QUANTUM, 32'd64, 32'h0000_FFFF},
      '{ADDR_ROUND_LIMIT, 32'd4, 32'h0000_000F},
      '{ADDR_AGE_LIMIT, 32'd0, 32'h0000_00FF},
      '{ADDR_FILTER_COUNT, 32'd4, 32'h0000_000F},
      '{ADDR_FRONTHAUL_MARGIN, 32'd0, 32'h0000_FFFF},
      '{ADDR_REPORT_POLL, 32'd0, 32'hFFFF_00FF},
      '{ADDR_DISCOVERY, 32'd0, 32'h0007_FF01},
      '{ADDR_DISCOVERY_WINDOW, 32'd0, 32'h0000_FFFF},
      '{ADDR_DISCOVERY_LENGTH, 32'd0, 32'h0007_FFFF},
      '{ADDR_RANGING_WINDOW, 32'd0, 32'hFFFF_FFFF}
  };

  // A value inside the range of each register
  function automatic logic [31:0] legal_value(logic [15:0] addr);
    case (addr)
      ADDR_CONTROL: return 32'd0;
      ADDR_MAP_LEAD: return 32'($urandom_range(MIN_LEAD, MAX_LEAD));
      ADDR_MAP_DEADLINE: return 32'($urandom_range(1000, 70000));
      ADDR_DRIFT_MARGIN: return 32'($urandom_range(1, 7));
      ADDR_ROUND_LIMIT: return 32'($urandom_range(1, 8));
      ADDR_FILTER_COUNT: return 32'($urandom_range(1, 15));
      ADDR_DISCOVERY_WINDOW: return 32'($urandom_range(0, 48599));
      ADDR_DISCOVERY_LENGTH: return 32'($urandom_range(0, 291600));
      ADDR_RANGING_WINDOW: return {16'($urandom), 16'($urandom_range(0, 48599))};
      default: return $urandom;
    endcase
  endfunction

  window_t windows[$] = '{
      '{"report counters", BASE_COUNTERS, 8, 1, 0, TBL_COUNTERS, 1'b0},
      '{"ONU statistics", BASE_ONU_STATS, 258, 1, 0, TBL_ONU_STATS, 1'b0},
      '{"periodic 0", BASE_PERIODIC0, 128, 2, 1, TBL_PERIODIC, 1'b0},
      '{"periodic 1", BASE_PERIODIC1, 128, 2, 1, TBL_PERIODIC, 1'b1},
      '{"EqD 0", BASE_EQD0, 256, 1, 1, TBL_EQD, 1'b0},
      '{"EqD 1", BASE_EQD1, 256, 1, 1, TBL_EQD, 1'b1},
      '{"queue statistics", BASE_QUEUE_STATS, 1024, 4, 0, TBL_QUEUE_STATS, 1'b0},
      '{"service", BASE_SERVICE, 1024, 4, 1, TBL_SERVICE, 1'b0},
      '{"queue state", BASE_QUEUE_STATE, 1024, 4, 0, TBL_QUEUE_STATE, 1'b0}
  };

  function automatic int port_of(table_e id, logic channel);
    case (id)
      TBL_SERVICE: return TPORT_SLA;
      TBL_QUEUE_STATE, TBL_COUNTERS: return TPORT_RPT;
      TBL_QUEUE_STATS, TBL_ONU_STATS, TBL_EVENT: return TPORT_EVT;
      TBL_PERIODIC: return TPORT_PLC + int'(channel);
      TBL_EQD: return TPORT_RNG + int'(channel);
      default: return -1;
    endcase
  endfunction

  // Check the one request logged since the log was cleared
  task automatic expect_request(bit write, table_e id, logic channel, int index, int word,
                                logic [31:0] wdata, string what);
    check(table_log.size() == 1, $sformatf(
          "%s: %0d table requests, expected 1", what, table_log.size()));
    if (table_log.size() > 0) begin
      table_req_t r = table_log[0].req;
      string seen = $sformatf(
          "write %0b %s ch %0d index %0d word %0d wdata 0x%08h",
          r.write,
          r.table_id.name(),
          r.channel,
          r.index,
          r.word,
          r.wdata
      );
      string wanted = $sformatf(
          "write %0b %s ch %0d index %0d word %0d wdata 0x%08h",
          write,
          id.name(),
          channel,
          index,
          word,
          wdata
      );
      check(
          r.write == write && r.table_id == id && r.channel == channel &&
                r.index == 10'(index) && r.word == 2'(word) && (!write || r.wdata == wdata),
          {what, ": request ", seen, ", expected ", wanted});
    end
    table_log.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_reset_values();
    begin_test("reset values");
    read_expect(ADDR_ID, 32'h454C_5744, '1, "ID");
    read_expect(ADDR_BUILD, 32'h0000_0102, 32'h0000_FF03, "BUILD dual");
    single_read_expect(ADDR_BUILD, 32'h0000_0101, 32'h0000_FF03, "BUILD single");
    single_read_expect(ADDR_ID, 32'h454C_5744, '1, "ID single");
    foreach (rw_registers[i]) begin
      read_expect(rw_registers[i].addr, rw_registers[i].reset_value, rw_registers[i].fields,
                  "reset value");
    end
    read_expect(ADDR_COMMIT_STATUS, 32'd0, 32'h0000_000F, "COMMIT_STATUS");
    read_expect(ADDR_FRAME, 32'd0, '1, "FRAME");
    read_expect(ADDR_NEXT_FRAME, 32'd0, '1, "NEXT_FRAME");
    read_expect(ADDR_WINDOW_DEFERRED, 32'd0, '1, "WINDOW_DEFERRED");
    read_expect(ADDR_WINDOW_FORCED, 32'd0, '1, "WINDOW_FORCED");
    read_expect(ADDR_ITEMS_SUSPENDED, 32'd0, '1, "ITEMS_SUSPENDED");
    read_expect(ADDR_COMMIT_FRAME, 32'd0, '1, "COMMIT_FRAME");
    read_expect(ADDR_STATUS, {27'd0, 1'b0, 1'b0, snapshot.valid, word_up, 1'b0}, 32'h1F, "STATUS");

    // Check the configuration outputs
    check(
        dual_config.enable == 1'b0 && dual_config.map_lead == 4 &&
              dual_config.map_deadline == 60000 && dual_config.drift_margin == 1 &&
              dual_config.quantum == 64 && dual_config.round_limit == 4 &&
              dual_config.age_limit == 0 && dual_config.filter_count == 4 &&
              dual_config.fronthaul_margin == 0 && dual_config.report_interval == 0 &&
              dual_config.report_grant_words == 0 && dual_config.discovery_enable == 0 &&
              dual_config.discovery_period == 0 && dual_config.discovery_offset == 0 &&
              dual_config.discovery_length == 0 && dual_config.max_deferral == 0 &&
              dual_config.ranging_offset == 0 && dual_config.ranging_length == 0,
        "config_o holds the reset values");
    check(dual_config_shadow == dual_config, "config_shadow_o equals config_o after reset");

    // Check the tables start empty
    for (int i = 0; i < NUM_ONUS; i++) begin
      check(dual_onu_active[i] == '0 && dual_onu_shadow[i] == '0, $sformatf("ONU %0d reset", i));
    end
    for (int p = 0; p < NUM_PROFILES; p++) begin
      check(dual_profile_active[p] == '0 && dual_profile_shadow[p] == '0, $sformatf(
            "profile %0d reset", p));
      read_expect(BASE_PROFILE + 16'(8 * p), 32'd0, '1, "profile word 0 reset");
      read_expect(BASE_PROFILE + 16'(8 * p + 4), 32'd0, '1, "profile word 1 reset");
    end
    read_expect(BASE_ONU + 16'(4 * $urandom_range(0, 255)), 32'd0, 32'h1F, "ONU entry reset");
    check(
        !dual_check_start && !dual_commit_swap && !dual_build_start && !dual_ranging_request &&
              !dual_req.valid && !dual_event.valid,
        "control outputs idle after reset");
    end_test();
  endtask

  task automatic test_register_access();
    logic [31:0] values[$];
    begin_test("register read and write");
    foreach (rw_registers[i]) begin
      logic [31:0] value = legal_value(rw_registers[i].addr);
      values.push_back(value);
      write_expect(rw_registers[i].addr, value, OKAY, "write register");
      read_expect(rw_registers[i].addr, value, rw_registers[i].fields, "read back");
    end

    // Check the shadow configuration at once and the active one only after a tick
    check(dual_config_shadow.quantum == values[4][15:0], "config_shadow_o.quantum written");
    check(dual_config_shadow.map_deadline == values[2][16:0], "config_shadow_o.map_deadline");
    check(
        dual_config_shadow.discovery_offset == values[11][15:0] &&
              dual_config_shadow.discovery_length == values[12][18:0],
        "config_shadow_o discovery window");
    check(
        dual_config_shadow.ranging_offset == values[13][15:0] &&
              dual_config_shadow.ranging_length == values[13][31:16],
        "config_shadow_o ranging window");
    check(
        dual_config_shadow.discovery_enable == values[10][0] &&
              dual_config_shadow.discovery_period == values[10][15:8] &&
              dual_config_shadow.max_deferral == values[10][18:16],
        "config_shadow_o discovery");
    check(dual_config.quantum == 16'd64 && dual_config.map_deadline == 60000,
          "config_o unchanged before the tick");
    check(dual_config.map_lead == values[1][3:0], "config_o.map_lead follows while disabled");
    tick(32'd100);
    check(
        dual_config.map_deadline == values[2][16:0] && dual_config.drift_margin == values[3][2:0]
              && dual_config.quantum == values[4][15:0] && dual_config.round_limit == values[5][3:0]
              && dual_config.age_limit == values[6][7:0] &&
              dual_config.filter_count == values[7][3:0] &&
              dual_config.fronthaul_margin == values[8][15:0],
        "config_o takes the direct fields at the tick");
    check(
        dual_config.discovery_enable == 0 && dual_config.discovery_offset == 0 &&
              dual_config.discovery_length == 0 && dual_config.discovery_period == 0 &&
              dual_config.ranging_offset == 0 && dual_config.ranging_length == 0 &&
              dual_config.report_interval == 0 && dual_config.report_grant_words == 0,
        "config_o keeps shadowed window and poll fields until a commit");
    check(
        dual_config_shadow.report_interval == values[9][7:0] &&
              dual_config_shadow.report_grant_words == values[9][31:16],
        "config_shadow_o report poll");
    read_expect(ADDR_FRAME, 32'd100, '1, "FRAME follows the tick");

    // Write reserved bits and check the fields alone change
    write_expect(ADDR_QUANTUM, 32'hFFFF_1234, OKAY, "QUANTUM with upper bits");
    read_expect(ADDR_QUANTUM, 32'h0000_1234, 32'h0000_FFFF, "QUANTUM field");

    // Reading write-only registers and COMMIT with zero are harmless
    write_expect(ADDR_COMMIT, 32'd0, OKAY, "COMMIT of zero");
    read_expect(ADDR_COMMIT_STATUS, 32'd0, 32'hF, "COMMIT_STATUS after a zero write");
    check(check_start_cycles.size() == 0, "COMMIT of zero starts no check");
    end_test();
  endtask

  task automatic test_range_refusals();
    int bad_leads[4] = '{0, 1, 9, 15};
    int bad_rounds[3] = '{0, 9, 15};
    logic [31:0] bad_deadlines[5] = '{32'd0, 32'd999, 32'd70001, 32'h1FFFF, 32'h0002_0000};
    logic [31:0] bad_offsets[3] = '{32'd48600, 32'd48601, 32'h0000_FFFF};
    logic [31:0] bad_lengths[3] = '{32'd291601, 32'd300000, 32'h0007_FFFF};
    begin_test("range refusals");
    foreach (rw_registers[i]) begin
      write_expect(rw_registers[i].addr, rw_registers[i].reset_value, OKAY, "restore");
    end

    // Refuse values outside each range and keep the old value
    foreach (bad_leads[i]) begin
      int value = bad_leads[i];
      write_expect(ADDR_MAP_LEAD, 32'(value), SLVERR, $sformatf("MAP_LEAD %0d", value));
      read_expect(ADDR_MAP_LEAD, 32'd4, 32'hF, "MAP_LEAD unchanged");
    end
    write_expect(ADDR_MAP_LEAD, 32'd2, OKAY, "MAP_LEAD 2");
    read_expect(ADDR_MAP_LEAD, 32'd2, 32'hF, "MAP_LEAD 2 taken");
    write_expect(ADDR_MAP_LEAD, 32'd8, OKAY, "MAP_LEAD 8");
    read_expect(ADDR_MAP_LEAD, 32'd8, 32'hF, "MAP_LEAD 8 taken");

    foreach (bad_deadlines[i]) begin
      write_expect(ADDR_MAP_DEADLINE, bad_deadlines[i], SLVERR, $sformatf(
                   "MAP_DEADLINE %0d", bad_deadlines[i]));
      read_expect(ADDR_MAP_DEADLINE, 32'd60000, 32'h1FFFF, "MAP_DEADLINE unchanged");
    end
    write_expect(ADDR_MAP_DEADLINE, 32'd1000, OKAY, "MAP_DEADLINE 1000");
    read_expect(ADDR_MAP_DEADLINE, 32'd1000, 32'h1FFFF, "MAP_DEADLINE 1000 taken");
    write_expect(ADDR_MAP_DEADLINE, 32'd70000, OKAY, "MAP_DEADLINE 70000");
    read_expect(ADDR_MAP_DEADLINE, 32'd70000, 32'h1FFFF, "MAP_DEADLINE 70000 taken");

    write_expect(ADDR_DRIFT_MARGIN, 32'd0, SLVERR, "DRIFT_MARGIN 0");
    read_expect(ADDR_DRIFT_MARGIN, 32'd1, 32'h7, "DRIFT_MARGIN unchanged");
    write_expect(ADDR_DRIFT_MARGIN, 32'd7, OKAY, "DRIFT_MARGIN 7");
    read_expect(ADDR_DRIFT_MARGIN, 32'd7, 32'h7, "DRIFT_MARGIN 7 taken");

    foreach (bad_rounds[i]) begin
      int value = bad_rounds[i];
      write_expect(ADDR_ROUND_LIMIT, 32'(value), SLVERR, $sformatf("ROUND_LIMIT %0d", value));
      read_expect(ADDR_ROUND_LIMIT, 32'd4, 32'hF, "ROUND_LIMIT unchanged");
    end
    write_expect(ADDR_ROUND_LIMIT, 32'd8, OKAY, "ROUND_LIMIT 8");
    write_expect(ADDR_ROUND_LIMIT, 32'd1, OKAY, "ROUND_LIMIT 1");
    read_expect(ADDR_ROUND_LIMIT, 32'd1, 32'hF, "ROUND_LIMIT 1 taken");

    write_expect(ADDR_FILTER_COUNT, 32'd0, SLVERR, "FILTER_COUNT 0");
    read_expect(ADDR_FILTER_COUNT, 32'd4, 32'hF, "FILTER_COUNT unchanged");
    write_expect(ADDR_FILTER_COUNT, 32'd15, OKAY, "FILTER_COUNT 15");
    read_expect(ADDR_FILTER_COUNT, 32'd15, 32'hF, "FILTER_COUNT 15 taken");

    foreach (bad_offsets[i]) begin
      write_expect(ADDR_DISCOVERY_WINDOW, bad_offsets[i], SLVERR, $sformatf(
                   "DISCOVERY_WINDOW 0x%08h", bad_offsets[i]));
      read_expect(ADDR_DISCOVERY_WINDOW, 32'd0, '1, "DISCOVERY_WINDOW unchanged");
      write_expect(ADDR_RANGING_WINDOW, {16'd500, bad_offsets[i][15:0]}, SLVERR, $sformatf(
                   "RANGING_WINDOW offset %0d", bad_offsets[i][15:0]));
      read_expect(ADDR_RANGING_WINDOW, 32'd0, '1, "RANGING_WINDOW unchanged");
    end
    write_expect(ADDR_DISCOVERY_WINDOW, 32'd48599, OKAY, "DISCOVERY_WINDOW 48599");
    read_expect(ADDR_DISCOVERY_WINDOW, 32'd48599, '1, "DISCOVERY_WINDOW 48599 taken");
    write_expect(ADDR_DISCOVERY_WINDOW, 32'hFFFF_0000, OKAY, "DISCOVERY_WINDOW 0, upper bits set");
    read_expect(ADDR_DISCOVERY_WINDOW, 32'd0, '1, "DISCOVERY_WINDOW reads 0 above the offset");
    write_expect(ADDR_RANGING_WINDOW, {16'hFFFF, 16'd48599}, OKAY, "RANGING_WINDOW 48599");
    read_expect(ADDR_RANGING_WINDOW, {16'hFFFF, 16'd48599}, '1, "RANGING_WINDOW 48599 taken");
    write_expect(ADDR_RANGING_WINDOW, 32'd0, OKAY, "RANGING_WINDOW 0");
    read_expect(ADDR_RANGING_WINDOW, 32'd0, '1, "RANGING_WINDOW 0 taken");

    foreach (bad_lengths[i]) begin
      write_expect(ADDR_DISCOVERY_LENGTH, bad_lengths[i], SLVERR, $sformatf(
                   "DISCOVERY_LENGTH %0d", bad_lengths[i][18:0]));
      read_expect(ADDR_DISCOVERY_LENGTH, 32'd0, '1, "DISCOVERY_LENGTH unchanged");
    end
    write_expect(ADDR_DISCOVERY_LENGTH, 32'd291600, OKAY, "DISCOVERY_LENGTH 291600");
    read_expect(ADDR_DISCOVERY_LENGTH, 32'd291600, '1, "DISCOVERY_LENGTH 291600 taken");
    write_expect(ADDR_DISCOVERY_LENGTH, 32'hFFF8_0000, OKAY, "DISCOVERY_LENGTH 0, upper bits set");
    read_expect(ADDR_DISCOVERY_LENGTH, 32'd0, '1, "DISCOVERY_LENGTH reads 0 above the field");
    check(
        dual_config_shadow.discovery_length == 0 && dual_config_shadow.discovery_offset == 0 &&
              dual_config_shadow.ranging_offset == 0,
        "config_shadow_o holds the last accepted windows");
    check(count_events(EVT_LEAD_REFUSED) == 0, "range refusals raise no lead event");
    end_test();
  endtask

  task automatic test_write_errors();
    logic [15:0] read_only[$] = '{
        ADDR_ID,
        ADDR_BUILD,
        ADDR_STATUS,
        ADDR_COMMIT_STATUS,
        ADDR_FRAME,
        ADDR_NEXT_FRAME,
        ADDR_EVENT_LO,
        ADDR_EVENT_HI,
        ADDR_EVENT_STATUS,
        ADDR_EVENT_DATA,
        ADDR_WINDOW_DEFERRED,
        ADDR_WINDOW_FORCED,
        ADDR_ITEMS_SUSPENDED,
        ADDR_COMMIT_FRAME,
        ADDR_TOD_SECONDS_LO,
        ADDR_TOD_SECONDS_HI,
        ADDR_TOD_NANOSECONDS,
        ADDR_TOD_FRAME,
        ADDR_PPS_SECONDS_LO,
        ADDR_PPS_SECONDS_HI,
        ADDR_PPS_NANOSECONDS,
        ADDR_PPS_COUNT
    };
    logic [3:0] strobes[$] = '{4'h0, 4'h1, 4'h7, 4'hE, 4'h8};
    begin_test("write errors");

    // Refuse partial strobes everywhere
    foreach (strobes[i]) begin
      write_expect(ADDR_CONTROL, 32'd1, SLVERR, "CONTROL partial strobe", strobes[i]);
      write_expect(ADDR_QUANTUM, 32'h5555, SLVERR, "QUANTUM partial strobe", strobes[i]);
      write_expect(BASE_ONU + 16'h10, 32'h1F, SLVERR, "ONU partial strobe", strobes[i]);
      write_expect(BASE_PROFILE, 32'h0003_0201, SLVERR, "profile partial strobe", strobes[i]);
      write_expect(BASE_SERVICE + 16'h40, 32'hDEAD, SLVERR, "service partial strobe", strobes[i]);
      write_expect(ADDR_IRQ_MASK, 32'hFF, SLVERR, "IRQ_MASK partial strobe", strobes[i]);
      write_expect(ADDR_COMMIT, 32'd1, SLVERR, "COMMIT partial strobe", strobes[i]);
    end
    read_expect(ADDR_CONTROL, 32'd0, 32'h1, "CONTROL unchanged");
    read_expect(ADDR_QUANTUM, 32'd64, 32'hFFFF, "QUANTUM unchanged");
    read_expect(BASE_ONU + 16'h10, 32'd0, 32'h1F, "ONU unchanged");
    read_expect(BASE_PROFILE, 32'd0, '1, "profile unchanged");
    check(table_log.size() == 0, "refused table writes are not forwarded");
    check(check_start_cycles.size() == 0, "refused COMMIT starts no check");
    table_log.delete();

    // Refuse read-only registers and tables
    foreach (read_only[i]) begin
      write_expect(read_only[i], 32'hFFFF_FFFF, SLVERR, "read-only register");
    end
    read_expect(ADDR_ID, 32'h454C_5744, '1, "ID unchanged");
    read_expect(ADDR_NEXT_FRAME, 32'd0, '1, "NEXT_FRAME unchanged");
    check(table_log.size() == 0, "writes to read-only registers are not forwarded");
    table_log.delete();
    foreach (windows[i]) begin
      if (!windows[i].writable) begin
        write_expect(windows[i].base, 32'h1234_5678, SLVERR, {windows[i].name, " write"});
      end
    end
    check(table_log.size() == 0, "writes to read-only tables are not forwarded");
    end_test();
  endtask

  task automatic test_decode_errors();
    logic [15:0] unmapped[$] = '{
        16'h00A0,
        16'h00F0,
        16'h00FC,
        16'h0100,
        16'h0FFC,
        16'h1020,
        16'h10FC,
        16'h1120,
        16'h1FFC,
        16'h2808,
        16'h280C,
        16'h2810,
        16'h2900,
        16'h2A04,
        16'h2BFC,
        16'h2C00,
        16'h2FFC
    };
    begin_test("decode errors");
    foreach (unmapped[i]) begin
      write_expect(unmapped[i], 32'hFFFF_FFFF, DECERR, "unmapped write");
      read_expect(unmapped[i], 32'd0, 32'd0, "unmapped read", DECERR);
    end
    check(table_log.size() == 0, "unmapped accesses are not forwarded");

    // The last ONU statistics entry is mapped and its write is refused as read only
    read_expect(BASE_ONU_STATS + 16'h0404, owner_default(TPORT_EVT, TBL_ONU_STATS, 0, 257, 0), '1,
                "last ONU statistics entry");
    expect_request(0, TBL_ONU_STATS, 0, 257, 0, '0, "last ONU statistics entry");
    write_expect(BASE_ONU_STATS + 16'h0404, 32'h1, SLVERR, "last ONU statistics entry write");

    // Channel 1 tables exist only in the dual build
    single_write_expect(BASE_PERIODIC1 + 16'h0008, 32'h1, DECERR, "periodic 1 write");
    single_read_expect(BASE_PERIODIC1 + 16'h03FC, 32'd0, 32'd0, "periodic 1 read", DECERR);
    single_write_expect(BASE_EQD1 + 16'h0010, 32'h1, DECERR, "EqD 1 write");
    single_read_expect(BASE_EQD1, 32'd0, 32'd0, "EqD 1 read", DECERR);
    single_read_expect(BASE_PERIODIC0 + 16'h0008, owner_default(TPORT_PLC, TBL_PERIODIC, 0, 1, 0),
                       '1, "periodic 0 read in the single build");
    single_read_expect(BASE_EQD0 + 16'h0010, owner_default(TPORT_RNG, TBL_EQD, 0, 4, 0), '1,
                       "EqD 0 read in the single build");
    read_expect(BASE_PERIODIC1 + 16'h0008, owner_default(TPORT_PLC + 1, TBL_PERIODIC, 1, 1, 0), '1,
                "periodic 1 read in the dual build");
    read_expect(BASE_EQD1 + 16'h0010, owner_default(TPORT_RNG + 1, TBL_EQD, 1, 4, 0), '1,
                "EqD 1 read in the dual build");
    table_log.delete();
    end_test();
  endtask

  task automatic test_table_forwarding();
    begin_test("table forwarding");
    foreach (windows[w]) begin
      for (int n = 0; n < 6; n++) begin
        int index = (n == 0) ? 0 : (n == 1) ? windows[w].entries - 1 : $urandom_range(
            0, windows[w].entries - 1
        );
        int word = (n == 1) ? windows[w].words - 1 : $urandom_range(0, windows[w].words - 1);
        logic [15:0] addr = windows[w].base + 16'(index * windows[w].words * 4 + word * 4);
        logic [31:0] value = $urandom;
        int port = port_of(windows[w].table_id, windows[w].channel);
        table_log.delete();
        if (windows[w].writable) begin
          write_expect(addr, value, OKAY, {windows[w].name, " write"});
          expect_request(1, windows[w].table_id, windows[w].channel, index, word, value, {
                         windows[w].name, " write"});
          read_expect(addr, value, '1, {windows[w].name, " read back"});
        end else begin
          read_expect(addr, owner_default(
                      port, windows[w].table_id, windows[w].channel, 10'(index), 2'(word)), '1, {
                      windows[w].name, " read"});
        end
        expect_request(0, windows[w].table_id, windows[w].channel, index, word, '0, {
                       windows[w].name, " read"});
      end
    end

    // Event and interrupt registers go to the event unit
    table_log.delete();
    read_expect(ADDR_EVENT_LO, owner_default(TPORT_EVT, TBL_EVENT, 0, 0, 0), '1, "EVENT_LO");
    expect_request(0, TBL_EVENT, 0, 0, 0, '0, "EVENT_LO");
    read_expect(ADDR_EVENT_HI, owner_default(TPORT_EVT, TBL_EVENT, 0, 0, 1), '1, "EVENT_HI");
    expect_request(0, TBL_EVENT, 0, 0, 1, '0, "EVENT_HI");
    read_expect(ADDR_EVENT_STATUS, owner_default(TPORT_EVT, TBL_EVENT, 0, 0, 2), '1,
                "EVENT_STATUS");
    expect_request(0, TBL_EVENT, 0, 0, 2, '0, "EVENT_STATUS");
    read_expect(ADDR_EVENT_DATA, owner_default(TPORT_EVT, TBL_EVENT, 0, 0, 3), '1, "EVENT_DATA");
    expect_request(0, TBL_EVENT, 0, 0, 3, '0, "EVENT_DATA");
    read_expect(ADDR_IRQ_STATUS, owner_default(TPORT_EVT, TBL_EVENT, 0, 1, 0), '1, "IRQ_STATUS");
    expect_request(0, TBL_EVENT, 0, 1, 0, '0, "IRQ_STATUS");
    write_expect(ADDR_IRQ_STATUS, 32'h0000_0005, OKAY, "IRQ_STATUS one to clear");
    expect_request(1, TBL_EVENT, 0, 1, 0, 32'h0000_0005, "IRQ_STATUS write forwarded");
    read_expect(ADDR_IRQ_STATUS, owner_default(TPORT_EVT, TBL_EVENT, 0, 1, 0) & ~32'h5, '1,
                "IRQ_STATUS after clear");
    expect_request(0, TBL_EVENT, 0, 1, 0, '0, "IRQ_STATUS read");
    write_expect(ADDR_IRQ_MASK, 32'h0000_00A5, OKAY, "IRQ_MASK write");
    expect_request(1, TBL_EVENT, 0, 1, 1, 32'h0000_00A5, "IRQ_MASK write");
    read_expect(ADDR_IRQ_MASK, 32'h0000_00A5, '1, "IRQ_MASK read");
    expect_request(0, TBL_EVENT, 0, 1, 1, '0, "IRQ_MASK read");
    end_test();
  endtask

  task automatic test_local_tables();
    onu_entry_t onu_model[NUM_ONUS];
    profile_entry_t profile_model[NUM_PROFILES];
    begin_test("ONU and profile tables");
    for (int i = 0; i < NUM_ONUS; i++) begin
      logic [31:0] value = $urandom;
      onu_model[i] = value[4:0];
      write_expect(BASE_ONU + 16'(4 * i), value, OKAY, "ONU write");
    end
    for (int i = 0; i < NUM_ONUS; i += 17) begin
      read_expect(BASE_ONU + 16'(4 * i), 32'(onu_model[i]), 32'h1F, "ONU read back");
    end
    for (int i = 0; i < NUM_ONUS; i++) begin
      check(dual_onu_shadow[i] == onu_model[i], $sformatf("onu_shadow_o[%0d]", i));
      check(dual_onu_active[i] == '0, $sformatf("onu_active_o[%0d] unchanged", i));
    end

    // Fill profiles with every field set
    for (int p = 0; p < NUM_PROFILES; p++) begin
      logic [31:0] word0 = $urandom;
      logic [31:0] word1 = $urandom;
      profile_model[p] = '0;
      profile_model[p].guard = word0[7:0];
      profile_model[p].preamble = word0[15:8];
      profile_model[p].delimiter = word0[19:16];
      profile_model[p].rx_reset_offset = word1[7:0];
      profile_model[p].agc_reset_offset = word1[15:8];
      profile_model[p].cdr_lock_offset = word1[23:16];
      write_expect(BASE_PROFILE + 16'(8 * p), word0, OKAY, "profile word 0");
      write_expect(BASE_PROFILE + 16'(8 * p + 4), word1, OKAY, "profile word 1");
    end
    for (int p = 0; p < NUM_PROFILES; p++) begin
      read_expect(BASE_PROFILE + 16'(8 * p), profile_word(profile_model[p], 0), 32'h000F_FFFF,
                  "profile word 0 read back");
      read_expect(BASE_PROFILE + 16'(8 * p + 4), profile_word(profile_model[p], 1), 32'h00FF_FFFF,
                  "profile word 1 read back");
      check(
          dual_profile_shadow[p].guard == profile_model[p].guard &&
                dual_profile_shadow[p].preamble == profile_model[p].preamble &&
                dual_profile_shadow[p].delimiter == profile_model[p].delimiter &&
                dual_profile_shadow[p].rx_reset_offset == profile_model[p].rx_reset_offset &&
                dual_profile_shadow[p].agc_reset_offset == profile_model[p].agc_reset_offset &&
                dual_profile_shadow[p].cdr_lock_offset == profile_model[p].cdr_lock_offset,
          $sformatf("profile_shadow_o[%0d]", p));
      check(dual_profile_active[p] == '0, $sformatf("profile_active_o[%0d] unchanged", p));
    end
    check(table_log.size() == 0, "ONU and profile accesses stay local");
    end_test();
  endtask

  task automatic test_back_pressure();
    int errors_before = dual.protocol_errors;
    begin_test("back-pressure");
    dual.response_delay = 25;

    // Hold B and R and check no second access is taken meanwhile
    fork
      write_expect(ADDR_QUANTUM, 32'h0000_0777, OKAY, "write held on B");
      begin
        int held = 0;
        int taken = 0;
        repeat (40) begin
          @(posedge clk);
          if (dual.bvalid) begin
            held++;
            if (dual.awready || dual.wready) taken++;
          end
        end
        check(held >= 25, $sformatf("B held for %0d cycles", held));
        check(taken == 0, "no write address or data taken while B waits");
      end
    join
    fork
      read_expect(ADDR_QUANTUM, 32'h0000_0777, 32'hFFFF, "read held on R");
      begin
        int held = 0;
        int taken = 0;
        repeat (40) begin
          @(posedge clk);
          if (dual.rvalid) begin
            held++;
            if (dual.arready) taken++;
          end
        end
        check(held >= 25, $sformatf("R held for %0d cycles", held));
        check(taken == 0, "no read address taken while R waits");
      end
    join
    write_expect(ADDR_AGE_LIMIT, 32'h0000_0033, OKAY, "second write after the held one");
    read_expect(ADDR_AGE_LIMIT, 32'h0000_0033, 32'hFF, "second write landed");

    // Pop the event FIFO once however long R waits
    table_log.delete();
    read_expect(ADDR_EVENT_LO, owner_default(TPORT_EVT, TBL_EVENT, 0, 0, 0), '1,
                "EVENT_LO held on R");
    check(table_log.size() == 1, "EVENT_LO pops once under back-pressure");
    table_log.delete();

    // Write and read in flight together, each held on its response
    fork
      write_expect(ADDR_FRONTHAUL_MARGIN, 32'h0000_0101, OKAY, "write while a read waits");
      read_expect(ADDR_ID, 32'h454C_5744, '1, "read while a write waits");
    join

    // Vary the delays and the skew between address and data
    dual.channel_skew = 3;
    for (int n = 0; n < 20; n++) begin
      logic [31:0] value = $urandom;
      dual.response_delay = $urandom_range(0, 6);
      write_expect(ADDR_REPORT_POLL, value, OKAY, "random delay write");
      dual.response_delay = $urandom_range(0, 6);
      read_expect(ADDR_REPORT_POLL, value, 32'hFFFF_00FF, "random delay read");
    end
    dual.response_delay = 0;
    dual.channel_skew   = 0;
    check(dual.protocol_errors == errors_before, "responses hold while ready is low");
    end_test();
  endtask

  task automatic test_simultaneous();
    begin_test("simultaneous read and write");
    for (int n = 0; n < 12; n++) begin
      logic [31:0] value = $urandom;
      logic [31:0] data;
      logic [1:0] write_resp;
      logic [1:0] read_resp;
      logic [15:0] addr = (n % 3 == 0) ? ADDR_QUANTUM : (n % 3 == 1) ? BASE_ONU + 16'(4 * n) :
          BASE_SERVICE + 16'(16 * n + 4);
      logic [31:0] mask = (n % 3 == 0) ? 32'hFFFF : (n % 3 == 1) ? 32'h1F : '1;
      dual.response_delay = (n >= 6) ? 3 : 0;
      fork
        dual.write(addr, value, write_resp);
        dual.read(addr, data, read_resp);
      join
      check(write_resp === OKAY && read_resp === OKAY, "both accesses served");
      check((data & mask) == (value & mask), $sformatf(
            "read presented with a write to 0x%04h returns the new value 0x%08h, got 0x%08h",
            addr,
            value,
            data
            ));
    end
    dual.response_delay = 0;
    table_log.delete();
    end_test();
  endtask

  task automatic fill_valid_profiles();
    for (int p = 0; p < NUM_PROFILES; p++) begin
      // guard 8, preamble 16, delimiter 4, offsets at most 28
      write_expect(BASE_PROFILE + 16'(8 * p), 32'h0004_1008, OKAY, "profile overhead");
      write_expect(BASE_PROFILE + 16'(8 * p + 4), 32'h001C_1408 + 32'(p), OKAY, "profile offsets");
    end
  endtask

  // Tick the next frame and give the cycle of the tick
  task automatic timed_tick(inout frame_t frame, output longint tick_cycle);
    tick_cycles.delete();
    tick(frame);
    frame++;
    tick_cycle = (tick_cycles.size() > 0) ? tick_cycles[0] : -10;
  endtask

  // Pulse a timeline restart between ticks
  task automatic restart_timeline();
    timeline_restart <= 1'b1;
    @(posedge clk);
    timeline_restart <= 1'b0;
    wait_cycles(5);
  endtask

  // Disable building and let a tick see it
  task automatic stop_building(frame_t frame);
    write_expect(ADDR_CONTROL, 32'd0, OKAY, "disable");
    model_enable = 0;
    tick(frame);
  endtask

  // Write the marker entries of one generation into every shadowed table
  task automatic write_markers(int generation, logic [1:0] expected = OKAY);
    string what = $sformatf("generation %0d", generation);
    write_expect(BASE_ONU + 16'(4 * MARK_ONU), 32'(generation + 3), expected, {what, " ONU"});
    write_expect(BASE_PROFILE + 16'(8 * MARK_PROFILE + 4), {8'h00, 8'h1C, 8'h14, 8'(generation)},
                 expected, {what, " profile"});
    write_expect(BASE_SERVICE + 16'(16 * MARK_QUEUE), 32'hC0DE_0000 + 32'(generation), expected, {
                 what, " service"});
    write_expect(BASE_PERIODIC1 + 16'(8 * MARK_ENTRY + 4), 32'hBEEF_0000 + 32'(generation),
                 expected, {what, " periodic"});
    write_expect(ADDR_DISCOVERY_LENGTH, 32'(1000 * generation), expected, {what, " DISCOVERY_LENGTH"
                 });
    write_expect(ADDR_REPORT_POLL, {16'(100 + generation), 8'd0, 8'd2}, expected, {
                 what, " REPORT_POLL"});
  endtask

  function automatic bit view_is(bank_view_t view, int generation);
    return view.onu == 5'(generation + 3) && view.rx_reset_offset == 8'(generation) &&
        view.service == 32'hC0DE_0000 + 32'(generation) &&
        view.periodic == 32'hBEEF_0000 + 32'(generation) &&
        view.discovery_length == 19'(1000 * generation) &&
        view.report_grant_words == 16'(100 + generation);
  endfunction

  // Check the banks of every logged build against the frame that takes the new generation
  task automatic check_bank_log(frame_t effect, int old_generation, int new_generation,
                                string what);
    int early = 0;
    int late = 0;
    foreach (bank_log[i]) begin
      frame_t distance = bank_log[i].frame - effect;
      if (distance[FRAME_W-1]) begin
        check(view_is(bank_log[i], old_generation), $sformatf(
              "%s: build of frame %0d reads generation %0d", what, bank_log[i].frame, old_generation
              ));
        early++;
      end else begin
        check(view_is(bank_log[i], new_generation), $sformatf(
              "%s: build of frame %0d reads generation %0d", what, bank_log[i].frame, new_generation
              ));
        late++;
      end
    end
    $display("  %s: %0d builds on the old banks, %0d on the new", what, early, late);
  endtask

  // Refuse every shadow write and a second COMMIT, and forward none of them
  task automatic expect_shadow_closed(string phase);
    int starts = check_start_cycles.size();
    table_log.delete();
    write_markers(99, SLVERR);
    write_expect(ADDR_DISCOVERY, 32'h0000_0001, SLVERR, {"DISCOVERY ", phase});
    write_expect(ADDR_COMMIT, 32'd1, SLVERR, {"second COMMIT ", phase});
    check(table_log.size() == 0, {"refused shadow writes are not forwarded ", phase});
    check(check_start_cycles.size() == starts, {"second COMMIT starts no check ", phase});
    read_expect(ADDR_STATUS, 32'h0000_0008, 32'h0000_0008, {"STATUS.commit_pending ", phase});
  endtask

  // Enable building with lead 3 and run a few frames
  task automatic start_building(inout frame_t frame);
    write_expect(ADDR_MAP_LEAD, 32'd3, OKAY, "MAP_LEAD 3");
    model_lead = 3;
    write_expect(ADDR_CONTROL, 32'd1, OKAY, "enable");
    model_enable = 1;
    for (int n = 0; n < 3; n++) begin
      tick(frame);
      frame++;
    end
  endtask

  // Commit while stopped, which swaps at the next tick
  task automatic commit_stopped(int generation, inout frame_t frame);
    write_markers(generation);
    write_expect(ADDR_COMMIT, 32'd1, OKAY, "COMMIT while stopped");
    wait_cycles(30);
    swap_cycles.delete();
    tick(frame);
    frame++;
    check(swap_cycles.size() == 1, "a stopped tick swaps a checked commit");
    check(view_is(bank_view(), generation), $sformatf("generation %0d active", generation));
  endtask

  // Request a commit, let the checks pass and accept it at the next tick
  task automatic commit_accepted(inout frame_t frame, output frame_t effect);
    logic [31:0] next_frame;
    longint tick_cycle;
    read_value(ADDR_NEXT_FRAME, next_frame);
    check_frames.delete();
    accept_cycles.delete();
    write_expect(ADDR_COMMIT, 32'd1, OKAY, "COMMIT");
    wait_cycles(40);
    check(check_frames.size() == 1 && check_frames[0] == next_frame + 32'(COMMIT_FRAMES_AHEAD),
          "check_frame is NEXT_FRAME + 17 at the check start");
    effect = (check_frames.size() > 0) ? check_frames[0] : '0;
    read_expect(ADDR_COMMIT_STATUS, 32'(COMMIT_PENDING), 32'hF, "pending until accepted");
    check(!dual_commit_accepted, "not accepted before the tick");
    expect_shadow_closed("after the checks");

    // Accept at the tick that builds E - 17
    build_frames.delete();
    timed_tick(frame, tick_cycle);
    check(accept_cycles.size() == 1 && accept_cycles[0] == tick_cycle + 1,
          "commit_accepted rises in the cycle after the tick");
    check(build_frames.size() == 1 && build_frames[0] == effect - 32'(COMMIT_FRAMES_AHEAD),
          "the accepting tick builds E - 17");
    check(dual_commit_accepted && dual_commit_frame == effect, "commit_frame_o gives E");
    read_expect(ADDR_COMMIT_STATUS, 32'(COMMIT_OK), 32'hF, "COMMIT_STATUS OK once accepted");
    read_expect(ADDR_COMMIT_FRAME, effect, '1, "COMMIT_FRAME gives E");
  endtask

  task automatic test_commit_effective();
    frame_t frame = 32'h0001_2340;
    frame_t effect;
    longint tick_cycle;
    begin_test("commit at frame E");
    fill_valid_profiles();
    commit_stopped(1, frame);
    start_building(frame);
    write_markers(2);
    check(dual_config_shadow.discovery_length == 19'd2000, "config_shadow_o follows the host");
    event_log.delete();
    swap_cycles.delete();
    bank_log.delete();
    commit_accepted(frame, effect);
    check(swap_cycles.size() == 0 && count_events(EVT_COMMIT_DONE) == 0,
          "nothing raised at acceptance");

    // Hold the old banks for the builds before E
    for (int n = 1; n < COMMIT_FRAMES_AHEAD; n++) begin
      tick(frame);
      frame++;
      if (n % 5 == 0) expect_shadow_closed($sformatf("%0d builds after acceptance", n));
    end
    check(swap_cycles.size() == 0, "no swap before the build of E");
    check(dual_commit_accepted, "still accepted at the build of E - 1");
    check(view_is(bank_view(), 1), "old banks before the build of E");

    // Swap at the tick that builds E
    build_cycles.delete();
    accept_end_cycles.delete();
    timed_tick(frame, tick_cycle);
    check(swap_cycles.size() == 1 && swap_cycles[0] == tick_cycle + 1,
          "commit_swap in the cycle after the tick that builds E");
    check(
        build_cycles.size() == 1 && build_cycles[0] == tick_cycle + 2 &&
          build_frames[build_frames.size()-1] == effect,
        "the build of E follows the swap");
    check(accept_end_cycles.size() == 1 && accept_end_cycles[0] == tick_cycle + 2,
          "commit_accepted falls with the build start of E");
    check(has_event(EVT_COMMIT_DONE, 16'd0, 1'b1, rframe_t'(frame - 1)) && count_events(
          EVT_COMMIT_DONE) == 1, "one EVT_COMMIT_DONE with the frame of the swap tick");
    check(bank_log.size() == COMMIT_FRAMES_AHEAD + 1, $sformatf(
          "%0d builds from acceptance to E", bank_log.size()));
    check_bank_log(effect, 1, 2, "accepted commit");
    read_expect(ADDR_STATUS, 32'h0000_0001, 32'h0000_0009, "STATUS enabled and not pending");
    read_expect(ADDR_COMMIT_STATUS, 32'(COMMIT_OK), 32'hF, "COMMIT_STATUS OK after the swap");
    read_expect(ADDR_COMMIT_FRAME, effect, '1, "COMMIT_FRAME holds E");
    write_markers(3);
    tick(frame);
    frame++;
    check(view_is(bank_view(), 2), "later shadow writes wait for the next commit");
    stop_building(frame);
    end_test();
  endtask

  // A tick during the checks starts them again with the new E when they finish
  task automatic test_commit_straddle();
    frame_t frame = 32'h00FF_FFF0;
    frame_t next_frame;
    frame_t effect;
    begin_test("checks that straddle a tick");
    fill_valid_profiles();
    commit_stopped(1, frame);
    start_building(frame);
    write_markers(2);

    // Refuse only after the run that no tick straddles
    set_checkers(60, COMMIT_CARRIED_TAIL);
    read_value(ADDR_NEXT_FRAME, next_frame);
    check_frames.delete();
    event_log.delete();
    write_expect(ADDR_COMMIT, 32'd1, OKAY, "COMMIT to be refused");
    wait_cycles(10);
    tick(frame);
    frame++;
    wait_cycles(60);
    check(count_events(EVT_COMMIT_REFUSED) == 0, "a straddled run raises no refusal");
    wait_cycles(80);
    check(check_frames.size() == 2 && check_frames[1] == next_frame + 32'(COMMIT_FRAMES_AHEAD + 1),
          "the second run takes the new E");
    check(count_events(EVT_COMMIT_REFUSED) == 1, "the second run refuses");
    read_expect(ADDR_COMMIT_STATUS, 32'(COMMIT_CARRIED_TAIL), 32'hF, "refused after the rerun");

    // Pass after a rerun and accept with the new E
    set_checkers(60);
    read_value(ADDR_NEXT_FRAME, next_frame);
    check_frames.delete();
    accept_cycles.delete();
    bank_log.delete();
    write_expect(ADDR_COMMIT, 32'd1, OKAY, "COMMIT to pass");
    wait_cycles(10);
    tick(frame);
    frame++;
    check(accept_cycles.size() == 0, "no acceptance at a tick during the checks");
    expect_shadow_closed("while the checks run again");
    wait_cycles(140);
    check(
        check_frames.size() == 2 && check_frames[0] == next_frame + 32'(COMMIT_FRAMES_AHEAD) &&
          check_frames[1] == next_frame + 32'(COMMIT_FRAMES_AHEAD + 1),
        "E taken again after the straddling tick");
    effect = (check_frames.size() == 2) ? check_frames[1] : '0;
    read_expect(ADDR_COMMIT_STATUS, 32'(COMMIT_PENDING), 32'hF, "pending after the rerun");
    tick(frame);
    frame++;
    check(accept_cycles.size() == 1 && dual_commit_frame == effect, "accepted with the new E");
    read_expect(ADDR_COMMIT_FRAME, effect, '1, "COMMIT_FRAME gives the new E");
    for (int n = 0; n < COMMIT_FRAMES_AHEAD; n++) begin
      tick(frame);
      frame++;
    end
    check(!dual_commit_accepted, "swapped at the build of the new E");
    check_bank_log(effect, 1, 2, "straddled commit");
    stop_building(frame);
    end_test();
  endtask

  // Tick after a restart and expect the swap before the restart build at tick + lead
  task automatic expect_restart_swap(inout frame_t frame, input int generation, input string what);
    frame_t restart_frame = frame + 3;
    longint tick_cycle;
    swap_cycles.delete();
    build_frames.delete();
    bank_log.delete();
    timed_tick(frame, tick_cycle);
    check(swap_cycles.size() == 1 && swap_cycles[0] == tick_cycle + 1, {
          "the first tick after a restart swaps ", what});
    check(build_frames.size() == 1 && build_frames[0] == restart_frame, {
          "restart build at tick + lead after ", what});
    check(bank_log.size() == 1 && view_is(bank_log[0], generation), {
          "the restart build reads ", what});
  endtask

  // Swap an accepted commit at a tick that finds building stopped or the timeline restarted
  task automatic test_commit_stops();
    frame_t frame = 32'h0000_5000;
    frame_t effect;
    longint tick_cycle;
    begin_test("commit at a stopped tick and a restart");
    fill_valid_profiles();
    commit_stopped(1, frame);
    start_building(frame);

    // Stop building while accepted
    write_markers(2);
    commit_accepted(frame, effect);
    for (int n = 0; n < 4; n++) begin
      tick(frame);
      frame++;
    end
    check(swap_cycles.size() == 1 && dual_commit_accepted, "accepted and waiting");
    write_expect(ADDR_CONTROL, 32'd0, OKAY, "disable while accepted");
    model_enable = 0;
    expect_shadow_closed("while accepted and disabled");
    swap_cycles.delete();
    swap_accepted_log.delete();
    build_cycles.delete();
    event_log.delete();
    timed_tick(frame, tick_cycle);
    check(swap_cycles.size() == 1 && swap_cycles[0] == tick_cycle + 1,
          "a disabled tick swaps the accepted commit");
    check(swap_accepted_log.size() == 1 && !swap_accepted_log[0] && !dual_commit_accepted,
          "a swap at a disabled tick clears E");
    check(build_cycles.size() == 0, "no build at the disabled tick");
    check(view_is(bank_view(), 2), "new banks after the disabled tick");
    check(count_events(EVT_COMMIT_DONE) == 1, "EVT_COMMIT_DONE at the disabled tick");
    read_expect(ADDR_COMMIT_FRAME, effect, '1, "COMMIT_FRAME keeps E after an early swap");
    read_expect(ADDR_STATUS, 32'h0, 32'h0000_0008, "not pending after the disabled tick");

    // Restart the timeline while accepted
    start_building(frame);
    write_markers(3);
    commit_accepted(frame, effect);
    tick(frame);
    frame++;
    check(swap_cycles.size() == 1 && dual_commit_accepted, "accepted before the restart");
    restart_timeline();
    check(swap_cycles.size() == 1, "a restart alone swaps nothing");
    check(!dual_commit_accepted, "a restart ends the acceptance and clears E");
    read_expect(ADDR_STATUS, 32'h0000_0008, 32'h0000_0008, "pending after the restart");
    swap_accepted_log.delete();
    frame = 32'd0;
    expect_restart_swap(frame, 3, "an accepted commit");
    check(swap_accepted_log.size() == 1 && !swap_accepted_log[0],
          "the swap after a restart carries no E");
    read_expect(ADDR_COMMIT_FRAME, effect, '1, "COMMIT_FRAME keeps E after a restart");

    // Swap a checked commit at the first tick after a restart
    write_markers(4);
    write_expect(ADDR_COMMIT, 32'd1, OKAY, "COMMIT before a restart");
    wait_cycles(40);
    read_expect(ADDR_COMMIT_STATUS, 32'(COMMIT_PENDING), 32'hF, "checked and waiting");
    restart_timeline();
    frame = 32'd100;
    expect_restart_swap(frame, 4, "a checked commit");
    read_expect(ADDR_COMMIT_STATUS, 32'(COMMIT_OK), 32'hF, "OK after the restart swap");
    stop_building(frame);
    check(monitor_errors == 0, "commit monitors clean");
    end_test();
  endtask

  // Request commits around a tick, so that E waits for NEXT_FRAME to count that tick's build
  task automatic test_commit_near_tick();
    frame_t frame = 32'h0003_0000;
    frame_t last_build;
    begin_test("commit requests next to a tick");
    fill_valid_profiles();
    for (int offset = 0; offset < 8; offset++) begin
      start_building(frame);
      check_frames.delete();
      accept_cycles.delete();
      build_frames.delete();
      fork
        write_expect(ADDR_COMMIT, 32'd1, OKAY, $sformatf("COMMIT %0d cycles before a tick", offset
                     ));
        begin
          wait_cycles(offset);
          tick(frame);
          frame++;
        end
      join
      wait_cycles(40);
      last_build = (build_frames.size() > 0) ? build_frames[build_frames.size()-1] : '0;
      check(
          check_frames.size() > 0 && check_frames[check_frames.size()-1] ==
            last_build + frame_t'(COMMIT_FRAMES_AHEAD + 1),
          $sformatf("E counts the build of a tick %0d cycles after the request", offset));
      tick(frame);
      frame++;
      check(accept_cycles.size() == 1, $sformatf(
            "accepted at the first tick after the checks, request %0d cycles before a tick", offset
            ));
      stop_building(frame);
      frame++;
    end
    check(monitor_errors == 0, "commit monitors clean");
    end_test();
  endtask

  // Swap at ticks of even and odd frames with every event frame bit set and clear. The
  // values are fixed so that the random stream of the later tests stays as it was.
  task automatic test_commit_frame();
    frame_t frames[6] = '{
        32'h0002_0000,
        32'h0002_0001,
        32'h0000_FFFE,
        32'h0001_FFFF,
        32'h1234_5AA4,
        32'h8765_A55B
    };
    begin_test("commit event frame");
    fill_valid_profiles();
    foreach (frames[n]) begin
      set_checkers(2 * n + 1);
      write_expect(ADDR_COMMIT, 32'd1, OKAY, "COMMIT");
      wait_cycles(30);
      read_expect(ADDR_COMMIT_STATUS, 32'(COMMIT_PENDING), 32'hF, "checks passed, tick awaited");

      // Swap at the tick and look for the event
      event_log.delete();
      tick(frames[n]);
      check(count_events(EVT_COMMIT_DONE) == 1, $sformatf(
            "one EVT_COMMIT_DONE at the tick of frame 0x%08h", frames[n]));
      check(has_event(EVT_COMMIT_DONE, 16'd0, 1'b1, rframe_t'(frames[n])), $sformatf(
            "EVT_COMMIT_DONE carries frame 0x%04h of the swap tick", rframe_t'(frames[n])));

      // Tick once more without a commit
      event_log.delete();
      tick(frames[n] + 1);
      check(count_events(EVT_COMMIT_DONE) == 0, "no EVT_COMMIT_DONE without a commit");
    end
    end_test();
  endtask

  task automatic refused_commit(commit_status_e expected, string what);
    event_log.delete();
    swap_cycles.delete();
    write_expect(ADDR_COMMIT, 32'd1, OKAY, {what, " COMMIT"});
    wait_cycles(60);
    read_expect(ADDR_COMMIT_STATUS, 32'(expected), 32'hF, {what, " COMMIT_STATUS"});
    read_expect(ADDR_STATUS, 32'h0, 32'h8, {what, " not pending"});
    check(has_event(EVT_COMMIT_REFUSED, 16'(expected), 1'b1, rframe_t'(dual_rx_frame)), {
          what, " EVT_COMMIT_REFUSED"});
    check(count_events(EVT_COMMIT_REFUSED) == 1 && count_events(EVT_COMMIT_DONE) == 0, {
          what, " one refusal event"});
    tick(tick_frame + 1);
    check(swap_cycles.size() == 0, {what, " nothing swaps"});
  endtask

  task automatic test_commit_refused();
    onu_entry_t active_before[NUM_ONUS];
    config_t config_before;
    begin_test("commit refused");
    fill_valid_profiles();
    for (int n = 0; n < 8; n++) begin
      write_expect(BASE_ONU + 16'(4 * $urandom_range(0, 255)), $urandom, OKAY, "ONU shadow write");
    end
    write_expect(ADDR_DISCOVERY, 32'h0001_0101, OKAY, "DISCOVERY");
    active_before = dual_onu_active;
    config_before = dual_config;

    // One checker fails
    check_delay   = '{3, 20, 7};
    check_result  = '{COMMIT_OK, COMMIT_PERIODIC_OVERLAP, COMMIT_OK};
    refused_commit(COMMIT_PERIODIC_OVERLAP, "periodic overlap");
    check(dual_onu_active == active_before, "active ONU bank unchanged");
    check(
        dual_config.discovery_enable == config_before.discovery_enable &&
              dual_config.discovery_period == config_before.discovery_period,
        "active discovery unchanged");

    // Several fail and the first in table order wins
    check_result = '{COMMIT_SERVICE_RATE, COMMIT_WINDOW_CAPACITY, COMMIT_CARRIED_TAIL};
    refused_commit(COMMIT_CARRIED_TAIL, "three failures");
    check_result = '{COMMIT_ONU_RANGE, COMMIT_WINDOW_CAPACITY, COMMIT_OK};
    refused_commit(COMMIT_ONU_RANGE, "ONU range before window capacity");

    // The service checker reports window capacity, and it is last in the order
    check_result = '{COMMIT_OK, COMMIT_OK, COMMIT_OK};
    check_result[CHECK_SLA] = COMMIT_WINDOW_CAPACITY;
    refused_commit(COMMIT_WINDOW_CAPACITY, "window capacity alone");
    check_result = '{COMMIT_PERIODIC_ORDER, COMMIT_PERIODIC_OVERLAP, COMMIT_PERIODIC_ORDER};
    check_result[CHECK_SLA] = COMMIT_WINDOW_CAPACITY;
    refused_commit(COMMIT_PERIODIC_ORDER, "periodic order before window capacity");
    check_result = '{COMMIT_OK, COMMIT_OK, COMMIT_OK};
    check_result[CHECK_PLC+1] = COMMIT_CARRIED_TAIL;
    check_result[CHECK_SLA] = COMMIT_WINDOW_CAPACITY;
    refused_commit(COMMIT_CARRIED_TAIL, "carried tail on channel 1 before window capacity");

    // The block's own profile check takes its place in the order
    write_expect(BASE_PROFILE + 16'h0014, 32'h0000_1D00, OKAY, "AGC offset beyond the overhead");
    check_result = '{COMMIT_OK, COMMIT_OK, COMMIT_OK};
    refused_commit(COMMIT_PROFILE_OFFSET, "profile offset");
    check_result = '{COMMIT_SERVICE_BURST, COMMIT_OK, COMMIT_OK};
    refused_commit(COMMIT_SERVICE_BURST, "service burst before profile offset");
    check_result = '{COMMIT_OK, COMMIT_OK, COMMIT_OK};
    check_result[CHECK_SLA] = COMMIT_WINDOW_CAPACITY;
    refused_commit(COMMIT_PROFILE_OFFSET, "profile offset before window capacity");

    // An offset equal to the overhead passes
    write_expect(BASE_PROFILE + 16'h0014, 32'h0000_1C00, OKAY, "AGC offset at the overhead");
    write_expect(BASE_PROFILE + 16'h0000, 32'h0001_0000, OKAY, "profile 0 delimiter alone");
    write_expect(BASE_PROFILE + 16'h0004, 32'h0001_0101, OKAY, "profile 0 offsets of 1");
    check_result = '{COMMIT_OK, COMMIT_OK, COMMIT_OK};
    check(dual_profile_active != dual_profile_shadow, "banks differ before the commit");
    swap_cycles.delete();
    write_expect(ADDR_COMMIT, 32'd1, OKAY, "COMMIT after fixing");
    wait_cycles(40);
    tick(tick_frame + 1);
    check(swap_cycles.size() == 1, "commit passes once the profile is fixed");
    check(dual_profile_active == dual_profile_shadow, "profiles swapped");
    read_expect(ADDR_COMMIT_STATUS, 32'(COMMIT_OK), 32'hF, "COMMIT_STATUS OK");

    // A tick during the checks runs them again and does not swap
    check_delay = '{3, 120, 7};
    swap_cycles.delete();
    check_start_cycles.delete();
    write_expect(ADDR_COMMIT, 32'd1, OKAY, "COMMIT with slow checks");
    wait_cycles(20);
    tick(tick_frame + 1);
    check(swap_cycles.size() == 0, "no swap while checks run");
    read_expect(ADDR_COMMIT_STATUS, 32'(COMMIT_PENDING), 32'hF, "pending during slow checks");
    wait_cycles(240);
    check(check_start_cycles.size() == 2, "checks run again after the straddling tick");
    check(swap_cycles.size() == 0, "no swap between ticks");
    tick(tick_frame + 1);
    check(swap_cycles.size() == 1, "swap at the first tick after the checks");
    end_test();
  endtask

  task automatic test_pending_refusals();
    begin_test("writes while a commit is pending");
    check_delay  = '{400, 10, 10};
    check_result = '{COMMIT_OK, COMMIT_OK, COMMIT_OK};
    write_expect(BASE_ONU + 16'h0020, 32'h0000_0003, OKAY, "ONU before the commit");
    write_expect(ADDR_REPORT_POLL, 32'h0008_0001, OKAY, "REPORT_POLL before the commit");
    write_expect(ADDR_COMMIT, 32'd1, OKAY, "COMMIT");
    wait_cycles(2);
    table_log.delete();
    check_start_cycles.delete();

    // Refuse shadowed targets
    write_expect(BASE_ONU + 16'h0020, 32'h0000_001F, SLVERR, "ONU while pending");
    write_expect(BASE_PROFILE + 16'h0008, 32'h0000_0001, SLVERR, "profile while pending");
    write_expect(ADDR_DISCOVERY, 32'h0000_0001, SLVERR, "DISCOVERY while pending");
    write_expect(ADDR_DISCOVERY_WINDOW, 32'h0000_0001, SLVERR, "DISCOVERY_WINDOW while pending");
    write_expect(ADDR_DISCOVERY_LENGTH, 32'h0000_0001, SLVERR, "DISCOVERY_LENGTH while pending");
    write_expect(ADDR_RANGING_WINDOW, 32'h0001_0001, SLVERR, "RANGING_WINDOW while pending");
    write_expect(ADDR_REPORT_POLL, 32'h0010_0002, SLVERR, "REPORT_POLL while pending");
    write_expect(BASE_PERIODIC0 + 16'h0010, 32'h1, SLVERR, "periodic 0 while pending");
    write_expect(BASE_PERIODIC1 + 16'h0010, 32'h1, SLVERR, "periodic 1 while pending");
    write_expect(BASE_SERVICE + 16'h0100, 32'h1, SLVERR, "service while pending");
    write_expect(ADDR_COMMIT, 32'd1, SLVERR, "second COMMIT");
    check(table_log.size() == 0, "refused shadow writes are not forwarded");
    check(check_start_cycles.size() == 0, "second COMMIT starts no check");
    read_expect(BASE_ONU + 16'h0020, 32'h3, 32'h1F, "ONU unchanged");
    read_expect(ADDR_DISCOVERY_WINDOW, 32'd0, '1, "DISCOVERY_WINDOW unchanged");
    read_expect(ADDR_DISCOVERY_LENGTH, 32'd0, '1, "DISCOVERY_LENGTH unchanged");
    read_expect(ADDR_RANGING_WINDOW, 32'd0, '1, "RANGING_WINDOW unchanged");
    read_expect(ADDR_REPORT_POLL, 32'h0008_0001, '1, "REPORT_POLL unchanged");
    read_expect(ADDR_COMMIT_STATUS, 32'(COMMIT_PENDING), 32'hF, "still pending");

    // Keep run-time tables and direct registers open
    write_expect(ADDR_QUANTUM, 32'h0000_0100, OKAY, "QUANTUM while pending");
    write_expect(BASE_EQD0 + 16'h0008, 32'h0000_1234, OKAY, "EqD while pending");
    expect_request(1, TBL_EQD, 0, 2, 0, 32'h0000_1234, "EqD write forwarded");
    read_expect(BASE_SERVICE + 16'h0100, owner_default(TPORT_SLA, TBL_SERVICE, 0, 16, 0), '1,
                "service read while pending");
    table_log.delete();

    // Stay closed once checked and open again after the swap
    wait_cycles(420);
    write_expect(BASE_ONU + 16'h0020, 32'h0000_001F, SLVERR, "ONU once checked");
    write_expect(ADDR_COMMIT, 32'd1, SLVERR, "COMMIT once checked");
    tick(tick_frame + 1);
    write_expect(BASE_ONU + 16'h0020, 32'h0000_001F, OKAY, "ONU after the swap");
    write_expect(BASE_PERIODIC0 + 16'h0010, 32'h1, OKAY, "periodic after the swap");
    write_expect(ADDR_DISCOVERY, 32'h0000_0001, OKAY, "DISCOVERY after the swap");
    write_expect(ADDR_DISCOVERY_LENGTH, 32'h0000_0001, OKAY, "DISCOVERY_LENGTH after the swap");
    write_expect(ADDR_RANGING_WINDOW, 32'h0001_0001, OKAY, "RANGING_WINDOW after the swap");
    write_expect(ADDR_REPORT_POLL, 32'h0010_0002, OKAY, "REPORT_POLL after the swap");
    table_log.delete();
    end_test();
  endtask

  task automatic test_map_lead();
    begin_test("map lead while enabled");
    write_expect(ADDR_MAP_LEAD, 32'd6, OKAY, "MAP_LEAD while disabled");
    read_expect(ADDR_MAP_LEAD, 32'd6, 32'hF, "MAP_LEAD 6");
    wait_cycles(2);
    check(dual_config.map_lead == 4'd6, "config_o.map_lead while disabled");
    write_expect(ADDR_CONTROL, 32'd1, OKAY, "enable");
    model_lead   = 6;
    model_enable = 1;
    tick(32'd500);
    event_log.delete();
    write_expect(ADDR_MAP_LEAD, 32'd3, SLVERR, "MAP_LEAD while enabled");
    read_expect(ADDR_MAP_LEAD, 32'd6, 32'hF, "MAP_LEAD unchanged");
    check(dual_config.map_lead == 4'd6, "config_o.map_lead unchanged");
    read_expect(ADDR_STATUS, 32'h0000_0010, 32'h0000_0010, "STATUS.lead_refused set");
    read_expect(ADDR_STATUS, 32'h0000_0000, 32'h0000_0010, "STATUS.lead_refused cleared by read");
    wait_cycles(2);
    check(has_event(EVT_LEAD_REFUSED, 16'd0, 1'b1, rframe_t'(500)), "EVT_LEAD_REFUSED");
    check(count_events(EVT_LEAD_REFUSED) == 1, "one lead event");

    // An out-of-range value while enabled is refused the same way
    event_log.delete();
    write_expect(ADDR_MAP_LEAD, 32'd12, SLVERR, "MAP_LEAD 12 while enabled");
    read_expect(ADDR_STATUS, 32'h0000_0010, 32'h0000_0010, "lead_refused again");
    wait_cycles(2);
    check(count_events(EVT_LEAD_REFUSED) == 1, "lead event again");

    // Accept after disabling
    write_expect(ADDR_CONTROL, 32'd0, OKAY, "disable");
    model_enable = 0;
    write_expect(ADDR_MAP_LEAD, 32'd2, OKAY, "MAP_LEAD after disabling");
    model_lead = 2;
    read_expect(ADDR_MAP_LEAD, 32'd2, 32'hF, "MAP_LEAD 2");
    read_expect(ADDR_STATUS, 32'h0, 32'h0000_0010, "lead_refused stays clear");
    check(dual_config.map_lead == 4'd6, "config_o.map_lead holds until the block stops");
    tick(32'd501);
    check(dual_config.enable == 0 && dual_config.map_lead == 4'd2,
          "config_o.map_lead follows once stopped");
    end_test();
  endtask

  // Run the schedule over many ticks against the model
  task automatic run_ticks(int count, inout frame_t frame, input bit skip_some = 1);
    for (int n = 0; n < count; n++) begin
      tick(frame, $urandom_range(3, 30));
      frame += (skip_some && $urandom_range(0, 9) == 0) ? 2 : 1;
    end
  endtask

  task automatic test_next_frame();
    frame_t frame = 32'd1000;
    int checked_before;
    logic [31:0] next_frame;
    begin_test("next-frame counter");
    checked_before = builds_checked;
    write_expect(ADDR_MAP_LEAD, 32'd3, OKAY, "MAP_LEAD 3");
    model_lead = 3;
    build_frames.delete();
    write_expect(ADDR_CONTROL, 32'd1, OKAY, "enable");
    model_enable = 1;
    run_ticks(80, frame);
    check(build_frames.size() == 80, $sformatf("80 builds, saw %0d", build_frames.size()));
    check(build_frames.size() > 0 && build_frames[0] == 32'd1003, "first build at tick + lead");
    for (int i = 1; i < build_frames.size(); i++) begin
      check(build_frames[i] == build_frames[i-1] + 1, "builds step by one frame");
    end
    read_value(ADDR_NEXT_FRAME, next_frame);
    check(next_frame == model_last_build + 1, "NEXT_FRAME is one past the last build");
    read_expect(ADDR_STATUS, 32'h0000_0001, 32'h0000_0001, "STATUS.enabled");

    // Clear and set enable between two ticks and keep building by one
    write_expect(ADDR_CONTROL, 32'd0, OKAY, "disable between ticks");
    write_expect(ADDR_MAP_LEAD, 32'd6, OKAY, "MAP_LEAD 6 between ticks");
    write_expect(ADDR_CONTROL, 32'd1, OKAY, "enable between ticks");
    check(dual_config.map_lead == 4'd3, "config_o.map_lead holds while building never stopped");
    build_frames.delete();
    run_ticks(5, frame);
    check(build_frames.size() == 5 && build_frames[0] == model_last_build - 4,
          "no frame built twice or skipped across a short disable");
    check(dual_config.map_lead == 4'd3, "config_o.map_lead holds while building");
    write_expect(ADDR_CONTROL, 32'd0, OKAY, "disable");
    write_expect(ADDR_MAP_LEAD, 32'd3, OKAY, "MAP_LEAD back to 3");
    write_expect(ADDR_CONTROL, 32'd1, OKAY, "enable");

    // Stop from the next tick on
    write_expect(ADDR_CONTROL, 32'd0, OKAY, "disable");
    model_enable = 0;
    build_frames.delete();
    run_ticks(5, frame);
    check(build_frames.size() == 0, "no build while disabled");
    read_expect(ADDR_STATUS, 32'h0, 32'h0000_0001, "STATUS.enabled clear");

    // Restart with a longer lead
    write_expect(ADDR_MAP_LEAD, 32'd7, OKAY, "MAP_LEAD 7");
    model_lead = 7;
    write_expect(ADDR_CONTROL, 32'd1, OKAY, "enable again");
    model_enable = 1;
    build_frames.delete();
    run_ticks(40, frame, 0);
    check(build_frames.size() == 40 && build_frames[0] == frame - 40 + 7,
          "first build after enable uses the new lead");

    // Pause the word domain at one tick
    word_up <= 1'b0;
    build_frames.delete();
    tick(frame);
    frame++;
    check(build_frames.size() == 0, "no build while the word domain is down");
    read_expect(ADDR_STATUS, 32'h0, 32'h0000_0002, "STATUS.word_up clear");
    word_up <= 1'b1;
    wait_cycles(2);
    read_expect(ADDR_STATUS, 32'h2, 32'h0000_0002, "STATUS.word_up set");
    run_ticks(10, frame);
    check(build_frames.size() == 10, "builds resume");
    check(monitor_errors == 0, "schedule monitor clean");
    check(builds_checked - checked_before >= 130, "every build compared with the model");
    end_test();
  endtask

  task automatic test_timeline_restart();
    frame_t frame = 32'd70000;
    begin_test("timeline restart");
    write_expect(ADDR_CONTROL, 32'd0, OKAY, "disable");
    model_enable = 0;
    write_expect(ADDR_MAP_LEAD, 32'd4, OKAY, "MAP_LEAD 4");
    model_lead = 4;
    tick(frame - 1);
    write_expect(ADDR_CONTROL, 32'd1, OKAY, "enable");
    model_enable = 1;
    run_ticks(10, frame, 0);

    // Restart the word timeline at frame 0
    restart_timeline();
    build_frames.delete();
    frame = 0;
    run_ticks(10, frame, 0);
    check(build_frames.size() == 10 && build_frames[0] == 32'd4,
          "first build after the restart at tick + lead");
    check(build_frames.size() == 10 && build_frames[9] == 32'd13, "builds continue by one");
    read_expect(ADDR_NEXT_FRAME, 32'd14, '1, "NEXT_FRAME after the restart");
    read_expect(ADDR_FRAME, 32'd9, '1, "FRAME after the restart");
    write_expect(ADDR_CONTROL, 32'd0, OKAY, "disable");
    model_enable = 0;
    check(monitor_errors == 0, "schedule monitor clean");
    end_test();
  endtask

  typedef struct {
    int ticks;
    int lead;
    int ahead;
  } lead_step_t;

  // Stop building for some ticks and take a new lead
  task automatic pause_with_lead(inout frame_t frame, input int ticks, input int lead);
    write_expect(ADDR_CONTROL, 32'd0, OKAY, "disable");
    model_enable = 0;
    for (int n = 0; n < ticks; n++) begin
      tick(frame);
      frame++;
    end
    write_expect(ADDR_MAP_LEAD, 32'(lead), OKAY, $sformatf("MAP_LEAD %0d", lead));
    model_lead = lead;
    write_expect(ADDR_CONTROL, 32'd1, OKAY, "enable");
    model_enable = 1;
  endtask

  // Tick and expect builds of consecutive frames from a given first one
  task automatic expect_builds(inout frame_t frame, input int count, input frame_t first,
                               input string what);
    build_frames.delete();
    for (int n = 0; n < count; n++) begin
      tick(frame);
      frame++;
    end
    check(
        build_frames.size() == count && build_frames[0] == first &&
              build_frames[count-1] == first + frame_t'(count - 1),
        $sformatf("%s: frames %0d to %0d", what, first, first + frame_t'(count - 1)));
  endtask

  // Lower and raise the lead with fewer, as many and more disabled ticks than it moves
  task automatic test_lead_change();
    lead_step_t steps[6] = '{
        '{ticks: 1, lead: 2, ahead: 2},
        '{ticks: 1, lead: 6, ahead: 6},
        '{ticks: 3, lead: 3, ahead: 3},
        '{ticks: 2, lead: 2, ahead: 2},
        '{ticks: 1, lead: 8, ahead: 8},
        '{ticks: 2, lead: 2, ahead: 6}
    };
    frame_t frame = 32'd3000;
    frame_t effect;
    int checked_before;
    begin_test("map lead change");
    checked_before = builds_checked;
    fill_valid_profiles();
    commit_stopped(1, frame);
    write_expect(ADDR_MAP_LEAD, 32'd4, OKAY, "MAP_LEAD 4");
    model_lead = 4;
    write_expect(ADDR_CONTROL, 32'd1, OKAY, "enable");
    model_enable = 1;
    expect_builds(frame, 4, 32'd3005, "lead 4 from R = 3001");

    // Lower 4 to 2 after one disabled tick. R + L = 3008 is built, so the count goes on.
    pause_with_lead(frame, 1, 2);
    expect_builds(frame, 3, 32'd3009, "lead 4 to 2 after one disabled tick");
    read_expect(ADDR_NEXT_FRAME, 32'd3012, '1, "NEXT_FRAME one past the last build");

    // Accept and swap a commit on the kept count
    write_markers(2);
    bank_log.delete();
    swap_cycles.delete();
    commit_accepted(frame, effect);
    check(effect == 32'd3029, "E is NEXT_FRAME + 17 on the kept count");
    repeat (COMMIT_FRAMES_AHEAD) begin
      tick(frame);
      frame++;
    end
    check(swap_cycles.size() == 1 && build_frames[build_frames.size()-1] == effect,
          "the swap comes at the build of E");
    check_bank_log(effect, 1, 2, "commit on a kept count");

    // Step the lead with fewer, as many and more disabled ticks than it moves. Each row gives
    // the disabled ticks, the new lead and how far ahead of R the rule puts the next build.
    foreach (steps[i]) begin
      pause_with_lead(frame, steps[i].ticks, steps[i].lead);
      expect_builds(frame, 2, frame + frame_t'(steps[i].ahead), $sformatf(
                    "lead %0d after %0d disabled ticks", steps[i].lead, steps[i].ticks));
    end

    // Forget every frame built at a timeline restart, even one that lies after R + L
    write_expect(ADDR_CONTROL, 32'd0, OKAY, "disable");
    model_enable = 0;
    tick(frame);
    write_expect(ADDR_MAP_LEAD, 32'd8, OKAY, "MAP_LEAD 8");
    model_lead = 8;
    restart_timeline();
    write_expect(ADDR_CONTROL, 32'd1, OKAY, "enable");
    model_enable = 1;
    frame = 32'd2990;
    expect_builds(frame, 3, 32'd2998, "restart build at R + L below the last frame built");
    stop_building(frame);
    check(monitor_errors == 0, "schedule monitor clean");
    check(builds_checked - checked_before == 40, $sformatf(
          "every build compared with the model, %0d", builds_checked - checked_before));
    end_test();
  endtask

  task automatic test_time_registers();
    snapshot_t first;
    snapshot_t second;
    logic [255:0] bits;
    begin_test("time registers");
    bits = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    first = bits[$bits(snapshot_t)-1:0];
    bits = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    second = bits[$bits(snapshot_t)-1:0];
    first.valid = 1'b1;
    second.valid = 1'b0;

    // Latch on the low word and hold the group
    snapshot <= first;
    @(posedge clk);
    read_expect(ADDR_TOD_SECONDS_LO, first.seconds[31:0], '1, "TOD_SECONDS_LO");
    read_expect(ADDR_STATUS, 32'h4, 32'h4, "STATUS.time_valid set");
    snapshot <= second;
    @(posedge clk);
    read_expect(ADDR_TOD_SECONDS_HI, 32'(first.seconds[47:32]), 32'h0000_FFFF, "TOD_SECONDS_HI");
    read_expect(ADDR_TOD_NANOSECONDS, {1'b1, 1'b0, first.nanoseconds}, 32'hBFFF_FFFF,
                "TOD_NANOSECONDS");
    read_expect(ADDR_TOD_FRAME, first.frame, '1, "TOD_FRAME");
    read_expect(ADDR_STATUS, 32'h0, 32'h4, "STATUS.time_valid clear");
    read_expect(ADDR_TOD_SECONDS_LO, second.seconds[31:0], '1, "TOD_SECONDS_LO again");
    read_expect(ADDR_TOD_SECONDS_HI, 32'(second.seconds[47:32]), 32'h0000_FFFF,
                "TOD_SECONDS_HI again");
    read_expect(ADDR_TOD_NANOSECONDS, {1'b0, 1'b0, second.nanoseconds}, 32'hBFFF_FFFF,
                "TOD_NANOSECONDS again");
    read_expect(ADDR_TOD_FRAME, second.frame, '1, "TOD_FRAME again");

    // PPS capture
    snapshot <= first;
    @(posedge clk);
    read_expect(ADDR_PPS_SECONDS_LO, first.pps_seconds[31:0], '1, "PPS_SECONDS_LO");
    snapshot <= second;
    @(posedge clk);
    read_expect(ADDR_PPS_SECONDS_HI, 32'(first.pps_seconds[47:32]), 32'h0000_FFFF,
                "PPS_SECONDS_HI");
    read_expect(ADDR_PPS_NANOSECONDS, 32'(first.pps_nanoseconds), 32'h3FFF_FFFF, "PPS_NANOSECONDS");
    read_expect(ADDR_PPS_COUNT, 32'(first.pps_count), 32'h0000_00FF, "PPS_COUNT");
    read_expect(ADDR_PPS_SECONDS_LO, second.pps_seconds[31:0], '1, "PPS_SECONDS_LO again");
    read_expect(ADDR_PPS_COUNT, 32'(second.pps_count), 32'h0000_00FF, "PPS_COUNT again");
    read_expect(ADDR_TOD_FRAME, second.frame, '1, "TOD group untouched by PPS reads");
    end_test();
  endtask

  // Capture even and odd PPS nanoseconds, because one random value leaves its low bit to chance
  task automatic test_pps_parity();
    snapshot_t value;
    logic [NS_W-1:0] nanoseconds[4] = '{
        NS_W'(0),
        NS_W'(999_999_999),
        NS_W'('h2AAA_AAAA),
        NS_W'('h1555_5555)
    };
    begin_test("PPS nanoseconds parity");
    foreach (nanoseconds[n]) begin
      value = snapshot;
      value.valid = 1'b1;
      value.pps_nanoseconds = nanoseconds[n];
      snapshot <= value;
      @(posedge clk);
      read_expect(ADDR_PPS_SECONDS_LO, value.pps_seconds[31:0], '1, "PPS_SECONDS_LO");
      read_expect(ADDR_PPS_NANOSECONDS, 32'(nanoseconds[n]), 32'h3FFF_FFFF, $sformatf(
                  "PPS_NANOSECONDS %0d", nanoseconds[n]));
    end
    end_test();
  endtask

  // Check that request pulses of one channel are at least the settle time apart
  function automatic bit pulses_spaced(logic channel);
    longint last = -1000;
    foreach (ranging_cycles[i]) begin
      if (ranging_channels[i] == channel) begin
        if (ranging_cycles[i] - last < RANGING_SETTLE + 1) return 0;
        last = ranging_cycles[i];
      end
    end
    return 1;
  endfunction

  // Preload both queues, send RANGING writes back to back on the dual block and count the answers
  task automatic ranging_round(int level0, int level1, logic channels[$], int expected_accepted,
                               string what);
    logic [15:0] addrs[$];
    logic [31:0] values[$];
    logic [1:0] resps[$];
    int accepted = 0;
    int refused = 0;
    u_dual_queue.set_level(0, level0);
    u_dual_queue.set_level(1, level1);
    wait_cycles(2);
    ranging_cycles.delete();
    ranging_channels.delete();
    foreach (channels[i]) begin
      addrs.push_back(ADDR_RANGING);
      values.push_back({23'd0, channels[i], 8'(i)});
    end
    dual.write_stream(addrs, values, resps);
    wait_cycles(RANGING_SETTLE + 2);

    foreach (resps[i]) begin
      if (resps[i] == OKAY) accepted++;
      else if (resps[i] == SLVERR) refused++;
    end
    check(accepted == expected_accepted && refused == channels.size() - expected_accepted,
          $sformatf(
          "%s: %0d OKAY and %0d SLVERR, expected %0d OKAY of %0d",
          what,
          accepted,
          refused,
          expected_accepted,
          channels.size()
          ));
    check(ranging_cycles.size() == accepted, $sformatf(
          "%s: %0d pulses for %0d accepted writes", what, ranging_cycles.size(), accepted));
    check(pulses_spaced(1'b0) && pulses_spaced(1'b1), {
          what, ": pulses of one channel wait for its full flag"});
    check(u_dual_queue.overfills == 0, {what, ": no queue overfilled"});
  endtask

  // Write RANGING once and check that only an accepted write pulses, with its ONU and channel
  task automatic ranging_write(logic [31:0] value, logic [1:0] expected, string what);
    int pulses = ranging_cycles.size();
    write_expect(ADDR_RANGING, value, expected, what);
    wait_cycles(RANGING_SETTLE + 1);
    check(ranging_cycles.size() == pulses + int'(expected == OKAY), {
          what, ": one pulse for an accepted write and none for a refused one"});
    if (expected == OKAY && ranging_cycles.size() > pulses) begin
      check(ranging_onus[$] == value[7:0] && ranging_channels[$] == value[8], {
            what, ": ONU and channel of the pulse"});
    end
  endtask

  task automatic test_ranging();
    logic channels[$];
    int pulses_before;
    begin_test("ranging request");
    ranging_cycles.delete();
    ranging_onus.delete();
    ranging_channels.delete();
    ranging_write(32'h0000_015A, OKAY, "RANGING ONU 0x5A channel 1");
    ranging_write(32'h0000_0007, OKAY, "RANGING ONU 7 channel 0");

    // Refuse a write to a full queue and accept again once a slot is free
    u_dual_queue.set_level(0, 16);
    wait_cycles(2);
    ranging_write(32'h0000_0009, SLVERR, "RANGING to a full channel 0");
    ranging_write(32'h0000_0109, OKAY, "RANGING to channel 1 beside a full channel 0");
    u_dual_queue.set_level(0, 15);
    wait_cycles(2);
    ranging_write(32'h0000_000A, OKAY, "RANGING once a slot is free");
    ranging_write(32'h0000_000B, SLVERR, "RANGING after the last slot");
    check(u_dual_queue.overfills == 0, "no queue overfilled by single writes");

    // Fill queues with back-to-back writes, the flag following as late as allowed
    repeat (20) channels.push_back(1'b0);
    ranging_round(0, 0, channels, 16, "20 writes to channel 0");
    channels.delete();
    for (int n = 0; n < 24; n++) channels.push_back(1'(n % 2));
    ranging_round(12, 10, channels, 10, "24 writes to alternate channels");

    // Fill a queue whose flag follows in one cycle
    queue_latency = 1;
    channels.delete();
    repeat (18) channels.push_back(1'b0);
    ranging_round(0, 0, channels, 16, "18 writes with a fast flag");
    queue_latency = RANGING_SETTLE;

    // Refuse channel 1 in the single build
    pulses_before = u_single_queue.stray_pulses;
    single_write_expect(ADDR_RANGING, 32'h0000_0103, SLVERR, "single RANGING channel 1");
    single_write_expect(ADDR_RANGING, 32'h0000_0003, OKAY, "single RANGING channel 0");
    wait_cycles(3);
    u_single_queue.set_level(0, 16);
    wait_cycles(2);
    single_write_expect(ADDR_RANGING, 32'h0000_0004, SLVERR, "single RANGING to a full queue");
    wait_cycles(3);
    check(u_single_queue.stray_pulses == pulses_before, "single build sends no channel 1 pulse");
    check(u_single_queue.overfills == 0, "single queue never overfilled");
    u_dual_queue.set_level(0, 0);
    u_dual_queue.set_level(1, 0);
    u_single_queue.set_level(0, 0);
    end_test();
  endtask

  task automatic test_window_counters();
    begin_test("window counters");
    window_deferred = '{16'h1234, 16'hFFFF};
    window_forced   = '{16'h0001, 16'h8000};
    items_suspended = '{16'hABCD, 16'h0042};
    @(posedge clk);
    read_expect(ADDR_WINDOW_DEFERRED, 32'hFFFF_1234, '1, "WINDOW_DEFERRED");
    read_expect(ADDR_WINDOW_FORCED, 32'h8000_0001, '1, "WINDOW_FORCED");
    read_expect(ADDR_ITEMS_SUSPENDED, 32'h0042_ABCD, '1, "ITEMS_SUSPENDED");
    single_read_expect(ADDR_WINDOW_DEFERRED, 32'h0000_1234, '1, "single WINDOW_DEFERRED");
    single_read_expect(ADDR_WINDOW_FORCED, 32'h0000_0001, '1, "single WINDOW_FORCED");
    single_read_expect(ADDR_ITEMS_SUSPENDED, 32'h0000_ABCD, '1, "single ITEMS_SUSPENDED");
    write_expect(ADDR_WINDOW_FORCED, 32'd0, SLVERR, "WINDOW_FORCED is read-only");
    read_expect(ADDR_WINDOW_FORCED, 32'h8000_0001, '1, "WINDOW_FORCED unchanged");
    window_deferred = '{16'd0, 16'd0};
    window_forced   = '{16'd0, 16'd0};
    items_suspended = '{16'd0, 16'd0};
    end_test();
  endtask

  task automatic test_table_timeout();
    longint start;
    int abandoned_before;
    begin_test("table owner timeout");

    // A slow owner is waited for
    owner_mode[TPORT_SLA] = OWNER_SLOW;
    owner_delay[TPORT_SLA] = 2000;
    start = cycle;
    write_expect(BASE_SERVICE + 16'h0020, 32'hCAFE_0001, OKAY, "slow owner write");
    check(cycle - start > 2000, "write waited for the slow owner");
    read_expect(BASE_SERVICE + 16'h0020, 32'hCAFE_0001, '1, "slow owner read");

    // A silent owner is given up on
    owner_mode[TPORT_RNG+1] = OWNER_NEVER;
    abandoned_before = owner_abandoned[TPORT_RNG+1];
    start = cycle;
    read_expect(BASE_EQD1 + 16'h0040, 32'd0, 32'd0, "silent owner read", SLVERR);
    check(cycle - start >= 4096 && cycle - start < 4200, $sformatf(
          "read gave up after %0d cycles", cycle - start));
    check(!dual_req.valid, "request dropped");
    write_expect(BASE_EQD1 + 16'h0040, 32'h1, SLVERR, "silent owner write");
    wait_cycles(2);
    check(owner_abandoned[TPORT_RNG+1] == abandoned_before + 2, "both requests dropped");

    // The bus works for the other owners and for the owner once it answers
    owner_mode[TPORT_SLA] = OWNER_RANDOM;
    read_expect(BASE_SERVICE + 16'h0020, 32'hCAFE_0001, '1, "other owner after the timeout");
    read_expect(ADDR_ID, 32'h454C_5744, '1, "register after the timeout");
    owner_mode[TPORT_RNG+1] = OWNER_RANDOM;
    write_expect(BASE_EQD1 + 16'h0040, 32'h2, OKAY, "owner answers again");
    read_expect(BASE_EQD1 + 16'h0040, 32'h2, '1, "owner answers a read again");
    table_log.delete();
    end_test();
  endtask

  // A write that its owner refuses ends with SLVERR and leaves the entry as it was
  task automatic test_refused_writes();
    begin_test("refused table writes");
    write_expect(BASE_EQD0 + 16'h0020, 32'h0000_1234, OKAY, "EqD 0 write taken");
    owner_mode[TPORT_RNG] = OWNER_REFUSE;
    table_log.delete();
    write_expect(BASE_EQD0 + 16'h0020, 32'h0000_5678, SLVERR, "EqD 0 write refused");
    expect_request(1, TBL_EQD, 0, 8, 0, 32'h0000_5678, "refused EqD 0 write forwarded");
    read_expect(BASE_EQD0 + 16'h0020, 32'h0000_1234, '1, "EqD 0 entry after the refusal");
    owner_mode[TPORT_RNG+1] = OWNER_REFUSE;
    write_expect(BASE_EQD1 + 16'h0020, 32'h0000_0042, SLVERR, "EqD 1 write refused");
    read_expect(ADDR_ID, 32'h454C_5744, '1, "register after a refusal");
    owner_mode[TPORT_RNG]   = OWNER_RANDOM;
    owner_mode[TPORT_RNG+1] = OWNER_RANDOM;
    write_expect(BASE_EQD0 + 16'h0020, 32'h0000_5678, OKAY, "EqD 0 write once the owner takes it");
    read_expect(BASE_EQD0 + 16'h0020, 32'h0000_5678, '1, "EqD 0 entry after the write");
    table_log.delete();
    end_test();
  endtask

  task automatic test_reset_mid_traffic();
    logic [31:0] data;
    logic [1:0] write_resp;
    logic [1:0] read_resp;
    bit idle = 1;
    begin_test("reset in mid-traffic");
    write_expect(ADDR_QUANTUM, 32'h0000_4321, OKAY, "QUANTUM before reset");
    write_expect(BASE_ONU + 16'h0040, 32'h0000_0011, OKAY, "ONU before reset");
    write_expect(ADDR_CONTROL, 32'd1, OKAY, "enable before reset");
    check_delay = '{500, 10, 10};
    write_expect(ADDR_COMMIT, 32'd1, OKAY, "commit pending at reset");
    owner_mode[TPORT_RNG] = OWNER_SLOW;
    owner_delay[TPORT_RNG] = 300;
    dual.response_delay = 10;

    // Break a table write, a held read and a pending commit
    fork
      dual.write(BASE_EQD0 + 16'h0030, 32'h1111_2222, write_resp);
      begin
        wait_cycles(2);
        dual.read(ADDR_QUANTUM, data, read_resp);
      end
      begin
        wait_cycles(40);
        @(negedge clk) rst_n = 1'b0;
      end
    join
    check(dual.aborted, "host saw the reset");
    dual.clear();
    single.clear();
    model_enable = 0;
    model_lead   = 4;
    set_owners(OWNER_RANDOM);
    dual.response_delay = 0;
    for (int n = 0; n < 5; n++) begin
      @(posedge clk);
      if (dual.awready || dual.wready || dual.arready || dual.bvalid || dual.rvalid ||
          dual_req.valid || dual_check_start || dual_commit_swap || dual_build_start ||
          dual_event.valid || dual_ranging_request)
        idle = 0;
    end
    check(idle, "ports quiet in reset");

    // Present a write and a read in the first cycle after reset
    rst_n <= 1'b1;
    fork
      write_expect(ADDR_AGE_LIMIT, 32'h0000_0055, OKAY, "write in the first cycle after reset");
      read_expect(ADDR_ID, 32'h454C_5744, '1, "read in the first cycle after reset");
    join
    read_expect(ADDR_AGE_LIMIT, 32'h55, 32'hFF, "first write landed");
    read_expect(ADDR_QUANTUM, 32'd64, 32'hFFFF, "QUANTUM back to reset");
    read_expect(ADDR_CONTROL, 32'd0, 32'h1, "CONTROL back to reset");
    read_expect(BASE_ONU + 16'h0040, 32'd0, 32'h1F, "ONU back to reset");
    read_expect(ADDR_COMMIT_STATUS, 32'd0, 32'hF, "COMMIT_STATUS back to reset");
    read_expect(ADDR_STATUS, 32'h0, 32'h19, "STATUS back to reset");
    check(!dual_req.valid, "no table request after reset");
    check_delay = '{4, 4, 4};
    write_expect(ADDR_COMMIT, 32'd1, OKAY, "commit after reset");
    wait_cycles(20);
    read_expect(ADDR_COMMIT_STATUS, 32'(COMMIT_PENDING), 32'hF, "commit checked after reset");
    read_expect(ADDR_STATUS, 32'h0000_0008, 32'h0000_0008, "commit pending after reset");
    tick(tick_frame + 1);
    read_expect(ADDR_COMMIT_STATUS, 32'd0, 32'hF, "commit done after reset");
    end_test();
  endtask

  task automatic test_random_traffic();
    logic [31:0] model[logic [15:0]];
    logic [15:0] addresses[$] = '{
        ADDR_MAP_DEADLINE,
        ADDR_QUANTUM,
        ADDR_AGE_LIMIT,
        ADDR_FRONTHAUL_MARGIN,
        ADDR_REPORT_POLL,
        ADDR_DISCOVERY_WINDOW,
        ADDR_DISCOVERY_LENGTH,
        ADDR_RANGING_WINDOW
    };
    logic [31:0] masks[logic [15:0]];
    begin_test("random traffic");
    masks[ADDR_MAP_DEADLINE] = 32'h1FFFF;
    masks[ADDR_QUANTUM] = 32'hFFFF;
    masks[ADDR_AGE_LIMIT] = 32'hFF;
    masks[ADDR_FRONTHAUL_MARGIN] = 32'hFFFF;
    masks[ADDR_REPORT_POLL] = 32'hFFFF_00FF;
    masks[ADDR_DISCOVERY_WINDOW] = '1;
    masks[ADDR_DISCOVERY_LENGTH] = '1;
    masks[ADDR_RANGING_WINDOW] = '1;
    for (int i = 0; i < 16; i++) begin
      addresses.push_back(BASE_ONU + 16'(4 * $urandom_range(0, 255)));
      addresses.push_back(BASE_SERVICE + 16'(4 * $urandom_range(0, 4095)));
      addresses.push_back(BASE_PERIODIC1 + 16'(4 * $urandom_range(0, 255)));
    end
    foreach (addresses[i]) begin
      if (!masks.exists(addresses[i])) begin
        masks[addresses[i]] = (addresses[i][15:12] == 4'h2) ? 32'h1F : '1;
      end
    end
    dual.channel_skew = 4;
    for (int n = 0; n < 400; n++) begin
      logic [15:0] addr = addresses[$urandom_range(0, addresses.size()-1)];
      dual.response_delay = $urandom_range(0, 4);
      if ($urandom_range(0, 1) == 0 || !model.exists(addr)) begin
        logic [31:0] value = legal_value(addr);
        write_expect(addr, value, OKAY, "random write");
        model[addr] = value;
      end else begin
        read_expect(addr, model[addr], masks[addr], "random read");
      end
      if (n % 100 == 99) $display("  %0d random accesses", n + 1);
    end
    dual.channel_skew   = 0;
    dual.response_delay = 0;
    table_log.delete();
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    snapshot = '0;
    snapshot.valid = 1'b1;
    snapshot.seconds = 48'h0000_1234_5678;
    word_up = 1'b1;
    frame_tick = 1'b0;
    tick_frame = '0;
    timeline_restart = 1'b0;
    set_owners(OWNER_RANDOM);
    set_checkers(4);
    dual.clear();
    single.clear();

    reset_blocks();
    test_reset_values();
    test_register_access();
    reset_blocks();
    test_range_refusals();
    test_write_errors();
    test_decode_errors();
    test_table_forwarding();
    reset_blocks();
    test_local_tables();
    test_back_pressure();
    test_simultaneous();
    reset_blocks();
    test_commit_effective();
    reset_blocks();
    test_commit_straddle();
    reset_blocks();
    test_commit_stops();
    reset_blocks();
    test_commit_near_tick();
    reset_blocks();
    test_commit_frame();
    reset_blocks();
    test_commit_refused();
    test_pending_refusals();
    reset_blocks();
    test_map_lead();
    reset_blocks();
    test_next_frame();
    test_timeline_restart();
    reset_blocks();
    test_lead_change();
    test_time_registers();
    test_pps_parity();
    test_ranging();
    test_window_counters();
    test_table_timeout();
    test_refused_writes();
    test_reset_mid_traffic();
    reset_blocks();
    test_random_traffic();

    // Collect the model checks
    begin_test("monitors");
    check(monitor_errors == 0, $sformatf("%0d monitor errors", monitor_errors));
    check(dual.protocol_errors == 0 && single.protocol_errors == 0,
          "AXI responses held under back-pressure");
    for (int p = 0; p < TABLE_PORTS; p++) begin
      check(owner_errors[p] == 0 && single_errors[p] == 0, $sformatf(
            "table requests held until ack on port %0d", p));
    end
    check(u_dual_queue.overfills == 0 && u_single_queue.overfills == 0,
          "no ranging queue ever overfilled");
    check(u_dual_queue.stray_pulses == 0 && u_single_queue.stray_pulses == 0,
          "no ranging pulse names a missing channel");
    check(owner_served[TPORT_CTS] == 0 && owner_abandoned[TPORT_CTS] == 0,
          "no window reaches the fronthaul owner");
    check(
        single_served[TPORT_PLC+1] == 0 && single_served[TPORT_RNG+1] == 0 &&
              single_abandoned[TPORT_PLC+1] == 0 && single_abandoned[TPORT_RNG+1] == 0,
        "the single build never reaches a channel 1 owner");
    end_test();

    $finish;
  end

  // Stop a hung run
  initial begin
    repeat (200000) @(posedge clk);
    $display("timeout");
    failed++;
    $finish;
  end

  // Report last, after the simulator's own finish message
  final $display("%0d passed, %0d failed", passed, failed);

endmodule
