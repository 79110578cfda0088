// Cooperative request reference model

class cts_model;

  typedef struct {
    int              channel;
    int              index;
    periodic_entry_t entry;
    int              head;
  } region_t;

  typedef struct {
    int     tag;
    int     queue;
    longint bytes;
    longint seconds;
    longint nanoseconds;
    bit     framing_bad;
    int     reserved0;
    int     reserved1;
    bit     stepped;
    bit     restarted;
  } request_t;

  localparam longint FRAME_WORDS = 48600;
  localparam longint RATE = 64'h6388_6595;
  localparam longint BILLION = 1_000_000_000;

  int channels;
  longint margin;
  longint drift;

  // Time and frame schedule
  snapshot_t snapshot;
  bit restart_block;
  bit changing;
  longint rx_frame;
  bit seal_known[2];
  longint seal[2];
  bit base_known[2];
  longint base[2];

  // Committed fronthaul entries per channel, in stream order
  region_t regions[2][$];

  // ONUs held by a large EqD move, whose occurrences are blocked in every frame
  bit eqd_hold[2][NUM_ONUS];

  // Accepted commit, and the entries that the frames before its E were built with
  bit accepted;
  longint effective;
  bit boundary_known;
  longint boundary[2];
  region_t previous[2][$];

  // Booked words per region and frame
  int booked[string];

  // Planned quiet slices per channel, keyed by frame
  frame_slices_t slices[2][longint];

  // Credit per queue. Debited words leave the outstanding count with the
  // credit that the final sweep returns after their debit.
  bit allocated[int];
  int mirror[int];
  int outstanding[int];
  int sealed[int];
  int debited[int];

  // Credit of every queue after its last final sweep, which a queue takes with a slot
  int swept_credit[int];

  // Expected misses and lost bookings per queue, misses per queue and frame,
  // and the booked occurrences already counted as lost
  int misses[int];
  int lost[int];
  int miss_frames[string];
  bit lost_bookings[string];

  function new(int channels);
    this.channels = channels;
    margin = 0;
    drift = 1;
    snapshot = '0;
    restart_block = 0;
    rx_frame = 0;
    accepted = 0;
    effective = 0;
    boundary_known = 0;
    for (int c = 0; c < 2; c++) begin
      seal_known[c] = 0;
      base_known[c] = 0;
      seal[c] = 0;
      base[c] = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic longint phase_mask(periodic_entry_t e);
    return (longint'(1) << e.period_log2) - 1;
  endfunction

  function automatic bit occurs(periodic_entry_t e, longint frame);
    return (frame & phase_mask(e)) == (longint'(e.phase) & phase_mask(e));
  endfunction

  function automatic string region_key(region_t r);
    return $sformatf(
        "%0d:%0d:%0d:%0d:%0d:%0d:%0d",
        r.channel,
        r.entry.queue,
        r.entry.onu,
        r.entry.offset,
        r.entry.length,
        r.entry.period_log2,
        longint'(r.entry.phase) & phase_mask(
            r.entry
        )
    );
  endfunction

  function automatic string booking_key(region_t r, longint frame);
    return $sformatf("%s@%0d", region_key(r), frame);
  endfunction

  function automatic int words_of(region_t r, longint frame);
    string key = booking_key(r, frame);
    return booked.exists(key) ? booked[key] : 0;
  endfunction

  function automatic bit known(int queue);
    for (int c = 0; c < channels; c++) begin
      foreach (regions[c][i]) begin
        if (regions[c][i].entry.queue == queue) return 1;
      end
    end
    return 0;
  endfunction

  function automatic int value(int table_[int], int queue);
    return table_.exists(queue) ? table_[queue] : 0;
  endfunction

  function automatic void note_miss(int queue, longint frame);
    string key = $sformatf("%0d@%0d", queue, frame & 16'hFFFF);
    misses[queue] = value(misses, queue) + 1;
    miss_frames[key] = (miss_frames.exists(key) ? miss_frames[key] : 0) + 1;
  endfunction

  function automatic void count_miss(int queue, longint frame, int words);
    note_miss(queue, frame);
    outstanding[queue] = value(outstanding, queue) - words;
    if (outstanding[queue] < 0) outstanding[queue] = 0;
  endfunction

  // Free a queue's credit state once it has no region and nothing to debit
  function automatic void release_idle();
    int queues[$];
    foreach (allocated[q]) queues.push_back(q);
    foreach (queues[i]) begin
      if (allocated[queues[i]] && !known(queues[i]) && (value(outstanding, queues[i]) == 0)) begin
        allocated[queues[i]] = 0;
      end
    end
  endfunction

  // Drop the bookings of a region in frames from the boundary on, counting
  // each one the lanes still hold as a miss
  function automatic void drop_from(region_t r, longint first);
    int c = r.channel;
    if (!base_known[c]) return;
    for (longint f = base[c] + 1; f <= base[c] + 15; f++) begin
      int w = words_of(r, f);
      if ((f >= first) && (w > 0)) count_miss(r.entry.queue, f, w);
    end
  endfunction

  function automatic void forget_from(region_t r, longint first);
    string prefix = {region_key(r), "@"};
    string keys[$];
    foreach (booked[k]) begin
      if ((k.substr(
              0, prefix.len() - 1
          ) == prefix) && (k.substr(
              prefix.len(), k.len() - 1
          ).atoi() >= first))
        keys.push_back(k);
    end
    foreach (keys[i]) booked.delete(keys[i]);
  endfunction

  // Entries of the tables a frame was built with
  function automatic void table_of(int c, longint frame, output region_t list[$]);
    if (boundary_known && (frame < boundary[c])) list = previous[c];
    else list = regions[c];
  endfunction

  // ---------------------------------------------------------------------------
  // Events from the neighbours
  // ---------------------------------------------------------------------------

  function automatic void take_snapshot(snapshot_t s);
    snapshot = s;
    if (s.valid) restart_block = 0;
  endfunction

  function automatic void tick(longint frame);
    rx_frame = frame;
  endfunction

  function automatic void plan(int c, longint frame, frame_slices_t frame_slices);
    slices[c][frame] = frame_slices;
  endfunction

  // Does the range [low, high), relative to word 0 of the frame, meet a slice of it
  function automatic bit meets(int c, longint frame, longint low, longint high);
    frame_slices_t s;
    if (!slices[c].exists(frame)) return 0;
    s = slices[c][frame];
    if ((s.tail_end != 0) && (low < longint'(s.tail_end)) && (high > 0)) return 1;
    if (s.open.valid && (low < longint'(s.open_end)) && (longint'(s.open.start) < high)) return 1;
    return 0;
  endfunction

  // An occurrence is blocked when its footprint meets a slice of any frame it touches
  function automatic bit blocked(region_t r, longint frame);
    longint low = longint'(r.entry.offset) - longint'(r.head) - drift;
    longint high = longint'(r.entry.offset) + longint'(r.entry.length) + drift;
    int c = r.channel;
    if (eqd_hold[c][r.entry.onu]) return 1;
    if (meets(c, frame, low, high)) return 1;
    if ((low < 0) && meets(c, frame - 1, low + FRAME_WORDS, high + FRAME_WORDS)) return 1;
    if ((high > FRAME_WORDS) && meets(c, frame + 1, low - FRAME_WORDS, high - FRAME_WORDS))
      return 1;
    return 0;
  endfunction

  function automatic void accept(longint frame);
    accepted  = 1;
    effective = frame;
  endfunction

  // New active tables: keep identical regions and drop the others with their
  // bookings from the boundary on. The boundary is E for an accepted commit,
  // else the frame after the seal. Sealed frames before it keep their bookings.
  function automatic void commit(region_t fresh[2][$]);
    for (int c = 0; c < channels; c++) begin
      boundary[c] = accepted ? effective : seal[c] + 1;
      foreach (regions[c][i]) begin
        bit kept = 0;
        foreach (fresh[c][j]) begin
          if (region_key(fresh[c][j]) == region_key(regions[c][i])) kept = 1;
        end
        if (!kept) begin
          drop_from(regions[c][i], boundary[c]);
          forget_from(regions[c][i], boundary[c]);
        end
      end
      previous[c] = regions[c];
      regions[c]  = fresh[c];
    end
    boundary_known = 1;
    accepted = 0;
    for (int c = 0; c < channels; c++) begin
      foreach (regions[c][i]) begin
        int q = regions[c][i].entry.queue;
        if (!(allocated.exists(q) && allocated[q])) begin
          allocated[q] = 1;
          mirror[q] = value(swept_credit, q);
          outstanding[q] = 0;
          sealed[q] = 0;
          debited[q] = 0;
        end
      end
    end
    release_idle();
  endfunction

  // Seal a frame: skipped frames are misses, the sealed frame's words move on
  function automatic void seal_frame(int c, longint frame);
    if (base_known[c]) begin
      region_t list[$];
      for (longint f = base[c] + 1; (f < frame) && (f <= base[c] + 15); f++) begin
        table_of(c, f, list);
        foreach (list[i]) begin
          int w = words_of(list[i], f);
          if (w > 0) count_miss(list[i].entry.queue, f, w);
        end
      end
      if (frame - base[c] <= 15) begin
        table_of(c, frame, list);
        foreach (list[i]) begin
          int q = list[i].entry.queue;
          sealed[q] = value(sealed, q) + words_of(list[i], frame);
        end
      end
    end
    base_known[c] = 1;
    base[c] = frame;
    seal_known[c] = 1;
    seal[c] = frame;
    release_idle();
  endfunction

  function automatic int lookup(int c, int index, longint frame);
    region_t list[$];
    table_of(c, frame, list);
    foreach (list[i]) begin
      if (list[i].index == index) begin
        if (!base_known[c] || (frame < base[c]) || (frame > base[c] + 15)) return 0;
        return words_of(list[i], frame);
      end
    end
    return 0;
  endfunction

  function automatic int query(int queue);
    int debit;
    if (!(allocated.exists(queue) && allocated[queue])) return 0;
    debit = value(sealed, queue);
    sealed[queue] = 0;
    debited[queue] = value(debited, queue) + debit;
    return debit;
  endfunction

  function automatic void refresh(int queue, int credit);
    swept_credit[queue] = credit;
    if (!(allocated.exists(queue) && allocated[queue])) return;
    mirror[queue] = credit;
    outstanding[queue] = value(outstanding, queue) - value(debited, queue);
    if (outstanding[queue] < 0) outstanding[queue] = 0;
    debited[queue] = 0;
    release_idle();
  endfunction

  function automatic void booking_lost(int c, int index, longint frame);
    region_t list[$];
    table_of(c, frame, list);
    foreach (list[i]) begin
      if (list[i].index == index) begin
        int q = list[i].entry.queue;
        lost[q] = value(lost, q) + 1;
        note_miss(q, frame);
        lost_bookings[booking_key(list[i], frame)] = 1;
      end
    end
  endfunction

  // Every booking in a frame after the receiver frame is a miss, sealed or
  // not, unless it was counted as lost. Each miss counts for the queue that
  // made the booking, whatever queue holds its slot now. The timeline starts
  // again.
  function automatic void restart();
    string keys[$];
    foreach (booked[k]) keys.push_back(k);
    foreach (keys[i]) begin
      int c;
      int q;
      int onu;
      int offset;
      int length;
      int period_log2;
      int phase;
      longint f;
      void'($sscanf(
          keys[i], "%d:%d:%d:%d:%d:%d:%d@%d", c, q, onu, offset, length, period_log2, phase, f
      ));
      if (!base_known[c] || lost_bookings.exists(keys[i])) continue;
      if ((f > rx_frame) && (f <= base[c])) note_miss(q, f);
      if ((f > base[c]) && (f <= base[c] + 15)) count_miss(q, f, booked[keys[i]]);
    end
    for (int c = 0; c < channels; c++) begin
      seal_known[c] = 0;
      base_known[c] = 0;
      slices[c].delete();
    end
    boundary_known = 0;
    booked.delete();
    lost_bookings.delete();
    restart_block = 1;
    release_idle();
  endfunction

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------

  function automatic verdict_rec_t evaluate(request_t r, output region_t chosen,
                                            output longint chosen_frame);
    verdict_rec_t v;
    longint delta_seconds;
    longint delta;
    longint ratio;
    longint rate;
    longint count;
    longint deadline;
    longint words;
    bit found;
    bit blocked_fit;
    bit timely;
    int best_offset;
    int best_channel;
    int best_booked;

    v = '0;
    v.tag = r.tag;
    v.queue = r.queue;
    chosen = '{default: 0};
    chosen_frame = 0;

    if (r.framing_bad || (r.reserved0 != 0) || (r.reserved1 != 0) ||
        (r.nanoseconds >= BILLION) || (r.bytes == 0)) begin
      v.reason = REASON_MALFORMED;
      return v;
    end
    if (!known(r.queue)) begin
      v.reason = REASON_UNKNOWN_QUEUE;
      return v;
    end
    if (!snapshot.valid || restart_block || r.restarted) begin
      v.reason = REASON_TIME_INVALID;
      return v;
    end
    if (r.stepped) begin
      v.reason = REASON_TIME_STEPPED;
      return v;
    end

    delta_seconds = longint'($signed(32'(r.seconds - longint'(snapshot.seconds[31:0]))));
    delta = delta_seconds * BILLION + r.nanoseconds - longint'(snapshot.nanoseconds);
    if (delta < 0) begin
      v.reason = REASON_DEADLINE_PAST;
      return v;
    end
    if (delta > (longint'(1) << 31)) begin
      v.reason = REASON_BEYOND_HORIZON;
      return v;
    end

    ratio = (longint'(snapshot.trim) * RATE) >>> 32;
    rate = RATE - ((RATE * ratio) >>> 32);
    count = (delta * rate) >> 32;
    deadline = longint'(snapshot.frame) * FRAME_WORDS + longint'(snapshot.word) + count - margin;
    words = (r.bytes + 7) / 8;

    if (longint'(value(mirror, r.queue)) - longint'(value(outstanding, r.queue)) < words) begin
      v.reason = REASON_RATE_EXCEEDED;
      return v;
    end
    if (changing) begin
      v.reason = REASON_BLOCKING_CHANGED;
      return v;
    end

    found = 0;
    blocked_fit = 0;
    timely = 0;
    best_offset = -1;
    best_channel = 0;
    best_booked = 0;
    for (int c = 0; c < channels; c++) begin
      if (!seal_known[c] || !base_known[c]) continue;
      foreach (regions[c][i]) begin
        region_t candidate = regions[c][i];
        if (candidate.entry.queue != r.queue) continue;
        for (longint f = rx_frame + 1; f <= rx_frame + 16; f++) begin
          int b;
          bit in_time;
          bit room;
          bit shut;
          if ((f <= seal[c]) || (f > base[c] + 15) || !occurs(candidate.entry, f)) continue;
          if (accepted && (f >= effective)) continue;
          b = words_of(candidate, f);
          in_time = f * FRAME_WORDS + candidate.entry.offset + b + words <= deadline;
          room = b + words <= candidate.entry.length;
          shut = blocked(candidate, f);
          if (in_time) timely = 1;
          if (in_time && room && shut) blocked_fit = 1;
          if (in_time && room && !shut) begin
            if (!found || (f > chosen_frame) ||
                ((f == chosen_frame) && (candidate.entry.offset > best_offset))) begin
              found = 1;
              chosen = candidate;
              chosen_frame = f;
              best_offset = candidate.entry.offset;
              best_channel = c;
              best_booked = b;
            end
          end
        end
      end
    end

    if (found) begin
      v.admit = 1;
      v.reason = REASON_ADMITTED;
      v.channel = 1'(best_channel);
      v.frame = rframe_t'(chosen_frame);
      v.start_word = word_t'(best_offset + best_booked);
    end else if (blocked_fit) begin
      v.reason = REASON_BLOCKED;
    end else if (timely) begin
      v.reason = REASON_NO_ROOM;
    end else begin
      v.reason = REASON_DEADLINE_PAST;
    end
    return v;
  endfunction

  function automatic void book(region_t r, longint frame, longint bytes);
    int words = int'((bytes + 7) / 8);
    booked[booking_key(r, frame)] = words_of(r, frame) + words;
    outstanding[r.entry.queue] = value(outstanding, r.entry.queue) + words;
  endfunction

endclass
