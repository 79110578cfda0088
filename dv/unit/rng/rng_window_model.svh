// Quiet window reference model

typedef struct {
  onu_t   onu;
  bit     planned;
  frame_t frame;
} request_model_t;

typedef struct {
  int offset;
  int length;
  int head;
  int period_log2;
  int phase;
} fronthaul_model_t;

frame_slices_t slices[frame_t];
bit last_valid = 0;
bit last_directed = 0;
frame_t last_frame = '0;
int last_word = 0;
bit armed = 1;
frame_t next_discovery = '0;
int deferrals = 0;
bit plan_built = 0;
frame_t plan_next_build = '0;
request_model_t requests[$];
fronthaul_model_t fronthaul[$];

// Accepted commit, whose bank plans every frame at or after E
bit model_accepted = 0;
frame_t model_commit_frame = '0;
config_t config_commit;
fronthaul_model_t fronthaul_commit[$];
int committed_plans = 0;

// Expected results of the planner
frame_slices_t want_prev;
frame_slices_t want_this;
frame_slices_t want_next;
window_plan_t want_plan[$];
int want_deferred = 0;
int want_forced = 0;
int counted_deferred = 0;
int counted_forced = 0;

// Scenario counts
int discovery_windows = 0;
int ranging_windows = 0;
int windows_by_frames[8];
int waits = 0;
int spacing_waits = 0;
int deferred_windows = 0;
int forced_windows = 0;
int forced_by_crossing = 0;
int shared_frames = 0;
int requeued_fallback = 0;
int requeued_lost = 0;
int requeued_restart = 0;
int full_seen = 0;

