// Frame number wrap

localparam int unsigned FRAME_WRAP_AGE_LIMIT = 64;
localparam int unsigned FRAME_WRAP_SILENT_ONU = 7;
localparam int unsigned FRAME_WRAP_BACKLOG_BYTES = 4000;
localparam int unsigned FRAME_WRAP_FRAME_LIMIT = 150;
localparam int unsigned FRAME_WRAP_LEAD = 8;

// Queues of the silent ONU, whose only reports are the ones the test sends
localparam int unsigned FRAME_WRAP_AGING_QUEUE = 2 * FRAME_WRAP_SILENT_ONU;
localparam int unsigned FRAME_WRAP_AHEAD_QUEUE = 2 * FRAME_WRAP_SILENT_ONU + 1;

typedef struct {
  string name;
  int unsigned queue;
  bit [15:0] frame;
} frame_wrap_report_t;

// Send one report through the framer of channel 0 and wait until the core has taken it
task automatic frame_wrap_send(frame_wrap_report_t report);
  report_rec_t record;
  int unsigned delivered;
  record = '0;
  record.kind = UP_REPORT;
  record.queue = 10'(report.queue);
  record.frame = report.frame;
  record.backlog_bytes = FRAME_WRAP_BACKLOG_BYTES;
  info($sformatf(
       "frame_wrap: %s, queue %0d, report frame 0x%04h in receiver frame %0d (0x%04h)",
       report.name,
       report.queue,
       report.frame,
       current_frame,
       16'(current_frame)
       ));
  delivered = env.receivers[0].delivered;
  env.receivers[0].upstream.push_back(64'(record));
  for (int f = 0; f < 3 && env.receivers[0].upstream.size() > 0; f++) wait_ticks(1);
  check(env.receivers[0].upstream.size() == 0 && env.receivers[0].delivered > delivered, $sformatf(
        "%s: report taken by the core", report.name));

  // Log what the model holds for the queue after the report
  info($sformatf(
       "frame_wrap: %s taken, model report frame 0x%04h, last grant frame 0x%04h, %0d words in flight, %0d stale reports",
       report.name,
       model.report_frame[report.queue],
       16'(model.last_grant[report.queue]),
       model.in_flight[report.queue],
       model.report_counter(
           2
       )
       ));
endtask

// Compare the queue state and the report counters with the model after the frame's records
task automatic frame_wrap_compare(string label, ref int unsigned stale_events);
  bit [31:0] data;
  bit [7:0] types[$];
  bit [15:0] ids[$];
  int unsigned queues[2];
  queues[0] = FRAME_WRAP_AGING_QUEUE;
  queues[1] = FRAME_WRAP_AHEAD_QUEUE;

  // Read after the build and the record window of the frame
  wait_ticks(1);
  wait_core(REPORT_WINDOW_CLOSE + 500);

  foreach (queues[i]) begin
    reg_read(16'(TABLE_QUEUE_STATE + queues[i] * 16), data);
    check(data == model.backlog[queues[i]], $sformatf(
          "%s: queue %0d backlog %0d words, model %0d",
          label,
          queues[i],
          data,
          model.backlog[queues[i]]
          ));
    reg_read(16'(TABLE_QUEUE_STATE + queues[i] * 16 + 4), data);
    check(data == model.in_flight[queues[i]], $sformatf(
          "%s: queue %0d in flight %0d words, model %0d",
          label,
          queues[i],
          data,
          model.in_flight[queues[i]]
          ));
    reg_read(16'(TABLE_QUEUE_STATE + queues[i] * 16 + 8), data);
    check(data[15:0] == model.report_frame[queues[i]], $sformatf(
          "%s: queue %0d report frame 0x%04h, model 0x%04h",
          label,
          queues[i],
          data[15:0],
          model.report_frame[queues[i]]
          ));
    check(data[31:16] == 16'(model.last_grant[queues[i]]), $sformatf(
          "%s: queue %0d last grant frame 0x%04h, model 0x%04h",
          label,
          queues[i],
          data[31:16],
          16'(model.last_grant[queues[i]])
          ));
  end

  // Expect no demand from a report that has aged, which a frame exactly 2^15 before the receiver
  // frame has
  foreach (queues[i]) begin
    if (model.report_valid[queues[i]] && model.frame_diff16(
            model.report_frame[queues[i]], current_frame
        ) <= -int'(FRAME_WRAP_AGE_LIMIT)) begin
      reg_read(16'(TABLE_QUEUE_STATE + queues[i] * 16 + 12), data);
      check(data == 0, $sformatf(
            "%s: queue %0d demand %0d words from report frame 0x%04h, %0d frames from receiver frame 0x%04h, 0 expected as aged",
            label,
            queues[i],
            data,
            model.report_frame[queues[i]],
            model.frame_diff16(
                model.report_frame[queues[i]], current_frame
            ),
            16'(current_frame)
            ));
    end
  end

  // Count the stale drops among the frame's events
  drain_events(types, ids);
  stale_events += count_events(types, ids, EVT_REPORT_DROPPED, 2);

  // Compare the counters that the test's reports move
  for (int index = 0; index < 4; index++) begin
    reg_read(16'(TABLE_REPORT_COUNTERS + index * 4), data);
    check(data == model.report_counter(index), $sformatf(
          "%s: report counter %0d reads %0d, model %0d",
          label,
          index,
          data,
          model.report_counter(
              index
          )
          ));
  end
endtask

// Run a few frames and compare in each
task automatic frame_wrap_follow(string label, int unsigned frames, ref int unsigned stale_events);
  for (int f = 0; f < frames; f++) begin
    frame_wrap_compare($sformatf("%s, frame %0d", label, current_frame), stale_events);
  end
endtask

// Reports whose 16-bit frames lie across the wrap of the receiver frame's low bits and at the
// signed distance of 2^15, with demand, aging and stale drops compared with the model
task automatic frame_wrap_records();
  frame_wrap_report_t report;
  bit [7:0] types[$];
  bit [15:0] ids[$];
  int unsigned stale_events;
  int unsigned stale_before;
  bit [15:0] stored;

  setup_basic();
  env.onus.silent[FRAME_WRAP_SILENT_ONU] = 1;
  reg_write(REG_AGE_LIMIT, FRAME_WRAP_AGE_LIMIT);
  start_building();
  wait_ticks(2);
  drain_events(types, ids);
  stale_events = 0;

  // Age a report from before the wrap of the low 16 bits
  check(current_frame + 6 < FRAME_WRAP_AGE_LIMIT, $sformatf(
        "receiver frame %0d lies within %0d frames of frame 0", current_frame, FRAME_WRAP_AGE_LIMIT
        ));
  report = '{
      "aging across the 16-bit wrap",
      FRAME_WRAP_AGING_QUEUE,
      16'(current_frame + 6 - FRAME_WRAP_AGE_LIMIT)
  };
  frame_wrap_send(report);
  report = '{
      "aged before the 16-bit wrap",
      FRAME_WRAP_AHEAD_QUEUE,
      16'(current_frame - FRAME_WRAP_AGE_LIMIT)
  };
  frame_wrap_send(report);
  frame_wrap_follow("aging", 7, stale_events);

  // Step the stored frame ahead by the largest newer distance
  stored = model.report_frame[FRAME_WRAP_AHEAD_QUEUE];
  report = '{"newer by 2^15 - 1", FRAME_WRAP_AHEAD_QUEUE, 16'(stored + 16'h7FFF)};
  frame_wrap_send(report);
  frame_wrap_follow("newer by 2^15 - 1", 1, stale_events);

  // Drop a report exactly 2^15 away from the stored one as stale
  stale_before = model.report_counter(2);
  stored = model.report_frame[FRAME_WRAP_AHEAD_QUEUE];
  report = '{"exactly 2^15 from the stored frame", FRAME_WRAP_AHEAD_QUEUE, 16'(stored + 16'h8000)};
  frame_wrap_send(report);
  frame_wrap_follow("exactly 2^15", 2, stale_events);
  check(model.report_counter(2) == stale_before + 1, $sformatf(
        "model counts a report 2^15 from the stored one as stale, %0d stale reports",
        model.report_counter(
            2
        )
        ));

  // Keep the words in flight for a report exactly 2^15 after the last grant frame, and clear them
  // for one at 2^15 - 1. Each report is taken after the next build, which grants the frame after.
  report = '{
      "2^15 after the last grant frame",
      FRAME_WRAP_AHEAD_QUEUE,
      16'(model.last_grant[FRAME_WRAP_AHEAD_QUEUE] + 1 + 16'h8000)
  };
  frame_wrap_send(report);
  frame_wrap_follow("in flight kept", 1, stale_events);
  report = '{
      "2^15 - 1 after the last grant frame",
      FRAME_WRAP_AHEAD_QUEUE,
      16'(model.last_grant[FRAME_WRAP_AHEAD_QUEUE] + 1 + 16'h7FFF)
  };
  frame_wrap_send(report);
  frame_wrap_follow("in flight cleared", 2, stale_events);

  // Bring the stored frame to 2^15 - 1 ahead of the receiver frame two frames on, so that it
  // stops counting as ahead when the difference reaches 2^15
  stored = model.report_frame[FRAME_WRAP_AGING_QUEUE];
  report = '{"receiver frame", FRAME_WRAP_AGING_QUEUE, 16'(current_frame)};
  frame_wrap_send(report);
  report = '{"2^14 ahead", FRAME_WRAP_AGING_QUEUE, 16'(current_frame + 16'h4000)};
  frame_wrap_send(report);
  report = '{
      "2^15 - 1 ahead in two frames",
      FRAME_WRAP_AGING_QUEUE,
      16'(current_frame + 2 + 16'h7FFF)
  };
  frame_wrap_send(report);
  frame_wrap_follow("ahead of the receiver", 6, stale_events);

  // Send a receiver-frame report to each queue, which is stale against a frame ahead
  report = '{"receiver frame after one ahead", FRAME_WRAP_AHEAD_QUEUE, 16'(current_frame)};
  frame_wrap_send(report);
  report = '{"receiver frame after one ahead", FRAME_WRAP_AGING_QUEUE, 16'(current_frame)};
  frame_wrap_send(report);
  frame_wrap_follow("receiver frame", 2, stale_events);

  // Compare the drop events with the model
  drain_events(types, ids);
  stale_events += count_events(types, ids, EVT_REPORT_DROPPED, 2);
  check(stale_events == model.event_count(EVT_REPORT_DROPPED, 2), $sformatf(
        "EVT_REPORT_DROPPED with reason 2 raised %0d times, model %0d",
        stale_events,
        model.event_count(
            EVT_REPORT_DROPPED, 2
        )
        ));
  info($sformatf("frame_wrap: %0d maps compared", env.maps_compared));
  expect_outcomes(20 * NUM_CHANNELS);
