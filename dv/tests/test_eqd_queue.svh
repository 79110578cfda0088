// Host EqD writes against the depth of the host update queue

typedef struct {
  int unsigned onu;
  int unsigned value;
} eqd_write_t;

localparam int unsigned EQD_QUEUE_ONU = 40;

eqd_write_t eqd_accepted[TB_CHANNELS][$];
eqd_write_t eqd_refused[TB_CHANNELS][$];

// Write one EqD entry and expect OKAY, or SLVERR where the model finds the queue full
task automatic eqd_queue_write(int unsigned channel, int unsigned onu, int unsigned value);
  bit [15:0] address;
  bit [1:0] response;
  bit refused;
  int unsigned queued;
  eqd_write_t write;
  address = 16'(TABLE_EQD + channel * CHANNEL_STRIDE + onu * 4);
  refused = model.eqd_write_refused(address);
  queued  = model.host_updates_queued(channel);
  u_host.write(address, 32'(value), response);
  check(response == (refused ? RESP_SLVERR : RESP_OKAY), $sformatf(
        "channel %0d EqD write of onu %0d with %0d queued host writes: response %0d, %0d expected",
        channel,
        onu,
        queued,
        response,
        refused ? RESP_SLVERR : RESP_OKAY
        ));
  write.onu   = onu;
  write.value = value;
  if (response == RESP_OKAY) eqd_accepted[channel].push_back(write);
  else eqd_refused[channel].push_back(write);
endtask

// Check that the committed maps of a channel carry exactly the accepted writes in their order,
// and that the table reads the last accepted value of every ONU written
task automatic eqd_queue_check(int unsigned channel, int unsigned first_commit);
  int unsigned sent[int unsigned][$];
  int unsigned expected[int unsigned][$];
  int unsigned last[int unsigned];
  int unsigned records;
  int unsigned held;
  eqd_write_t write;
  bit [31:0] data;
  elw_tb_eqd_commit commit;
  records = 0;
  for (int i = first_commit; i < env.sinks[channel].eqd_commits.size(); i++) begin
    commit = env.sinks[channel].eqd_commits[i];
    foreach (commit.records[r]) begin
      sent[commit.records[r].onu].push_back(commit.records[r].eqd);
      records++;
    end
  end
  foreach (eqd_accepted[channel][i]) begin
    expected[eqd_accepted[channel][i].onu].push_back(eqd_accepted[channel][i].value);
    last[eqd_accepted[channel][i].onu] = eqd_accepted[channel][i].value;
  end
  check(records == eqd_accepted[channel].size(), $sformatf(
        "channel %0d maps carry %0d EqD records for %0d writes answered OKAY",
        channel,
        records,
        eqd_accepted[channel].size()
        ));
  foreach (expected[onu]) begin
    if (!sent.exists(onu)) sent[onu] = {};
    check(sent[onu].size() == expected[onu].size(), $sformatf(
          "channel %0d onu %0d: %0d EqD records sent for %0d writes answered OKAY",
          channel,
          onu,
          sent[onu].size(),
          expected[onu].size()
          ));
    foreach (expected[onu][k]) begin
      if (k >= sent[onu].size()) break;
      check(sent[onu][k] == expected[onu][k], $sformatf(
            "channel %0d onu %0d: EqD record %0d carries %0d, write answered OKAY %0d",
            channel,
            onu,
            k,
            sent[onu][k],
            expected[onu][k]
            ));
    end
  end
  foreach (eqd_refused[channel][i]) begin
    write = eqd_refused[channel][i];
    check(!sent.exists(write.onu) || !listed(sent[write.onu], write.value), $sformatf(
          "channel %0d onu %0d: refused EqD %0d sent in a map", channel, write.onu, write.value));
  end
  foreach (last[onu]) begin
    reg_read(16'(TABLE_EQD + channel * CHANNEL_STRIDE + onu * 4), data);
    held = model.eqd(channel, onu);
    check(data[EQD_W-1:0] == last[onu] && data[EQD_W-1:0] == held, $sformatf(
          "channel %0d EqD of onu %0d reads %0d, last accepted write %0d, model %0d",
          channel,
          onu,
          data[EQD_W-1:0],
          last[onu],
          held
          ));
  end
endtask

// The host writes the EqD entries of all 256 ONUs of channel 0 between two builds, so the host
// update queue holds 256 writes. It then writes a second value to 1 to 16 ONUs without traffic,
// some before the next build, which find the queue full, and the rest after it, when the build
// has taken eight. The dual build also writes a channel 1 entry while channel 0 is full.
task automatic test_eqd_queue();
  int unsigned first_values[NUM_ONUS];
  int unsigned seconds;
  int unsigned early;
  int unsigned onus[$];
  int unsigned first_commit[TB_CHANNELS];
  int unsigned host_from;
  int unsigned model_from;
  int unsigned starts;
  int unsigned accepted;
  int unsigned events;
  int unsigned model_events;
  int unsigned ticks;

  // Give each channel one ONU with a fixed burst, at the least map lead to keep the run short
  setup_profiles();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    add_random_onu(EQD_QUEUE_ONU + c, 0, 2'(1 << c));
    add_queue(EQD_QUEUE_ONU + c, EQD_QUEUE_ONU + c, TIER_NON_ASSURED,
              (c == 0) ? POLICY_CH0 : POLICY_CH1, 16, 200, 1200, 0, 600, 0);
    add_periodic(c, 0, PERIODIC_FIXED, EQD_QUEUE_ONU + c, EQD_QUEUE_ONU + c, 24_000, 200);
  end
  reg_write(REG_MAP_LEAD, MIN_LEAD);
  start_host_drain();
  start_building();
  for (ticks = 0; ticks < 8 && !model.eqd_settled(); ticks++) wait_ticks(1);
  wait_ticks(1);
  check(model.eqd_settled(), "setup EqD updates settled");
  host_drain_once();
  host_from  = host_events.size();
  model_from = model.event_count(EVT_EQD_UPDATE);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    first_commit[c] = env.sinks[c].eqd_commits.size();
    eqd_accepted[c] = {};
    eqd_refused[c]  = {};
  end

  // Keep the EqD of the ONU with traffic on channel 0 and move every other one
  seconds = $urandom_range(16, 1);
  early   = $urandom_range(seconds, 1);
  for (int o = 0; o < NUM_ONUS; o++) begin
    if (o == EQD_QUEUE_ONU) first_values[o] = model.eqd(0, o);
    else first_values[o] = $urandom_range(EQD_TARGET, 1000);
    if (o < EQD_QUEUE_ONU || o > EQD_QUEUE_ONU + 1) onus.push_back(o);
  end
  onus.shuffle();
  wait_word(1000);
  starts = frame_starts;
  info($sformatf("eqd_queue: EqD of all %0d ONUs of channel 0 written", NUM_ONUS));
  for (int o = 0; o < NUM_ONUS; o++) eqd_queue_write(0, o, first_values[o]);

  // Write second values before the next build, and one channel 1 entry in the dual build
  info($sformatf("eqd_queue: second EqD of %0d ONUs before the next build", early));
  for (int i = 0; i < early; i++) eqd_queue_write(0, onus[i], first_values[onus[i]] + 1 + i);
  if (NUM_CHANNELS > 1) eqd_queue_write(1, onus[seconds], $urandom_range(EQD_TARGET, 1000));
  check(frame_starts == starts, $sformatf(
        "eqd_queue: writes before the next build ended %0d ticks later", frame_starts - starts));

  // Write the rest once the next build has taken its updates
  wait_ticks(1);
  info($sformatf(
       "eqd_queue: second EqD of %0d ONUs after the build of frame %0d",
       seconds - early,
       model.last_built_frame()
       ));
  for (int i = early; i < seconds; i++) eqd_queue_write(0, onus[i], first_values[onus[i]] + 1 + i);
  accepted = eqd_accepted[0].size();
  info($sformatf(
       "eqd_queue: %0d writes of channel 0 answered OKAY, %0d refused",
       accepted,
       eqd_refused[0].size()
       ));
  check(eqd_refused[0].size() > 0, "eqd_queue: a write found the queue full");

  // Run until every accepted write has taken effect, eight a frame
  for (ticks = 0; ticks < NUM_ONUS / MAX_EQD_PER_FRAME + 8 && !model.eqd_settled(); ticks++) begin
    wait_ticks(1);
  end
  check(model.eqd_settled(), $sformatf("eqd_queue: updates settled after %0d ticks", ticks));
  wait_ticks(1);
  host_drain_once();

  for (int c = 0; c < NUM_CHANNELS; c++) eqd_queue_check(c, first_commit[c]);
  events = 0;
  for (int i = host_from; i < host_events.size(); i++) begin
    if (host_events[i].kind == EVT_EQD_UPDATE) events++;
  end
  accepted = 0;
  for (int c = 0; c < NUM_CHANNELS; c++) accepted += eqd_accepted[c].size();
  model_events = model.event_count(EVT_EQD_UPDATE) - model_from;
  check(events == accepted && events == model_events, $sformatf(
        "eqd_queue: %0d EVT_EQD_UPDATE events read for %0d writes answered OKAY, model %0d",
        events,
        accepted,
        model_events
        ));
  expect_outcomes(8 * NUM_CHANNELS);
  expect_strobes();
endtask
