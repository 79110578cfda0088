// Placement reference model

typedef struct {
  queue_t queue;
  onu_t onu;
  int words;
} sweep_rec_t;

typedef struct {
  int start;
  int stop;
} span_t;

// Reserved item kinds in list order on equal starts
typedef enum int {
  ITEM_TAIL   = 0,
  ITEM_SLICE  = 1,
  ITEM_WINDOW = 2,
  ITEM_ENTRY  = 3
} item_kind_e;

typedef struct {
  item_kind_e kind;
  int index;
  int start;
  int stop;
  map_entry_t record;
} reserved_item_t;

class plc_model;

  int channel;
  int margin;
  periodic_entry_t periodic[PERIODIC_ENTRIES];
  onu_entry_t onu[NUM_ONUS];
  profile_entry_t profile[NUM_PROFILES];

  // Shadow tables, and the commit accepted from them that takes effect at frame commit_frame
  periodic_entry_t periodic_new[PERIODIC_ENTRIES];
  onu_entry_t onu_new[NUM_ONUS];
  profile_entry_t profile_new[NUM_PROFILES];
  bit accepted;
  int unsigned commit_frame;

  // Tail carried from the last build
  bit have_tail;
  int unsigned tail_frame;
  int tail_end;

  // Reserved list of the current build
  int unsigned frame;
  frame_slices_t slices_this;
  reserved_item_t items[$];
  int limit;
  span_t gaps[$];
  int reserved_records;
  channel_budget_t budget;
  fixed_preload_t preloads[$];
  queue_t drops[$];
  queue_t suspends[$];

  // Placement of the current build
  map_entry_t records[$];
  refund_t refunds[$];
  int appended_count;

  function new(int channel);
    this.channel = channel;
    have_tail = 0;
    accepted = 0;
  endfunction

  // Make the accepted commit the active tables
  function void swap();
    periodic = periodic_new;
    onu = onu_new;
    profile = profile_new;
    accepted = 0;
  endfunction

  function int pre(profile_t p);
    return margin + int'(profile[p].guard) + int'(profile[p].preamble) + int'(profile[p].delimiter);
  endfunction

  function int pre_new(profile_t p);
    return margin + int'(profile_new[p].guard) + int'(profile_new[p].preamble) +
        int'(profile_new[p].delimiter);
  endfunction

  function int ovh(profile_t p);
    return pre(p) + margin;
  endfunction

  function int ovh_max();
    int best = 0;
    for (int p = 0; p < NUM_PROFILES; p++) begin
      if (ovh(profile_t'(p)) > best) best = ovh(profile_t'(p));
    end
    return best;
  endfunction

  static function bit used(periodic_entry_t e);
    return (e.kind == PERIODIC_FIXED) || (e.kind == PERIODIC_FRONTHAUL);
  endfunction

  // An entry occurs in frame F when F and phase agree modulo the period
  static function bit occurs(periodic_entry_t e, int unsigned f);
    int unsigned period = 1 << e.period_log2;
    return used(e) && ((f % period) == (int'(e.phase) % period));
  endfunction

  function int foot_start(periodic_entry_t e, profile_t p);
    int s = int'(e.offset) - pre(p);
    return (s < 0) ? 0 : s;
  endfunction

  function int foot_end(periodic_entry_t e);
    return int'(e.offset) + int'(e.length) + margin;
  endfunction

  static function bit overlaps(int a0, int a1, int b0, int b1);
    return (a1 > a0) && (b1 > b0) && (a0 < b1) && (b0 < a1);
  endfunction

  // The quiet slices of one frame as ranges, shifted by a whole number of frames
  static function void slice_spans(frame_slices_t f, int shift, ref span_t spans[$]);
    if (f.tail_end != 0) spans.push_back('{start: shift, stop: shift + int'(f.tail_end)});
    if (f.open.valid) begin
      spans.push_back('{start: shift + int'(f.open.start), stop: shift + int'(f.open_end)});
    end
  endfunction

  // A footprint meets the slices of T, those of T - 1 when it starts below 0 and those of T + 1
  // when it ends above 48,600. Count the suspensions that only a neighbour frame decides.
  int suspended_by_prev = 0;
  int suspended_by_next = 0;

  function bit meets_slice(periodic_entry_t e, profile_t p, frame_slices_t prev,
                           frame_slices_t this_frame, frame_slices_t next);
    int s = int'(e.offset) - pre(p);
    int f = foot_end(e);
    span_t spans[$];
    slice_spans(this_frame, 0, spans);
    foreach (spans[k]) begin
      if (overlaps(s, f, spans[k].start, spans[k].stop)) return 1;
    end
    spans.delete();
    if (s < 0) slice_spans(prev, -int'(WORDS_PER_FRAME), spans);
    foreach (spans[k]) begin
      if (overlaps(s, f, spans[k].start, spans[k].stop)) begin
        suspended_by_prev++;
        return 1;
      end
    end
    spans.delete();
    if (f > WORDS_PER_FRAME) slice_spans(next, WORDS_PER_FRAME, spans);
    foreach (spans[k]) begin
      if (overlaps(s, f, spans[k].start, spans[k].stop)) begin
        suspended_by_next++;
        return 1;
      end
    end
    return 0;
  endfunction

  // Gaps are the runs of [0, limit) that no footprint covers
  function void find_gaps();
    bit covered[];
    covered = new[limit];
    foreach (items[k]) begin
      for (int w = items[k].start; w < items[k].stop && w < limit; w++) begin
        if (w >= 0) covered[w] = 1;
      end
    end
    gaps.delete();
    for (int w = 0; w < limit; w++) begin
      if (!covered[w]) begin
        span_t g;
        g.start = w;
        while (w < limit && !covered[w]) w++;
        g.stop = w;
        gaps.push_back(g);
      end
    end
  endfunction

  function void sort_items();
    items.sort() with (item.start * 4096 + int'(item.kind) * 256 + item.index);
  endfunction

  // Reserved list, gaps, budget and preload of frame T
  function void reserve(int unsigned t, frame_slices_t prev, frame_slices_t this_frame,
                        frame_slices_t next, bit [NUM_ONUS-1:0] blocked);
    int h;
    int total;
    frame = t;
    slices_this = this_frame;
    items.delete();
    preloads.delete();
    drops.delete();
    suspends.delete();
    reserved_records = 0;

    if (have_tail && (tail_frame + 1 == t) && (tail_end > WORDS_PER_FRAME)) begin
      reserved_item_t it;
      it.kind   = ITEM_TAIL;
      it.index  = 0;
      it.start  = 0;
      it.stop   = tail_end - WORDS_PER_FRAME;
      it.record = '0;
      items.push_back(it);
    end

    if (this_frame.tail_end != 0) begin
      reserved_item_t it;
      it.kind   = ITEM_SLICE;
      it.index  = 0;
      it.start  = 0;
      it.stop   = this_frame.tail_end;
      it.record = '0;
      items.push_back(it);
    end

    // Only the opening slice is reserved in T, the record carries the whole length
    if (this_frame.open.valid) begin
      window_t w = this_frame.open;
      reserved_item_t it;
      it.kind = ITEM_WINDOW;
      it.index = 0;
      it.start = w.start;
      it.stop = this_frame.open_end;
      it.record = '0;
      it.record.grant.rec_type = MAP_GRANT;
      it.record.grant.onu = w.onu;
      it.record.grant.start_word = w.start;
      it.record.grant.length = w.length[15:0];
      it.record.grant.length_high = w.length[18:16];
      it.record.grant.profile = onu[w.onu].profile;
      it.record.grant.flags.ranging = 1;
      it.record.grant.flags.discovery = w.discovery;
      it.record.grant.flags.first = 1;
      items.push_back(it);
      reserved_records++;
    end

    for (int i = 0; i < PERIODIC_ENTRIES; i++) begin
      periodic_entry_t e = periodic[i];
      profile_t p = onu[e.onu].profile;
      reserved_item_t it;
      if (!occurs(e, t)) continue;
      it.kind = ITEM_ENTRY;
      it.index = i;
      it.start = foot_start(e, p);
      it.stop = foot_end(e);
      it.record = '0;
      it.record.grant.rec_type = MAP_GRANT;
      it.record.grant.queue = e.queue;
      it.record.grant.onu = e.onu;
      it.record.grant.start_word = e.offset;
      it.record.grant.length = e.length;
      it.record.grant.profile = p;
      it.record.grant.flags.first = 1;
      if (e.kind == PERIODIC_FIXED) begin
        if (!onu[e.onu].active || !onu[e.onu].channels[channel]) continue;
        if (blocked[e.onu]) begin
          drops.push_back(e.queue);
          continue;
        end
        if (meets_slice(e, p, prev, this_frame, next)) begin
          suspends.push_back(e.queue);
          continue;
        end
        it.record.grant.flags.fixed = 1;
        preloads.push_back('{queue: e.queue, words: e.length});
      end else begin
        if (meets_slice(e, p, prev, this_frame, next)) begin
          suspends.push_back(e.queue);
          continue;
        end
        it.record.placeholder = 1;
        it.record.entry = entry_index_t'(i);
        it.record.grant.flags.fronthaul = 1;
      end
      items.push_back(it);
      reserved_records++;
    end
    sort_items();

    // Build limit from the head of the next frame, taken from the new tables when T + 1 is E
    h = MAX_SPAN;
    if (next.tail_end != 0) h = 0;
    if (next.open.valid) h = 0;
    for (int i = 0; i < PERIODIC_ENTRIES; i++) begin
      bit from_new = accepted && (t + 1 == commit_frame);
      periodic_entry_t e = from_new ? periodic_new[i] : periodic[i];
      if (occurs(e, t + 1)) begin
        // Leave the head start unfloored, it may lie before word 48,600
        int s = int'(e.offset) - (from_new ? pre_new(
            onu_new[e.onu].profile
        ) : pre(
            onu[e.onu].profile
        ));
        if (s < h) h = s;
      end
    end
    limit = WORDS_PER_FRAME + h;
    find_gaps();

    total = 0;
    foreach (gaps[k]) total += gaps[k].stop - gaps[k].start;
    total -= gaps.size() * ovh_max();
    budget.capacity = (total > 0) ? total : 0;
    total = MAX_GRANTS - reserved_records - ((gaps.size() > 0) ? gaps.size() - 1 : 0);
    budget.slots = (total > 0) ? total : 0;
  endfunction

  // Appends, gap filling, refunds and merge of the current build
  function void place(sweep_rec_t sweep[$]);
    int totals[int];
    int count[int];
    onu_t order[$];
    bit appended[int];
    map_entry_t placed[$];
    int gi;
    int cursor;
    int max_end;

    records.delete();
    refunds.delete();
    appended_count = 0;

    // Total per ONU, keeping the ONU order of the sweep
    foreach (sweep[k]) begin
      if (!totals.exists(sweep[k].onu)) begin
        totals[sweep[k].onu] = 0;
        count[sweep[k].onu]  = 0;
        order.push_back(sweep[k].onu);
      end
      totals[sweep[k].onu] += sweep[k].words;
      count[sweep[k].onu]++;
    end

    // Appends in start order
    foreach (items[k]) begin
      int   next;
      onu_t o;
      if (items[k].kind != ITEM_ENTRY || !items[k].record.grant.flags.fixed) continue;
      o = items[k].record.grant.onu;
      if (!totals.exists(o) || appended.exists(o)) continue;
      next = (k + 1 < items.size()) ? items[k+1].start : limit;
      if (next - items[k].stop < totals[o]) continue;
      appended[o] = 1;
      appended_count += count[o];
      begin
        int at = int'(items[k].record.grant.start_word) + int'(items[k].record.grant.length);
        foreach (sweep[r]) begin
          if (sweep[r].onu != o) continue;
          begin
            map_entry_t m = '0;
            m.grant.rec_type = MAP_GRANT;
            m.grant.queue = sweep[r].queue;
            m.grant.onu = o;
            m.grant.start_word = word_t'(at);
            m.grant.length = len_t'(sweep[r].words);
            m.grant.profile = onu[o].profile;
            placed.push_back(m);
            at += sweep[r].words;
          end
        end
      end
      items[k].stop += totals[o];
    end
    find_gaps();

    // Cursor over the gaps left
    gi = 0;
    cursor = (gaps.size() > 0) ? gaps[0].start : 0;
    foreach (order[n]) begin
      onu_t o = order[n];
      profile_t p = onu[o].profile;
      bit open = 0;
      int pos = 0;
      if (appended.exists(o)) continue;
      foreach (sweep[r]) begin
        int rem;
        bit first;
        if (sweep[r].onu != o) continue;
        rem = sweep[r].words;
        while (rem > 0) begin
          int take;
          if (gi >= gaps.size() ||
              reserved_records + appended_count + records.size() >= MAX_GRANTS) begin
            refunds.push_back('{queue: sweep[r].queue, words: len_t'(rem)});
            rem = 0;
            break;
          end
          if (!open) begin
            if (gaps[gi].stop - cursor >= ovh(p) + 1) begin
              open  = 1;
              first = 1;
              pos   = cursor + pre(p);
            end else begin
              gi++;
              if (gi < gaps.size()) cursor = gaps[gi].start;
              continue;
            end
          end
          take = gaps[gi].stop - margin - pos;
          if (take > rem) take = rem;
          if (take <= 0) begin
            open = 0;
            gi++;
            if (gi < gaps.size()) cursor = gaps[gi].start;
            continue;
          end
          begin
            map_entry_t m = '0;
            m.grant.rec_type = MAP_GRANT;
            m.grant.queue = sweep[r].queue;
            m.grant.onu = o;
            m.grant.start_word = word_t'(pos);
            m.grant.length = len_t'(take);
            m.grant.profile = p;
            m.grant.flags.first = first;
            records.push_back(m);
          end
          first = 0;
          pos += take;
          rem -= take;
          if (rem > 0) begin
            open = 0;
            gi++;
            if (gi < gaps.size()) cursor = gaps[gi].start;
          end
        end
      end
      if (open) cursor = pos + margin;
    end

    // Merge reserved records, appended records and cursor records by start word
    foreach (items[k]) begin
      if (items[k].kind == ITEM_WINDOW || items[k].kind == ITEM_ENTRY) begin
        placed.push_back(items[k].record);
      end
    end
    foreach (records[k]) placed.push_back(records[k]);
    placed.sort() with (int'(item.grant.start_word) * 2 + (item.grant.flags.first ? 0 : 1));
    records = placed;

    // The largest footprint end is carried into the next frame, a window ending with its slice
    max_end = 0;
    foreach (records[k]) begin
      int e = int'(records[k].grant.start_word) + int'(records[k].grant.length) + margin;
      if (records[k].grant.flags.ranging) e = slices_this.open_end;
      if (e > max_end) max_end = e;
    end
    have_tail  = 1;
    tail_frame = frame;
    tail_end   = max_end;
  endfunction

  // Commit checks on a shadow table
  function bit share_frame(periodic_entry_t a, periodic_entry_t b, int shift);
    int span = 1 << ((a.period_log2 > b.period_log2) ? a.period_log2 : b.period_log2);
    for (int f = 0; f < span; f++) begin
      if (occurs(a, f) && occurs(b, f + shift)) return 1;
    end
    return 0;
  endfunction

  function bit entries_clash(periodic_entry_t a, periodic_entry_t b, bit same);
    int as0 = foot_start(a, onu[a.onu].profile);
    int as1 = foot_end(a);
    int bs0 = foot_start(b, onu[b.onu].profile);
    int bs1 = foot_end(b);
    // Take the start of an entry in the following frame unfloored
    int ar0 = int'(a.offset) - pre(onu[a.onu].profile);
    int br0 = int'(b.offset) - pre(onu[b.onu].profile);
    if (!same && share_frame(a, b, 0) && overlaps(as0, as1, bs0, bs1)) return 1;
    if (share_frame(a, b, 1) && overlaps(as0, as1, br0 + WORDS_PER_FRAME, bs1 + WORDS_PER_FRAME))
      return 1;
    if (!same && share_frame(
            b, a, 1
        ) && overlaps(
            bs0, bs1, ar0 + WORDS_PER_FRAME, as1 + WORDS_PER_FRAME
        ))
      return 1;
    return 0;
  endfunction

  // Check a shadow table with the shadow ONU and profile tables for effective frame E
  function commit_status_e check(periodic_entry_t shadow[PERIODIC_ENTRIES], int unsigned e);
    periodic_entry_t keep_periodic[PERIODIC_ENTRIES];
    onu_entry_t keep_onu[NUM_ONUS];
    profile_entry_t keep_profile[NUM_PROFILES];
    span_t fresh[$];
    bit seen_unused = 0;
    int last = -1;
    commit_status_e status = COMMIT_OK;
    keep_periodic = periodic;
    keep_onu = onu;
    keep_profile = profile;
    periodic = shadow;
    onu = onu_new;
    profile = profile_new;
    for (int i = 0; i < PERIODIC_ENTRIES && status == COMMIT_OK; i++) begin
      if (!used(shadow[i])) begin
        seen_unused = 1;
      end else begin
        if (seen_unused || int'(shadow[i].offset) < last) status = COMMIT_PERIODIC_ORDER;
        last = shadow[i].offset;
      end
    end
    for (int i = 0; i < PERIODIC_ENTRIES && status == COMMIT_OK; i++) begin
      for (int j = i; j < PERIODIC_ENTRIES; j++) begin
        if (used(shadow[i]) && used(shadow[j]) && entries_clash(shadow[i], shadow[j], i == j)) begin
          status = COMMIT_PERIODIC_OVERLAP;
        end
      end
    end

    // Take the new footprints of E relative to word 0 of E - 1, unfloored
    for (int i = 0; i < PERIODIC_ENTRIES; i++) begin
      if (occurs(shadow[i], e)) begin
        fresh.push_back(
            '{start: int'(shadow[i].offset) - pre(onu[shadow[i].onu].profile) + WORDS_PER_FRAME,
            stop: foot_end(shadow[i]) + WORDS_PER_FRAME});
      end
    end
    periodic = keep_periodic;
    onu = keep_onu;
    profile = keep_profile;

    // Compare them with the old footprints of E - 1
    for (int j = 0; j < PERIODIC_ENTRIES && status == COMMIT_OK; j++) begin
      if (occurs(periodic[j], e - 1)) begin
        int a0 = foot_start(periodic[j], onu[periodic[j].onu].profile);
        int a1 = foot_end(periodic[j]);
        foreach (fresh[k]) begin
          if (overlaps(a0, a1, fresh[k].start, fresh[k].stop)) status = COMMIT_CARRIED_TAIL;
        end
      end
    end
    return status;
  endfunction

  // Words a service frame loses to the shadow table, as the WINDOW_CAPACITY terms F and R give
  // them: the largest per-frame sum of length + ovh + O, then MAX_SPAN or the largest
  // overshoot past the frame end, and the largest lead into the frame before
  function longint frame_reserve(periodic_entry_t shadow[PERIODIC_ENTRIES]);
    longint largest_frame = 0;
    int overshoot = 0;
    int lead = 0;
    int largest_ovh = 0;
    for (int p = 0; p < NUM_PROFILES; p++) begin
      int o = 2 * margin + int'(profile_new[p].guard) + int'(profile_new[p].preamble) +
          int'(profile_new[p].delimiter);
      if (o > largest_ovh) largest_ovh = o;
    end
    for (int f = 0; f < (1 << PHASE_W); f++) begin
      longint sum = 0;
      foreach (shadow[i]) begin
        if (occurs(shadow[i], f)) begin
          sum += longint'(shadow[i].length) + longint'(pre_new(onu_new[shadow[i].onu].profile)) +
              longint'(margin) + longint'(largest_ovh);
        end
      end
      if (sum > largest_frame) largest_frame = sum;
    end
    foreach (shadow[i]) begin
      if (used(shadow[i])) begin
        int end_word = int'(shadow[i].offset) + int'(shadow[i].length) + margin;
        int early = pre_new(onu_new[shadow[i].onu].profile) - int'(shadow[i].offset);
        if (end_word - int'(WORDS_PER_FRAME) > overshoot) overshoot = end_word - WORDS_PER_FRAME;
        if (early > lead) lead = early;
      end
    end
    return largest_frame + longint'((overshoot > MAX_SPAN) ? overshoot : MAX_SPAN) + longint'(lead);
  endfunction

endclass