endtask

// Run idle up to a few frames before a receiver frame crossing and then the body test across it.
// The frame counter starts at 0 after a word reset and no port loads it, so the crossing lies that
// many frames after the release, and a run whose frame limit is lower fails.
task automatic frame_wrap_crossing(longint unsigned crossing, int unsigned limit, string body);
  longint unsigned needed;
  needed = crossing - FRAME_WRAP_LEAD;
  info($sformatf(
       "frame_wrap: crossing of frame %0d, %0d idle frames from frame %0d, limit %0d",
       crossing,
       needed,
       current_frame,
       limit
       ));
  if (needed > limit) begin
    check(0, $sformatf(
          "receiver frame crossing %0d not reached: the frame counter starts at 0 after a word reset and no port loads it, so the run needs %0d idle frames and its limit is %0d",
          crossing,
          needed,
          limit
          ));
    return;
  end

  // Idle up to the frames before the crossing
  while (current_frame < needed) begin
    wait_frame_start();
    progress();
    if (current_frame % 1024 == 0) info($sformatf("frame_wrap: idle in frame %0d", current_frame));
  end

  // Run the body across the crossing
  run(body);
  check(longint'(current_frame) >= crossing, $sformatf(
        "%s ran from frame %0d to %0d across frame %0d", body, needed, current_frame, crossing));
endtask

// Receiver frame crossings of 2^15, 2^16 and 2^32, or the one given
task automatic frame_wrap_timeline();
  longint unsigned crossing;
  int unsigned limit;
  string body;
  if (!$value$plusargs("wrap_frame_limit=%d", limit)) limit = FRAME_WRAP_FRAME_LIMIT;
  if (!$value$plusargs("wrap_body=%s", body)) body = "fallback_bookings";
  if ($value$plusargs("wrap_crossing=%d", crossing)) begin
    frame_wrap_crossing(crossing, limit, body);
  end else begin
    frame_wrap_crossing(64'd1 << 15, limit, body);
    frame_wrap_crossing(64'd1 << 16, limit, body);
    frame_wrap_crossing(64'd1 << 32, limit, body);
  end
endtask

// Run the records case or the timeline case
task automatic test_frame_wrap();
  string wrap_case;
  if (!$value$plusargs("wrap_case=%s", wrap_case)) wrap_case = "records";
  case (wrap_case)
    "records": frame_wrap_records();
    "timeline": frame_wrap_timeline();
    default: check(0, $sformatf("unknown wrap case %s", wrap_case));
  endcase
endtask
