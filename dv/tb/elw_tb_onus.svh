// ONU population model

class elw_tb_burst;
  int unsigned channel;
  int unsigned onu;
  int unsigned profile;
  longint unsigned frame;
  longint unsigned ideal;
  longint unsigned arrival;
  longint unsigned done_word;
  int unsigned payload;
  bit missing;
  bit runt;
  bit late;
  bit [63:0] grants[$];
endclass



class elw_tb_onus;
  longint delay_base[NUM_ONUS];
  int drift[NUM_ONUS];
  longint step_frame[NUM_ONUS][$];
  longint step_micro[NUM_ONUS][$];
  longint unsigned frame_offset;
  int unsigned eqd_initial[TB_CHANNELS][NUM_ONUS];
  eqd_change_t eqd_history[TB_CHANNELS][NUM_ONUS][$];
  int unsigned miss_count[NUM_ONUS];
  int unsigned runt_count[NUM_ONUS];
  int unsigned late_count[NUM_ONUS];
  int unsigned late_words[NUM_ONUS];
  int unsigned missing_bursts[NUM_ONUS];
  bit silent[NUM_ONUS];
  longint unsigned backlog[NUM_QUEUES];
  int unsigned rate[NUM_QUEUES];
  bit saturated[NUM_QUEUES];
  longint unsigned answers[TB_CHANNELS][$];

  function new();
    foreach (delay_base[o]) begin
      delay_base[o] = 1000 * MICROWORDS;
      drift[o] = 0;
      miss_count[o] = 0;
      runt_count[o] = 0;
      late_count[o] = 0;
      late_words[o] = 0;
      missing_bursts[o] = 0;
      silent[o] = 0;
      for (int c = 0; c < TB_CHANNELS; c++) begin
        eqd_initial[c][o] = EQD_TARGET - 1000;
        eqd_history[c][o] = {};
      end
    end
    foreach (backlog[q]) begin
      backlog[q] = 0;
      rate[q] = 0;
      saturated[q] = 0;
    end
    frame_offset = 0;
  endfunction

  // Let an unranged ONU answer inside a quiet window with its delimiter at an absolute word
  function void answer(int unsigned channel, longint unsigned word);
    int position;
    position = answers[channel].size();
    while (position > 0 && answers[channel][position-1] > word) position--;
    answers[channel].insert(position, word);
  endfunction

  // Return whether an answer's delimiter falls in this word
  function bit answer_due(int unsigned channel, longint unsigned now);
    bit pulse;
    pulse = 0;
    while (answers[channel].size() > 0 && answers[channel][0] <= now) begin
      if (answers[channel][0] == now) pulse = 1;
      else
        check(0, $sformatf(
              "channel %0d answer at word %0d came after its time", channel, answers[channel][0]));
      void'(answers[channel].pop_front());
    end
    return pulse;
  endfunction

  function longint delay_micro(int unsigned onu, longint unsigned frame);
    longint delay;
    delay = delay_base[onu] + longint'(drift[onu]) * longint'(frame + frame_offset);
    foreach (step_frame[onu][i]) begin
      if (longint'(frame + frame_offset) >= step_frame[onu][i]) delay += step_micro[onu][i];
    end
    return delay;
  endfunction

  // Lengthen or shorten an ONU's fiber by whole words from a frame on, as a protection switch
  // would. Call it before the map of that frame commits, since bursts are planned at the commit.
  function void step_fiber(int unsigned onu, int words, longint unsigned from_frame);
    step_frame[onu].push_back(longint'(from_frame + frame_offset));
    step_micro[onu].push_back(longint'(words) * MICROWORDS);
  endfunction

  function int unsigned delay_words(int unsigned onu, longint unsigned frame);
    return int'(delay_micro(onu, frame) / MICROWORDS);
  endfunction

  // Place an ONU: fiber delay in words plus a fraction, drift per frame, both in micro-words
  function void set_fiber(int unsigned onu, int unsigned words, int unsigned fraction,
                          int drift_per_frame, longint unsigned at_frame);
    drift[onu] = drift_per_frame;
    step_frame[onu] = {};
    step_micro[onu] = {};
    delay_base[onu] = longint'(words) * MICROWORDS + longint'(fraction) -
        longint'(drift_per_frame) * longint'(at_frame + frame_offset);
    for (int c = 0; c < TB_CHANNELS; c++) begin
      eqd_initial[c][onu] = EQD_TARGET - delay_words(onu, at_frame);
      eqd_history[c][onu] = {};
    end
  endfunction

  function int unsigned eqd_at(int unsigned channel, int unsigned onu, longint unsigned frame);
    int unsigned value;
    value = eqd_initial[channel][onu];
    foreach (eqd_history[channel][onu][i]) begin
      if (eqd_history[channel][onu][i].frame <= frame) value = eqd_history[channel][onu][i].eqd;
    end
    return value;
  endfunction

  function void apply_eqd(int unsigned channel, map_eqd_t record);
    eqd_change_t change;
    change.frame = record.effective_frame;
    change.eqd   = record.eqd;
    eqd_history[channel][record.onu].push_back(change);
    while (eqd_history[channel][record.onu].size() > 4) begin
      eqd_initial[channel][record.onu] = eqd_history[channel][record.onu][0].eqd;
      void'(eqd_history[channel][record.onu].pop_front());
    end
  endfunction

  // Arrival offset of a burst against its granted word
  function longint arrival_offset(int unsigned channel, int unsigned onu, longint unsigned frame);
    return longint'(delay_words(onu, frame)) + longint'(eqd_at(channel, onu, frame)) -
        longint'(EQD_TARGET);
  endfunction

  // Keep the fiber continuous when the frame numbers restart
  function void word_restart(longint unsigned last_frame);
    frame_offset += last_frame + 1;
    foreach (answers[c]) answers[c] = {};
    for (int c = 0; c < TB_CHANNELS; c++) begin
      foreach (eqd_history[c][o]) begin
        eqd_initial[c][o] = eqd_at(c, o, '1);
        eqd_history[c][o] = {};
      end
    end
  endfunction

  function void frame_tick();
    foreach (backlog[q]) begin
      if (saturated[q]) backlog[q] = 64'hF000_0000;
      else if (backlog[q] + rate[q] > 64'hFFFF_FFFF) backlog[q] = 64'hFFFF_FFFF;
      else backlog[q] += rate[q];
    end
  endfunction

  // Decide how a granted burst arrives
  function void plan_burst(elw_tb_burst burst);
    longint offset;
    offset = arrival_offset(burst.channel, burst.onu, burst.frame);
    if (silent[burst.onu]) begin
      burst.missing = 1;
    end else if (miss_count[burst.onu] > 0) begin
      miss_count[burst.onu]--;
      burst.missing = 1;
    end else if (runt_count[burst.onu] > 0) begin
      runt_count[burst.onu]--;
      burst.runt = 1;
    end
    if (burst.missing) missing_bursts[burst.onu]++;
    if (late_count[burst.onu] > 0 && !burst.missing) begin
      late_count[burst.onu]--;
      burst.late = 1;
      offset += late_words[burst.onu];
    end
    burst.arrival   = longint'(burst.ideal) + offset;
    burst.done_word = span_max(burst.ideal, burst.arrival) + burst.payload + 8;
  endfunction

  // Drain the queues of a finished burst and produce the framer records
  function void finish_burst(elw_tb_burst burst, elw_tb_tables tables, elw_tb_measure measure,
                             ref bit [63:0] records[$]);
    arrival_rec_t arrival;
    report_rec_t report;
    map_grant_t grant;
    longint unsigned bytes;
    foreach (burst.grants[i]) begin
      grant = map_grant_t'(burst.grants[i]);
      bytes = 64'(grant.length) * 8;
      if (bytes > backlog[grant.queue]) bytes = backlog[grant.queue];
      if (burst.missing) bytes = 0;
      else if (burst.runt) bytes = bytes / 2;
      backlog[grant.queue] -= bytes;
      arrival.kind = UP_ARRIVAL;
      arrival.queue = grant.queue;
      arrival.frame = burst.frame[15:0];
      arrival.status = burst.missing ? ARRIVAL_MISSING : burst.runt ? ARRIVAL_RUNT :
          ARRIVAL_RECEIVED;
      arrival.granted_words = grant.length;
      arrival.received_bytes = bytes[RXBYTES_W-1:0];
      records.push_back(64'(arrival));
      if (!burst.missing && !burst.runt) measure.received(grant.queue, burst.frame, grant.length);
    end
    if (burst.missing || burst.runt) return;
    foreach (tables.onu_queues[burst.onu][i]) begin
      int unsigned queue;
      queue = tables.onu_queues[burst.onu][i];
      report.kind = UP_REPORT;
      report.queue = queue;
      report.frame = 16'(burst.arrival / FRAME_WORDS);
      report.reserved = '0;
      report.backlog_bytes = backlog[queue][31:0];
      records.push_back(64'(report));
    end
  endfunction
endclass
