// Top-level cover points

module elw_tb_cover
  import elw_pkg::*;
  import elw_tb_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1
) (
    input logic                                clk_core_i,
    input logic                                clk_word_i,
    input logic                                rst_core_ni,
    input logic                                rst_word_ni,
    input logic [NUM_CHANNELS-1:0]             grant_tvalid_i,
    input logic [NUM_CHANNELS-1:0]             grant_tready_i,
    input logic [NUM_CHANNELS-1:0][63:0]       grant_tdata_i,
    input logic [NUM_CHANNELS-1:0]             grant_tlast_i,
    input logic                                request_tvalid_i,
    input logic                                request_tready_i,
    input logic                                request_tlast_i,
    input logic                                verdict_tvalid_i,
    input logic                                verdict_tready_i,
    input logic [                   63:0]      verdict_tdata_i,
    input logic                                tod_step_valid_i,
    input frame_t                              word_frame_i
);

  localparam int unsigned EVENT_PORTS = 6 + 4 * NUM_CHANNELS;

  typedef enum int unsigned {
    RESET_CORE,
    RESET_WORD
  } reset_kind_e;

  typedef enum int unsigned {
    CORNER_EQD_IN_FLIGHT,
    CORNER_FORCED_AT_MAXIMUM,
    CORNER_STEP_DURING_REQUEST,
    CORNER_DEACTIVATED_WITH_GRANTS,
    CORNER_SWAP_ON_MISSED_DEADLINE
  } corner_e;

  // ---------------------------------------------------------------------------
  // Cover groups
  // ---------------------------------------------------------------------------

  covergroup map_cg with function sample (int unsigned lead, map_kind_e kind);
    map_lead: coverpoint lead {
      bins lead_2 = {2};
      bins lead_3 = {3};
      bins lead_4 = {4};
      bins lead_5 = {5};
      bins lead_6 = {6};
      bins lead_7 = {7};
      bins lead_8 = {8};
    }
    map_kind: coverpoint kind {
      bins normal = {MAP_NORMAL};
      bins fallback = {MAP_FALLBACK};
    }
  endgroup

  covergroup map_size_cg with function sample (int unsigned grants);
    records_per_map: coverpoint grants {
      bins empty = {0};
      bins up_to_63 = {[1 : 63]};
      bins up_to_255 = {[64 : 255]};
      bins up_to_510 = {[256 : 510]};
      bins exactly_511 = {511};
      bins exactly_512 = {512};
    }
  endgroup

  covergroup burst_cg with function sample (profile_t profile, int unsigned span);
    burst_profile: coverpoint profile {
      bins profile_0 = {0};
      bins profile_1 = {1};
      bins profile_2 = {2};
      bins profile_3 = {3};
    }
    frame_boundary: coverpoint span {
      bins within_frame = {0};
      bins across_boundary = {1};
      bins in_next_frame = {2};
    }
  endgroup

  covergroup window_cg with function sample (int unsigned frames, bit discovery);
    window_frames: coverpoint frames {
      bins frames_1 = {1};
      bins frames_2 = {2};
      bins frames_3 = {3};
      bins frames_4 = {4};
      bins frames_5 = {5};
      bins frames_6 = {6};
    }
    window_kind: coverpoint discovery {
      bins directed = {0};
      bins discovery = {1};
    }
  endgroup

  covergroup deferral_cg with function sample (bit forced, int unsigned deferrals,
                                                int unsigned maximum);
    deferral_depth: coverpoint deferrals iff (!forced) {
      bins first = {1};
      bins further = {[2 : 7]};
    }
    deferral_maximum: coverpoint (deferrals == maximum) iff (!forced) {bins reached = {1};}
    forced_window: coverpoint maximum iff (forced) {
      bins without_deferral = {0};
      bins after_maximum = {[1 : 7]};
    }
  endgroup

  covergroup verdict_cg with function sample (verdict_reason_e reason);
    verdict_reason: coverpoint reason {
      bins admitted = {REASON_ADMITTED};
      bins unknown_queue = {REASON_UNKNOWN_QUEUE};
      bins malformed = {REASON_MALFORMED};
      bins time_invalid = {REASON_TIME_INVALID};
      bins time_stepped = {REASON_TIME_STEPPED};
      bins deadline_past = {REASON_DEADLINE_PAST};
      bins beyond_horizon = {REASON_BEYOND_HORIZON};
      bins no_room = {REASON_NO_ROOM};
      bins blocked = {REASON_BLOCKED};
      bins rate_exceeded = {REASON_RATE_EXCEEDED};
    }
  endgroup

  covergroup event_cg with function sample (event_type_e event_type);
    event_kind: coverpoint event_type {
      bins commit_done = {EVT_COMMIT_DONE};
      bins commit_refused = {EVT_COMMIT_REFUSED};
      bins lead_refused = {EVT_LEAD_REFUSED};
      bins map_fallback = {EVT_MAP_FALLBACK};
      bins map_lost = {EVT_MAP_LOST};
      bins build_overrun = {EVT_BUILD_OVERRUN};
      bins fixed_dropped = {EVT_FIXED_DROPPED};
      bins grant_refunded = {EVT_GRANT_REFUNDED};
      bins item_suspended = {EVT_ITEM_SUSPENDED};
      bins report_dropped = {EVT_REPORT_DROPPED};
      bins inflight_lost = {EVT_INFLIGHT_LOST};
      bins missing_burst = {EVT_MISSING_BURST};
      bins unexpected_delimiter = {EVT_UNEXPECTED_DELIM};
      bins eqd_update = {EVT_EQD_UPDATE};
      bins ranging_result = {EVT_RANGING_RESULT};
      bins window_deferred = {EVT_WINDOW_DEFERRED};
      bins window_forced = {EVT_WINDOW_FORCED};
      bins ranging_requeued = {EVT_RANGING_REQUEUED};
      bins ranging_silent = {EVT_RANGING_SILENT};
      bins deadline_miss = {EVT_DEADLINE_MISS};
      bins booking_lost = {EVT_BOOKING_LOST};
      bins timeline_restart = {EVT_TIMELINE_RESTART};
      bins time_step = {EVT_TIME_STEP};
    }
  endgroup

  covergroup same_cycle_cg with function sample (event_type_e event_type);
    both_channels: coverpoint event_type {
      bins eqd_update = {EVT_EQD_UPDATE};
      bins map_fallback = {EVT_MAP_FALLBACK};
      bins map_lost = {EVT_MAP_LOST};
    }
  endgroup

  covergroup commit_cg with function sample (commit_status_e status);
    commit_failure: coverpoint status {
      bins periodic_order = {COMMIT_PERIODIC_ORDER};
      bins periodic_overlap = {COMMIT_PERIODIC_OVERLAP};
      bins carried_tail = {COMMIT_CARRIED_TAIL};
      bins service_rate = {COMMIT_SERVICE_RATE};
      bins service_burst = {COMMIT_SERVICE_BURST};
      bins onu_range = {COMMIT_ONU_RANGE};
      bins profile_offset = {COMMIT_PROFILE_OFFSET};
      bins window_capacity = {COMMIT_WINDOW_CAPACITY};
    }
  endgroup

  covergroup reset_cg with function sample (reset_kind_e kind);
    reset_in_traffic: coverpoint kind {
      bins core = {RESET_CORE};
      bins word = {RESET_WORD};
    }
  endgroup

  covergroup corner_cg with function sample (corner_e corner);
    corner_case: coverpoint corner {
      bins eqd_in_flight = {CORNER_EQD_IN_FLIGHT};
      bins forced_at_maximum = {CORNER_FORCED_AT_MAXIMUM};
      bins step_during_request = {CORNER_STEP_DURING_REQUEST};
      bins deactivated_with_grants = {CORNER_DEACTIVATED_WITH_GRANTS};
      bins swap_on_missed_deadline = {CORNER_SWAP_ON_MISSED_DEADLINE};
    }
  endgroup

  map_cg maps = new;
  map_size_cg map_sizes = new;
  burst_cg bursts = new;
  window_cg windows = new;
  deferral_cg deferrals = new;
  verdict_cg verdicts = new;
  event_cg events = new;
  same_cycle_cg same_cycle = new;
  commit_cg commits = new;
  reset_cg resets = new;
  corner_cg corners = new;

  // ---------------------------------------------------------------------------
  // Traffic since the last reset
  // ---------------------------------------------------------------------------

  int unsigned maps_since_reset;
  int unsigned swap_frame;
  bit swap_seen;

  initial begin
    maps_since_reset = 0;
    swap_seen = 0;
  end

  // Count a reset as mid-traffic when maps went out since the last one
  always @(negedge rst_core_ni) begin
    if (maps_since_reset > 0) resets.sample(RESET_CORE);
    maps_since_reset = 0;
  end

  always @(negedge rst_word_ni) begin
    if (maps_since_reset > 0) resets.sample(RESET_WORD);
    maps_since_reset = 0;
  end

  // ---------------------------------------------------------------------------
  // Map records per channel
  // ---------------------------------------------------------------------------

  frame_t last_burst_frame[NUM_CHANNELS][NUM_ONUS];
  bit burst_known[NUM_CHANNELS][NUM_ONUS];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    frame_t map_frame;
    int unsigned grants;
    bit in_map;

    initial begin
      in_map = 0;
      grants = 0;
      for (int o = 0; o < NUM_ONUS; o++) burst_known[c][o] = 0;
    end

    always @(posedge clk_core_i) begin
      map_header_t header;
      map_grant_t grant;
      map_eqd_t eqd;
      longint unsigned finish;
      int unsigned length;

      if (!rst_core_ni) begin
        in_map = 0;
        for (int o = 0; o < NUM_ONUS; o++) burst_known[c][o] = 0;
      end else if (grant_tvalid_i[c] && grant_tready_i[c]) begin
        header = map_header_t'(grant_tdata_i[c]);
        grant = map_grant_t'(grant_tdata_i[c]);
        eqd = map_eqd_t'(grant_tdata_i[c]);
        unique case (header.rec_type)

          // Open a map
          MAP_HEADER: begin
            maps.sample(int'(tb_top.u_dut.u_regs.config_active.map_lead), header.kind);
            map_frame = header.frame;
            grants = 0;
            in_map = 1;
            maps_since_reset++;
          end

          // Sort grants into bursts and quiet windows
          MAP_GRANT: begin
            grants++;
            length = {grant.length_high, grant.length};
            finish = longint'(grant.start_word) + length;
            if (grant.flags.ranging) begin
              windows.sample((finish - 1) / WORDS_PER_FRAME + 1, grant.flags.discovery);
            end else begin
              if (grant.flags.first) begin
                bursts.sample(grant.profile, grant.start_word >= WORDS_PER_FRAME ? 2 :
                              finish > WORDS_PER_FRAME ? 1 : 0);
              end
              last_burst_frame[c][grant.onu] = map_frame;
              burst_known[c][grant.onu] = 1;
            end
          end

          // Note an EqD update for an ONU whose bursts have not all arrived
          MAP_EQD: begin
            if (burst_known[c][eqd.onu] && last_burst_frame[c][eqd.onu] >= word_frame_i) begin
              corners.sample(CORNER_EQD_IN_FLIGHT);
            end
          end

          default: ;
        endcase

        // Close a map that ends without an abort
        if (grant_tlast_i[c] && in_map) begin
          if (header.rec_type != MAP_ABORT) map_sizes.sample(grants);
          in_map = 0;
        end
      end
    end

    // Window deferrals and forced windows
    always @(posedge clk_core_i) begin
      if (rst_core_ni && tb_top.u_dut.g_channel[c].u_rng.u_window.event_valid_o &&
          tb_top.u_dut.g_channel[c].u_rng.u_window.event_ready_i) begin
        if (tb_top.u_dut.g_channel[c].u_rng.u_window.event_o.event_type == EVT_WINDOW_FORCED) begin
          deferrals.sample(1, 0, int'(tb_top.u_dut.g_channel[c].u_rng.u_window.max_deferral_i));
          if (tb_top.u_dut.g_channel[c].u_rng.u_window.max_deferral_i != 0) begin
            corners.sample(CORNER_FORCED_AT_MAXIMUM);
          end
        end else begin
          deferrals.sample(0, int'(tb_top.u_dut.g_channel[c].u_rng.u_window.deferrals_q),
                           int'(tb_top.u_dut.g_channel[c].u_rng.u_window.max_deferral_i));
        end
      end
    end

    // Count the timeline restarts that find the replay with a scan to finish
    always @(posedge clk_core_i) begin
      if (rst_core_ni && tb_top.u_dut.timeline_restart &&
          tb_top.u_dut.g_channel[c].u_map.u_replay.buffer_busy_o != '0) begin
        tb_top.replay_restarts[c]++;
      end
    end

    // Expected arrivals of ONUs deactivated after their map was built
    always @(posedge clk_core_i) begin
      if (rst_core_ni && tb_top.u_dut.g_channel[c].expect_write_valid &&
          tb_top.u_dut.g_channel[c].expect_write_ready &&
          tb_top.u_dut.g_channel[c].expect_write.kind == EXPECT_BURST &&
          tb_top.u_dut.g_channel[c].expect_write.deactivated) begin
        corners.sample(CORNER_DEACTIVATED_WITH_GRANTS);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  event_t port_events[EVENT_PORTS];
  int unsigned same_cycle_logged;

  initial same_cycle_logged = 0;

  for (genvar s = 0; s < EVENT_PORTS; s++) begin : g_event
    assign port_events[s] = tb_top.u_dut.u_evt.all_events[s];

    always @(posedge clk_core_i) begin
      event_t event_in;
      event_in = tb_top.u_dut.u_evt.all_events[s];
      if (rst_core_ni && event_in.valid) begin
        events.sample(event_in.event_type);
        unique case (event_in.event_type)
          EVT_COMMIT_REFUSED: commits.sample(commit_status_e'(event_in.id[3:0]));

          // Note a swap and a missed map deadline in one frame
          EVT_COMMIT_DONE: begin
            swap_frame = frame_starts;
            swap_seen  = 1;
          end
          EVT_MAP_FALLBACK, EVT_MAP_LOST, EVT_BUILD_OVERRUN: begin
            if (swap_seen && swap_frame == frame_starts) begin
              corners.sample(CORNER_SWAP_ON_MISSED_DEADLINE);
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Note map and EqD events of both channels raised in one core cycle. A unit raises at most one
  // event per cycle, so two of these kinds in one cycle come from the two channels.
  always @(posedge clk_core_i) begin
    event_type_e kinds[3];
    int unsigned count;
    kinds = '{EVT_EQD_UPDATE, EVT_MAP_FALLBACK, EVT_MAP_LOST};
    if (rst_core_ni) begin
      foreach (kinds[k]) begin
        count = 0;
        for (int s = 0; s < EVENT_PORTS; s++) begin
          if (port_events[s].valid && port_events[s].event_type == kinds[k]) count++;
        end
        if (count < 2) continue;
        same_cycle.sample(kinds[k]);
        if (same_cycle_logged < 16) begin
          info($sformatf("%0d %s events raised in core cycle %0d", count, kinds[k].name(),
                         core_cycle));
          same_cycle_logged++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cooperative requests and verdicts
  // ---------------------------------------------------------------------------

  int unsigned requests_open;

  initial requests_open = 0;

  always @(posedge clk_core_i) begin
    verdict_rec_t verdict;
    if (!rst_core_ni) begin
      requests_open = 0;
    end else begin
      if (request_tvalid_i && request_tready_i && request_tlast_i) requests_open++;
      if (verdict_tvalid_i && verdict_tready_i) begin
        verdict = verdict_rec_t'(verdict_tdata_i);
        verdicts.sample(verdict.reason);
        if (requests_open > 0) requests_open--;
      end
    end
  end

  // Note a time-of-day step while a request waits for its verdict
  always @(posedge clk_word_i) begin
    if (rst_word_ni && tod_step_valid_i && requests_open > 0) begin
      corners.sample(CORNER_STEP_DURING_REQUEST);
    end
  end

endmodule
