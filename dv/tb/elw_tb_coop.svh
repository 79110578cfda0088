// Cooperative request checks

typedef struct {
  int unsigned tag;
  int unsigned queue;
  int unsigned words;
  longint deadline_word;
} coop_booking_t;

class elw_tb_coop;
  coop_booking_t booked[longint unsigned][$];
  longint unsigned verdicts;
  longint unsigned admitted;
  longint unsigned rejected[16];
  longint unsigned delivered;
  longint unsigned misses;
  longint unsigned dropped;
  longint smallest_slack;
  longint unsigned verdict_latency_max;
  longint unsigned verdict_latency_sum;
  longint unsigned latency_count;
  longint unsigned stalled_count;
  longint unsigned insertion_count;
  longint unsigned insertion_latency_max;
  longint unsigned latency_over;
  longint unsigned insertion_over;
  longint unsigned restart_dropped;

  // Credit of every fronthaul queue, in words with the rate fraction
  bit credit_queue[int unsigned];
  longint credit[int unsigned];
  int unsigned sealed[longint unsigned][int unsigned];
  longint unsigned credit_checks;
  longint unsigned credit_skipped;
  longint unsigned last_credit_frame;
  bit credit_started;

  // Words of the committed maps of the frames between two limits, for the load figure
  longint unsigned load_first;
  longint unsigned load_last;
  longint unsigned map_words;
  longint unsigned fronthaul_words;
  longint unsigned map_frames;

  function new();
    clear_counts();
  endfunction

  function void clear_counts();
    verdicts = 0;
    admitted = 0;
    foreach (rejected[i]) rejected[i] = 0;
    delivered = 0;
    misses = 0;
    dropped = 0;
    smallest_slack = 64'h7FFF_FFFF_FFFF_FFFF;
    verdict_latency_max = 0;
    verdict_latency_sum = 0;
    latency_count = 0;
    stalled_count = 0;
    insertion_count = 0;
    insertion_latency_max = 0;
    latency_over = 0;
    insertion_over = 0;
    restart_dropped = 0;
    credit_checks = 0;
    credit_skipped = 0;
    map_words = 0;
    fronthaul_words = 0;
    map_frames = 0;
    load_first = 0;
    load_last = '1;
  endfunction

  static function longint unsigned key(int unsigned channel, longint unsigned frame,
                                       int unsigned start_word);
    return (longint'(channel) << 56) | (frame << 16) | longint'(start_word);
  endfunction

  // Take the full frame number closest to the receiver frame
  static function longint unsigned full_frame(int unsigned short_frame);
    longint unsigned frame;
    frame = (longint'(current_frame) & ~64'hFFFF) | longint'(short_frame[15:0]);
    if (frame + 64'h8000 < longint'(current_frame)) frame += 64'h1_0000;
    else if (frame > longint'(current_frame) + 64'h8000 && frame >= 64'h1_0000) frame -= 64'h1_0000;
    return frame;
  endfunction

  // Count a verdict, measure its latency and note an admitted booking. The bound leaves out the
  // cycles in which a verdict waited on tready. Every request the design admits is followed to
  // its arrival, also where the model's verdict differs, which is counted once where the two are
  // compared.
  function void verdict(verdict_rec_t record, int unsigned words, longint deadline_word,
                        longint unsigned latency, longint unsigned stalled);
    coop_booking_t   booking;
    longint unsigned frame;
    longint unsigned bounded;
    verdicts++;
    bounded = latency - stalled;
    latency_count++;
    if (stalled > 0) stalled_count++;
    verdict_latency_sum += bounded;
    if (bounded > verdict_latency_max) verdict_latency_max = bounded;
    if (bounded > 64) latency_over++;
    check(bounded <= 64, $sformatf(
          "verdict of tag %0d left %0d core cycles after the last request beat, %0d of them stalled",
          record.tag,
          latency,
          stalled
          ));
    if (!record.admit) begin
      rejected[record.reason]++;
      return;
    end
    admitted++;

    // Bound the insertion by the verdict's tvalid, which comes later whatever the backpressure
    insertion_count++;
    if (latency > insertion_latency_max) insertion_latency_max = latency;
    if (latency > 2000) insertion_over++;
    check(latency <= 2000, $sformatf(
          "insertion of tag %0d took %0d core cycles", record.tag, latency));

    frame = full_frame(record.frame);
    booking.tag = record.tag;
    booking.queue = record.queue;
    booking.words = words;
    booking.deadline_word = deadline_word;
    booked[key(record.channel, frame, record.start_word)].push_back(booking);
  endfunction

  // Check the requests of every fronthaul grant of a burst on its actual arrival. Each verdict
  // names the first word of its request in the grant, so the slices must tile the grant.
  function void burst_planned(elw_tb_burst burst);
    map_grant_t grant;
    longint unsigned position;
    longint unsigned covered;
    longint unsigned slots[$];
    int unsigned start;
    position = 0;
    foreach (burst.grants[i]) begin
      grant = map_grant_t'(burst.grants[i]);
      if (grant.flags.fronthaul) begin
        slots = {};
        foreach (booked[slot]) begin
          start = int'(slot & 64'hFFFF);
          if ((slot >> 56) == burst.channel && ((slot >> 16) & 64'hFF_FFFF_FFFF) == burst.frame &&
              start >= grant.start_word && start < grant.start_word + grant.length) begin
            slots.push_back(slot);
          end
        end
        slots.sort();
        covered = 0;
        foreach (slots[k]) begin
          start = int'(slots[k] & 64'hFFFF);
          check(start == grant.start_word + covered, $sformatf(
                "channel %0d frame %0d fronthaul request at word %0d, %0d words after the grant start, %0d expected",
                burst.channel,
                burst.frame,
                start,
                start - grant.start_word,
                covered
                ));
          foreach (booked[slots[k]][r]) begin
            deliver(burst, booked[slots[k]][r],
                    burst.arrival + position + start - grant.start_word);
            covered += booked[slots[k]][r].words;
          end
          booked.delete(slots[k]);
        end
        check(covered == grant.length, $sformatf(
              "channel %0d frame %0d fronthaul grant at %0d carries %0d words, %0d admitted",
              burst.channel,
              burst.frame,
              grant.start_word,
              grant.length,
              covered
              ));
      end
      position += grant.length;
    end
  endfunction

  function void deliver(elw_tb_burst burst, coop_booking_t booking, longint unsigned first_word);
    longint unsigned finish;
    finish = first_word + booking.words;
    if (burst.missing) begin
      misses++;
      check(0, $sformatf("fronthaul tag %0d of queue %0d: burst missing", booking.tag, booking.queue
            ));
      return;
    end
    if (longint'(finish) > booking.deadline_word) begin
      misses++;
      check(0, $sformatf(
            "fronthaul tag %0d of queue %0d arrives by word %0d, deadline word %0d",
            booking.tag,
            booking.queue,
            finish,
            booking.deadline_word
            ));
      return;
    end
    check(1, "");
    delivered++;
    if (booking.deadline_word - longint'(finish) < smallest_slack) begin
      smallest_slack = booking.deadline_word - longint'(finish);
    end
  endfunction

  // Count the bookings of a settled map that it did not deliver, and its words. A fallback or a
  // lost map carries no fronthaul record, so its bookings are dropped rather than missed.
  function void map_settled(int unsigned channel, longint unsigned frame, int unsigned outcome,
                            elw_tb_frame_maps maps, elw_tb_tables tables);
    longint unsigned keys[$];
    map_grant_t grant;
    foreach (booked[slot]) begin
      if ((slot >> 56) == channel && ((slot >> 16) & 64'hFF_FFFF_FFFF) == frame)
        keys.push_back(slot);
    end
    foreach (keys[i]) begin
      foreach (booked[keys[i]][r]) begin
        if (outcome != COMMIT_NORMAL) begin
          dropped++;
          continue;
        end
        misses++;
        check(0, $sformatf(
              "fronthaul tag %0d of queue %0d booked in channel %0d frame %0d at %0d was not sent",
              booked[keys[i]][r].tag,
              booked[keys[i]][r].queue,
              channel,
              frame,
              keys[i] & 64'hFFFF
              ));
      end
      booked.delete(keys[i]);
    end

    // Sum the sealed fronthaul words and the load of the map
    if (outcome != COMMIT_NORMAL) begin
      credit_skipped++;
      return;
    end
    if (frame >= load_first && frame <= load_last) map_frames++;
    foreach (maps.normal[i]) begin
      if (maps.normal[i][63:60] != MAP_GRANT) continue;
      grant = map_grant_t'(maps.normal[i]);
      if (grant.flags.ranging) continue;
      if (frame >= load_first && frame <= load_last) begin
        map_words += grant.length;
        if (grant.flags.first) map_words += tables.overhead(grant.profile);
        if (grant.flags.fronthaul) fronthaul_words += grant.length + tables.overhead(grant.profile);
      end
      if (!grant.flags.fronthaul) continue;
      if (!sealed.exists(frame) || !sealed[frame].exists(grant.queue))
        sealed[frame][grant.queue] = 0;
      sealed[frame][grant.queue] += grant.length;
    end
  endfunction

  // Follow the bucket of each fronthaul queue: refill at the build of T, then debit the words
  // sealed in the map of T - 1, which must never need the floor
  function void build_started(longint unsigned frame, elw_tb_tables tables);
    service_entry_t entry;
    longint refill;
    longint cap;
    int unsigned words;
    foreach (credit_queue[q]) begin
      entry = tables.service_active[q];
      if (!entry.valid) continue;
      refill = longint'(entry.max_rate) - (longint'(entry.fixed_rate) << RATE_FRAC_W);
      cap = longint'(entry.burst_size) << RATE_FRAC_W;
      credit[q] += refill;
      if (credit[q] > cap) credit[q] = cap;
      words = (sealed.exists(frame - 1) && sealed[frame-1].exists(q)) ? sealed[frame-1][q] : 0;
      credit_checks++;
      check(longint'(words) << RATE_FRAC_W <= credit[q], $sformatf(
            "fronthaul queue %0d sent %0d words in frame %0d with %0d words of credit",
            q,
            words,
            frame - 1,
            credit[q] >>> RATE_FRAC_W
            ));
      credit[q] -= longint'(words) << RATE_FRAC_W;
      if (credit[q] < 0) credit[q] = 0;
    end
    if (sealed.exists(frame - 1)) sealed.delete(frame - 1);
  endfunction

  // Follow the credit of a fronthaul queue from its next commit on
  function void add_queue(int unsigned queue);
    credit_queue[queue] = 1;
    credit[queue] = 0;
  endfunction

  // A word reset drops every booking, each counting as a deadline miss of the design, and the
  // restart empties every bucket
  function void word_restart();
    foreach (booked[slot]) restart_dropped += booked[slot].size();
    booked.delete();
    sealed.delete();
    foreach (credit[q]) credit[q] = 0;
    credit_started = 0;
  endfunction

  // Run the credit account once for every build the model made at this tick
  function void frame_tick(elw_tb_tables tables);
    if (!model.enabled_q) return;
    if (credit_started && model.last_built_frame() == last_credit_frame) return;
    credit_started = 1;
    last_credit_frame = model.last_built_frame();
    build_started(last_credit_frame, tables);
  endfunction

  function int unsigned open_bookings();
    int unsigned count;
    count = 0;
    foreach (booked[slot]) count += booked[slot].size();
    return count;
  endfunction

  function void report();
    if (verdicts == 0) return;
    info($sformatf(
         "measure coop: %0d verdicts, %0d admitted, %0d delivered by the deadline, %0d misses, %0d dropped by a fallback or lost map, %0d still booked",
         verdicts,
         admitted,
         delivered,
         misses,
         dropped,
         open_bookings()
         ));
    info($sformatf(
         "measure coop rejections: unknown %0d, malformed %0d, time invalid %0d, time stepped %0d, deadline past %0d, beyond horizon %0d, no room %0d, blocked %0d, rate exceeded %0d, blocking changed %0d",
         rejected[REASON_UNKNOWN_QUEUE],
         rejected[REASON_MALFORMED],
         rejected[REASON_TIME_INVALID],
         rejected[REASON_TIME_STEPPED],
         rejected[REASON_DEADLINE_PAST],
         rejected[REASON_BEYOND_HORIZON],
         rejected[REASON_NO_ROOM],
         rejected[REASON_BLOCKED],
         rejected[REASON_RATE_EXCEEDED],
         rejected[VERDICT_BLOCKING_CHANGED]
         ));
    info($sformatf(
         "measure coop latency: verdict max %0d, mean %0d core cycles over %0d verdicts, %0d of them behind a stalled verdict port, stalled cycles left out (target 64, %0d over); insertion bounded by the verdict tvalid, max %0d over %0d admitted (target 2000, %0d over)",
         verdict_latency_max,
         (latency_count > 0) ? verdict_latency_sum / latency_count : 0,
         latency_count,
         stalled_count,
         latency_over,
         insertion_latency_max,
         insertion_count,
         insertion_over
         ));
    if (delivered > 0) begin
      info($sformatf("measure coop: smallest slack before a deadline %0d words", smallest_slack));
    end
    info($sformatf(
         "measure coop credit: %0d frame checks of fronthaul words against credit, %0d maps not normal and left out",
         credit_checks,
         credit_skipped
         ));
    if (map_frames > 0) begin
      info($sformatf(
           "measure coop load: %0d%% of the words of %0d committed maps granted with overhead, %0d%% of that fronthaul",
           map_words * 100 / (map_frames * FRAME_WORDS),
           map_frames,
           (map_words > 0) ? fronthaul_words * 100 / map_words : 0
           ));
    end else begin
      info("measure coop load: no committed map in the measured frames");
    end
  endfunction
endclass
