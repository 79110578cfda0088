// Drift test

int unsigned eqd_reads_between;
bit eqd_reads_running;

// Read the EqD entries of every map with EqD updates once its tlast beat is taken, until the test
// ends. A read that completes before the next frame start counts as a read between the commit
// and the tick.
task automatic start_eqd_reads();
  if (eqd_reads_running) return;
  eqd_reads_running = 1;
  eqd_reads_between = 0;
  info("host reads the EqD entries of each map with EqD updates after its last beat");
  fork
    while (!ending) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        while (env.sinks[c].eqd_commits.size() > 0) begin
          read_committed_eqd(c, env.sinks[c].eqd_commits.pop_front());
        end
      end
      @(negedge clk_core);
    end
  join_none
endtask

task automatic read_committed_eqd(int unsigned channel, elw_tb_eqd_commit commit);
  int unsigned written[int unsigned];
  int unsigned expected;
  bit [31:0] data;

  // Take the last record of each ONU, which the table keeps
  foreach (commit.records[i]) written[commit.records[i].onu] = commit.records[i].eqd;
  foreach (written[onu]) begin
    reg_read(16'(TABLE_EQD + channel * CHANNEL_STRIDE + onu * 4), data);
    expected = model.eqd(channel, onu);
    check(data[EQD_W-1:0] == expected, $sformatf(
          "channel %0d EqD of onu %0d reads %0d after the commit of frame %0d, model %0d",
          channel,
          onu,
          data[EQD_W-1:0],
          commit.frame,
          expected
          ));
    if (frame_starts != commit.frame_starts_seen) continue;
    check(expected == written[onu], $sformatf(
          "model holds EqD %0d of onu %0d on channel %0d before the tick, %0d committed",
          expected,
          onu,
          channel,
          written[onu]
          ));
    eqd_reads_between++;
  end
endtask

// Kinds and identifiers of the compared events, in stream order
typedef struct {
  event_type_e kind;
  int unsigned id;
} ordered_event_t;

// Sort each run of consecutive EVT_EQD_UPDATE events by ONU. The specification raises every
// update of a map at its commit but does not order the updates of two maps committed in one cycle
// when one map holds more than one.
function automatic void sort_update_runs(ref ordered_event_t list[$]);
  int unsigned ids[$];
  int first;
  int last;
  first = 0;
  while (first < list.size()) begin
    if (list[first].kind != EVT_EQD_UPDATE) begin
      first++;
      continue;
    end
    last = first;
    ids  = {};
    while (last < list.size() && list[last].kind == EVT_EQD_UPDATE) begin
      ids.push_back(list[last].id);
      last++;
    end
    ids.sort();
    foreach (ids[i]) list[first+i].id = ids[i];
    first = last;
  end
endfunction

// Compare the events of the given kinds that the host read with the model's, in order, from the
// given positions of both lists on. With strict clear, runs of EqD updates are compared as sets.
task automatic check_event_order(string label, event_type_e kinds[$], bit strict = 1,
                                 int unsigned host_from = 0, int unsigned model_from = 0);
  ordered_event_t seen[$];
  ordered_event_t expected[$];
  ordered_event_t item;
  int unsigned count;
  for (int i = host_from; i < host_events.size(); i++) begin
    foreach (kinds[k]) begin
      if (host_events[i].kind != kinds[k]) continue;
      item.kind = kinds[k];
      item.id   = host_events[i].id;
      seen.push_back(item);
    end
  end
  for (int i = model_from; i < model.events.size(); i++) begin
    foreach (kinds[k]) begin
      if (model.events[i].kind != kinds[k]) continue;
      item.kind = kinds[k];
      item.id   = model.events[i].id;
      expected.push_back(item);
    end
  end
  if (!strict) begin
    sort_update_runs(seen);
    sort_update_runs(expected);
  end
  check(seen.size() == expected.size(), $sformatf(
        "%s: host read %0d events of the compared kinds, model %0d",
        label,
        seen.size(),
        expected.size()
        ));
  count = (seen.size() < expected.size()) ? seen.size() : expected.size();
  for (int i = 0; i < count; i++) begin
    if (seen[i].kind == expected[i].kind && seen[i].id == expected[i].id) continue;
    check(0, $sformatf(
          "%s: event %0d is %s id %0d, model %s id %0d",
          label,
          i,
          seen[i].kind.name(),
          seen[i].id,
          expected[i].kind.name(),
          expected[i].id
          ));
    return;
  end
  info($sformatf("%s: %0d events in the model's order", label, count));
endtask

// Random fiber delays and drift with back-to-back bursts at drift margin 1, and an ONU whose
// fixed grant runs over the frame boundary
task automatic test_drift();
  int unsigned crossing;
  int unsigned offset;
  int unsigned updates_for[int unsigned];
  int unsigned eqd_start[NUM_ONUS];
  bit [1:0] channels;
  int unsigned home;
  int unsigned next_entry[TB_CHANNELS];

  setup_profiles();
  reg_write(REG_FILTER_COUNT, 32'd2);
  reg_write(REG_REPORT_POLL, {16'd16, 8'd0, 8'd2});
  next_entry[0] = 0;
  next_entry[1] = 0;

  // Cross a word boundary a few frames after the first bursts
  crossing = env.tables.map_lead + 6;
  for (int o = 0; o < 8; o++) begin
    channels = channels_of(o);
    if (o == 0 || o == 7) begin
      add_onu(o, o % 4, channels, $urandom_range(40_000, 500), 1_000_000 - 1000 * crossing, 1000);
    end else if (o == 1) begin
      add_onu(o, o % 4, channels, $urandom_range(40_000, 500), 1000 * crossing - 500, -1000);
    end else begin
      add_onu(o, o % 4, channels, $urandom_range(40_000, 500), $urandom_range(999_999, 0),
              $urandom_range(2000, 0) - 1000);
    end
    eqd_start[o] = env.onus.eqd_initial[0][o];
    add_queue(2 * o, o, TIER_NON_ASSURED, policy_of(channels, 2 * o), 32, (o == 7) ? 400 : 300,
              1200, 50, 700, 2000);
    add_queue(2 * o + 1, o, TIER_BEST_EFFORT, policy_of(channels, 2 * o + 1), 8, 0, 1200, 0, 900,
              6000);
  end

  // Fixed grants packed back to back, footprint end against the next footprint start
  offset = 1000;
  for (int o = 0; o < 7; o++) begin
    channels = channels_of(o);
    home = (channels == 2'b10) ? 1 : 0;
    add_periodic(home, next_entry[home], PERIODIC_FIXED, 2 * o, o,
                 offset +
                 env.tables.profile_shadow[o%4].guard + env.tables.profile_shadow[o%4].preamble +
                 env.tables.profile_shadow[o%4].delimiter + 1,
                 300);
    next_entry[home]++;
    offset += 1 + env.tables.profile_shadow[o%4].guard + env.tables.profile_shadow[o%4].preamble +
        env.tables.profile_shadow[o%4].delimiter + 300 + 1;
  end

  // ONU 7 holds a fixed grant across the frame boundary
  channels = channels_of(7);
  home = (channels == 2'b10) ? 1 : 0;
  add_periodic(home, next_entry[home], PERIODIC_FIXED, 14, 7, WORDS_PER_FRAME - 200, 400);
  next_entry[home]++;

  // Discovery windows every other frame in the middle of the frame
  reg_write(REG_DISCOVERY, {13'd0, 3'd0, 8'd2, 7'd0, 1'b1});
  reg_write(REG_DISCOVERY_WINDOW, 32'd20_000);
  reg_write(REG_DISCOVERY_LENGTH, 32'd1000);

  start_host_drain();
  start_eqd_reads();
  start_building();
  wait_ticks(env.tables.map_lead + 18);
  host_drain_once();
  check(env.windows_seen > 0, $sformatf("%0d quiet windows checked", env.windows_seen));
  expect_outcomes(18 * NUM_CHANNELS);
  expect_strobes();

  // Each ONU that crossed a word boundary gets an EqD update, the spanning ONU included
  foreach (env.eqd_records[i]) begin
    map_eqd_t record;
    record = map_eqd_t'(env.eqd_records[i]);
    if (record.eqd != eqd_start[record.onu]) begin
      if (!updates_for.exists(record.onu)) updates_for[record.onu] = 0;
      updates_for[record.onu]++;
    end
  end
  for (int o = 0; o < 8; o++) begin
    if (o == 0 || o == 1 || o == 7) begin
      check(updates_for.exists(o), $sformatf("onu %0d got an EqD update after its drift", o));
    end
  end
  info($sformatf("drift: %0d ONUs got EqD updates", updates_for.size()));

  // Expect EVT_EQD_UPDATE at the table write, in the model's place among the window events
  check(eqd_reads_between > 0, $sformatf(
        "%0d EqD entries read between their map's commit and the next tick", eqd_reads_between));
  check_event_order("drift", {EVT_EQD_UPDATE, EVT_RANGING_SILENT, EVT_MAP_FALLBACK, EVT_MAP_LOST},
                    0);
endtask
