// Receiver-side checks

class elw_tb_receiver;
  int unsigned channel;
  elw_expected_t pending[$];
  longint unsigned pending_start[$];
  bit [2:0] strobes[longint unsigned];
  undecided_strobes_t undecided[$];
  longint unsigned delimiters[$];
  elw_tb_burst reporting[$];
  bit [63:0] upstream[$];
  span_t ideal_spans[$];
  span_t actual_spans[$];
  longint unsigned strobes_seen[3];
  longint unsigned pulses;
  longint unsigned delivered;

  // Maps whose replay a core reset cut, whose bursts each keep all their strobes or none
  bit partial_maps[longint unsigned];
  undecided_strobes_t optional[$];
  int unsigned optional_kept;
  int unsigned optional_dropped;

  function new(int unsigned index);
    channel = index;
  endfunction

  // Print what the outside devices of this channel saw and did
  function void report(int unsigned maps_seen);
    info($sformatf(
         "channel %0d: %0d maps started, %0d records delivered, strobes rx %0d agc %0d cdr %0d, %0d delimiters",
         channel,
         maps_seen,
         delivered,
         strobes_seen[0],
         strobes_seen[1],
         strobes_seen[2],
         pulses
         ));
  endfunction

  function void restart();
    pending = {};
    pending_start = {};
    strobes.delete();
    undecided = {};
    partial_maps.delete();
    optional = {};
    delimiters = {};
    reporting = {};
    upstream = {};
    ideal_spans = {};
    actual_spans = {};
  endfunction

  // Queue the expected arrivals of a committed map in start order
  function void add_expected(elw_expected_t list[$]);
    foreach (list[i]) begin
      longint unsigned start;
      int position;
      if (list[i].window) continue;
      start = absolute_word(list[i].frame, list[i].word);
      position = pending.size();
      while (position > 0 && pending_start[position-1] > start) position--;
      pending.insert(position, list[i]);
      pending_start.insert(position, start);
    end
  endfunction

  // Compare the strobe pins of one word against the expectation
  function void strobe_word(longint unsigned now, bit rx_reset, bit agc_reset, bit cdr_lock,
                            elw_tb_measure measure);
    bit [2:0] expected;
    bit [2:0] seen;
    int index;

    seen  = {rx_reset, agc_reset, cdr_lock};

    // Lock the strobe words of bursts whose earliest strobe comes next
    index = 0;
    while (index < pending.size() && pending_start[index] <= now + STROBE_LOOKAHEAD) begin
      elw_expected_t entry;
      undecided_strobes_t choice;
      longint arrival;
      longint other;
      int residual;
      int unsigned lead;
      entry = pending[index];
      arrival = longint'(pending_start[index]) +
          longint'(model.residual_at(channel, entry.onu, entry.frame));
      other = arrival;
      if (model.residual_other(channel, entry.onu, entry.frame, residual)) begin
        other = longint'(pending_start[index]) + longint'(residual);
      end
      lead = entry.rx_reset_offset;
      if (entry.agc_reset_offset > lead) lead = entry.agc_reset_offset;
      if (entry.cdr_lock_offset > lead) lead = entry.cdr_lock_offset;
      // A match moves the tracked residual three words after its pulse, so the residual in
      // the word before the earliest strobe is the model's view three words earlier
      if ((arrival < other ? arrival : other) - longint'(lead) - 3 <= longint'(now)) begin
        if (partial_maps.exists(entry.map_frame)) begin
          choice.onu = entry.onu;
          choice.arrival = '{arrival, arrival};
          choice.lead = lead;
          choice.rx_reset_offset = entry.rx_reset_offset;
          choice.agc_reset_offset = entry.agc_reset_offset;
          choice.cdr_lock_offset = entry.cdr_lock_offset;
          optional.push_back(choice);
        end else if (other != arrival) begin
          choice.onu = entry.onu;
          choice.arrival = '{arrival, other};
          choice.lead = lead;
          choice.rx_reset_offset = entry.rx_reset_offset;
          choice.agc_reset_offset = entry.agc_reset_offset;
          choice.cdr_lock_offset = entry.cdr_lock_offset;
          undecided.push_back(choice);
        end else begin
          add_strobe(arrival - longint'(entry.rx_reset_offset), 3'b100);
          add_strobe(arrival - longint'(entry.agc_reset_offset), 3'b010);
          add_strobe(arrival - longint'(entry.cdr_lock_offset), 3'b001);
        end
        if (!partial_maps.exists(entry.map_frame)) measure.strobes_expected += 3;
        pending.delete(index);
        pending_start.delete(index);
      end else begin
        index++;
      end
    end

    settle_undecided(now, seen);
    settle_optional(now, seen, measure);

    // Compare the pins
    expected = strobes.exists(now) ? strobes[now] : 3'b000;
    if (strobes.exists(now)) strobes.delete(now);
    if (seen == expected) begin
      if (expected != 0) check(1, "");
      return;
    end
    for (int k = 0; k < 3; k++) begin
      if (seen[k] != expected[k]) measure.strobe_errors++;
    end
    check(0, $sformatf(
          "channel %0d word %0d of frame %0d: strobes rx/agc/cdr %03b, expected %03b",
          channel,
          now % FRAME_WORDS,
          now / FRAME_WORDS,
          seen,
          expected
          ));
  endfunction

  // A burst whose residual is undecided follows the arrival whose first strobe shows. Look at the
  // earlier arrival's first strobe word, and take it when its strobes are there.
  function void settle_undecided(longint unsigned now, bit [2:0] seen);
    int index;
    index = 0;
    while (index < undecided.size()) begin
      undecided_strobes_t choice;
      bit [2:0] first;
      bit [2:0] others;
      string verdict;
      int early;
      int taken;
      choice = undecided[index];
      early  = (choice.arrival[0] < choice.arrival[1]) ? 0 : 1;
      if (choice.arrival[early] - longint'(choice.lead) > longint'(now)) begin
        index++;
        continue;
      end

      // Find the strobes of the earlier arrival in this word that no other burst expects
      first = {
        choice.arrival[early] - longint'(choice.rx_reset_offset) == longint'(now),
        choice.arrival[early] - longint'(choice.agc_reset_offset) == longint'(now),
        choice.arrival[early] - longint'(choice.cdr_lock_offset) == longint'(now)
      };
      others = strobes.exists(now) ? strobes[now] : 3'b000;
      first &= ~others;
      check(first != 0, $sformatf(
            "channel %0d onu %0d: no strobe tells whether a match after its EqD commit counted",
            channel,
            choice.onu
            ));
      taken = (first != 0 && (seen & first) == first) ? early : 1 - early;

      // Expect the strobes of the arrival taken, and settle the model on it
      add_strobe(choice.arrival[taken] - longint'(choice.rx_reset_offset), 3'b100);
      add_strobe(choice.arrival[taken] - longint'(choice.agc_reset_offset), 3'b010);
      add_strobe(choice.arrival[taken] - longint'(choice.cdr_lock_offset), 3'b001);
      model.settle_undecided(channel, choice.onu, taken == 1);
      verdict = "leave out";
      if (taken == 1) verdict = "take";
      info($sformatf(
           "channel %0d onu %0d: the strobes %s the match that came within %0d words of the EqD commit",
           channel,
           choice.onu,
           verdict,
           EQD_NOTICE_WORDS
           ));
      undecided.delete(index);
    end
  endfunction

  // A burst of a cut replay keeps its strobes when its earliest strobe shows, and expects none
  // otherwise
  function void settle_optional(longint unsigned now, bit [2:0] seen, elw_tb_measure measure);
    int index;
    index = 0;
    while (index < optional.size()) begin
      undecided_strobes_t choice;
      bit [2:0] first;
      bit [2:0] others;
      choice = optional[index];
      if (choice.arrival[0] - longint'(choice.lead) > longint'(now)) begin
        index++;
        continue;
      end
      first = {
        choice.arrival[0] - longint'(choice.rx_reset_offset) == longint'(now),
        choice.arrival[0] - longint'(choice.agc_reset_offset) == longint'(now),
        choice.arrival[0] - longint'(choice.cdr_lock_offset) == longint'(now)
      };
      others = strobes.exists(now) ? strobes[now] : 3'b000;
      first &= ~others;
      check(first != 0, $sformatf(
            "channel %0d onu %0d: no strobe tells whether the cut replay delivered its burst",
            channel,
            choice.onu
            ));
      if (first != 0 && (seen & first) == first) begin
        add_strobe(choice.arrival[0] - longint'(choice.rx_reset_offset), 3'b100);
        add_strobe(choice.arrival[0] - longint'(choice.agc_reset_offset), 3'b010);
        add_strobe(choice.arrival[0] - longint'(choice.cdr_lock_offset), 3'b001);
        measure.strobes_expected += 3;
        optional_kept++;
      end else begin
        optional_dropped++;
      end
      optional.delete(index);
    end
  endfunction

  function void add_strobe(longint word, bit [2:0] kind);
    longint unsigned key;
    key = longint'(word);
    if (!strobes.exists(key)) strobes[key] = 3'b000;
    check((strobes[key] & kind) == 0, $sformatf(
          "channel %0d two bursts expect the same strobe at word %0d of frame %0d",
          channel,
          key % FRAME_WORDS,
          key / FRAME_WORDS
          ));
    strobes[key] |= kind;
  endfunction

  // Return whether a delimiter pulse falls in this word
  function bit delimiter_due(longint unsigned now);
    bit pulse;
    pulse = 0;
    while (delimiters.size() > 0 && delimiters[0] <= now) begin
      if (delimiters[0] == now) pulse = 1;
      else
        check(0, $sformatf(
              "channel %0d burst at word %0d was scheduled after its time", channel, delimiters[0]
              ));
      void'(delimiters.pop_front());
    end
    return pulse;
  endfunction

  function void add_burst(elw_tb_burst burst);
    int position;
    if (!burst.missing) begin
      position = delimiters.size();
      while (position > 0 && delimiters[position-1] > burst.arrival) position--;
      if (!(position > 0 && delimiters[position-1] == burst.arrival)) begin
        delimiters.insert(position, burst.arrival);
      end
    end
    position = reporting.size();
    while (position > 0 && reporting[position-1].done_word > burst.done_word) position--;
    reporting.insert(position, burst);
  endfunction

  // Hand the records of every burst whose time has passed to the upstream framer
  function void collect_finished(longint unsigned now, elw_tb_onus onus, elw_tb_tables tables,
                                 elw_tb_measure measure);
    while (reporting.size() > 0 && reporting[0].done_word <= now) begin
      onus.finish_burst(reporting[0], tables, measure, upstream);
      void'(reporting.pop_front());
    end
  endfunction

  // Check one span against the spans already placed on this channel
  function void add_span(ref span_t spans[$], input span_t span, input string what);
    longint unsigned horizon;
    foreach (spans[i]) begin
      if (spans[i].window && span.window) continue;
      if (span.start < spans[i].finish && spans[i].start < span.finish) begin
        check(0, $sformatf(
              "channel %0d %s: onu %0d of frame %0d [%0d, %0d) overlaps onu %0d of frame %0d [%0d, %0d)%s",
              channel,
              what,
              span.onu,
              span.frame,
              span.start,
              span.finish,
              spans[i].onu,
              spans[i].frame,
              spans[i].start,
              spans[i].finish,
              (span.window || spans[i].window) ? " (quiet window)" : ""
              ));
        return;
      end
    end
    check(1, "");
    spans.push_back(span);
    horizon = (span.frame > SPAN_KEEP_FRAMES) ? (span.frame - SPAN_KEEP_FRAMES) * FRAME_WORDS : 0;
    while (spans.size() > 0 && spans[0].finish < horizon) void'(spans.pop_front());
  endfunction
endclass
