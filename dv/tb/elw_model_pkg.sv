// Elwha-DBA reference model

package elw_model_pkg;

  import elw_pkg::*;

  typedef struct {
    int unsigned frame;
    int unsigned word;
    int unsigned onu;
    int unsigned rx_reset_offset, agc_reset_offset, cdr_lock_offset;
    bit window;
    int unsigned length;
    bit deactivated;
    int unsigned map_frame;
  } elw_expected_t;

  typedef enum int {
    ITEM_TAIL,
    ITEM_SLICE,
    ITEM_WINDOW,
    ITEM_FIXED,
    ITEM_FRONTHAUL,
    ITEM_DYNAMIC
  } elw_model_item_e;

  // Reserved item, positions in words from word 0 of the frame
  typedef struct {
    elw_model_item_e kind;
    int start;
    int stop;
    int queue;
    int onu;
    int offset;
    int length;
    bit discovery;
    int entry;
  } elw_model_item_t;

  typedef struct {
    int start;
    int stop;
  } elw_model_gap_t;

  // Grant record of a built map with its origin
  typedef struct {
    map_grant_t grant;
    elw_model_item_e kind;
    int entry;
  } elw_model_record_t;

  typedef struct {
    int channel;
    int onu;
    eqd_t eqd;
    int unsigned ready_frame;
    bit host;
  } elw_model_update_t;

  // Update kept out of a service frame by an assured hold
  typedef struct {
    int onu;
    eqd_t eqd;
    int unsigned due_frame;
    bit holds;
  } elw_model_assured_hold_t;

  // Expected arrival held for delimiter matching
  typedef struct {
    int channel;
    int unsigned map_frame;
    int start;
    int length;
    int onu;
    bit window;
    bit matched;
  } elw_model_arrival_t;

  typedef struct {
    int queue;
    int words;
  } elw_model_refund_t;

  // Tracking state of one ONU before a commit, kept until the commit is settled
  typedef struct {
    int onu;
    bit zero_valid;
    int unsigned zero_frame;
    int unsigned mute_frame;
    longint stop_word;
  } elw_model_tracking_t;

  // Match that an unsettled commit kept from the tracked residual
  typedef struct {
    int onu;
    int value;
    int unsigned map_frame;
  } elw_model_muted_t;

  // Event with its channel and the simulation time of the core cycle it is raised in, or -1 where
  // the model keeps no cycle
  typedef struct {
    event_type_e kind;
    int unsigned id;
    int unsigned data;
    int channel;
    longint cycle;
  } elw_model_event_t;

  // Planned quiet window on the absolute word timeline of its channel
  typedef struct {
    bit discovery;
    int onu;
    int unsigned frame;
    int start;
    int length;
    longint first_word;
    longint end_word;
  } elw_model_window_t;

  // Directed ranging request, marked with the frame it is planned into
  typedef struct {
    int onu;
    bit planned;
    int unsigned frame;
  } elw_model_request_t;

  // Quiet window expected at the receiver
  typedef struct {
    int onu;
    longint first_word;
    longint end_word;
    bit pulsed;
  } elw_model_quiet_t;

  // Words booked in one fronthaul occurrence
  typedef struct {
    int queue;
    int words;
  } elw_model_booking_t;

  localparam int FRAME_WORDS = WORDS_PER_FRAME;
  localparam int CAP_SHIFT = RATE_FRAC_W;
  localparam int DEFICIT_MAX = (1 << DEFICIT_W) - 1;
  localparam int BACKLOG_MAX = (1 << DEMAND_W) - 1;
  localparam int MAP_HISTORY = 64;

  // Word clock cycles after a commit in which a match may still change the tracked residual
  localparam longint EQD_NOTICE_WORDS = 64;

  // Frames from the last frame of a directed window to the next window, and back
  localparam int WINDOW_SPACING = 5;

  // Frames after which every periodic entry occurs again
  localparam int unsigned PERIODIC_CYCLE = 1 << ((1 << PERIOD_LOG2_W) - 1);

  // Frames from NEXT_FRAME at the check start to the effective frame of a commit
  localparam int COMMIT_AHEAD = BOOKING_HORIZON + 1;

  // Commit sequence as the host sees it
  typedef enum int {
    COMMIT_IDLE,
    COMMIT_CHECKED,
    COMMIT_ACCEPTED
  } elw_model_commit_e;

  // WINDOW_CAPACITY conditions in the order of the specification
  typedef enum int {
    WINDOW_FITS,
    WINDOW_LIMIT_REACH,
    WINDOW_LIMIT_PERIOD,
    WINDOW_LIMIT_SPAN,
    WINDOW_LIMIT_MAX_RATE,
    WINDOW_LIMIT_BURST,
    WINDOW_LIMIT_CAPACITY
  } window_limit_e;

  // Terms of the WINDOW_CAPACITY words condition of one channel and phase
  typedef struct {
    longint queues;
    longint factor;
    longint assured;
    longint overheads;
    longint polls;
    longint periodic;
    longint edges;
    longint gap;
    longint total;
  } window_words_t;

  // Report counter indices
  localparam int COUNT_MALFORMED = 0;
  localparam int COUNT_UNKNOWN = 1;
  localparam int COUNT_STALE = 2;
  localparam int COUNT_LOST = 3;
  localparam int COUNT_REPORTS = 4;
  localparam int COUNT_ARRIVALS = 5;

  // One built map of one channel
  class elw_model_map;
    int channel;
    int unsigned frame;
    map_eqd_t eqd[$];
    elw_model_record_t records[$];
    int tail_end;
    int outcome;
    bit tracking_applied;
    elw_model_tracking_t tracking_saved[$];
    elw_model_muted_t muted[$];
    bit table_written;
    bit fallback_noted;
    eqd_t table_saved[$];

    function new(int channel, int unsigned frame);
      this.channel = channel;
      this.frame = frame;
      this.tail_end = 0;
      this.outcome = -1;
      this.tracking_applied = 0;
      this.table_written = 0;
      this.fallback_noted = 0;
    endfunction
  endclass

  class elw_model;
    int unsigned num_channels;

    // Registers
    config_t host_config;
    config_t active_config;
    elw_model_commit_e commit_state;
    commit_status_e commit_status_q;
    int unsigned commit_effective;
    int unsigned commit_frame_q;
    int unsigned commit_swaps;
    int unsigned commit_swap_frame;
    bit enabled_q;
    bit restart_pending;
    int unsigned next_frame_q;
    int unsigned rx_frame_q;
    int unsigned built_frame_q;
    bit built_since_restart;
    bit swapped_unaccepted;

    // Shadow and active tables
    service_entry_t service_shadow[NUM_QUEUES];
    service_entry_t service_active[NUM_QUEUES];
    int unsigned shadow_phase[NUM_QUEUES];
    int unsigned active_phase[NUM_QUEUES];
    onu_entry_t onu_shadow[NUM_ONUS];
    onu_entry_t onu_active[NUM_ONUS];
    profile_entry_t profile_shadow[NUM_PROFILES];
    profile_entry_t profile_active[NUM_PROFILES];
    periodic_entry_t periodic_shadow[2][PERIODIC_ENTRIES];
    periodic_entry_t periodic_active[2][PERIODIC_ENTRIES];
    eqd_t eqd_table[2][NUM_ONUS];

    // Buckets, in words with an 8-bit fraction
    int credit[NUM_QUEUES];
    int fixed_credit[NUM_QUEUES];
    int allowance[NUM_QUEUES];

    // Report ingest state
    bit report_valid[NUM_QUEUES];
    int unsigned backlog[NUM_QUEUES];
    logic [RFRAME_W-1:0] report_frame[NUM_QUEUES];
    int unsigned in_flight[NUM_QUEUES];
    bit grant_seen[NUM_QUEUES];
    int unsigned last_grant[NUM_QUEUES];
    longint unsigned report_counters[6];

    // Statistics
    longint unsigned granted_bytes[NUM_QUEUES];
    longint unsigned used_bytes[NUM_QUEUES];

    // Allocator state
    int unsigned deficit[NUM_QUEUES];
    int unsigned assured_start;
    int unsigned round_start[2];
    int unsigned refund_pool[NUM_QUEUES];

    // Results of the latest build
    int unsigned demand_words[NUM_QUEUES];
    int unsigned credit_after_refill[NUM_QUEUES];
    int unsigned fixed_words[NUM_QUEUES];
    int unsigned dynamic_words[2][NUM_QUEUES];
    int unsigned last_dynamic[NUM_QUEUES];
    bit onu_dynamic[2][NUM_ONUS];
    bit blocked[2][NUM_ONUS];

    // Admission holds of fronthaul ONUs by large EqD moves, and the one held update per channel
    bit eqd_hold[2][NUM_ONUS];
    bit eqd_hold_clear[2][NUM_ONUS];
    longint hold_frame[2][NUM_ONUS];
    bit retry_holds[2][$];
    bit wait_valid[2];
    int wait_onu[2];
    eqd_t wait_eqd[2];
    int unsigned wait_release[2];

    // Updates of assured holds per channel in the order held, and the ONUs held by this build
    elw_model_assured_hold_t assured_holds[2][$];
    bit assured_held[2][NUM_ONUS];
    int capacity[2];
    int slots[2];
    int budget_capacity[2];
    int budget_slots[2];
    int build_limit[2];
    elw_model_gap_t budget_gaps[2][$];
    elw_model_refund_t build_refunds[$];

    // Carried tail per channel
    bit tail_valid[2];
    int unsigned tail_frame[2];
    int tail_end[2];

    // Quiet window planning per channel
    elw_model_window_t windows[2][$];
    elw_model_request_t ranging_queue[2][$];
    bit discovery_anchor[2];
    bit committed_anchor[2];
    int unsigned discovery_next[2];
    int unsigned deferrals[2];
    bit last_window_valid[2];
    bit last_window_directed[2];
    longint last_window_end[2];
    int unsigned deferred_count[2];
    int unsigned forced_count[2];
    int unsigned suspended_count[2];

    // Service interval of the assured pass, from the commit checks
    int unsigned service_interval;

    // Equalization
    elw_model_update_t updates_waiting[$];
    elw_model_update_t updates_queued[$];
    int filter_previous[2][NUM_ONUS];
    int unsigned filter_count[2][NUM_ONUS];
    bit update_seen[2][NUM_ONUS];
    int unsigned update_frame[2][NUM_ONUS];

    // Receiver tracking
    int track_value[2][NUM_ONUS];
    bit track_valid[2][NUM_ONUS];
    int unsigned track_frame[2][NUM_ONUS];
    bit zero_valid[2][NUM_ONUS];
    int unsigned zero_frame[2][NUM_ONUS];
    int unsigned mute_frame[2][NUM_ONUS];
    longint stop_word[2][NUM_ONUS];
    bit undecided_valid[2][NUM_ONUS];
    int undecided_value[2][NUM_ONUS];
    int unsigned undecided_frame[2][NUM_ONUS];
    elw_model_arrival_t arrivals[longint unsigned][$];
    longint unsigned arrival_keys[$];
    elw_model_quiet_t quiet[2][$];

    // Built maps
    elw_model_map maps[longint unsigned];
    longint unsigned map_keys[$];

    elw_model_event_t events[$];
    longint event_cycle;
    int event_channel;

    // Matches in the words after an EqD commit that the receiver settles
    int unsigned notice_matches;
    int unsigned notice_taken;

    // Time snapshot as the core holds it
    bit snapshot_valid;
    int unsigned snapshot_step;
    int unsigned snapshot_frame;
    int unsigned snapshot_word;
    longint unsigned snapshot_seconds;
    int unsigned snapshot_nanoseconds;
    int snapshot_trim;
    bit step_pending;

    // Cooperative path
    int unsigned tick_frame_q;
    bit seal_valid[2];
    int unsigned seal_frame[2];
    elw_model_booking_t bookings[longint unsigned];
    int unsigned fh_mirror[NUM_QUEUES];
    int unsigned fh_outstanding[NUM_QUEUES];
    int unsigned fh_sealed[NUM_QUEUES];
    int unsigned fh_mirror_swept[NUM_QUEUES];
    int unsigned fh_outstanding_swept[NUM_QUEUES];
    int unsigned fh_debited[NUM_QUEUES];
    int unsigned deadline_misses[NUM_QUEUES];
    longint last_deadline_word;

    function new(int unsigned num_channels);
      this.num_channels = num_channels;
      reset_all();
      clear_receiver();
    endfunction

    // -------------------------------------------------------------------------
    // Helpers
    // -------------------------------------------------------------------------

    static function int min2(int a, int b);
      return (a < b) ? a : b;
    endfunction

    static function int max2(int a, int b);
      return (a > b) ? a : b;
    endfunction

    static function int clamp(int value, int high);
      if (value < 0) return 0;
      if (value > high) return high;
      return value;
    endfunction

    // Serial 16-bit distance a - b, negative when a is older
    static function int frame_diff16(int unsigned a, int unsigned b);
      logic [15:0] difference;
      difference = a[15:0] - b[15:0];
      return int'($signed(difference));
    endfunction

    static function int frame_diff32(int unsigned a, int unsigned b);
      return int'(a - b);
    endfunction

    static function longint unsigned map_key(int channel, int unsigned frame);
      return (longint'(channel) << 32) | longint'(frame);
    endfunction

    static function bit occurs(periodic_entry_t entry, int unsigned frame);
      int unsigned mask;
      mask = (1 << entry.period_log2) - 1;
      return (frame & mask) == (int'(entry.phase) & mask);
    endfunction

    // Place an event raised in a known core cycle behind the events of earlier sources of that
    // cycle, as the event FIFO orders them
    function void note_event(event_type_e kind, int unsigned id, int unsigned data = 0);
      elw_model_event_t item;
      int position;
      item.kind = kind;
      item.id = id;
      item.data = data;
      item.channel = event_channel;
      item.cycle = event_cycle;
      position = events.size();
      while (item.cycle >= 0 && position > 0) begin
        if (events[position-1].cycle != item.cycle || !event_after(events[position-1], item)) break;
        position--;
      end
      events.insert(position, item);
    endfunction

    // Source order of the event FIFO, channel 0 before channel 1 within a source
    static function int event_source(event_type_e kind);
      case (kind)
        EVT_COMMIT_DONE, EVT_COMMIT_REFUSED, EVT_LEAD_REFUSED: return 1;
        EVT_TIMELINE_RESTART, EVT_TIME_STEP: return 2;
        EVT_REPORT_DROPPED, EVT_INFLIGHT_LOST: return 3;
        EVT_DEADLINE_MISS, EVT_BOOKING_LOST: return 4;
        EVT_FIXED_DROPPED, EVT_GRANT_REFUNDED, EVT_ITEM_SUSPENDED: return 5;
        EVT_MAP_FALLBACK, EVT_MAP_LOST, EVT_BUILD_OVERRUN: return 6;
        EVT_MISSING_BURST, EVT_UNEXPECTED_DELIM: return 8;
        default: return 7;
      endcase
    endfunction

    static function bit event_after(elw_model_event_t first, elw_model_event_t second);
      if (event_source(first.kind) != event_source(second.kind)) begin
        return event_source(first.kind) > event_source(second.kind);
      end
      return first.channel > second.channel;
    endfunction

    // Take back the latest event of a kind and identifier, for a commit that an abort undid
    function void drop_event(event_type_e kind, int unsigned id);
      for (int i = events.size() - 1; i >= 0; i--) begin
        if (events[i].kind != kind || events[i].id != id) continue;
        events.delete(i);
        return;
      end
    endfunction

    static function int unsigned saturate16(int unsigned value);
      return (value > 16'hFFFF) ? 16'hFFFF : value;
    endfunction

    function int margin();
      return int'(active_config.drift_margin);
    endfunction

    function int profile_pre(int profile);
      profile_entry_t p;
      p = profile_active[profile];
      return margin() + int'(p.guard) + int'(p.preamble) + int'(p.delimiter);
    endfunction

    function int onu_profile(int onu);
      return int'(onu_active[onu].profile);
    endfunction

    function int onu_pre(int onu);
      return profile_pre(onu_profile(onu));
    endfunction

    function int onu_overhead(int onu);
      return onu_pre(onu) + margin();
    endfunction

    function int overhead_max();
      int result;
      result = 0;
      for (int p = 0; p < NUM_PROFILES; p++) result = max2(result, profile_pre(p) + margin());
      return result;
    endfunction

    function bit onu_on_channel(int onu, int channel);
      return onu_active[onu].active && onu_active[onu].channels[channel];
    endfunction

    // -------------------------------------------------------------------------
    // Reset
    // -------------------------------------------------------------------------

    function void reset_config(output config_t value);
      value = '0;
      value.map_lead = 4;
      value.map_deadline = 60000;
      value.drift_margin = 1;
      value.quantum = 64;
      value.round_limit = 4;
      value.filter_count = 4;
    endfunction

    function void reset_all();
      reset_config(host_config);
      reset_config(active_config);
      commit_state = COMMIT_IDLE;
      commit_status_q = COMMIT_OK;
      commit_effective = 0;
      commit_frame_q = 0;
      commit_swaps = 0;
      commit_swap_frame = 0;
      enabled_q = 0;
      restart_pending = 0;
      next_frame_q = 0;
      rx_frame_q = 0;
      built_frame_q = 0;
      built_since_restart = 0;
      swapped_unaccepted = 0;

      // Clear tables
      for (int q = 0; q < NUM_QUEUES; q++) begin
        service_shadow[q] = '0;
        service_active[q] = '0;
        shadow_phase[q]   = 0;
        active_phase[q]   = 0;
      end
      for (int o = 0; o < NUM_ONUS; o++) begin
        onu_shadow[o] = '0;
        onu_active[o] = '0;
      end
      for (int p = 0; p < NUM_PROFILES; p++) begin
        profile_shadow[p] = '0;
        profile_active[p] = '0;
      end
      for (int c = 0; c < 2; c++) begin
        for (int e = 0; e < PERIODIC_ENTRIES; e++) begin
          periodic_shadow[c][e] = '0;
          periodic_active[c][e] = '0;
        end
        for (int o = 0; o < NUM_ONUS; o++) eqd_table[c][o] = '0;
      end

      // Clear per-queue state
      for (int q = 0; q < NUM_QUEUES; q++) begin
        credit[q] = 0;
        fixed_credit[q] = 0;
        allowance[q] = 0;
        deficit[q] = 0;
        refund_pool[q] = 0;
        granted_bytes[q] = 0;
        used_bytes[q] = 0;
        demand_words[q] = 0;
        credit_after_refill[q] = 0;
        fixed_words[q] = 0;
        last_dynamic[q] = 0;
        dynamic_words[0][q] = 0;
        dynamic_words[1][q] = 0;
        fh_mirror[q] = 0;
        fh_outstanding[q] = 0;
        fh_sealed[q] = 0;
        fh_mirror_swept[q] = 0;
        fh_outstanding_swept[q] = 0;
        fh_debited[q] = 0;
        deadline_misses[q] = 0;
      end
      for (int i = 0; i < 6; i++) report_counters[i] = 0;
      assured_start = 0;
      service_interval = 1;
      round_start[0] = 0;
      round_start[1] = 0;
      build_refunds.delete();

      // Clear per-ONU state
      for (int c = 0; c < 2; c++) begin
        for (int o = 0; o < NUM_ONUS; o++) begin
          filter_previous[c][o] = 0;
          filter_count[c][o] = 0;
          onu_dynamic[c][o] = 0;
          blocked[c][o] = 0;
        end
        capacity[c] = 0;
        slots[c] = 0;
        budget_capacity[c] = 0;
        budget_slots[c] = 0;
        build_limit[c] = 0;
        budget_gaps[c].delete();
        ranging_queue[c].delete();
        deferred_count[c] = 0;
        forced_count[c] = 0;
        suspended_count[c] = 0;
      end
      events.delete();
      event_cycle = -1;
      event_channel = 0;
      notice_matches = 0;
      notice_taken = 0;

      // Forget the snapshot until the word domain sends the next one
      snapshot_valid = 0;
      snapshot_step = 0;
      snapshot_frame = 0;
      snapshot_word = 0;
      snapshot_seconds = 0;
      snapshot_nanoseconds = 0;
      snapshot_trim = 0;
      step_pending = 0;
      tick_frame_q = 0;
      last_deadline_word = 0;
      clear_timeline();
    endfunction

    // Drop every frame-stamped state of the core
    function void clear_timeline();
      for (int q = 0; q < NUM_QUEUES; q++) begin
        report_valid[q] = 0;
        backlog[q] = 0;
        report_frame[q] = '0;
        in_flight[q] = 0;
        grant_seen[q] = 0;
        last_grant[q] = 0;
      end
      for (int c = 0; c < 2; c++) begin
        tail_valid[c] = 0;
        tail_frame[c] = 0;
        tail_end[c]   = 0;
        for (int o = 0; o < NUM_ONUS; o++) begin
          update_seen[c][o]  = 0;
          update_frame[c][o] = 0;
        end
      end

      forget_windows();
      updates_waiting.delete();
      updates_queued.delete();
      for (int c = 0; c < 2; c++) begin
        for (int o = 0; o < NUM_ONUS; o++) begin
          eqd_hold[c][o] = 0;
          eqd_hold_clear[c][o] = 0;
          hold_frame[c][o] = -1;
        end
        retry_holds[c].delete();
        wait_valid[c] = 0;
        assured_holds[c].delete();
        for (int o = 0; o < NUM_ONUS; o++) assured_held[c][o] = 0;
      end
      maps.delete();
      map_keys.delete();
      bookings.delete();
      for (int c = 0; c < 2; c++) begin
        seal_valid[c] = 0;
        seal_frame[c] = 0;
      end
    endfunction

    // Forget every planned window and restart the discovery cadence
    function void forget_windows();
      for (int c = 0; c < 2; c++) begin
        windows[c].delete();
        discovery_anchor[c] = 1;
        committed_anchor[c] = 0;
        discovery_next[c] = 0;
        deferrals[c] = 0;
        last_window_valid[c] = 0;
        last_window_directed[c] = 0;
        last_window_end[c] = 0;
      end
    endfunction

    // Return every planned ranging request to its queue
    function void requeue_planned();
      for (int c = 0; c < 2; c++) begin
        foreach (ranging_queue[c][i]) begin
          if (!ranging_queue[c][i].planned) continue;
          ranging_queue[c][i].planned = 0;
          note_event(EVT_RANGING_REQUEUED, ranging_queue[c][i].onu);
        end
      end
    endfunction

    // Drop the receiver control state of the word domain
    function void clear_receiver();
      for (int c = 0; c < 2; c++) begin
        for (int o = 0; o < NUM_ONUS; o++) begin
          track_value[c][o] = 0;
          track_valid[c][o] = 0;
          track_frame[c][o] = 0;
          zero_valid[c][o] = 0;
          zero_frame[c][o] = 0;
          mute_frame[c][o] = 0;
          stop_word[c][o] = 0;
          undecided_valid[c][o] = 0;
        end
      end
      arrivals.delete();
      arrival_keys.delete();
      quiet[0].delete();
      quiet[1].delete();
    endfunction

    // -------------------------------------------------------------------------
    // Host interface
    // -------------------------------------------------------------------------

    // Reserved bits read as 0, so they are not kept and never count as a table change.
    function void host_write(bit [15:0] address, bit [31:0] data);
      int channel;
      int index;
      int word;

      // Ignore the byte offset
      address[1:0] = 2'b00;

      // Decode tables
      if (address >= 16'h8000 && address < 16'hC000) begin
        index = int'(address - 16'h8000) >> 4;
        word = int'(address[3:2]);
        service_shadow[index][32*word+:32] = data;
        service_shadow[index].reserved3 = '0;
        service_shadow[index].reserved1 = '0;
        service_shadow[index].reserved0 = '0;
        return;
      end
      if (address >= 16'h1000 && address < 16'h1020) begin
        index = int'(address - 16'h1000) >> 3;
        word = int'(address[2]);
        profile_shadow[index][32*word+:32] = data;
        profile_shadow[index].reserved1 = '0;
        profile_shadow[index].reserved0 = '0;
        return;
      end
      if (address >= 16'h2000 && address < 16'h2400) begin
        index = int'(address - 16'h2000) >> 2;
        onu_shadow[index] = data[4:0];
        return;
      end

      // Take the channel from address bit 10, because each channel keeps its full-size window
      // of 0x400 bytes when the package has fewer periodic entries or ONUs
      if (address >= 16'h3000 && address < 16'h3800) begin
        channel = int'(address[10]);
        index = int'(address[9:3]);
        word = int'(address[2]);
        if (index >= int'(PERIODIC_ENTRIES)) return;
        periodic_shadow[channel][index][32*word+:32] = data;
        periodic_shadow[channel][index].reserved = '0;
        return;
      end
      if (address >= 16'h3800 && address < 16'h4000) begin
        channel = int'(address[10]);
        index   = int'(address[9:2]);
        if (index >= int'(NUM_ONUS)) return;
        queue_host_update(channel, index, data[EQD_W-1:0]);
        return;
      end

      // Decode registers
      case (address)
        16'h0008: host_config.enable = data[0];
        16'h0010: host_config.map_lead = data[3:0];
        16'h0014: host_config.map_deadline = data[16:0];
        16'h0018: host_config.drift_margin = data[2:0];
        16'h001C: host_config.quantum = data[15:0];
        16'h0020: host_config.round_limit = data[3:0];
        16'h0024: host_config.age_limit = data[7:0];
        16'h0028: host_config.filter_count = data[3:0];
        16'h002C: host_config.fronthaul_margin = data[15:0];
        16'h0030: begin
          host_config.report_interval = data[7:0];
          host_config.report_grant_words = data[31:16];
        end
        16'h0034: begin
          host_config.discovery_enable = data[0];
          host_config.discovery_period = data[15:8];
          host_config.max_deferral = data[18:16];
        end
        16'h0038: host_config.discovery_offset = data[15:0];
        16'h003C: queue_ranging(int'(data[8]), int'(data[7:0]));
        16'h0040: if (data[0]) commit_request();
        16'h0064: host_config.discovery_length = data[18:0];
        16'h0068: begin
          host_config.ranging_offset = data[15:0];
          host_config.ranging_length = data[31:16];
        end
        default:  ;
      endcase
    endfunction

    // -------------------------------------------------------------------------
    // Commit
    // -------------------------------------------------------------------------

    // Run the checks with E from NEXT_FRAME. A refusal is final at once, a pass waits for a tick.
    function void commit_request();
      commit_status_e status;
      commit_effective = next_frame_q + COMMIT_AHEAD;
      status = commit_check(commit_effective);
      if (status != COMMIT_OK) begin
        commit_status_q = status;
        note_event(EVT_COMMIT_REFUSED, status);
        return;
      end
      commit_state = COMMIT_CHECKED;
      commit_status_q = COMMIT_PENDING;
    endfunction

    // Take a commit as checked without running the checks, for benches that call the model alone
    function void commit_accepted();
      commit_effective = next_frame_q + COMMIT_AHEAD;
      commit_state = COMMIT_CHECKED;
      commit_status_q = COMMIT_PENDING;
    endfunction

    // Settle the commit at a tick, before the build. A tick that does not continue the frame
    // count swaps a checked or accepted commit at once.
    function void commit_tick(int unsigned frame, bit building, bit first);
      commit_status_e status;
      if (commit_state == COMMIT_IDLE) return;
      if (!building || first) begin
        commit_frame_q  = commit_effective;
        commit_status_q = COMMIT_OK;
        apply_commit();
        return;
      end
      if (commit_state == COMMIT_CHECKED) begin
        // A check run that straddled this tick reruns with the new E
        if (frame + COMMIT_AHEAD != commit_effective) begin
          commit_effective = frame + COMMIT_AHEAD;
          status = commit_check(commit_effective);
          if (status != COMMIT_OK) begin
            commit_state = COMMIT_IDLE;
            commit_status_q = status;
            note_event(EVT_COMMIT_REFUSED, status);
            return;
          end
        end
        commit_state = COMMIT_ACCEPTED;
        commit_status_q = COMMIT_OK;
        commit_frame_q = commit_effective;
        if (!active_config.discovery_enable && host_config.discovery_enable) begin
          committed_anchor = '{1, 1};
        end
        return;
      end
      if (frame == commit_effective) apply_commit();
    endfunction

    // True when the next tick swaps the banks, unless CONTROL changes before it
    function bit swaps_at_next_tick();
      case (commit_state)
        COMMIT_CHECKED: return !host_config.enable || !enabled_q || restart_pending;
        COMMIT_ACCEPTED:
        return !host_config.enable || restart_pending || next_frame_q == commit_effective;
        default: return 0;
      endcase
    endfunction

    // Shadowed tables and registers, and COMMIT, are locked from the request until the swap
    function bit commit_locked();
      return commit_state != COMMIT_IDLE;
    endfunction

    function bit write_refused_by_commit(bit [15:0] address);
      if (!commit_locked()) return 0;
      address[1:0] = 2'b00;
      if (address >= 16'h1000 && address < 16'h1020) return 1;
      if (address >= 16'h2000 && address < 16'h2400) return 1;
      if (address >= 16'h3000 && address < 16'h3800) return 1;
      if (address >= 16'h8000 && address < 16'hC000) return 1;
      return address inside {16'h0030, 16'h0034, 16'h0038, 16'h0040, 16'h0064, 16'h0068};
    endfunction

    // True while an accepted commit keeps frame E and later from the cooperative path
    function bit admission_closed(int unsigned frame);
      return committed_at(frame);
    endfunction

    // Profile head of an ONU in the shadow banks, with the active drift margin
    function int shadow_pre(int onu);
      profile_entry_t p;
      p = profile_shadow[onu_shadow[onu].profile];
      return margin() + int'(p.guard) + int'(p.preamble) + int'(p.delimiter);
    endfunction

    // Footprint of a periodic entry from word 0 of its frame, with the banks it belongs to
    function void entry_footprint(periodic_entry_t entry, bit shadow, output int first,
                                  output int stop);
      int pre;
      pre   = shadow ? shadow_pre(int'(entry.onu)) : onu_pre(int'(entry.onu));
      first = int'(entry.offset) - pre;
      stop  = int'(entry.offset) + int'(entry.length) + margin();
    endfunction

    // Footprint of a periodic entry as the commit checks take it, with the drift margin last
    // written and the profiles of the entry's own banks
    function void checked_footprint(periodic_entry_t entry, bit shadow, output int first,
                                    output int stop);
      profile_entry_t profile;
      profile = shadow ? profile_shadow[onu_shadow[entry.onu].profile] :
          profile_active[onu_active[entry.onu].profile];
      first = int'(entry.offset) - written_margin() - int'(profile.guard) -
          int'(profile.preamble) - int'(profile.delimiter);
      stop = int'(entry.offset) + int'(entry.length) + written_margin();
    endfunction

    // Two entries share a frame when their phases agree under the shorter period
    static function bit occur_together(periodic_entry_t a, periodic_entry_t b, int shift);
      int unsigned mask;
      mask = (1 << min2(int'(a.period_log2), int'(b.period_log2))) - 1;
      return ((int'(a.phase) + shift) & mask) == (int'(b.phase) & mask);
    endfunction

    // First failing check on the shadow banks for effective frame E, in the order of the spec
    function commit_status_e commit_check(int unsigned effective);
      periodic_entry_t a;
      periodic_entry_t b;
      service_entry_t  entry;
      profile_entry_t  profile;
      int a_first, a_stop, b_first, b_stop;
      int longest[NUM_QUEUES];
      int low[NUM_ONUS];
      int high[NUM_ONUS];
      bit seen_unused;

      // Check periodic order
      for (int c = 0; c < int'(num_channels); c++) begin
        seen_unused = 0;
        for (int e = 0; e < PERIODIC_ENTRIES; e++) begin
          a = periodic_shadow[c][e];
          if (a.kind == PERIODIC_UNUSED) begin
            seen_unused = 1;
            continue;
          end
          if (seen_unused) return COMMIT_PERIODIC_ORDER;
          if (e > 0 && periodic_shadow[c][e-1].offset > a.offset) return COMMIT_PERIODIC_ORDER;
        end
      end

      // Check periodic overlap within a frame and between consecutive frames
      for (int c = 0; c < int'(num_channels); c++) begin
        for (int i = 0; i < PERIODIC_ENTRIES; i++) begin
          a = periodic_shadow[c][i];
          if (a.kind == PERIODIC_UNUSED) continue;
          checked_footprint(a, 1, a_first, a_stop);
          for (int j = 0; j < PERIODIC_ENTRIES; j++) begin
            b = periodic_shadow[c][j];
            if (b.kind == PERIODIC_UNUSED) continue;
            checked_footprint(b, 1, b_first, b_stop);
            if (j > i && occur_together(a, b, 0) && a_first < b_stop && b_first < a_stop) begin
              return COMMIT_PERIODIC_OVERLAP;
            end

            // Move B one frame up, whether A runs past word 48,599 or B starts before word 0
            if (occur_together(
                    a, b, 1
                ) && a_stop > b_first + FRAME_WORDS && a_first < b_stop + FRAME_WORDS) begin
              return COMMIT_PERIODIC_OVERLAP;
            end
          end
        end
      end

      // Check new entries of E against old entries of E - 1
      if (!carried_tail_ok(effective)) return COMMIT_CARRIED_TAIL;

      // Check service rates
      for (int q = 0; q < NUM_QUEUES; q++) begin
        entry = service_shadow[q];
        if (!entry.valid) continue;
        if ((longint'(entry.fixed_rate) << RATE_FRAC_W) + longint'(entry.assured_rate) >
            longint'(entry.max_rate)) begin
          return COMMIT_SERVICE_RATE;
        end
      end

      // Check burst sizes against fixed entries and one frame of the maximum rate
      for (int q = 0; q < NUM_QUEUES; q++) longest[q] = 0;
      for (int c = 0; c < int'(num_channels); c++) begin
        for (int e = 0; e < PERIODIC_ENTRIES; e++) begin
          a = periodic_shadow[c][e];
          if (a.kind != PERIODIC_FIXED) continue;
          longest[a.queue] = max2(longest[a.queue], int'(a.length));
        end
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        entry = service_shadow[q];
        if (!entry.valid) continue;
        if (int'(entry.burst_size) < longest[q] ||
            (longint'(entry.burst_size) << RATE_FRAC_W) < longint'(entry.max_rate)) begin
          return COMMIT_SERVICE_BURST;
        end
      end

      // Check that each ONU holds one contiguous queue range
      for (int o = 0; o < NUM_ONUS; o++) begin
        low[o]  = -1;
        high[o] = -1;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        entry = service_shadow[q];
        if (!entry.valid) continue;
        if (low[entry.onu] < 0) low[entry.onu] = q;
        high[entry.onu] = q;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        entry = service_shadow[q];
        if (!entry.valid) continue;
        for (int o = 0; o < NUM_ONUS; o++) begin
          if (o != int'(entry.onu) && low[o] >= 0 && q > low[o] && q < high[o]) begin
            return COMMIT_ONU_RANGE;
          end
        end
      end

      // Check strobe offsets
      for (int p = 0; p < NUM_PROFILES; p++) begin
        profile = profile_shadow[p];
        a_stop  = int'(profile.guard) + int'(profile.preamble) + int'(profile.delimiter);
        if (int'(profile.rx_reset_offset) > a_stop || int'(profile.agc_reset_offset) > a_stop ||
            int'(profile.cdr_lock_offset) > a_stop) begin
          return COMMIT_PROFILE_OFFSET;
        end
      end

      if (!window_capacity_ok()) return COMMIT_WINDOW_CAPACITY;
      return COMMIT_OK;
    endfunction

    // Compare the shadow entries of E with the active entries of E - 1, from word 0 of E
    function bit carried_tail_ok(int unsigned effective);
      periodic_entry_t fresh;
      periodic_entry_t held;
      int fresh_first, fresh_stop, held_first, held_stop;
      for (int c = 0; c < int'(num_channels); c++) begin
        for (int i = 0; i < PERIODIC_ENTRIES; i++) begin
          fresh = periodic_shadow[c][i];
          if (fresh.kind == PERIODIC_UNUSED || !occurs(fresh, effective)) continue;
          checked_footprint(fresh, 1, fresh_first, fresh_stop);
          for (int j = 0; j < PERIODIC_ENTRIES; j++) begin
            held = periodic_active[c][j];
            if (held.kind == PERIODIC_UNUSED || !occurs(held, effective - 1)) continue;
            checked_footprint(held, 0, held_first, held_stop);
            if (fresh_first < held_stop - FRAME_WORDS && held_first - FRAME_WORDS < fresh_stop) begin
              return 0;
            end
          end
        end
      end
      return 1;
    endfunction

    // Swap the shadow banks into the active banks
    function void apply_commit();
      bit discovery_was_enabled;
      bit accepted;

      // Drop bookings on fronthaul entries the swap changes
      drop_changed_bookings();

      service_interval = shadow_interval();
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (service_shadow[q].valid && service_shadow[q] != service_active[q]) begin
          credit[q] = 0;
          allowance[q] = 0;
          fixed_credit[q] = int'(service_shadow[q].burst_size) << CAP_SHIFT;
        end
        service_active[q] = service_shadow[q];
        active_phase[q]   = shadow_phase[q];
      end
      for (int o = 0; o < NUM_ONUS; o++) onu_active[o] = onu_shadow[o];
      for (int p = 0; p < NUM_PROFILES; p++) profile_active[p] = profile_shadow[p];
      for (int c = 0; c < 2; c++) begin
        for (int e = 0; e < PERIODIC_ENTRIES; e++) periodic_active[c][e] = periodic_shadow[c][e];
      end

      // Take the shadowed registers, which swap with the tables
      accepted = commit_state == COMMIT_ACCEPTED;
      discovery_was_enabled = active_config.discovery_enable;
      active_config.discovery_enable = host_config.discovery_enable;
      active_config.discovery_period = host_config.discovery_period;
      active_config.max_deferral = host_config.max_deferral;
      active_config.discovery_offset = host_config.discovery_offset;
      active_config.discovery_length = host_config.discovery_length;
      active_config.ranging_offset = host_config.ranging_offset;
      active_config.ranging_length = host_config.ranging_length;
      active_config.report_interval = host_config.report_interval;
      active_config.report_grant_words = host_config.report_grant_words;
      // An accepted commit has planned its frames with the new registers since the build of
      // E - 16, so only an anchor it has not used yet carries over.
      if (accepted) begin
        for (int c = 0; c < 2; c++) discovery_anchor[c] |= committed_anchor[c];
      end else if (!discovery_was_enabled && active_config.discovery_enable) begin
        discovery_anchor = '{1, 1};
      end
      committed_anchor = '{0, 0};

      commit_state = COMMIT_IDLE;
      commit_swaps++;
      commit_swap_frame = rx_frame_q;
      note_event(EVT_COMMIT_DONE, 0);
    endfunction

    // Latch every register that is not shadowed
    function void latch_registers();
      config_t next;
      next = host_config;
      next.discovery_enable = active_config.discovery_enable;
      next.discovery_period = active_config.discovery_period;
      next.max_deferral = active_config.max_deferral;
      next.discovery_offset = active_config.discovery_offset;
      next.discovery_length = active_config.discovery_length;
      next.ranging_offset = active_config.ranging_offset;
      next.ranging_length = active_config.ranging_length;
      next.report_interval = active_config.report_interval;
      next.report_grant_words = active_config.report_grant_words;
      active_config = next;
    endfunction

    // -------------------------------------------------------------------------
    // Frame schedule
    // -------------------------------------------------------------------------

    function void frame_tick(int unsigned rx_frame);
      int unsigned frame;
      bit first;

      rx_frame_q   = rx_frame;
      tick_frame_q = rx_frame;
      close_quiet(longint'(rx_frame) * FRAME_WORDS);
      latch_registers();
      promote_updates(rx_frame);

      // Note a swap at a tick without a build, or at the first build after one
      if (!active_config.enable) begin
        if (commit_state != COMMIT_IDLE) swapped_unaccepted = 1;
        commit_tick(0, 0, 0);
        enabled_q = 0;
        return;
      end

      // Pick the frame to build. The model sees CONTROL only at ticks, so clearing and setting
      // enable between two ticks keeps the count.
      first = !enabled_q || restart_pending;
      if (first && commit_state != COMMIT_IDLE) swapped_unaccepted = 1;
      frame = first ? first_frame(rx_frame) : next_frame_q;
      commit_tick(frame, 1, first);

      // Forget the plans when the count restarts. The tick after a stop swaps a commit even when
      // its build keeps the count, but a kept count keeps the plans.
      if (!built_since_restart || frame != built_frame_q + 1) begin
        requeue_planned();
        forget_windows();
      end
      enabled_q = 1;
      restart_pending = 0;

      build(frame, rx_frame);
      next_frame_q = frame + 1;
      built_frame_q = frame;
      built_since_restart = 1;
      swapped_unaccepted = 0;
    endfunction

    // Start at R + L, or after the last frame built when that is at or after R + L, so that a
    // lowered lead never builds a frame twice. Frames compare in serial arithmetic. After a swap
    // without an acceptance, skip the frame after the last one built, whose carried tail was
    // placed against the old tables.
    function int unsigned first_frame(int unsigned rx_frame);
      int unsigned lead_frame;
      lead_frame = rx_frame + int'(active_config.map_lead);
      if (built_since_restart && swapped_unaccepted &&
          int'(built_frame_q + 1 - lead_frame) >= 0) begin
        return built_frame_q + 2;
      end
      if (built_since_restart && int'(built_frame_q - lead_frame) >= 0) return built_frame_q + 1;
      return lead_frame;
    endfunction

    function int unsigned last_built_frame();
      return built_frame_q;
    endfunction

    function void word_restart();
      longint unsigned keys[$];

      // Count every booked occurrence after the receiver frame as a deadline miss, open or sealed
      foreach (bookings[key]) keys.push_back(key);
      foreach (keys[i]) drop_booking(keys[i], EVT_DEADLINE_MISS);
      foreach (maps[key]) miss_sealed(maps[key]);

      // End the acceptance of a commit, which then swaps at the first tick as a checked one
      if (commit_state == COMMIT_ACCEPTED) commit_state = COMMIT_CHECKED;

      requeue_planned();
      clear_timeline();
      clear_receiver();
      clear_allocator();
      restart_pending = 1;
      built_since_restart = 0;
      snapshot_valid = 0;
      tick_frame_q = 0;
      note_event(EVT_TIMELINE_RESTART, 0);
    endfunction

    // Return the buckets, deficits and pointers of the allocator to fixed values, as a commit sets
    // a new entry. Refunds not yet netted stay for the first sweep of the new timeline.
    function void clear_allocator();
      for (int q = 0; q < NUM_QUEUES; q++) begin
        credit[q] = 0;
        allowance[q] = 0;
        fixed_credit[q] = int'(service_active[q].burst_size) << CAP_SHIFT;
        deficit[q] = 0;
      end
      assured_start = 0;
      round_start   = '{0, 0};
    endfunction

    // The word domain keeps running, so tracked residuals and loaded arrivals stay. The core holds
    // no snapshot until the next one crosses.
    function void core_reset();
      reset_all();
    endfunction

    // -------------------------------------------------------------------------
    // Build
    // -------------------------------------------------------------------------

    function void build(int unsigned frame, int unsigned rx_frame);
      elw_model_map built[2];
      elw_model_item_t items[2][$];
      elw_model_record_t sweep[2][$];

      // Planning
      for (int c = 0; c < int'(num_channels); c++) begin
        built[c] = new(c, frame);
        prune_windows(c, frame);
        plan_window(c, frame + BOOKING_HORIZON);
        take_updates(c, frame, rx_frame, built[c]);
      end

      form_demand(rx_frame);

      // Reserved lists and budgets
      for (int q = 0; q < NUM_QUEUES; q++) fixed_words[q] = 0;
      for (int c = 0; c < int'(num_channels); c++) begin
        reserve(c, frame, items[c]);
      end

      // Allocation
      for (int c = 0; c < 2; c++) begin
        for (int q = 0; q < NUM_QUEUES; q++) dynamic_words[c][q] = 0;
        for (int o = 0; o < NUM_ONUS; o++) onu_dynamic[c][o] = 0;
      end
      assured_pass(frame);
      rounds(TIER_NON_ASSURED, 0);
      rounds(TIER_BEST_EFFORT, 1);
      final_sweep(frame, sweep);

      // Placement
      build_refunds.delete();
      for (int c = 0; c < int'(num_channels); c++) begin
        place(c, items[c], sweep[c], built[c]);
        seal(c, frame, built[c]);
        tail_valid[c] = 1;
        tail_frame[c] = frame;
        tail_end[c]   = built[c].tail_end;
        store_map(built[c]);
      end
    endfunction

    function void store_map(elw_model_map built);
      longint unsigned key;
      key = map_key(built.channel, built.frame);

      // Forget an older build of the same frame, which a re-enable can cause
      foreach (map_keys[i]) begin
        if (map_keys[i] == key) begin
          map_keys.delete(i);
          break;
        end
      end
      maps[key] = built;
      map_keys.push_back(key);
      while (map_keys.size() > MAP_HISTORY * 2) begin
        maps.delete(map_keys[0]);
        void'(map_keys.pop_front());
      end
    endfunction

    // -------------------------------------------------------------------------
    // Quiet windows
    // -------------------------------------------------------------------------

    function void queue_ranging(int channel, int onu);
      elw_model_request_t request;
      if (channel >= int'(num_channels)) return;
      request.onu = onu;
      request.planned = 0;
      request.frame = 0;
      ranging_queue[channel].push_back(request);
    endfunction

    // Expect SLVERR for a RANGING write that names a missing channel or a full queue
    function bit ranging_refused(bit [31:0] data);
      int channel;
      channel = int'(data[8]);
      if (channel >= int'(num_channels)) return 1;
      return ranging_queue[channel].size() >= int'(RANGING_QUEUE_DEPTH);
    endfunction

    function int unsigned ranging_waiting(int channel);
      return ranging_queue[channel].size();
    endfunction

    // True when an accepted commit puts its banks in force at the frame
    function bit committed_at(int unsigned frame);
      return commit_state == COMMIT_ACCEPTED && frame_diff32(frame, commit_effective) >= 0;
    endfunction

    // Return whether a fronthaul occurrence of the channel meets the absolute range [first, stop),
    // with the committed banks when fresh is set
    function bit fronthaul_meets(int channel, longint first, longint stop, bit fresh);
      periodic_entry_t entry;
      longint base;
      longint head;
      longint tail;
      int unsigned low;
      int unsigned high;
      low  = max2(int'(first / FRAME_WORDS) - 1, 0);
      high = int'((stop - 1) / FRAME_WORDS) + 1;
      for (int unsigned g = low; g <= high; g++) begin
        for (int e = 0; e < PERIODIC_ENTRIES; e++) begin
          entry = fresh ? periodic_shadow[channel][e] : periodic_active[channel][e];
          if (entry.kind != PERIODIC_FRONTHAUL || !occurs(entry, g)) continue;
          base = longint'(g) * FRAME_WORDS + longint'(entry.offset);
          head = base - longint'(fresh ? shadow_pre(int'(entry.onu)) : onu_pre(int'(entry.onu)));
          tail = base + longint'(entry.length) + longint'(margin());
          if (head < stop && first < tail) return 1;
        end
      end
      return 0;
    endfunction

    // Plan at most one window opening in frame P of one channel. Offset and length are those
    // in force at P, which are the committed ones from E on.
    function void plan_window(int channel, int unsigned frame);
      elw_model_window_t window;
      config_t settings;
      bit anchor;
      int request;
      int period;

      // Take the registers and tables in force at P
      settings = committed_at(frame) ? host_config : active_config;
      anchor = discovery_anchor[channel] || (committed_at(frame) && committed_anchor[channel]);

      // Choose the candidate
      request = -1;
      window.discovery = settings.discovery_enable &&
          (anchor || frame_diff32(frame, discovery_next[channel]) >= 0);
      if (window.discovery) begin
        window.onu = 0;
        window.start = int'(settings.discovery_offset);
        window.length = int'(settings.discovery_length);
      end else begin
        foreach (ranging_queue[channel][i]) begin
          if (!ranging_queue[channel][i].planned) begin
            request = i;
            break;
          end
        end
        if (request < 0) return;
        window.onu = ranging_queue[channel][request].onu;
        window.start = int'(settings.ranging_offset);
        window.length = int'(settings.ranging_length);
      end
      if (window.length == 0) return;
      window.frame = frame;
      window.first_word = longint'(frame) * FRAME_WORDS + longint'(window.start);
      window.end_word = window.first_word + longint'(window.length);

      // Wait for the end of the last planned window
      if (last_window_valid[channel] && window.first_word < last_window_end[channel]) return;

      // Keep a directed window clear of the window before it, or of the one after it
      if (last_window_valid[channel] && (!window.discovery || last_window_directed[channel]) &&
          longint'(frame) < (last_window_end[channel] - 1) / FRAME_WORDS + WINDOW_SPACING) begin
        return;
      end

      // Defer one frame, or force at the maximum deferral
      if (fronthaul_meets(channel, window.first_word, window.end_word, committed_at(frame))) begin
        if (deferrals[channel] < int'(settings.max_deferral)) begin
          deferrals[channel]++;
          deferred_count[channel] = saturate16(deferred_count[channel] + 1);
          note_event(EVT_WINDOW_DEFERRED, channel);
          return;
        end
        forced_count[channel] = saturate16(forced_count[channel] + 1);
        note_event(EVT_WINDOW_FORCED, channel);
      end

      // Plan the window
      deferrals[channel] = 0;
      last_window_valid[channel] = 1;
      last_window_directed[channel] = !window.discovery;
      last_window_end[channel] = window.end_word;
      windows[channel].push_back(window);
      if (window.discovery) begin
        // A period of 0 is taken as 1, so discovery then falls in every frame.
        period = max2(int'(settings.discovery_period), 1);
        discovery_anchor[channel] = 0;
        committed_anchor[channel] = 0;
        discovery_next[channel] = frame + period;
      end else begin
        ranging_queue[channel][request].planned = 1;
        ranging_queue[channel][request].frame   = frame;
      end
    endfunction

    // Forget windows that ended before frame T - 2
    function void prune_windows(int channel, int unsigned frame);
      longint horizon;
      horizon = (longint'(frame) - 2) * FRAME_WORDS;
      while (windows[channel].size() > 0 && windows[channel][0].end_word < horizon) begin
        void'(windows[channel].pop_front());
      end
    endfunction

    function void planned_window(int channel, int unsigned frame, output window_t window);
      window = '0;
      foreach (windows[channel][i]) begin
        if (windows[channel][i].frame != frame) continue;
        window.valid = 1;
        window.discovery = windows[channel][i].discovery;
        window.onu = onu_t'(windows[channel][i].onu);
        window.start = word_t'(windows[channel][i].start);
        window.length = window_len_t'(windows[channel][i].length);
      end
    endfunction

    // Give the quiet slices of one frame: the tail of a window opened earlier and the slice of
    // the window that opens in the frame
    function void frame_slices(int channel, int unsigned frame, output frame_slices_t slices);
      longint first;
      longint stop;
      slices = '0;
      first  = longint'(frame) * FRAME_WORDS;
      stop   = first + FRAME_WORDS;
      foreach (windows[channel][i]) begin
        if (windows[channel][i].first_word < first && windows[channel][i].end_word > first) begin
          slices.tail_end = word_t'(min2(int'(windows[channel][i].end_word - first), FRAME_WORDS));
        end
        if (windows[channel][i].frame == frame) begin
          slices.open.valid = 1;
          slices.open.discovery = windows[channel][i].discovery;
          slices.open.onu = onu_t'(windows[channel][i].onu);
          slices.open.start = word_t'(windows[channel][i].start);
          slices.open.length = window_len_t'(windows[channel][i].length);
          slices.open_end = word_t'(min2(int'(windows[channel][i].end_word - first), FRAME_WORDS));
        end
      end
    endfunction

    function bit has_slice(int channel, int unsigned frame);
      frame_slices_t slices;
      frame_slices(channel, frame, slices);
      return slices.tail_end != 0 || slices.open.valid;
    endfunction

    // Return whether the absolute range [first, stop) meets a planned window of the channel,
    // which is the same as meeting a slice of every frame the range touches
    function bit meets_slice(int channel, longint first, longint stop);
      foreach (windows[channel][i]) begin
        if (windows[channel][i].first_word < stop && first < windows[channel][i].end_word) return 1;
      end
      return 0;
    endfunction

    // -------------------------------------------------------------------------
    // Equalization updates
    // -------------------------------------------------------------------------

    // A write that finds the channel's host writes at the queue depth is refused and changes
    // nothing
    function void queue_host_update(int channel, int onu, eqd_t value);
      elw_model_update_t update;
      if (channel >= int'(num_channels) || host_updates_queued(channel) >= EQD_QUEUE_DEPTH) return;
      update.channel = channel;
      update.onu = onu;
      update.eqd = value;
      update.ready_frame = 0;
      update.host = 1;
      updates_queued.push_back(update);
    endfunction

    // Count the host writes of a channel that no build has taken yet
    function int unsigned host_updates_queued(int channel);
      int unsigned count;
      count = 0;
      foreach (updates_queued[i]) begin
        if (updates_queued[i].channel == channel && updates_queued[i].host) count++;
      end
      return count;
    endfunction

    // Return whether a host write of an EqD entry is refused for a full queue
    function bit eqd_write_refused(bit [15:0] address);
      int channel;
      if (address < 16'h3800 || address >= 16'h4000) return 0;
      channel = int'(address[10]);
      return channel < int'(num_channels) && host_updates_queued(channel) >= EQD_QUEUE_DEPTH;
    endfunction

    // An update counts as waiting from the filter or host write until a build takes it, and
    // while it is held
    function bit update_waiting(int channel, int onu);
      if (wait_valid[channel] && wait_onu[channel] == onu) return 1;
      if (assured_hold_of(channel, onu)) return 1;
      foreach (updates_waiting[i]) begin
        if (updates_waiting[i].channel == channel && updates_waiting[i].onu == onu) return 1;
      end
      foreach (updates_queued[i]) begin
        if (updates_queued[i].channel == channel && updates_queued[i].onu == onu) return 1;
      end
      return 0;
    endfunction

    // Queue filter updates whose F + 2 tick has come, behind host writes already queued
    function void promote_updates(int unsigned rx_frame);
      elw_model_update_t waiting[$];
      waiting = updates_waiting;
      updates_waiting.delete();
      foreach (waiting[i]) begin
        if (frame_diff32(rx_frame, waiting[i].ready_frame) >= 0)
          updates_queued.push_back(waiting[i]);
        else updates_waiting.push_back(waiting[i]);
      end
    endfunction

    // No update is queued, waiting for its tick or held on any channel
    function bit eqd_settled();
      if (updates_queued.size() != 0 || updates_waiting.size() != 0) return 0;
      for (int c = 0; c < int'(num_channels); c++) begin
        if (wait_valid[c] || assured_holds[c].size() != 0) return 0;
      end
      return 1;
    endfunction

    function bit assured_hold_of(int channel, int onu);
      foreach (assured_holds[channel][i]) if (assured_holds[channel][i].onu == onu) return 1;
      return 0;
    endfunction

    // Mark the ONUs with a valid assured queue outside TIER_FRONTHAUL in phase in a frame
    function void assured_in_phase(int unsigned frame, output bit in_phase[NUM_ONUS]);
      service_entry_t entry;
      int unsigned mask;
      mask = service_interval - 1;
      for (int o = 0; o < NUM_ONUS; o++) in_phase[o] = 0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        entry = service_active[q];
        if (!entry.valid || entry.tier == TIER_FRONTHAUL || entry.assured_rate == 0) continue;
        if ((active_phase[q] & mask) == (frame & mask)) in_phase[entry.onu] = 1;
      end
    endfunction

    function bit has_fronthaul_entry(int channel, int onu);
      foreach (periodic_active[channel][e]) begin
        if (periodic_active[channel][e].kind == PERIODIC_FRONTHAUL &&
            int'(periodic_active[channel][e].onu) == onu)
          return 1;
      end
      return 0;
    endfunction

    // No booking exists while no fronthaul queue owes admitted words
    function bit fronthaul_idle();
      foreach (fh_outstanding[q]) if (fh_outstanding[q] != 0) return 0;
      return 1;
    endfunction

    // Put one update into the map of frame and block its ONU on a move past its guard
    function void take_update(int channel, int unsigned frame, elw_model_map built,
                              ref eqd_t current[NUM_ONUS], input int onu, input eqd_t value,
                              input bit holds);
      map_eqd_t record;
      int move;
      move = int'(value) - int'(current[onu]);
      if (move < 0) move = -move;
      if (move > int'(profile_active[onu_profile(onu)].guard)) blocked[channel][onu] = 1;

      // A retried large move of a fronthaul ONU holds it as well
      move = int'(value) - int'(eqd_table[channel][onu]);
      if (move < 0) move = -move;
      if (move > int'(profile_active[onu_profile(onu)].guard) && has_fronthaul_entry(channel, onu))
        holds = 1;
      current[onu] = value;
      if (holds) begin
        eqd_hold[channel][onu]   = 1;
        hold_frame[channel][onu] = longint'(frame);
      end

      record = '0;
      record.rec_type = MAP_EQD;
      record.onu = onu_t'(onu);
      record.eqd = value;
      record.effective_frame = frame;
      built.eqd.push_back(record);
      update_seen[channel][onu]  = 1;
      update_frame[channel][onu] = frame;
    endfunction

    // Take the retried updates, then a held update that is due, then the oldest eligible ones.
    // A large move of an ONU with a fronthaul entry holds the ONU at admission until its map
    // commits. It waits while bookings may exist, until a frame past every booking made before.
    function void take_updates(int channel, int unsigned frame, int unsigned rx_frame,
                               elw_model_map built);
      elw_model_update_t rest[$];
      eqd_t current[NUM_ONUS];
      bit holds[$];
      int taken;
      int move;
      int onu;
      bit stop;
      bit move_large;
      bit needs_hold;
      bit in_phase[NUM_ONUS];
      bit hold_open;
      elw_model_assured_hold_t held;

      assured_in_phase(frame, in_phase);
      hold_open = (service_interval == 1 || service_interval == 2 || service_interval == 4) &&
          !has_slice(channel, frame) && !has_slice(channel, frame + 2 * service_interval);
      for (int o = 0; o < NUM_ONUS; o++) begin
        assured_held[channel][o] = 0;
        blocked[channel][o] = 0;
        current[o] = eqd_table[channel][o];
        if (eqd_hold_clear[channel][o] && !(wait_valid[channel] && wait_onu[channel] == o))
          eqd_hold[channel][o] = 0;
        eqd_hold_clear[channel][o] = 0;
      end
      holds = retry_holds[channel];
      retry_holds[channel].delete();
      taken = 0;
      stop  = 0;

      // Retried updates lead the queue
      while (holds.size() > 0) begin
        int index;
        index = -1;
        foreach (updates_queued[i]) begin
          if (updates_queued[i].channel == channel) begin
            index = i;
            break;
          end
        end
        if (index < 0) break;
        take_update(channel, frame, built, current, updates_queued[index].onu,
                    updates_queued[index].eqd, holds.pop_front());
        updates_queued.delete(index);
        taken++;
      end

      if (wait_valid[channel] && frame_diff32(
              frame, wait_release[channel]
          ) >= 0 && taken < int'(MAX_EQD_PER_FRAME)) begin
        take_update(channel, frame, built, current, wait_onu[channel], wait_eqd[channel], 1);
        wait_valid[channel] = 0;
        taken++;
      end

      // Take the due updates of assured holds in the order held, as retried ones
      while (assured_holds[channel].size() > 0 && frame_diff32(
          frame, assured_holds[channel][0].due_frame
      ) >= 0 && taken < int'(MAX_EQD_PER_FRAME)) begin
        held = assured_holds[channel].pop_front();
        take_update(channel, frame, built, current, held.onu, held.eqd, held.holds);
        taken++;
      end

      foreach (updates_queued[i]) begin
        if (updates_queued[i].channel != channel || taken >= int'(MAX_EQD_PER_FRAME) || stop) begin
          rest.push_back(updates_queued[i]);
          continue;
        end
        onu  = updates_queued[i].onu;
        move = int'(updates_queued[i].eqd) - int'(eqd_table[channel][onu]);
        if (move < 0) move = -move;
        move_large = move > int'(profile_active[onu_profile(onu)].guard);
        needs_hold = move_large && has_fronthaul_entry(channel, onu);

        // Keep the queue order behind an update that must wait
        if ((wait_valid[channel] && wait_onu[channel] == onu) || assured_hold_of(
                channel, onu
            ) || (needs_hold &&
                  (eqd_hold[channel][onu] || (!fronthaul_idle() && wait_valid[channel])))) begin
          stop = 1;
          rest.push_back(updates_queued[i]);
          continue;
        end
        if (needs_hold) eqd_hold[channel][onu] = 1;
        if (needs_hold && !fronthaul_idle()) begin
          wait_valid[channel] = 1;
          wait_onu[channel] = onu;
          wait_eqd[channel] = updates_queued[i].eqd;
          wait_release[channel] = rx_frame + BOOKING_HORIZON + 1;
          hold_frame[channel][onu] = -1;
          continue;
        end

        // Keep a large move out of a service frame of the ONU's assured queues for k frames
        if (move_large && hold_open && in_phase[onu] && !blocked[channel][onu] &&
            assured_holds[channel].size() < int'(MAX_EQD_PER_FRAME)) begin
          held.onu = onu;
          held.eqd = updates_queued[i].eqd;
          held.due_frame = frame + service_interval;
          held.holds = needs_hold;
          assured_holds[channel].push_back(held);
          assured_held[channel][onu] = 1;
          if (needs_hold) hold_frame[channel][onu] = -1;
          continue;
        end
        take_update(channel, frame, built, current, onu, updates_queued[i].eqd, needs_hold);
        taken++;
      end
      updates_queued = rest;
    endfunction

    // -------------------------------------------------------------------------
    // Report ingest
    // -------------------------------------------------------------------------

    function void upstream_record(int unsigned ch, bit [63:0] data);
      report_rec_t report;
      arrival_rec_t arrival;
      int queue;
      bit known;
      longint words;

      report  = data;
      arrival = data;
      queue   = int'(report.queue);
      known   = service_active[queue].valid && onu_active[service_active[queue].onu].active;

      // Drop malformed, unknown and stale records
      if ((report.kind == UP_REPORT && report.reserved != '0) ||
          (arrival.kind == UP_ARRIVAL && arrival.status == ARRIVAL_INVALID)) begin
        drop_record(0);
        return;
      end
      if (!known) begin
        drop_record(1);
        return;
      end

      if (report.kind == UP_REPORT) begin
        // A distance of exactly 0x8000 frames counts as older.
        if (report_valid[queue] && frame_diff16(report.frame, report_frame[queue]) < 0) begin
          drop_record(2);
          return;
        end
        report_valid[queue] = 1;
        words = (longint'(report.backlog_bytes) + 7) >> 3;
        backlog[queue] = (words > BACKLOG_MAX) ? BACKLOG_MAX : int'(words);
        report_frame[queue] = report.frame;
        // A queue never granted counts as granted before any report.
        if (!grant_seen[queue] || frame_diff16(report.frame, last_grant[queue]) >= 0) begin
          in_flight[queue] = 0;
        end
        count(COUNT_REPORTS);
      end else begin
        in_flight[queue] = (in_flight[queue] > arrival.granted_words) ?
            in_flight[queue] - arrival.granted_words : 0;
        if (arrival.status == ARRIVAL_RECEIVED || arrival.status == ARRIVAL_RUNT) begin
          used_bytes[queue] += arrival.received_bytes;
        end
        count(COUNT_ARRIVALS);
      end
    endfunction

    function void count(int index);
      if (report_counters[index] < 64'hFFFF_FFFF) report_counters[index]++;
    endfunction

    function void drop_record(int reason);
      count(reason);
      note_event(EVT_REPORT_DROPPED, reason);
    endfunction

    // Age the backlog and clear overdue words in flight. Each distance is the stored frame less the
    // receiver frame, so a stored frame exactly 2^15 away counts as older and a later one never ages.
    function void form_demand(int unsigned rx_frame);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (in_flight[q] != 0 && grant_seen[q] && frame_diff16(last_grant[q], rx_frame) <= -2) begin
          report_counters[COUNT_LOST] += in_flight[q];
          if (report_counters[COUNT_LOST] > 64'hFFFF_FFFF)
            report_counters[COUNT_LOST] = 64'hFFFF_FFFF;
          note_event(EVT_INFLIGHT_LOST, q);
          in_flight[q] = 0;
        end
        if (!report_valid[q]) demand_words[q] = 0;
        else if (active_config.age_limit != 0 && frame_diff16(
                report_frame[q], rx_frame
            ) <= -int'(active_config.age_limit)) begin
          demand_words[q] = 0;
        end else begin
          demand_words[q] = (backlog[q] > in_flight[q]) ? backlog[q] - in_flight[q] : 0;
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Reserved list and budget
    // -------------------------------------------------------------------------

    // Reserved range [0, stop) that sends no record
    static function elw_model_item_t head_item(elw_model_item_e kind, int stop);
      return
      '{
          kind: kind,
          start: 0,
          stop: stop,
          queue: 0,
          onu: 0,
          offset: 0,
          length: 0,
          discovery: 0,
          entry: -1
      }
      ;
    endfunction

    function void reserve(int channel, int unsigned frame, output elw_model_item_t items[$]);
      frame_slices_t slices;
      frame_slices_t next_slices;
      periodic_entry_t entry;
      elw_model_item_t item;
      longint base;
      int head;
      int reserved_records;
      int gap_total;
      int pre;
      int first;
      int stop;
      bit next_banks;

      items.delete();
      base = longint'(frame) * FRAME_WORDS;

      // Carried tail of the previous build, whatever became of its map
      if (tail_valid[channel] && tail_frame[channel] == frame - 1 && tail_end[channel] > FRAME_WORDS) begin
        items.push_back(head_item(ITEM_TAIL, tail_end[channel] - FRAME_WORDS));
      end

      // Quiet slices of the frame. The slice of a window opening here becomes its record.
      frame_slices(channel, frame, slices);
      if (slices.tail_end != 0) items.push_back(head_item(ITEM_SLICE, int'(slices.tail_end)));
      if (slices.open.valid) begin
        item = '{
            kind: ITEM_WINDOW,
            start: int'(slices.open.start),
            stop: int'(slices.open_end),
            queue: 0,
            onu: int'(slices.open.onu),
            offset: int'(slices.open.start),
            length: int'(slices.open.length),
            discovery: slices.open.discovery,
            entry: -1
        };
        items.push_back(item);
      end

      // Periodic entries of the frame
      for (int e = 0; e < PERIODIC_ENTRIES; e++) begin
        entry = periodic_active[channel][e];
        if (entry.kind == PERIODIC_UNUSED || !occurs(entry, frame)) continue;
        pre = onu_pre(int'(entry.onu));
        item = '{
            kind: ITEM_FIXED,
            start: int'(entry.offset) - pre,
            stop: int'(entry.offset) + int'(entry.length) + margin(),
            queue: int'(entry.queue),
            onu: int'(entry.onu),
            offset: int'(entry.offset),
            length: int'(entry.length),
            discovery: 0,
            entry: e
        };
        // Fronthaul entries stay for inactive or blocked ONUs, since only fixed entries are named.
        if (entry.kind == PERIODIC_FIXED) begin
          if (!onu_on_channel(int'(entry.onu), channel)) continue;
          if (blocked[channel][entry.onu]) begin
            note_event(EVT_FIXED_DROPPED, entry.queue);
            continue;
          end
        end else begin
          item.kind = ITEM_FRONTHAUL;
        end

        // Suspend an occurrence whose footprint meets a slice of any frame it touches
        if (meets_slice(channel, base + item.start, base + item.stop)) begin
          suspended_count[channel] = saturate16(suspended_count[channel] + 1);
          note_event(EVT_ITEM_SUSPENDED, entry.queue, channel);
          continue;
        end
        if (entry.kind == PERIODIC_FIXED) fixed_words[entry.queue] += entry.length;
        items.push_back(item);
      end
      sort_items(items);

      // Build limit from the head items of the next frame, taken from the new banks when an
      // accepted commit swaps them at the next build
      head = MAX_SPAN;
      next_banks = commit_state == COMMIT_ACCEPTED && frame + 1 == commit_effective;
      frame_slices(channel, frame + 1, next_slices);
      if (next_slices.tail_end != 0) head = 0;
      if (next_slices.open.valid) head = 0;
      for (int e = 0; e < PERIODIC_ENTRIES; e++) begin
        entry = next_banks ? periodic_shadow[channel][e] : periodic_active[channel][e];
        if (entry.kind == PERIODIC_UNUSED || !occurs(entry, frame + 1)) continue;
        entry_footprint(entry, next_banks, first, stop);
        head = min2(head, first);
      end
      build_limit[channel] = FRAME_WORDS + min2(head, MAX_SPAN);

      // Budget
      find_gaps(items, build_limit[channel], budget_gaps[channel]);
      gap_total = 0;
      foreach (budget_gaps[channel][i]) begin
        gap_total += budget_gaps[channel][i].stop - budget_gaps[channel][i].start;
      end
      reserved_records = 0;
      foreach (items[i])
      if (items[i].kind != ITEM_TAIL && items[i].kind != ITEM_SLICE) reserved_records++;
      capacity[channel] = max2(gap_total - budget_gaps[channel].size() * overhead_max(), 0);
      slots[channel] = max2(MAX_GRANTS - reserved_records - (budget_gaps[channel].size() - 1), 0);
      budget_capacity[channel] = capacity[channel];
      budget_slots[channel] = slots[channel];
    endfunction

    // Sort by footprint start, keeping table order on ties
    static function void sort_items(ref elw_model_item_t items[$]);
      elw_model_item_t held;
      int j;
      for (int i = 1; i < items.size(); i++) begin
        held = items[i];
        j = i - 1;
        while (j >= 0 && items[j].start > held.start) begin
          items[j+1] = items[j];
          j--;
        end
        items[j+1] = held;
      end
    endfunction

    static function void find_gaps(elw_model_item_t items[$], int limit,
                                   output elw_model_gap_t gaps[$]);
      elw_model_gap_t gap;
      int cursor;
      gaps.delete();
      cursor = 0;
      foreach (items[i]) begin
        if (max2(items[i].start, 0) > cursor) begin
          gap.start = cursor;
          gap.stop  = min2(max2(items[i].start, 0), limit);
          if (gap.stop > gap.start) gaps.push_back(gap);
        end
        cursor = max2(cursor, items[i].stop);
      end
      if (limit > cursor) begin
        gap.start = cursor;
        gap.stop  = limit;
        gaps.push_back(gap);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Allocation
    // -------------------------------------------------------------------------

    function bit policy_allows(channel_policy_e policy, int channel);
      if (num_channels == 1) return channel == 0;
      case (policy)
        POLICY_CH0: return channel == 0;
        POLICY_CH1: return channel == 1;
        default: return 1;
      endcase
    endfunction

    function int home_channel(channel_policy_e policy);
      if (num_channels == 1) return 0;
      return (policy == POLICY_CH1 || policy == POLICY_BOTH_CH1) ? 1 : 0;
    endfunction

    function bit eligible(int queue, int channel);
      service_entry_t entry;
      entry = service_active[queue];
      return entry.valid && onu_on_channel(
          int'(entry.onu), channel
      ) && !blocked[channel][entry.onu] && policy_allows(
          entry.policy, channel
      );
    endfunction

    function bit eligible_any(int queue);
      for (int c = 0; c < int'(num_channels); c++) if (eligible(queue, c)) return 1;
      return 0;
    endfunction

    function int total_dynamic(int queue);
      return int'(dynamic_words[0][queue] + dynamic_words[1][queue]);
    endfunction

    function int grant_on(int channel, int queue, int want);
      int onu;
      int overhead;
      int cost;
      int words;
      onu = int'(service_active[queue].onu);
      overhead = onu_dynamic[channel][onu] ? 0 : onu_overhead(onu);
      cost = (dynamic_words[channel][queue] != 0) ? 0 : 1;
      if (slots[channel] < cost || capacity[channel] <= overhead) return 0;
      words = min2(want, capacity[channel] - overhead);
      capacity[channel] -= words + overhead;
      slots[channel] -= cost;
      dynamic_words[channel][queue] += words;
      onu_dynamic[channel][onu] = 1;
      return words;
    endfunction

    // Grant on the home channel, then spill the rest to the other
    function int grant(int queue, int want);
      service_entry_t entry;
      int home;
      int channel;
      int total;
      entry = service_active[queue];

      // A request of no words charges no overhead and no slot.
      if (want <= 0 || entry.tier == TIER_FRONTHAUL) return 0;
      home  = home_channel(entry.policy);
      total = 0;
      for (int i = 0; i < int'(num_channels); i++) begin
        channel = (home + i) % int'(num_channels);
        if (!eligible(queue, channel)) continue;
        total += grant_on(channel, queue, want - total);
        if (total == want) break;
      end
      return total;
    endfunction

    function int dynamic_demand(int queue);
      return max2(int'(demand_words[queue]) - int'(fixed_words[queue]), 0);
    endfunction

    // Cap of the general credit and the allowance
    function int bucket_cap(int queue);
      return min2(int'(service_interval) * int'(service_active[queue].burst_size), 16'hFFFF) <<
          CAP_SHIFT;
    endfunction

    // Number the phases of the shadow table modulo 8: assured queues upwards from 0 and the other
    // valid entries outside TIER_FRONTHAUL downwards from 7, each in index order
    function void number_shadow_phases();
      service_entry_t entry;
      int unsigned assured_rank;
      int unsigned other_rank;
      assured_rank = 0;
      other_rank   = 0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        entry = service_shadow[q];
        shadow_phase[q] = 0;
        if (!entry.valid || entry.tier == TIER_FRONTHAUL) continue;
        if (entry.assured_rate != 0) begin
          shadow_phase[q] = assured_rank % 8;
          assured_rank++;
        end else begin
          shadow_phase[q] = 7 - other_rank % 8;
          other_rank++;
        end
      end
    endfunction

    // Service interval of the shadow tables: the smallest k whose phases fit the records
    function int unsigned shadow_interval();
      service_entry_t entry;
      int phase_queues[8];
      int used;
      bit fits;
      number_shadow_phases();
      for (int k = 1; k < 8; k = 2 * k) begin
        fits = 1;
        for (int c = 0; c < int'(num_channels); c++) begin
          used = 0;
          for (int e = 0; e < PERIODIC_ENTRIES; e++) begin
            if (periodic_shadow[c][e].kind != PERIODIC_UNUSED) used++;
          end
          for (int p = 0; p < k; p++) phase_queues[p] = 0;
          for (int q = 0; q < NUM_QUEUES; q++) begin
            entry = service_shadow[q];
            if (!entry.valid || entry.tier == TIER_FRONTHAUL || !policy_allows(
                    entry.policy, c
                )) begin
              continue;
            end
            phase_queues[shadow_phase[q]%k]++;
          end
          for (int p = 0; p < k; p++) if (phase_queues[p] + 2 * used > MAX_GRANTS) fits = 0;
        end
        if (fits) return k;
      end
      return 8;
    endfunction

    // A queue is served in phase, and never in a frame with a slice on its home channel
    function bit served(int queue, int unsigned frame);
      int unsigned mask;
      mask = service_interval - 1;
      return (frame & mask) == (active_phase[queue] & mask) && !has_slice(
          home_channel(service_active[queue].policy), frame
      );
    endfunction

    // Count the coming services of a queue that fall under slices, up to the first that does not
    function int services_under_slices(int queue, int unsigned frame);
      int home;
      int count;
      home  = home_channel(service_active[queue].policy);
      count = 0;
      while (count < 8 / int'(service_interval) - 1 && has_slice(
          home, frame + (count + 1) * service_interval
      )) begin
        count++;
      end
      return count;
    endfunction

    function void assured_pass(int unsigned frame);
      service_entry_t entry;
      int queue;
      int cap;
      int whole_allowance;
      int ahead;
      int request;
      int words;
      bit pointer_moved;
      int unsigned next_pointer;

      pointer_moved = 0;
      next_pointer  = assured_start;
      for (int i = 0; i < NUM_QUEUES; i++) begin
        queue = (int'(assured_start) + i) % NUM_QUEUES;
        entry = service_active[queue];
        if (!entry.valid) begin
          credit_after_refill[queue] = 0;
          continue;
        end

        // Refill the bucket
        cap = int'(entry.burst_size) << CAP_SHIFT;
        credit[queue] = clamp(
            credit[queue] + int'(entry.max_rate) - (int'(entry.fixed_rate) << CAP_SHIFT),
            bucket_cap(
                queue)
        );
        fixed_credit[queue] =
            clamp(fixed_credit[queue] + (int'(entry.fixed_rate) << CAP_SHIFT), cap);
        allowance[queue] = clamp(allowance[queue] + int'(entry.assured_rate), bucket_cap(queue));
        credit_after_refill[queue] = credit[queue] >> CAP_SHIFT;
        if (!served(queue, frame)) continue;

        // Serve the services under the coming slices in advance, in whole words of each part
        whole_allowance = allowance[queue] >> CAP_SHIFT;
        ahead = services_under_slices(queue, frame);
        if (ahead == 0 && (assured_held[0][entry.onu] || assured_held[1][entry.onu])) ahead = 1;
        ahead   = (ahead * int'(service_interval) * int'(entry.assured_rate)) >> CAP_SHIFT;
        request = min2(dynamic_demand(queue), min2(whole_allowance + ahead, 16'hFFFF));

        // Raise to the poll words, with the poll age as a plain 32-bit frame distance
        if (active_config.report_interval != 0 && (!grant_seen[queue] || frame_diff32(
                frame, last_grant[queue]
            ) >= int'(active_config.report_interval))) begin
          request = max2(request, int'(active_config.report_grant_words));
        end
        request = min2(request, int'(credit_after_refill[queue]));
        if (request <= 0 || entry.tier == TIER_FRONTHAUL) continue;

        // Only a shortfall from capacity or slots moves the pointer, not an ineligible queue
        words = grant(queue, request);
        allowance[queue] -= min2(words, whole_allowance) << CAP_SHIFT;
        if (words < request && !pointer_moved && eligible_any(queue)) begin
          pointer_moved = 1;
          next_pointer  = queue;
        end
      end
      assured_start = next_pointer;
    endfunction

    function void rounds(tier_e tier, int index);
      service_entry_t entry;
      int queue;
      int remaining_demand;
      int remaining_credit;
      int want;
      int words;
      int round_words;
      int last_queue;

      last_queue = -1;
      for (int round = 0; round < int'(active_config.round_limit); round++) begin
        round_words = 0;
        for (int i = 0; i < NUM_QUEUES; i++) begin
          queue = (int'(round_start[index]) + i) % NUM_QUEUES;
          entry = service_active[queue];
          if (!entry.valid || entry.tier != tier) continue;
          // Fixed words draw on the fixed credit, so only dynamic grants reduce the credit here.
          remaining_demand = max2(dynamic_demand(queue) - total_dynamic(queue), 0);
          remaining_credit = max2(int'(credit_after_refill[queue]) - total_dynamic(queue), 0);
          if (remaining_demand == 0) begin
            deficit[queue] = 0;
            continue;
          end
          if (!eligible_any(queue) || remaining_credit == 0) continue;
          deficit[queue] = min2(
              int'(deficit[queue]) + int'(entry.weight) * int'(active_config.quantum), DEFICIT_MAX);
          want = min2(int'(deficit[queue]), min2(remaining_demand, remaining_credit));
          // The deficit loses the words granted, which capacity may cut below the request.
          words = grant(queue, want);
          deficit[queue] -= words;
          if (words > 0) begin
            round_words += words;
            last_queue = queue;
          end
        end
        if (round_words == 0) break;
      end
      if (last_queue >= 0) round_start[index] = (last_queue + 1) % NUM_QUEUES;
    endfunction

    function void final_sweep(int unsigned frame, output elw_model_record_t sweep[2][$]);
      elw_model_record_t record;
      int cap;
      int dynamic;
      int sealed;
      int refund;
      int added;

      sweep[0].delete();
      sweep[1].delete();
      for (int q = 0; q < NUM_QUEUES; q++) begin
        dynamic = total_dynamic(q);
        sealed = int'(fh_sealed[q]);
        refund = int'(refund_pool[q]);
        cap = int'(service_active[q].burst_size) << CAP_SHIFT;

        // Debit the bucket once, flooring and capping the net change
        credit[q] = clamp(credit[q] - ((dynamic + sealed) << CAP_SHIFT) + (refund << CAP_SHIFT),
                          bucket_cap(q));
        fixed_credit[q] = clamp(fixed_credit[q] - (int'(fixed_words[q]) << CAP_SHIFT), cap);
        allowance[q] = clamp(allowance[q] + (refund << CAP_SHIFT), bucket_cap(q));

        // Move the words in flight
        added = dynamic + int'(fixed_words[q]) + sealed;
        in_flight[q] = max2(int'(in_flight[q]) + added - refund, 0);

        // A build that adds dynamic, fixed or sealed fronthaul words sets the last grant frame.
        if (added > 0) begin
          grant_seen[q] = 1;
          last_grant[q] = frame;
        end
        last_dynamic[q] = dynamic;

        // Settle the sealed words and refresh the credit mirror, keeping the state before
        fh_mirror_swept[q] = fh_mirror[q];
        fh_outstanding_swept[q] = fh_outstanding[q];
        fh_outstanding[q] = (fh_outstanding[q] > fh_sealed[q]) ? fh_outstanding[q] - fh_sealed[q] : 0;
        fh_debited[q] = fh_outstanding_swept[q] - fh_outstanding[q];
        fh_sealed[q] = 0;
        fh_mirror[q] = credit[q] >> CAP_SHIFT;

        // Hand the dynamic words to placement
        for (int c = 0; c < int'(num_channels); c++) begin
          if (dynamic_words[c][q] == 0) continue;
          record.grant = '0;
          record.grant.rec_type = MAP_GRANT;
          record.grant.queue = queue_t'(q);
          record.grant.onu = service_active[q].onu;
          record.grant.length = len_t'(dynamic_words[c][q]);
          record.grant.profile = onu_active[service_active[q].onu].profile;
          record.kind = ITEM_DYNAMIC;
          record.entry = -1;
          sweep[c].push_back(record);
        end
        refund_pool[q] = 0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Placement
    // -------------------------------------------------------------------------

    function void refund(int queue, int words);
      elw_model_refund_t item;
      if (words <= 0) return;
      refund_pool[queue] += words;
      item.queue = queue;
      item.words = words;
      build_refunds.push_back(item);
      note_event(EVT_GRANT_REFUNDED, queue);
    endfunction

    function map_grant_t make_grant(int queue, int onu, int start, int length, bit first);
      map_grant_t record;
      record = '0;
      record.rec_type = MAP_GRANT;
      record.queue = queue_t'(queue);
      record.onu = onu_t'(onu);
      record.start_word = word_t'(start);
      record.length = len_t'(length);
      record.profile = profile_t'(onu_profile(onu));
      record.flags.first = first;
      return record;
    endfunction

    function void place(int channel, elw_model_item_t items[$], elw_model_record_t sweep[$],
                        elw_model_map built);
      elw_model_record_t placed[$];
      elw_model_record_t record;
      elw_model_gap_t gaps[$];
      int unsigned total[NUM_ONUS];
      bit appended[NUM_ONUS];
      int next_start;
      int position;
      int records;
      int limit;
      int gap;
      int cursor;
      int payload;
      int remaining;
      int fit;
      int taken;
      int onu;
      int tail;
      bit open;
      bit first;

      limit = build_limit[channel];
      for (int o = 0; o < NUM_ONUS; o++) begin
        total[o] = 0;
        appended[o] = 0;
      end
      foreach (sweep[i]) total[sweep[i].grant.onu] += sweep[i].grant.length;

      // Reserved records
      foreach (items[i]) begin
        if (items[i].kind == ITEM_TAIL || items[i].kind == ITEM_SLICE) continue;
        record.kind = items[i].kind;
        record.entry = items[i].entry;
        record.grant =
            make_grant(items[i].queue, items[i].onu, items[i].offset, items[i].length, 1);
        if (items[i].kind == ITEM_FIXED) record.grant.flags.fixed = 1;
        if (items[i].kind == ITEM_FRONTHAUL) record.grant.flags.fronthaul = 1;
        // A discovery window takes the profile of ONU 0, the ONU its record names.
        if (items[i].kind == ITEM_WINDOW) begin
          record.grant.queue = '0;
          record.grant.flags.ranging = 1;
          record.grant.flags.discovery = items[i].discovery;
          record.grant.length_high = 3'(items[i].length >> LEN_W);
        end
        placed.push_back(record);
      end
      records = placed.size();

      // Appends
      foreach (items[i]) begin
        if (items[i].kind != ITEM_FIXED) continue;
        onu = items[i].onu;
        if (appended[onu] || total[onu] == 0) continue;
        next_start = (i + 1 < items.size()) ? items[i+1].start : limit;
        if (next_start - items[i].stop < int'(total[onu])) continue;
        appended[onu] = 1;
        position = items[i].offset + items[i].length;
        foreach (sweep[k]) begin
          if (int'(sweep[k].grant.onu) != onu) continue;
          record = sweep[k];
          record.grant.start_word = word_t'(position);
          position += int'(sweep[k].grant.length);
          placed.push_back(record);
          records++;
        end
        items[i].stop += int'(total[onu]);
      end

      // Gap filling
      find_gaps(items, limit, gaps);
      gap = 0;
      cursor = (gaps.size() > 0) ? gaps[0].start : limit;
      tail = 0;
      for (int k = 0; k < sweep.size(); k++) begin
        onu = int'(sweep[k].grant.onu);
        if (appended[onu]) continue;
        open = (k > 0 && int'(sweep[k-1].grant.onu) == onu) ? open : 0;
        remaining = int'(sweep[k].grant.length);
        while (remaining > 0) begin
          if (!open) begin
            while (gap < gaps.size() && gaps[gap].stop - cursor < onu_overhead(
                onu
            ) + 1) begin
              gap++;
              if (gap < gaps.size()) cursor = gaps[gap].start;
            end
            if (gap >= gaps.size()) break;
            open = 1;
            first = 1;
            payload = cursor + onu_pre(onu);
          end
          // A record with no room left in the gap moves on whole, so no empty record is sent.
          fit = gaps[gap].stop - margin() - payload;
          if (fit <= 0) begin
            open = 0;
            tail = max2(tail, gaps[gap].stop);
            gap++;
            if (gap < gaps.size()) cursor = gaps[gap].start;
            continue;
          end
          // Unbooked fronthaul placeholders count toward the record limit.
          if (records >= int'(MAX_GRANTS)) break;
          taken = min2(remaining, fit);
          record = sweep[k];
          record.grant.start_word = word_t'(payload);
          record.grant.length = len_t'(taken);
          record.grant.flags.first = first;
          placed.push_back(record);
          records++;
          first = 0;
          payload += taken;
          remaining -= taken;
          if (remaining > 0) begin
            open = 0;
            tail = max2(tail, gaps[gap].stop);
            gap++;
            if (gap < gaps.size()) cursor = gaps[gap].start;
          end
        end
        refund(int'(sweep[k].grant.queue), remaining);

        // Close the burst after the ONU's last record
        if (open && (k + 1 == sweep.size() || int'(sweep[k+1].grant.onu) != onu)) begin
          open   = 0;
          cursor = payload + margin();
          tail   = max2(tail, cursor);
        end
      end

      // Merge by start word
      foreach (items[i]) tail = max2(tail, items[i].stop);
      built.tail_end = tail;
      for (int i = 1; i < placed.size(); i++) begin
        record   = placed[i];
        position = i - 1;
        while (position >= 0 && placed[position].grant.start_word > record.grant.start_word) begin
          placed[position+1] = placed[position];
          position--;
        end
        placed[position+1] = record;
      end
      built.records = placed;
    endfunction

    // -------------------------------------------------------------------------
    // Map emission and replay
    // -------------------------------------------------------------------------

    function bit has_map(int unsigned ch, int unsigned frame);
      return maps.exists(map_key(ch, frame));
    endfunction

    // Return the grant records as sent
    function void sent_grants(elw_model_map built, bit fallback, output map_grant_t grants[$]);
      grants.delete();
      foreach (built.records[i]) begin
        if (built.records[i].kind == ITEM_FRONTHAUL && built.records[i].grant.length == 0) continue;
        if (fallback && built.records[i].kind != ITEM_FIXED) continue;
        grants.push_back(built.records[i].grant);
      end
    endfunction

    function void emit(int unsigned ch, int unsigned frame, bit fallback,
                       output bit [63:0] records[$]);
      elw_model_map built;
      map_header_t  header;
      map_grant_t   grants [$];
      records.delete();
      if (!has_map(ch, frame)) return;
      built = maps[map_key(ch, frame)];
      sent_grants(built, fallback, grants);
      header = '0;
      header.rec_type = MAP_HEADER;
      header.kind = fallback ? MAP_FALLBACK : MAP_NORMAL;
      header.count = 11'(built.eqd.size() + grants.size());
      header.frame = frame;
      records.push_back(header);
      foreach (built.eqd[i]) records.push_back(built.eqd[i]);
      foreach (grants[i]) records.push_back(grants[i]);
    endfunction

    function void get_map(int unsigned ch, int unsigned frame, output bit [63:0] records[$]);
      emit(ch, frame, 0, records);
    endfunction

    function void get_fallback(int unsigned ch, int unsigned frame, output bit [63:0] records[$]);
      emit(ch, frame, 1, records);
    endfunction

    function void get_abort(int unsigned frame, output bit [63:0] record);
      map_abort_t abort_record;
      abort_record = '0;
      abort_record.rec_type = MAP_ABORT;
      abort_record.frame = frame;
      record = abort_record;
    endfunction

    // Group the sent records into bursts and windows
    function void replay_list(elw_model_map built, bit fallback, output elw_expected_t list[$]);
      map_grant_t grants[$];
      elw_expected_t item;
      profile_entry_t profile;
      int start;
      int last;
      list.delete();
      sent_grants(built, fallback, grants);
      foreach (grants[i]) begin
        if (!grants[i].flags.first) begin
          last = list.size() - 1;
          if (last >= 0) list[last].length += grants[i].length;
          continue;
        end
        // Give a start past the frame end in the next frame, keeping the map frame
        start = int'(grants[i].start_word);
        item.map_frame = built.frame;
        item.frame = built.frame + ((start >= FRAME_WORDS) ? 1 : 0);
        item.word = (start >= FRAME_WORDS) ? start - FRAME_WORDS : start;
        item.onu = grants[i].onu;
        item.window = grants[i].flags.ranging;
        item.length = int'({grants[i].length_high, grants[i].length});
        item.deactivated = !grants[i].flags.ranging && !onu_active[grants[i].onu].active;
        profile = profile_active[onu_profile(int'(grants[i].onu))];
        // Windows drive no strobes, so they carry zero offsets.
        item.rx_reset_offset = item.window ? 0 : profile.rx_reset_offset;
        item.agc_reset_offset = item.window ? 0 : profile.agc_reset_offset;
        item.cdr_lock_offset = item.window ? 0 : profile.cdr_lock_offset;
        list.push_back(item);
      end
    endfunction

    // Before its outcome is known, a map is predicted as committed normally
    function void get_expected(int unsigned ch, int unsigned frame, output elw_expected_t list[$]);
      elw_model_map built;
      list.delete();
      if (!has_map(ch, frame)) return;
      built = maps[map_key(ch, frame)];
      if (built.outcome == 2) return;
      replay_list(built, built.outcome == 1, list);
    endfunction

    // Report the outcome of frame T before the tick that builds T + 1, so its refunds are netted in
    // that build's sweep. Quiet windows are neither refunded nor counted as granted bytes. A booked
    // fronthaul record that is not delivered counts one deadline miss, however many requests share it.
    function void map_outcome(int unsigned ch, int unsigned frame, int unsigned outcome);
      elw_model_map built;
      map_grant_t grants[$];
      map_grant_t kept[$];
      elw_model_arrival_t arrival;
      elw_model_update_t update;
      longint unsigned key;
      int unsigned start;
      int last;

      if (!has_map(ch, frame)) return;
      built = maps[map_key(ch, frame)];
      if (built.outcome >= 0) return;
      built.outcome = int'(outcome);
      sent_grants(built, 0, grants);
      sent_grants(built, outcome == 1, kept);
      settle_requests(int'(ch), frame, outcome == 0);

      if (outcome == 2) begin
        if (built.tracking_applied) undo_tracking(built);
        if (built.table_written) unwrite_table(built);

        // Queue the updates again ahead of every other, keeping their map order and holds
        retry_holds[ch].delete();
        foreach (built.eqd[i]) begin
          retry_holds[ch].push_back(
              eqd_hold[ch][built.eqd[i].onu] &&
                                    hold_frame[ch][built.eqd[i].onu] == longint'(frame));
        end
        for (int i = built.eqd.size() - 1; i >= 0; i--) begin
          update.channel = int'(ch);
          update.onu = int'(built.eqd[i].onu);
          update.eqd = built.eqd[i].eqd;
          update.ready_frame = 0;
          update.host = 0;
          updates_queued.push_front(update);
        end

        // Refund every grant and lose the bookings
        foreach (grants[i]) begin
          if (grants[i].flags.ranging) continue;
          refund_pool[grants[i].queue] += grants[i].length;
          if (grants[i].flags.fronthaul) begin
            miss_booking(grants[i].queue, EVT_DEADLINE_MISS);
            note_event(EVT_BOOKING_LOST, grants[i].queue);
          end
        end
        note_event(EVT_MAP_LOST, ch);
        return;
      end

      // Refund the records a fallback drops
      if (outcome == 1) begin
        foreach (grants[i]) begin
          if (grants[i].flags.ranging || grants[i].flags.fixed) continue;
          refund_pool[grants[i].queue] += grants[i].length;
          if (grants[i].flags.fronthaul) begin
            miss_booking(grants[i].queue, EVT_DEADLINE_MISS);
            note_event(EVT_BOOKING_LOST, grants[i].queue);
          end
        end
        if (!built.fallback_noted) note_event(EVT_MAP_FALLBACK, ch);
      end

      // Write the EqD table and commit the tracking unless the commit was seen at the port. The
      // holds of the map's updates end at the next build.
      if (!built.table_written) write_table(built);
      foreach (built.eqd[i]) begin
        if (eqd_hold[ch][built.eqd[i].onu] && hold_frame[ch][built.eqd[i].onu] == longint'(frame))
          eqd_hold_clear[ch][built.eqd[i].onu] = 1;
      end
      if (!built.tracking_applied) apply_tracking(built, -EQD_NOTICE_WORDS);
      built.tracking_saved.delete();
      built.muted.delete();

      // Count granted bytes
      foreach (kept[i]) begin
        if (!kept[i].flags.ranging) granted_bytes[kept[i].queue] += 64'(kept[i].length) * 8;
      end

      // Load the expected arrivals of the channel and frame
      key = map_key(ch, frame);
      if (!arrivals.exists(key)) arrival_keys.push_back(key);
      foreach (kept[i]) begin
        if (!kept[i].flags.first) begin
          last = arrivals[key].size() - 1;
          arrivals[key][last].length += kept[i].length;
          continue;
        end
        if (kept[i].flags.ranging) begin
          open_quiet(int'(ch), frame, kept[i]);
          continue;
        end
        start = kept[i].start_word;
        arrival.channel = int'(ch);
        arrival.map_frame = frame;
        arrival.start = int'(start);
        arrival.length = int'(kept[i].length);
        arrival.onu = int'(kept[i].onu);
        arrival.window = kept[i].flags.ranging;
        arrival.matched = 0;
        arrivals[key].push_back(arrival);
      end
      while (arrival_keys.size() > MAP_HISTORY) begin
        arrivals.delete(arrival_keys[0]);
        void'(arrival_keys.pop_front());
      end
    endfunction

    // Commit a map, normal or fallback, when its tlast beat is accepted in absolute word clock
    // cycle word. The commit writes the EqD table with one EVT_EQD_UPDATE per record, after the
    // EVT_MAP_FALLBACK of a fallback, and applies the records to residual tracking. Its events
    // carry cycle, the simulation time of its core cycle. The outcome at the next tick settles
    // the rest of the commit.
    function void map_committed(int unsigned ch, int unsigned frame, longint word, bit fallback = 0,
                                longint cycle = -1);
      elw_model_map built;
      if (!has_map(ch, frame)) return;
      built = maps[map_key(ch, frame)];
      if (built.outcome >= 0 || built.tracking_applied) return;
      event_cycle   = cycle;
      event_channel = int'(ch);
      if (fallback && !built.fallback_noted) begin
        note_event(EVT_MAP_FALLBACK, ch);
        built.fallback_noted = 1;
      end
      write_table(built);
      event_cycle   = -1;
      event_channel = 0;
      apply_tracking(built, word);
    endfunction

    // An abort after the tlast beat means the map was not committed after all
    function void map_aborted(int unsigned ch, int unsigned frame);
      elw_model_map built;
      if (!has_map(ch, frame)) return;
      built = maps[map_key(ch, frame)];
      if (built.outcome >= 0 || !built.tracking_applied) return;
      undo_tracking(built);
      unwrite_table(built);
      if (built.fallback_noted) begin
        drop_event(EVT_MAP_FALLBACK, ch);
        built.fallback_noted = 0;
      end
    endfunction

    // Write a committed map's EqD records to the table in record order
    function void write_table(elw_model_map built);
      int onu;
      built.table_saved.delete();
      foreach (built.eqd[i]) begin
        onu = int'(built.eqd[i].onu);
        built.table_saved.push_back(eqd_table[built.channel][onu]);
        eqd_table[built.channel][onu] = built.eqd[i].eqd;
        note_event(EVT_EQD_UPDATE, onu);
      end
      built.table_written = 1;
    endfunction

    // Restore the table and take back the events of a map that did not commit
    function void unwrite_table(elw_model_map built);
      for (int i = built.eqd.size() - 1; i >= 0; i--) begin
        eqd_table[built.channel][int'(built.eqd[i].onu)] = built.table_saved[i];
        drop_event(EVT_EQD_UPDATE, int'(built.eqd[i].onu));
      end
      built.table_saved.delete();
      built.table_written = 0;
    endfunction

    // Give each EqD record's ONU a zero residual from the effective frame and stop matches of
    // earlier maps from changing it. A second notice before any burst of the first one's maps has
    // matched keeps the zero residual from the earlier effective frame.
    function void apply_tracking(elw_model_map built, longint word);
      elw_model_tracking_t saved;
      int ch;
      int onu;
      ch = built.channel;
      built.tracking_saved.delete();
      built.muted.delete();
      foreach (built.eqd[i]) begin
        onu = int'(built.eqd[i].onu);
        saved.onu = onu;
        saved.zero_valid = zero_valid[ch][onu];
        saved.zero_frame = zero_frame[ch][onu];
        saved.mute_frame = mute_frame[ch][onu];
        saved.stop_word = stop_word[ch][onu];
        built.tracking_saved.push_back(saved);
        if (!zero_valid[ch][onu] || (track_valid[ch][onu] && frame_diff32(
                track_frame[ch][onu], zero_frame[ch][onu]
            ) >= 0)) begin
          zero_frame[ch][onu] = built.frame;
        end
        zero_valid[ch][onu] = 1;
        mute_frame[ch][onu] = built.frame;
        stop_word[ch][onu]  = word;
      end
      built.tracking_applied = 1;
    endfunction

    // Restore the tracking of an uncommitted map and let the matches it kept out change the
    // residual after all
    function void undo_tracking(elw_model_map built);
      elw_model_tracking_t saved;
      elw_model_muted_t match;
      int ch;
      ch = built.channel;
      for (int i = built.tracking_saved.size() - 1; i >= 0; i--) begin
        saved = built.tracking_saved[i];
        zero_valid[ch][saved.onu] = saved.zero_valid;
        zero_frame[ch][saved.onu] = saved.zero_frame;
        mute_frame[ch][saved.onu] = saved.mute_frame;
        stop_word[ch][saved.onu] = saved.stop_word;
      end
      foreach (built.muted[i]) begin
        match = built.muted[i];
        if (!tracking_stopped(ch, match.onu, match.map_frame)) begin
          track(ch, match.onu, match.value, match.map_frame);
        end
      end
      built.tracking_saved.delete();
      built.muted.delete();
      built.tracking_applied = 0;
    endfunction

    // A committed EqD update of an ONU stops matches of bursts of earlier maps
    function bit tracking_stopped(int ch, int onu, int unsigned map_frame);
      return zero_valid[ch][onu] && frame_diff32(map_frame, mute_frame[ch][onu]) < 0;
    endfunction

    function void track(int ch, int onu, int value, int unsigned map_frame);
      track_value[ch][onu] = value;
      track_valid[ch][onu] = 1;
      track_frame[ch][onu] = map_frame;
      undecided_valid[ch][onu] = 0;
    endfunction

    // Residual of a burst of a map if the undecided match of its ONU did change the tracked
    // residual. Returns 0 when no such match is pending or both residuals agree.
    function bit residual_other(int unsigned ch, int unsigned onu, int unsigned map_frame,
                                output int other);
      other = residual_at(ch, onu, map_frame);
      if (!undecided_valid[ch][onu]) return 0;
      other =
          residual_from(ch, onu, map_frame, 1, undecided_value[ch][onu], undecided_frame[ch][onu]);
      return other != residual_at(ch, onu, map_frame);
    endfunction

    // Settle the undecided match of an ONU by the strobes the receiver saw
    function void settle_undecided(int unsigned ch, int unsigned onu, bit taken);
      if (!undecided_valid[ch][onu]) return;
      if (taken) begin
        notice_taken++;
        track(ch, onu, undecided_value[ch][onu], undecided_frame[ch][onu]);
      end
      undecided_valid[ch][onu] = 0;
    endfunction

    // A normal commit of P removes the requests planned into it, anything else returns them.
    function void settle_requests(int channel, int unsigned frame, bit normal);
      elw_model_request_t kept[$];
      foreach (ranging_queue[channel][i]) begin
        if (ranging_queue[channel][i].planned && ranging_queue[channel][i].frame == frame) begin
          if (normal) continue;
          ranging_queue[channel][i].planned = 0;
          note_event(EVT_RANGING_REQUEUED, ranging_queue[channel][i].onu);
        end
        kept.push_back(ranging_queue[channel][i]);
      end
      ranging_queue[channel] = kept;
    endfunction

    // -------------------------------------------------------------------------
    // Receiver matching and drift filter
    // -------------------------------------------------------------------------

    function void open_quiet(int channel, int unsigned frame, map_grant_t grant);
      elw_model_quiet_t window;
      window.onu = int'(grant.onu);
      window.first_word = longint'(frame) * FRAME_WORDS + longint'(grant.start_word);
      window.end_word = window.first_word + longint'({grant.length_high, grant.length});
      window.pulsed = 0;
      quiet[channel].push_back(window);
    endfunction

    // Report silence for every window that ended before the given absolute word
    function void close_quiet(longint now);
      elw_model_quiet_t open[$];
      for (int c = 0; c < 2; c++) begin
        open = {};
        foreach (quiet[c][i]) begin
          if (quiet[c][i].end_word > now) open.push_back(quiet[c][i]);
          else if (!quiet[c][i].pulsed) note_event(EVT_RANGING_SILENT, quiet[c][i].onu, c << 19);
        end
        quiet[c] = open;
      end
    endfunction

    // Measure a pulse inside a quiet window from the window start
    function bit quiet_pulse(int channel, longint pulse);
      foreach (quiet[channel][i]) begin
        if (pulse < quiet[channel][i].first_word || pulse >= quiet[channel][i].end_word) continue;
        quiet[channel][i].pulsed = 1;
        note_event(EVT_RANGING_RESULT, quiet[channel][i].onu,
                   (channel << 19) | int'(pulse - quiet[channel][i].first_word));
        return 1;
      end
      return 0;
    endfunction

    function int residual_at(int unsigned ch, int unsigned onu, int unsigned map_frame);
      return residual_from(ch, onu, map_frame, track_valid[ch][onu], track_value[ch][onu],
                           track_frame[ch][onu]);
    endfunction

    function int residual_from(int unsigned ch, int unsigned onu, int unsigned map_frame, bit valid,
                               int value, int unsigned frame);
      if (zero_valid[ch][onu] && frame_diff32(
              map_frame, zero_frame[ch][onu]
          ) >= 0 && !(valid && frame_diff32(
              frame, zero_frame[ch][onu]
          ) >= 0)) begin
        return 0;
      end
      return valid ? value : 0;
    endfunction

    // The map frame is taken as the latest receiver frame the model has seen. A burst that starts
    // in the frame after its map needs residual_at with the map frame of its expected arrival.
    function int residual(int unsigned ch, int unsigned onu);
      return residual_at(ch, onu, rx_frame_q);
    endfunction

    // Only bursts of the pulse's frame and its neighbours can lie within two words of it
    function void delimiter(int unsigned ch, int unsigned frame, int unsigned word);
      elw_model_arrival_t arrival;
      longint unsigned key;
      longint pulse;
      longint expected;
      longint base;
      elw_model_map muting;
      elw_model_muted_t kept;
      int value;
      int onu;

      pulse = longint'(frame) * FRAME_WORDS + longint'(word);
      if (frame_diff32(frame, rx_frame_q) > 0) rx_frame_q = frame;
      for (int delta = -1; delta <= 1; delta++) begin
        key = map_key(ch, frame + delta);
        if (!arrivals.exists(key)) continue;
        foreach (arrivals[key][i]) begin
          arrival = arrivals[key][i];
          if (arrival.window || arrival.matched) continue;
          onu = arrival.onu;
          base = longint'(arrival.map_frame) * FRAME_WORDS + longint'(arrival.start);
          expected = base + residual_at(ch, onu, arrival.map_frame);
          if (pulse < expected - 2 || pulse > expected + 2) continue;
          arrivals[key][i].matched = 1;
          value = int'(pulse - base);

          // Track the residual unless a committed EqD update has passed this burst. A match in the
          // words after the commit may count or not, so keep it for the receiver to settle. Keep
          // also a match that a commit not yet settled stops, in case an abort follows.
          if (!tracking_stopped(ch, onu, arrival.map_frame)) begin
            track(ch, onu, value, arrival.map_frame);
          end else begin
            if (pulse < stop_word[ch][onu] + EQD_NOTICE_WORDS) begin
              notice_matches++;
              undecided_valid[ch][onu] = 1;
              undecided_value[ch][onu] = value;
              undecided_frame[ch][onu] = arrival.map_frame;
            end
            if (has_map(ch, mute_frame[ch][onu])) begin
              muting = maps[map_key(ch, mute_frame[ch][onu])];
              kept.onu = onu;
              kept.value = value;
              kept.map_frame = arrival.map_frame;
              if (muting.outcome < 0) muting.muted.push_back(kept);
            end
          end

          // Feed the filter unless an update of the ONU waits or the burst precedes the latest one.
          // The current EqD is the committed one, since a residual that reaches the filter comes
          // from a map at or after the latest update's commit.
          if (update_waiting(int'(ch), onu)) return;
          if (update_seen[ch][onu] && frame_diff32(
                  arrival.map_frame, update_frame[ch][onu]
              ) < 0) begin
            return;
          end
          filter(ch, onu, value, arrival.map_frame);
          return;
        end
      end
      void'(quiet_pulse(int'(ch), pulse));
    endfunction

    // The F + 2 rule counts from the map frame of the burst that completes the count.
    function void filter(int unsigned ch, int onu, int value, int unsigned map_frame);
      elw_model_update_t update;
      int target;
      if (value == 0) filter_count[ch][onu] = 0;
      else if (value == filter_previous[ch][onu]) filter_count[ch][onu]++;
      else filter_count[ch][onu] = 1;
      filter_previous[ch][onu] = value;
      if (value == 0 || filter_count[ch][onu] < active_config.filter_count) return;

      // Floor the new EqD at 0. Above the 18-bit field it wraps, which the text leaves open.
      target = max2(int'(eqd_table[ch][onu]) - value, 0);
      update.channel = int'(ch);
      update.onu = onu;
      update.eqd = eqd_t'(target);
      update.ready_frame = map_frame + 2;
      update.host = 0;
      updates_waiting.push_back(update);
      filter_count[ch][onu] = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Cooperative path
    // -------------------------------------------------------------------------

    static function longint unsigned booking_key(int channel, int unsigned frame, int entry);
      return (longint'(channel) << 40) | (longint'(frame) << 8) | longint'(entry);
    endfunction

    static function int key_channel(longint unsigned key);
      return int'(key >> 40);
    endfunction

    static function int unsigned key_frame(longint unsigned key);
      return int'((key >> 8) & 64'hFFFF_FFFF);
    endfunction

    static function int key_entry(longint unsigned key);
      return int'(key & 64'hFF);
    endfunction

    function void time_snapshot(bit valid, int unsigned step_count, int unsigned frame,
                                int unsigned word, longint unsigned seconds,
                                int unsigned nanoseconds, int trim);
      snapshot_valid = valid;
      snapshot_step = step_count;
      snapshot_frame = frame;
      snapshot_word = word;
      snapshot_seconds = seconds;
      snapshot_nanoseconds = nanoseconds;
      snapshot_trim = trim;
    endfunction

    // The testbench holds this high while a load, step or slew is crossing to the core
    function void step_crossing(bit crossing);
      step_pending = crossing;
    endfunction

    function bit fronthaul_queue(int queue);
      for (int c = 0; c < int'(num_channels); c++) begin
        for (int e = 0; e < PERIODIC_ENTRIES; e++) begin
          if (periodic_active[c][e].kind == PERIODIC_FRONTHAUL &&
              int'(periodic_active[c][e].queue) == queue) begin
            return 1;
          end
        end
      end
      return 0;
    endfunction

    function void miss_booking(int queue, event_type_e kind);
      deadline_misses[queue]++;
      note_event(kind, queue);
    endfunction

    // Remove an unsealed booking, whose words then leave the outstanding count without a debit
    function void drop_booking(longint unsigned key, event_type_e kind);
      elw_model_booking_t booking;
      booking = bookings[key];
      fh_outstanding[booking.queue] = (fh_outstanding[booking.queue] > booking.words) ?
          fh_outstanding[booking.queue] - booking.words : 0;
      miss_booking(booking.queue, kind);
      bookings.delete(key);
    endfunction

    // Count the booked fronthaul records of a built map whose frame has not begun. A fallback or a
    // lost map has already counted its bookings when its outcome was settled.
    function void miss_sealed(elw_model_map built);
      if (frame_diff32(
              built.frame, tick_frame_q
          ) <= 0 || built.outcome == 1 || built.outcome == 2) begin
        return;
      end
      foreach (built.records[i]) begin
        if (built.records[i].kind != ITEM_FRONTHAUL || built.records[i].grant.length == 0) continue;
        miss_booking(int'(built.records[i].grant.queue), EVT_DEADLINE_MISS);
      end
    endfunction

    // A swap that changes a booked entry leaves nothing to deliver its bookings.
    function void drop_changed_bookings();
      longint unsigned keys[$];
      int channel;
      int entry;
      foreach (bookings[key]) begin
        channel = key_channel(key);
        entry   = key_entry(key);
        if (periodic_shadow[channel][entry] != periodic_active[channel][entry]) keys.push_back(key);
      end
      foreach (keys[i]) drop_booking(keys[i], EVT_DEADLINE_MISS);
    endfunction

    // Seal frame T of one channel. Bookings left in frames the build count skipped are lost.
    function void seal(int channel, int unsigned frame, elw_model_map built);
      longint unsigned key;
      longint unsigned stale[$];

      // Give each placeholder its booked words
      foreach (built.records[i]) begin
        if (built.records[i].kind != ITEM_FRONTHAUL) continue;
        key = booking_key(channel, frame, built.records[i].entry);
        built.records[i].grant.length = '0;
        if (!bookings.exists(key)) continue;
        built.records[i].grant.length = len_t'(bookings[key].words);
        fh_sealed[bookings[key].queue] += bookings[key].words;
        bookings.delete(key);
      end

      // Drop what can no longer be sent
      foreach (bookings[held]) begin
        if (key_channel(held) == channel && frame_diff32(key_frame(held), frame) <= 0) begin
          stale.push_back(held);
        end
      end
      foreach (stale[i]) drop_booking(stale[i], EVT_DEADLINE_MISS);

      seal_valid[channel] = 1;
      seal_frame[channel] = frame;
    endfunction

    // Judge the footprint against the slices of every frame it touches, as placement does
    function bit occurrence_blocked(int channel, int unsigned frame, periodic_entry_t entry);
      longint base;
      base = longint'(frame) * FRAME_WORDS + longint'(entry.offset);
      return meets_slice(
          channel,
          base - longint'(onu_pre(
              int'(entry.onu)
          )),
          base + longint'(entry.length) + longint'(margin())
      );
    endfunction

    // Convert a deadline to an absolute receiver word with the latest snapshot
    function longint deadline_word(longint delta);
      longint k;
      longint r;
      longint span;
      k = longint'(WORDS_PER_NS_Q32);
      r = (longint'(snapshot_trim) * k) >>> 32;
      span = (delta * (k - ((k * r) >>> 32))) >>> 32;
      return longint'(snapshot_frame) * FRAME_WORDS + longint'(snapshot_word) + span -
          longint'(active_config.fronthaul_margin);
    endfunction

    function bit [63:0] reject(verdict_rec_t verdict, verdict_reason_e reason);
      verdict.reason = reason;
      return verdict;
    endfunction

    // A beat 0 with tlast high ends its request there, so the testbench treats beat 1 as the next
    // request. Candidates with no seal yet start after the receiver frame of the latest tick.
    function bit [63:0] du_request(bit [63:0] beat0, bit beat0_last, bit [63:0] beat1,
                                   bit beat1_last);
      coop_req0_t head;
      coop_req1_t tail;
      verdict_rec_t verdict;
      periodic_entry_t entry;
      logic [31:0] seconds_gap;
      longint delta;
      longint deadline;
      longint finish;
      longint position;
      longint best_position;
      int queue;
      int words;
      int booked;
      int unsigned lowest;
      int unsigned horizon;
      int unsigned frame;
      bit found;
      bit any_blocked;
      bit any_in_time;
      bit room;
      bit in_time;
      int best_channel;
      int unsigned best_frame;
      int best_entry;
      longint unsigned key;

      head = beat0;
      tail = beat1;
      queue = int'(head.queue);
      verdict = '0;
      verdict.tag = head.tag;
      verdict.queue = head.queue;

      // Check the request in order
      if (beat0_last || !beat1_last || head.reserved != '0 || tail.reserved != '0 ||
          tail.nanoseconds >= NS_PER_SECOND || head.bytes == '0) begin
        return reject(verdict, REASON_MALFORMED);
      end
      if (!fronthaul_queue(queue)) return reject(verdict, REASON_UNKNOWN_QUEUE);
      if (!snapshot_valid) return reject(verdict, REASON_TIME_INVALID);
      if (step_pending) return reject(verdict, REASON_TIME_STEPPED);

      // Take the deadline seconds as the nearest value with the same low 32 bits
      seconds_gap = tail.seconds - snapshot_seconds[31:0];
      delta = longint'($signed(seconds_gap)) * 1_000_000_000 + longint'(tail.nanoseconds) -
          longint'(snapshot_nanoseconds);
      if (delta < 0) return reject(verdict, REASON_DEADLINE_PAST);
      if (delta > (longint'(1) << 31)) return reject(verdict, REASON_BEYOND_HORIZON);

      deadline = deadline_word(delta);
      last_deadline_word = deadline;
      words = int'((longint'(head.bytes) + 7) >> 3);
      if (longint'(fh_mirror[queue]) - longint'(fh_outstanding[queue]) < longint'(words)) begin
        return reject(verdict, REASON_RATE_EXCEEDED);
      end

      // Compare every occurrence in the horizon and keep the latest that fits
      found = 0;
      any_blocked = 0;
      any_in_time = 0;
      best_position = 0;
      best_channel = 0;
      best_frame = 0;
      best_entry = 0;
      horizon = tick_frame_q + BOOKING_HORIZON;
      for (int c = 0; c < int'(num_channels); c++) begin
        lowest = seal_valid[c] ? seal_frame[c] : tick_frame_q;
        for (frame = lowest + 1; frame_diff32(frame, horizon) <= 0; frame++) begin
          for (int e = 0; e < PERIODIC_ENTRIES; e++) begin
            entry = periodic_active[c][e];
            if (entry.kind != PERIODIC_FRONTHAUL || int'(entry.queue) != queue) continue;
            if (!occurs(entry, frame) || admission_closed(frame)) continue;
            key = booking_key(c, frame, e);
            booked = bookings.exists(key) ? bookings[key].words : 0;
            position = longint'(frame) * FRAME_WORDS + longint'(entry.offset);
            finish = position + longint'(booked) + longint'(words);
            in_time = finish <= deadline;
            room = booked + words <= int'(entry.length);
            if (in_time) any_in_time = 1;
            if (!in_time || !room) continue;
            if (occurrence_blocked(c, frame, entry) || eqd_hold[c][entry.onu]) begin
              any_blocked = 1;
              continue;
            end
            // Keep the earlier channel on a tie
            if (!found || position > best_position) begin
              found = 1;
              best_position = position;
              best_channel = c;
              best_frame = frame;
              best_entry = e;
            end
          end
        end
      end

      if (!found) begin
        if (any_blocked) return reject(verdict, REASON_BLOCKED);
        if (any_in_time) return reject(verdict, REASON_NO_ROOM);
        return reject(verdict, REASON_DEADLINE_PAST);
      end

      // Book the chosen occurrence. The verdict names the first word of the request's own words.
      key = booking_key(best_channel, best_frame, best_entry);
      if (!bookings.exists(key)) begin
        bookings[key].queue = queue;
        bookings[key].words = 0;
      end
      verdict.start_word = word_t'(int'(periodic_active[best_channel][best_entry].offset) +
                                   bookings[key].words);
      bookings[key].words += words;
      fh_outstanding[queue] += words;

      verdict.admit   = 1;
      verdict.reason  = REASON_ADMITTED;
      verdict.channel = best_channel[0];
      verdict.frame   = rframe_t'(best_frame);
      return verdict;
    endfunction

    // -------------------------------------------------------------------------
    // Observers
    // -------------------------------------------------------------------------

    function int unsigned credit_words(int unsigned queue);
      return credit_after_refill[queue];
    endfunction

    function int unsigned granted_dynamic(int unsigned queue);
      return last_dynamic[queue];
    endfunction

    function int unsigned queue_demand(int unsigned queue);
      return demand_words[queue];
    endfunction

    function int unsigned stored_backlog(int unsigned queue);
      return report_valid[queue] ? backlog[queue] : 0;
    endfunction

    function int unsigned queue_deficit(int unsigned queue);
      return deficit[queue];
    endfunction

    function bit has_event(event_type_e kind, int unsigned id);
      foreach (events[i]) if (events[i].kind == kind && events[i].id == id) return 1;
      return 0;
    endfunction

    function int unsigned words_in_flight(int unsigned queue);
      return in_flight[queue];
    endfunction

    function int unsigned pending_refund(int unsigned queue);
      return refund_pool[queue];
    endfunction

    function void bucket(int unsigned queue, output bucket_t value);
      value.credit = CREDIT_W'(credit[queue]);
      value.fixed_credit = CREDIT_W'(fixed_credit[queue]);
      value.allowance = CREDIT_W'(allowance[queue]);
    endfunction

    function longint unsigned report_counter(int unsigned index);
      return report_counters[index];
    endfunction

    function eqd_t eqd(int unsigned ch, int unsigned onu);
      return eqd_table[ch][onu];
    endfunction

    function bit onu_blocked(int unsigned ch, int unsigned onu);
      return blocked[ch][onu];
    endfunction

    function int unsigned credit_mirror(int unsigned queue);
      return fh_mirror[queue];
    endfunction

    function int unsigned outstanding_words(int unsigned queue);
      return fh_outstanding[queue];
    endfunction

    // Words the rate check leaves a queue now, and before the last final sweep
    function longint rate_room(int unsigned queue);
      return longint'(fh_mirror[queue]) - longint'(fh_outstanding[queue]);
    endfunction

    function int unsigned credit_mirror_before_sweep(int unsigned queue);
      return fh_mirror_swept[queue];
    endfunction

    function longint rate_room_before_sweep(int unsigned queue);
      return longint'(fh_mirror_swept[queue]) - longint'(fh_outstanding_swept[queue]);
    endfunction

    // Sealed words the last final sweep took off the outstanding count
    function int unsigned swept_words(int unsigned queue);
      return fh_debited[queue];
    endfunction

    function int unsigned booked_words(int unsigned ch, int unsigned frame, int unsigned entry);
      longint unsigned key;
      key = booking_key(int'(ch), frame, int'(entry));
      return bookings.exists(key) ? bookings[key].words : 0;
    endfunction

    function int unsigned queue_deadline_misses(int unsigned queue);
      return deadline_misses[queue];
    endfunction

    function commit_status_e commit_status();
      return commit_status_q;
    endfunction

    function int unsigned commit_frame();
      return commit_frame_q;
    endfunction

    function bit commit_pending();
      return commit_locked();
    endfunction

    function int unsigned next_frame();
      return next_frame_q;
    endfunction

    function int unsigned event_count(event_type_e kind, int id = -1);
      int unsigned count;
      count = 0;
      foreach (events[i]) if (events[i].kind == kind && (id < 0 || events[i].id == id)) count++;
      return count;
    endfunction

    function bit has_event_data(event_type_e kind, int unsigned id, int unsigned data);
      foreach (events[i]) begin
        if (events[i].kind == kind && events[i].id == id && events[i].data == data) return 1;
      end
      return 0;
    endfunction

    // Value of a window counter register, channel 0 in [15:0] and channel 1 in [31:16]
    function bit [31:0] counter_register(bit [15:0] address);
      int unsigned counts[2];
      case (address)
        16'h0090: counts = deferred_count;
        16'h0094: counts = forced_count;
        16'h0098: counts = suspended_count;
        default:  counts = '{0, 0};
      endcase
      return {16'(counts[1]), 16'(counts[0])};
    endfunction

    // Frames touched by a window at an offset with a length, or 0 without a window
    static function int window_frames(int offset, int length);
      if (length == 0) return 0;
      return (offset + length - 1) / FRAME_WORDS + 1;
    endfunction

    // Frames touched by the windows the shadowed registers can plan, discovery and directed
    function void window_reach(output int discovery, output int directed);
      discovery = 0;
      if (host_config.discovery_enable) begin
        discovery =
            window_frames(int'(host_config.discovery_offset), int'(host_config.discovery_length));
      end
      directed = window_frames(int'(host_config.ranging_offset), int'(host_config.ranging_length));
    endfunction

    // Take DRIFT_MARGIN as the register holds it when the checks start, which is the last value
    // written even before a tick has put it in force
    function int written_margin();
      return int'(host_config.drift_margin);
    endfunction

    // Overhead of a shadow profile
    function int shadow_overhead(int profile);
      profile_entry_t entry;
      entry = profile_shadow[profile];
      return 2 * written_margin() + int'(entry.guard) + int'(entry.preamble) +
          int'(entry.delimiter);
    endfunction

    function int shadow_overhead_max();
      int result;
      result = 0;
      for (int p = 0; p < NUM_PROFILES; p++) result = max2(result, shadow_overhead(p));
      return result;
    endfunction

    // Largest per-frame sum of the shadow periodic entries of a channel, each with its overhead
    // and one largest overhead for the gap after it
    function longint shadow_periodic_words(int channel);
      periodic_entry_t entry;
      longint sum;
      longint result;
      int largest;
      largest = shadow_overhead_max();
      result  = 0;
      for (int unsigned g = 0; g < PERIODIC_CYCLE; g++) begin
        sum = 0;
        for (int e = 0; e < PERIODIC_ENTRIES; e++) begin
          entry = periodic_shadow[channel][e];
          if (entry.kind == PERIODIC_UNUSED || !occurs(entry, g)) continue;
          sum += longint'(entry.length) + shadow_overhead(
              int'(onu_shadow[entry.onu].profile)
          ) + largest;
        end
        result = (sum > result) ? sum : result;
      end
      return result;
    endfunction

    // Words a frame can lose to the carried tail and to an early footprint of the next frame
    function longint shadow_edge_words(int channel);
      periodic_entry_t entry;
      int tail;
      int head;
      int pre;
      tail = 0;
      head = 0;
      for (int e = 0; e < PERIODIC_ENTRIES; e++) begin
        entry = periodic_shadow[channel][e];
        if (entry.kind == PERIODIC_UNUSED) continue;
        pre = shadow_overhead(int'(onu_shadow[entry.onu].profile)) - written_margin();
        tail = max2(tail, int'(entry.offset) + int'(entry.length) + written_margin() - FRAME_WORDS);
        head = max2(head, pre - int'(entry.offset));
      end
      return longint'(max2(int'(MAX_SPAN), tail) + head);
    endfunction

    // Terms of the words condition of WINDOW_CAPACITY for one channel and phase. With by_index
    // set, each queue counts in the phase of its index instead of its ranked phase.
    function void window_words(int channel, int phase, output window_words_t words,
                               input bit by_index = 0);
      service_entry_t entry;
      int interval;
      int discovery;
      int directed;
      int covered;
      bit polled;
      interval = int'(shadow_interval());
      window_reach(discovery, directed);
      covered = (max2(discovery, directed) + interval - 1) / interval;
      polled  = host_config.report_interval != 0;
      words   = '{default: 0};
      for (int q = 0; q < NUM_QUEUES; q++) begin
        entry = service_shadow[q];
        if (!entry.valid || entry.tier == TIER_FRONTHAUL) continue;
        if (home_channel(
                entry.policy
            ) != channel || (by_index ? q : int'(shadow_phase[q])) % interval != phase) begin
          continue;
        end
        if (entry.assured_rate != 0) begin
          words.queues++;
          words.assured += longint'(entry.assured_rate >> RATE_FRAC_W);
        end
        if (entry.assured_rate != 0 || polled) begin
          words.overheads += shadow_overhead(int'(onu_shadow[entry.onu].profile));
        end
        if (polled) words.polls += longint'(host_config.report_grant_words);
      end
      words.factor = interval * (2 * covered + 1);
      words.assured *= words.factor;
      words.periodic = shadow_periodic_words(channel);
      words.edges = shadow_edge_words(channel);
      words.gap = shadow_overhead_max();
      words.total = words.assured + words.overheads + words.polls + words.periodic + words.edges +
          words.gap;
    endfunction

    // First WINDOW_CAPACITY condition that fails on the shadow banks and the shadowed registers,
    // in the order of the specification, or WINDOW_FITS
    function window_limit_e window_capacity_limit();
      service_entry_t entry;
      window_words_t words;
      longint rate;
      window_limit_e limit;
      int interval;
      int period;
      int discovery;
      int directed;
      int covered;
      window_reach(discovery, directed);
      if (discovery == 0 && directed == 0) return WINDOW_FITS;

      // Frames a window touches and the services of one queue it covers
      interval = int'(shadow_interval());
      period   = max2(int'(host_config.discovery_period), 1);
      covered  = (max2(discovery, directed) + interval - 1) / interval;
      if (discovery > MAX_WINDOW_FRAMES) return WINDOW_LIMIT_REACH;
      if (discovery > 0 && period < discovery + interval) return WINDOW_LIMIT_PERIOD;
      if ((covered + 1) * interval > 8) return WINDOW_LIMIT_SPAN;

      // Check the credit and caps of every assured queue
      limit = WINDOW_FITS;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        entry = service_shadow[q];
        if (!entry.valid || entry.assured_rate == 0 || entry.tier == TIER_FRONTHAUL) continue;
        rate = longint'(entry.assured_rate);
        if (longint'(entry.max_rate) - (longint'(entry.fixed_rate) << RATE_FRAC_W) <
            (covered + 1) * rate) begin
          limit = WINDOW_LIMIT_MAX_RATE;
        end
        if ((longint'(entry.burst_size) << RATE_FRAC_W) < (2 * covered + 1) * rate &&
            limit == WINDOW_FITS) begin
          limit = WINDOW_LIMIT_BURST;
        end
      end
      if (limit != WINDOW_FITS) return limit;

      // Check the words of a service frame on every channel and phase
      for (int c = 0; c < int'(num_channels); c++) begin
        for (int p = 0; p < interval; p++) begin
          window_words(c, p, words);
          if (words.total > FRAME_WORDS) return WINDOW_LIMIT_CAPACITY;
        end
      end
      return WINDOW_FITS;
    endfunction

    function bit window_capacity_ok();
      return window_capacity_limit() == WINDOW_FITS;
    endfunction
  endclass

endpackage