function automatic void push_event(event_type_e kind, int id, rframe_t frame, int data);
  want_events.push_back('{valid: 1'b1, event_type: kind, id: EVENT_ID_W'(id), frame: frame,
                        data: EVENT_DATA_W'(data)});
endfunction

function automatic int min_frame(int words);
  return (words < int'(WORDS_PER_FRAME)) ? words : int'(WORDS_PER_FRAME);
endfunction

// Return every planned request and forget every window
function automatic int model_forget();
  int returned = 0;
  foreach (requests[k]) begin
    if (requests[k].planned) begin
      requests[k].planned = 0;
      push_event(EVT_RANGING_REQUEUED, requests[k].onu, rframe_t'(requests[k].frame), 0);
      returned++;
    end
  end
  slices.delete();
  last_valid = 0;
  deferrals = 0;
  armed = 1;
  return returned;
endfunction

function automatic bit occurs(frame_t frame, fronthaul_model_t entry);
  int mask = (1 << entry.period_log2) - 1;
  return (int'(frame[6:0]) & mask) == (entry.phase & mask);
endfunction

// Check every occurrence near the window, crossing tells whether only
// occurrences of frames before P met it
function automatic bit model_meets(frame_t planned, int start, int length, bit committed,
                                   output bit crossing);
  bit meet = 0;
  fronthaul_model_t table_entries[$];
  if (committed) table_entries = fronthaul_commit;
  else table_entries = fronthaul;
  crossing = 1;
  foreach (table_entries[e]) begin
    for (int j = -3; j <= 7; j++) begin
      longint low;
      longint high;
      if (!occurs(planned + frame_t'(j), table_entries[e])) continue;
      low = longint'(j) * WORDS_PER_FRAME + table_entries[e].offset -
            (int'(config_value.drift_margin) + table_entries[e].head);
      high = longint'(j) * WORDS_PER_FRAME + table_entries[e].offset + table_entries[e].length +
            int'(config_value.drift_margin);
      if (low < start + length && high > start) begin
        meet = 1;
        if (j >= 0) crossing = 0;
      end
    end
  end
  if (!meet) crossing = 0;
  return meet;
endfunction

// Slices of T - 1, T and T + 1, then the window that opens in T + 16
function automatic void model_plan(frame_t frame);
  frame_t planned;
  bit discovery;
  int index;
  int start;
  int length;
  int stop;
  int covered;
  bit meet;
  bit crossing;
  bit committed;
  config_t plan_config;
  frame_slices_t slice;

  counted_deferred = want_deferred;
  counted_forced   = want_forced;
  if (!plan_built || frame != plan_next_build) requeued_restart += model_forget();
  plan_built = 1;
  plan_next_build = frame + 1;
  want_prev = slices.exists(frame - 1) ? slices[frame-1] : '0;
  want_this = slices.exists(frame) ? slices[frame] : '0;
  want_next = slices.exists(frame + 1) ? slices[frame+1] : '0;

  planned = frame + frame_t'(BOOKING_HORIZON);
  committed = model_accepted && $signed(planned - model_commit_frame) >= 0;
  plan_config = committed ? config_commit : config_value;
  committed_plans += committed;
  discovery = plan_config.discovery_enable && (armed || $signed(planned - next_discovery) >= 0);
  index = -1;
  if (discovery) begin
    start  = int'(plan_config.discovery_offset);
    length = int'(plan_config.discovery_length);
    if (length == 0) return;
  end else begin
    foreach (requests[k]) begin
      if (!requests[k].planned) begin
        index = k;
        break;
      end
    end
    if (index < 0 || plan_config.ranging_length == 0) return;
    start  = int'(plan_config.ranging_offset);
    length = int'(plan_config.ranging_length);
  end

  if (last_valid && ($signed(
          planned - last_frame
      ) < 0 || (planned == last_frame && start < last_word))) begin
    waits++;
    return;
  end

  // A directed window keeps WINDOW_SPACING - 1 free frames from its neighbours
  if (last_valid && (last_directed || !discovery) &&
      $signed(planned - last_frame) < int'(WINDOW_SPACING)) begin
    waits++;
    spacing_waits++;
    return;
  end

  meet = model_meets(planned, start, length, committed, crossing);
  if (meet && deferrals < int'(plan_config.max_deferral)) begin
    deferrals++;
    deferred_windows++;
    if (want_deferred < 16'hFFFF) want_deferred++;
    push_event(EVT_WINDOW_DEFERRED, 0, rframe_t'(planned), 0);
    return;
  end
  deferrals = 0;
  if (meet) begin
    forced_windows++;
    if (crossing) forced_by_crossing++;
    if (want_forced < 16'hFFFF) want_forced++;
    push_event(EVT_WINDOW_FORCED, 0, rframe_t'(planned), 0);
  end
  if (discovery) begin
    armed = 0;
    next_discovery = planned + ((plan_config.discovery_period == 0) ? frame_t'(1) :
          frame_t'(plan_config.discovery_period));
    discovery_windows++;
  end else begin
    requests[index].planned = 1;
    requests[index].frame   = planned;
    ranging_windows++;
  end

  // Split the window into the slices of the frames it covers
  stop = start + length;
  covered = 0;
  for (int k = 0;; k++) begin
    slice = '0;
    if (k == 0) begin
      slice.tail_end = (last_valid && last_frame == planned) ? word_t'(last_word) : '0;
      if (slice.tail_end != 0) shared_frames++;
      slice.open_end = word_t'(min_frame(stop));
      slice.open = '{
          valid: 1'b1,
          discovery: discovery,
          onu: discovery ? onu_t'(0) : requests[index].onu,
          start: word_t'(start),
          length: window_len_t'(length)
      };
    end else begin
      slice.tail_end = word_t'(min_frame(stop - k * int'(WORDS_PER_FRAME)));
    end
    slices[planned+frame_t'(k)] = slice;
    want_plan.push_back('{frame: planned + frame_t'(k), slices: slice});
    covered++;
    if (stop - k * int'(WORDS_PER_FRAME) <= int'(WORDS_PER_FRAME)) begin
      last_valid = 1;
      last_directed = !discovery;
      last_frame = planned + frame_t'(k);
      last_word  = stop - k * int'(WORDS_PER_FRAME);
      break;
    end
  end
  windows_by_frames[covered]++;
endfunction

// A normal map serves the request planned into it, other outcomes return it
function automatic void model_request_commit(map_outcome_e outcome, frame_t frame);
  foreach (requests[k]) begin
    if (requests[k].planned && requests[k].frame == frame) begin
      if (outcome == COMMIT_NORMAL) begin
        requests.delete(k);
      end else begin
        requests[k].planned = 0;
        push_event(EVT_RANGING_REQUEUED, requests[k].onu, rframe_t'(frame), 0);
        if (outcome == COMMIT_LOST) requeued_lost++;
        else requeued_fallback++;
      end
      break;
    end
  end
endfunction

function automatic void model_restart_windows();
  requeued_restart += model_forget();
  plan_built = 0;
endfunction

function automatic void model_accept(frame_t effect);
  model_accepted = 1;
  model_commit_frame = effect;
endfunction

// The committed bank becomes active at the swap
function automatic void model_swap();
  model_accepted = 0;
  fronthaul = fronthaul_commit;
endfunction
