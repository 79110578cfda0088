// Map lead test

// One period of building at one lead, and the maps since the last timeline restart
typedef struct {
  bit built;
  int unsigned last;
  int unsigned first;
  int unsigned first_rx;
  int unsigned builds;
  int unsigned maps;
  int unsigned headers_before[TB_CHANNELS];
  int unsigned headers_since_restart[TB_CHANNELS];
} lead_run_t;

function automatic void lead_run_start(ref lead_run_t run);
  run.built  = 0;
  run.builds = 0;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    run.headers_before[c] = env.sinks[c].normal_headers.size();
    run.headers_since_restart[c] = run.headers_before[c];
  end
endfunction

// Read NEXT_FRAME and compare it with the model
task automatic check_next_frame(string when);
  bit [31:0] data;
  reg_read(REG_NEXT_FRAME, data);
  check(data == model.next_frame(), $sformatf(
        "map_lead: NEXT_FRAME %0d %s, model %0d", data, when, model.next_frame()));
endtask

// Enable building and check the first build against the frame schedule, then every tick's
// NEXT_FRAME. The first build is R + L unless the last frame built since the restart is at or
// after it, and then it is the frame after that one. When the tables swapped at a disabled tick
// or swap at the first tick, that build skips the frame after the last one built.
task automatic lead_enable(ref lead_run_t run, input int unsigned lead,
                           input int unsigned active_ticks, input int unsigned disabled_ticks,
                           input bit commit_first = 0, input bit swapped = 0);
  int unsigned lead_frame;
  int unsigned expected;
  int skipped;

  for (int c = 0; c < NUM_CHANNELS; c++) run.headers_before[c] = env.sinks[c].normal_headers.size();
  set_enable(1);

  // Commit before the first build, which swaps it at once even when it keeps the count
  if (commit_first) commit();
  else wait_ticks(1);
  run.first_rx = current_frame;
  lead_frame = current_frame + lead;
  expected = lead_frame;
  if (run.built && int'(run.last - lead_frame) >= 0) expected = run.last + 1;
  if (run.built && (swapped || commit_first) && int'(run.last + 1 - lead_frame) >= 0) begin
    expected = run.last + 2;
  end
  run.first = model.last_built_frame();
  skipped   = run.built ? int'(run.first - run.last) - 1 : 0;
  info($sformatf(
       "map_lead: lead %0d after %0d disabled ticks builds frame %0d at R + %0d, %0d frames skipped",
       lead,
       disabled_ticks,
       run.first,
       run.first - run.first_rx,
       skipped
       ));
  check(run.first == expected, $sformatf(
        "map_lead: first build at lead %0d is frame %0d, the frame schedule gives %0d",
        lead,
        run.first,
        expected
        ));
  check_next_frame("after the first build");

  for (int t = 1; t < active_ticks; t++) begin
    wait_ticks(1);
    check_next_frame($sformatf("after build %0d at lead %0d", t + 1, lead));
  end
  run.builds = active_ticks;
  run.maps += active_ticks;
endtask

// Check that the maps of the last period are for the frames the model built, once each
task automatic check_lead_maps(ref lead_run_t run);
  longint unsigned headers[$];
  int unsigned first_index;
  bit ok;

  check(model.last_built_frame() == run.first + run.builds - 1, $sformatf(
        "map_lead: model built frames %0d to %0d", run.first, model.last_built_frame()));
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    headers = env.sinks[c].normal_headers;
    first_index = run.headers_before[c];
    ok = headers.size() == first_index + run.builds;
    for (int i = 0; ok && i < run.builds; i++) ok = headers[first_index+i] == run.first + i;
    check(ok, $sformatf(
          "map_lead: channel %0d maps are for frames %0d to %0d, %0d maps seen",
          c,
          run.first,
          run.first + run.builds - 1,
          headers.size() - first_index
          ));

    // Check that no frame repeats since the restart
    ok = 1;
    for (int i = run.headers_since_restart[c] + 1; i < headers.size(); i++) begin
      if (int'(headers[i] - headers[i-1]) <= 0) ok = 0;
    end
    check(ok, $sformatf("map_lead: channel %0d map frames rise since the restart", c));
  end
  run.built = 1;
  run.last  = run.first + run.builds - 1;
endtask

// Disable building, check the maps of the last period, and keep building disabled
task automatic lead_disable(ref lead_run_t run, input int unsigned disabled_ticks);
  set_enable(0);
  wait_ticks(1);
  check_lead_maps(run);
  if (disabled_ticks > 1) wait_ticks(disabled_ticks - 1);
  check_next_frame("with building disabled");
endtask

// Change the lead with building disabled, then build at it
task automatic lead_step(ref lead_run_t run, input int unsigned lead,
                         input int unsigned disabled_ticks, input bit commit_first = 0);
  lead_disable(run, disabled_ticks);
  reg_write(REG_MAP_LEAD, 32'(lead));
  u_host.read_expect(REG_MAP_LEAD, 32'(lead), 32'hF);
  lead_enable(run, lead, 4, disabled_ticks, commit_first);
endtask

// Check the lead in effect, the distance of the first build from R
function automatic void check_lead_effect(lead_run_t run, int unsigned expected);
  check(run.first - run.first_rx == expected, $sformatf(
        "map_lead: frame %0d built at R + %0d, R + %0d expected",
        run.first,
        run.first - run.first_rx,
        expected
        ));
endfunction

localparam int unsigned LEAD_TAIL_QUEUE = 16;
localparam int unsigned LEAD_TAIL_OFFSET = 600;
localparam int unsigned LEAD_TAIL_LENGTH = 200;

// Add eight ONUs with one saturated best-effort queue each, of the largest weight and with every
// round allowed, so each map fills its frame and its last burst runs past the frame end up to the
// build limit
task automatic lead_fill_frames();
  int unsigned onu;
  reg_write(REG_QUANTUM, 32'd64);
  reg_write(REG_ROUND_LIMIT, 32'(MAX_ROUNDS));
  for (int k = 0; k < 8; k++) begin
    onu = 8 + k;
    add_random_onu(onu, k % 4, channels_of(onu));
    add_queue(LEAD_TAIL_QUEUE + k, onu, TIER_BEST_EFFORT, policy_of(channels_of(onu),
              LEAD_TAIL_QUEUE + k), (1 << WEIGHT_W) - 1, 0, 24_000, 0, 12_000, 0, 1);
  end
endtask

// Check that the last frame built on every channel carries a tail past the moved entry's start
function automatic void lead_check_tail(lead_run_t run);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    check(model.tail_valid[c] && model.tail_frame[c] == run.last &&
          model.tail_end[c] > int'(FRAME_WORDS + LEAD_TAIL_OFFSET), $sformatf(
          "map_lead: channel %0d frame %0d has footprints up to word %0d, past word %0d of the next",
          c,
          model.tail_frame[c],
          model.tail_end[c],
          LEAD_TAIL_OFFSET
          ));
  end
endfunction

// Maps bit-exact and built once each, in order, with the first build of each lead as the frame
// schedule gives it. The default sweeps the lead from 2 to 8, each set after two ticks with
// building disabled or as many as +lead_disabled_ticks asks for. +lead_lower lowers and raises
// the lead by steps with one to three disabled ticks, two of them with a commit before the first
// build, and +lead_restart restarts the timeline while a lowered lead keeps the old one.
// +lead_carried_tail fills every frame, so the last burst of each map runs past the frame end,
// then stops building for two ticks, lowers the lead from 8 to 3 and commits tables that move
// the first fixed entry of each channel into that tail. The commit swaps at the second disabled
// tick, and the first build on the new tables skips the frame that the tail of the last frame
// built on the old tables reaches.
task automatic test_map_lead();
  lead_run_t run;
  int unsigned disabled_ticks;
  int unsigned steps[11][4];

  if (!$value$plusargs("lead_disabled_ticks=%d", disabled_ticks)) disabled_ticks = 2;
  setup_basic();
  if ($test$plusargs("lead_carried_tail")) lead_fill_frames();
  commit();
  lead_run_start(run);
  run.maps = 0;
  info("map_lead: building enabled at lead 4");
  lead_enable(run, 4, env.tables.map_lead + 2, 0);

  if ($test$plusargs("lead_lower")) begin
    // Step as lead, disabled ticks, the lead in effect that the frame schedule gives, commit
    steps = '{
        '{8, 2, 8, 0},
        '{6, 2, 7, 1},
        '{4, 3, 4, 0},
        '{2, 1, 4, 1},
        '{2, 1, 3, 0},
        '{2, 1, 2, 0},
        '{8, 1, 8, 0},
        '{2, 1, 7, 0},
        '{5, 2, 5, 0},
        '{3, 1, 4, 0},
        '{3, 1, 3, 0}
    };
    foreach (steps[s]) begin
      lead_step(run, steps[s][0], steps[s][1], steps[s][3] != 0);
      check_lead_effect(run, steps[s][2]);
    end
  end else if ($test$plusargs("lead_carried_tail")) begin
    lead_step(run, 8, 2);
    check_lead_effect(run, 8);

    // Commit the moved entries while building is disabled, and lower the lead
    lead_disable(run, 1);
    lead_check_tail(run);
    info($sformatf(
         "map_lead: first fixed entry of each channel moves to word %0d after frame %0d",
         LEAD_TAIL_OFFSET,
         run.last
         ));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      add_periodic(c, 0, PERIODIC_FIXED, 2 * c, c, LEAD_TAIL_OFFSET, LEAD_TAIL_LENGTH);
    end
    reg_write(REG_MAP_LEAD, 32'd3);
    commit();
    check(!model.commit_pending(), "map_lead: commit swapped at a tick with building disabled");
    lead_enable(run, 3, 4, 2, 0, 1);
    check(run.first == run.last + 2, $sformatf(
          "map_lead: first build on the new tables is frame %0d, frame %0d on the old ones was last",
          run.first,
          run.last
          ));
  end else if ($test$plusargs("lead_restart")) begin
    lead_step(run, 2, 1);
    check_lead_effect(run, 3);

    // Restart the timeline with building disabled, so the next build takes the new lead
    lead_disable(run, 1);
    word_reset(300);
    wait_ticks(2);
    check_next_frame("after the timeline restart");
    lead_run_start(run);
    lead_enable(run, 2, 4, 3);
    check_lead_effect(run, 2);
    lead_step(run, 4, 1);
    check_lead_effect(run, 4);
  end else begin
    for (int unsigned lead = MIN_LEAD; lead <= MAX_LEAD; lead++) begin
      lead_step(run, lead, disabled_ticks);
    end
  end

  lead_disable(run, MAX_LEAD + 2);
  expect_outcomes(run.maps * NUM_CHANNELS);
  expect_strobes();
endtask
