// Grant accounting checks

// Copy the records the framer holds for a settled map, empty for a lost frame
function automatic bit settled_records(int unsigned channel, longint unsigned frame,
                                       output bit [63:0] records[$]);
  elw_tb_frame_maps maps;
  records = {};
  if (!env.sinks[channel].frames.exists(frame)) return 0;
  maps = env.sinks[channel].frames[frame];
  if (!maps.finalized) return 0;
  if (maps.outcome == COMMIT_NORMAL) records = maps.normal;
  else if (maps.outcome == COMMIT_FALLBACK) records = maps.fallback;
  return 1;
endfunction

// Sum the fixed or the dynamic words a settled map gave one queue
function automatic int unsigned queue_words(int unsigned channel, longint unsigned frame,
                                            int unsigned queue, bit fixed);
  bit [63:0] records[$];
  map_grant_t grant;
  int unsigned words;
  words = 0;
  void'(settled_records(channel, frame, records));
  foreach (records[i]) begin
    if (records[i][63:60] != MAP_GRANT) continue;
    grant = map_grant_t'(records[i]);
    if (grant.queue != queue || grant.flags.ranging || grant.flags.fronthaul) continue;
    if (grant.flags.fixed == fixed) words += grant.length;
  end
  return words;
endfunction

// Count the grant records of a settled map
function automatic int unsigned grant_records(int unsigned channel, longint unsigned frame);
  bit [63:0] records[$];
  int unsigned count;
  count = 0;
  void'(settled_records(channel, frame, records));
  foreach (records[i]) if (records[i][63:60] == MAP_GRANT) count++;
  return count;
endfunction

// Latest frame whose maps are settled on every channel
function automatic longint unsigned latest_settled();
  longint unsigned latest;
  latest = 0;
  foreach (env.builds[f]) if (env.builds[f].finalized && f > latest) latest = f;
  return latest;
endfunction

// Check that the words a queue received never exceed what its bucket gained since the commit.
// The bucket starts at start_words and gains rate_words at every build from first_build on. Only
// committed words count, so refunds of dropped grants need no term of their own.
function automatic void check_bucket_bound(string what, int unsigned queue, bit fixed,
                                           longint unsigned first_build, longint unsigned last,
                                           int unsigned start_words, int unsigned rate_words);
  longint unsigned granted;
  longint unsigned gained;
  bit ok;
  granted = 0;
  ok = 1;
  for (longint unsigned f = first_build; f <= last; f++) begin
    for (int c = 0; c < NUM_CHANNELS; c++) granted += queue_words(c, f, queue, fixed);
    gained = start_words + rate_words * (f - first_build + 1);
    if (granted > gained && ok) begin
      check(0, $sformatf(
            "%s: queue %0d received %0d words by frame %0d, its bucket gained %0d",
            what,
            queue,
            granted,
            f,
            gained
            ));
      ok = 0;
    end
  end
  if (ok) check(1, what);
  info($sformatf(
       "%s: queue %0d received %0d words in frames %0d to %0d, bucket gained %0d",
       what,
       queue,
       granted,
       first_build,
       last,
       start_words + rate_words * (last - first_build + 1)
       ));
endfunction

// Reset the word domain alone for a number of word cycles
task automatic word_reset(int unsigned words, bit settle_committed = 0);
  @(negedge clk_word);
  #100;
  info("word reset");
  rst_word_n   = 0;
  tick_pending = 0;
  env.word_restart(current_frame, settle_committed);
  repeat (words) @(negedge clk_word);
  #100;
  rst_word_n = 1;
endtask

// Return the first frame built after the next tick
task automatic first_build_after_tick(output longint unsigned frame);
  wait_ticks(1);
  frame = latest_build();
endtask
