// Reset test

// Read the unexpected-delimiter counter of a channel
task automatic read_unexpected(int unsigned channel, output bit [31:0] count);
  reg_read(16'(TABLE_ONU_STATS + (NUM_ONUS + channel) * 4), count);
endtask

localparam int unsigned RESET_DRIFT_ONU = 0;
localparam int RESET_DRIFT_PER_FRAME = 50_000;
localparam int unsigned RESET_DRIFT_FIRST = 2;
localparam int unsigned RESET_DRIFT_WAIT = 20;

// Count the EqD updates of an ONU from a record index on that move it off a given EqD
function automatic int unsigned resets_eqd_updates(int unsigned onu, int unsigned first,
                                                   int unsigned eqd);
  map_eqd_t record;
  int unsigned count;
  count = 0;
  for (int i = first; i < env.eqd_records.size(); i++) begin
    record = map_eqd_t'(env.eqd_records[i]);
    if (record.onu == onu && record.eqd != eqd) count++;
  end
  return count;
endfunction

// Wait until an ONU gets an EqD update off a given EqD, for at most RESET_DRIFT_WAIT ticks
task automatic resets_wait_update(int unsigned onu, int unsigned first, int unsigned eqd,
                                  string when);
  repeat (RESET_DRIFT_WAIT) begin
    if (resets_eqd_updates(onu, first, eqd) > 0) break;
    wait_ticks(1);
  end
  check(resets_eqd_updates(onu, first, eqd) > 0, $sformatf("onu %0d got an EqD update %s", onu, when
        ));
endtask

// Core reset alone and word reset alone in mid-traffic, with an access right after each. With
// +reset_drift, ONU 0 drifts one word every 20 frames from just before the word reset, which
// comes while the effective frame of its first EqD update is still ahead. Its next crossing
// falls on the new timeline, where it must get its next update.
task automatic test_resets();
  bit [31:0] unexpected_before;
  bit [31:0] unexpected_after;
  bit [7:0] types[$];
  bit [15:0] ids[$];
  int unsigned served_before;
  int unsigned normal_before;
  bit reset_drift;
  int unsigned records_before;
  int unsigned eqd_before;

  reset_drift = $test$plusargs("reset_drift");
  setup_basic();
  start_building();
  wait_ticks(env.tables.map_lead + 3);
  frame_start_check = 1;

  info("resets: core reset alone");
  wait_word(40_000);
  u_host.delay_max  = 0;
  u_host.tick_guard = 0;
  fork
    reset_core(24);
    begin
      // Hold a read through the reset, it must be served only after the release
      wait_core(4);
      u_host.read_expect(REG_ID, BLOCK_ID);
    end
  join
  u_host.read_expect(REG_CONTROL, 32'h0, 32'h1);
  u_host.read_expect(REG_MAP_LEAD, 32'd4, 32'hF);
  u_host.read_expect(REG_NEXT_FRAME, 32'h0);
  u_host.read_expect(REG_STATUS, 32'h2, 32'h1B);

  // Present a write in the first cycle after the next core reset ends
  wait_word(40_000);
  reset_core(8);
  u_host.write_expect(REG_QUANTUM, 32'd100, RESP_OKAY);
  u_host.read_expect(REG_QUANTUM, 32'd100, 32'hFFFF);
  u_host.delay_max  = 3;
  u_host.tick_guard = 1;
  reg_write(REG_QUANTUM, 32'd64);

  info("resets: building again after the core reset");
  setup_basic(0);
  start_building();
  wait_ticks(env.tables.map_lead + 4);
  check(env.measure.outcomes[COMMIT_NORMAL] > 0, "maps committed after the core reset");

  info("resets: word reset alone");
  read_unexpected(0, unexpected_before);
  drain_events(types, ids);
  served_before = dynamic_so_far(9);

  // Keep the delay of ONU 0 in whole words, start its drift and wait for its first update
  if (reset_drift) begin
    eqd_before = env.onus.eqd_at(0, RESET_DRIFT_ONU, current_frame);
    env.onus.set_fiber(RESET_DRIFT_ONU, env.onus.delay_words(RESET_DRIFT_ONU, current_frame),
                       1_000_000 - RESET_DRIFT_PER_FRAME * RESET_DRIFT_FIRST, RESET_DRIFT_PER_FRAME,
                       current_frame);
    records_before = env.eqd_records.size();
    info($sformatf(
         "resets: onu %0d drifts one word every %0d frames from frame %0d",
         RESET_DRIFT_ONU,
         1_000_000 / RESET_DRIFT_PER_FRAME,
         current_frame
         ));
    resets_wait_update(RESET_DRIFT_ONU, records_before, eqd_before, "before the word reset");
    eqd_before = env.onus.eqd_at(0, RESET_DRIFT_ONU, '1);
    records_before = env.eqd_records.size();
    info($sformatf(
         "resets: onu %0d updated to EqD %0d in frame %0d",
         RESET_DRIFT_ONU,
         eqd_before,
         current_frame
         ));
  end
  wait_word(30_000);
  fork
    begin
      @(negedge clk_word);
      #100;
      info("word reset");
      rst_word_n   = 0;
      tick_pending = 0;
      env.word_restart(current_frame);
      repeat (300) @(negedge clk_word);

      // Pulse the delimiter in the first word after the release
      g_channel[0].u_phy.pulse_after_release = RESET_SYNC_CYCLES;
      #100;
      rst_word_n = 1;
    end
    begin
      wait_core(200);
      u_host.tick_guard = 0;
      u_host.read_expect(REG_STATUS, 32'h0, 32'h2);
      while (rst_word_n !== 1'b1) @(negedge clk_core);
      u_host.read_expect(REG_ID, BLOCK_ID);
      u_host.tick_guard = 1;
    end
  join
  wait_ticks(1);
  u_host.read_expect(REG_STATUS, 32'h2, 32'h2);
  read_unexpected(0, unexpected_after);
  check(unexpected_after == unexpected_before + 1, $sformatf(
        "unexpected delimiters went from %0d to %0d after a pulse right after the word reset",
        unexpected_before,
        unexpected_after
        ));
  drain_events(types, ids);
  check(count_events(types, ids, EVT_TIMELINE_RESTART, 0) == 1, "EVT_TIMELINE_RESTART raised once");

  info("resets: reports and drift tracking resume on the new timeline");
  normal_before = env.measure.outcomes[COMMIT_NORMAL];
  wait_ticks(env.tables.map_lead + 6);
  check(env.measure.outcomes[COMMIT_NORMAL] >= normal_before + 4 * NUM_CHANNELS,
        "maps committed after the word reset");
  check(dynamic_so_far(9) > served_before, "queue 9 granted again after the word reset");
  check(frame_start_resets == 1, "frame_start_o watched through one word reset");

  // Run until the drifting ONU gets its update on the new timeline
  if (reset_drift) begin
    resets_wait_update(RESET_DRIFT_ONU, records_before, eqd_before, "on the new timeline");
    eqd_before = env.onus.eqd_at(0, RESET_DRIFT_ONU, '1);
    info($sformatf(
         "resets: onu %0d at EqD %0d in frame %0d of the new timeline",
         RESET_DRIFT_ONU,
         eqd_before,
         current_frame
         ));
  end
  expect_strobes();
endtask
