// Downstream map store

class elw_tb_frame_maps;
  bit [63:0] normal[$];
  bit [63:0] fallback[$];
  bit normal_complete;
  bit fallback_complete;
  bit normal_discarded;
  bit fallback_discarded;
  int unsigned aborts;
  bit valid_seen;
  longint unsigned first_valid_cycle;
  bit finalized;
  longint unsigned settled_cycle;
  int unsigned outcome;
endclass

// Map with EqD update records whose tlast beat the framer took
class elw_tb_eqd_commit;
  longint unsigned frame;
  int unsigned frame_starts_seen;
  map_eqd_t records[$];
endclass

class elw_tb_map_sink;
  int unsigned channel;
  elw_tb_frame_maps frames[longint unsigned];
  bit assembling;
  bit assembling_fallback;
  longint unsigned assembling_frame;
  int unsigned assembling_count;
  bit tolerate_truncation;
  ready_mode_e ready_mode;
  int unsigned ready_percent;
  bit stall_armed;
  longint unsigned stall_frame;
  int unsigned stall_cycles;
  int unsigned stall_before_start;
  int unsigned stall_left;
  int unsigned maps_seen;
  longint unsigned normal_headers[$];
  bit beat_waiting;
  longint unsigned beat_since;
  elw_tb_eqd_commit eqd_commits[$];
  bit map_hold_armed;
  longint unsigned map_hold_frame;
  longint unsigned map_hold_cycle;
  bit hold_armed;
  longint unsigned hold_frame;
  bit hold_fallback;
  longint unsigned hold_word;
  longint unsigned hold_cycle;
  bit hold_restart;
  int unsigned hold_offset;
  int unsigned hold_restarts;
  longint unsigned hold_taken_cycle;
  int unsigned cut_maps_taken;

  function new(int unsigned index);
    channel = index;
    ready_mode = READY_ALWAYS;
    ready_percent = 100;
  endfunction

  function elw_tb_frame_maps state(longint unsigned frame);
    if (!frames.exists(frame)) frames[frame] = new;
    return frames[frame];
  endfunction

  function void clear();
    frames.delete();
    assembling = 0;
  endfunction

  // Note the first cycle a beat, and a map header, waits on the port
  function void valid_seen(bit [63:0] data);
    map_header_t header;
    elw_tb_frame_maps maps;
    if (!beat_waiting) begin
      beat_waiting = 1;
      beat_since   = core_cycle;
    end
    if (assembling || data[63:60] != MAP_HEADER) return;
    header = map_header_t'(data);
    if (header.kind != MAP_NORMAL) return;
    maps = state(header.frame);
    if (!maps.valid_seen) begin
      maps.valid_seen = 1;
      maps.first_valid_cycle = core_cycle;
    end
  endfunction

  // Take one accepted beat
  function void beat(bit [63:0] data, bit last);
    string kind;
    map_header_t header;
    map_abort_t abort_rec;
    elw_tb_frame_maps maps;
    beat_waiting = 0;
    case (data[63:60])
      MAP_HEADER: begin
        header = map_header_t'(data);
        if (assembling) begin
          check(tolerate_truncation, $sformatf(
                "channel %0d header of frame %0d inside the map of frame %0d",
                channel,
                header.frame,
                assembling_frame
                ));
        end
        tolerate_truncation = 0;
        maps = state(header.frame);
        check(!maps.finalized || beat_since < maps.settled_cycle, $sformatf(
              "channel %0d map of frame %0d started after its outcome was settled",
              channel,
              header.frame
              ));
        check(header.kind == MAP_NORMAL || header.kind == MAP_FALLBACK, $sformatf(
              "channel %0d header of frame %0d has kind %0d", channel, header.frame, header.kind));
        check(header.reserved == 0, $sformatf(
              "channel %0d header of frame %0d has reserved bits set", channel, header.frame));
        assembling = 1;
        assembling_fallback = (header.kind == MAP_FALLBACK);
        assembling_frame = header.frame;
        assembling_count = header.count;
        if (assembling_fallback) begin
          maps.fallback = {data};
          maps.fallback_complete = 0;
          maps.fallback_discarded = 0;
        end else begin
          maps.normal = {data};
          maps.normal_complete = 0;
          maps.normal_discarded = 0;
        end
        maps_seen++;
        if (!assembling_fallback) normal_headers.push_back(header.frame);
        progress();
      end
      MAP_EQD, MAP_GRANT: begin
        if (!assembling) begin
          check(0, $sformatf("channel %0d record outside a map: %s", channel, record_text(data)));
          return;
        end

        // Drop the rest of a map that a timeline restart cut, whose frame belongs to the old
        // timeline and was forgotten with it
        if (tolerate_truncation && !frames.exists(assembling_frame)) begin
          if (last) begin
            assembling = 0;
            cut_maps_taken++;
            info($sformatf(
                 "channel %0d takes the last beat of frame %0d of the old timeline",
                 channel,
                 assembling_frame
                 ));
          end
          return;
        end
        maps = state(assembling_frame);
        if (assembling_fallback) maps.fallback.push_back(data);
        else maps.normal.push_back(data);
      end
      MAP_ABORT: begin
        abort_rec = map_abort_t'(data);
        check(last, $sformatf(
              "channel %0d abort of frame %0d without tlast", channel, abort_rec.frame));
        maps = state(abort_rec.frame);
        check(!maps.finalized || maps.outcome == COMMIT_LOST, $sformatf(
              "channel %0d abort of frame %0d after the map was taken as committed",
              channel,
              abort_rec.frame
              ));
        if (assembling) begin
          check(assembling_frame == abort_rec.frame, $sformatf(
                "channel %0d abort of frame %0d inside the map of frame %0d",
                channel,
                abort_rec.frame,
                assembling_frame
                ));
        end
        maps.aborts++;
        model.map_aborted(channel, abort_rec.frame);
        maps.normal_discarded = 1;
        if (maps.fallback.size() > 0) maps.fallback_discarded = 1;
        assembling = 0;
        progress();
        return;
      end
      default: begin
        check(0, $sformatf("channel %0d unknown record type %0d", channel, data[63:60]));
        return;
      end
    endcase
    if (!last) return;

    // Close the map on its last beat
    maps = state(assembling_frame);
    if (assembling_fallback) begin
      maps.fallback_complete = 1;
      check(maps.fallback.size() == assembling_count + 1, $sformatf(
            "channel %0d fallback of frame %0d has %0d records after the header, count %0d",
            channel,
            assembling_frame,
            maps.fallback.size() - 1,
            assembling_count
            ));
    end else begin
      maps.normal_complete = 1;
      check(maps.normal.size() == assembling_count + 1, $sformatf(
            "channel %0d map of frame %0d has %0d records after the header, count %0d",
            channel,
            assembling_frame,
            maps.normal.size() - 1,
            assembling_count
            ));
    end
    assembling = 0;

    if (assembling_fallback) note_eqd_commit(maps.fallback);
    else note_eqd_commit(maps.normal);

    // Commit the map's EqD records to the table and to residual tracking. The time of the clock
    // edge names the core cycle, because the cycle count moves on the same edge.
    model.map_committed(channel, assembling_frame, longint'(word_now), assembling_fallback,
                        longint'($time));
    if (verbose) begin
      kind = "normal map";
      if (assembling_fallback) kind = "fallback";
      info($sformatf(
           "channel %0d %s of frame %0d committed in word %0d of frame %0d",
           channel,
           kind,
           assembling_frame,
           word_now % FRAME_WORDS,
           word_now / FRAME_WORDS
           ));
    end
  endfunction

  // Keep the EqD update records of a map whose tlast beat was taken, for host reads before the tick
  function void note_eqd_commit(bit [63:0] records[$]);
    elw_tb_eqd_commit commit;
    commit = new;
    commit.frame = assembling_frame;
    commit.frame_starts_seen = frame_starts;
    foreach (records[i]) begin
      if (records[i][63:60] == MAP_EQD) commit.records.push_back(map_eqd_t'(records[i]));
    end
    if (commit.records.size() > 0) eqd_commits.push_back(commit);
  endfunction

  // Hold the tlast beat of the normal map or the fallback of a frame until both an absolute word
  // and a core cycle have come
  function void hold_last(longint unsigned frame, bit fallback, longint unsigned word,
                          longint unsigned cycle);
    hold_armed = 1;
    hold_frame = frame;
    hold_fallback = fallback;
    hold_word = word;
    hold_cycle = cycle;
    hold_restart = 0;
  endfunction

  // Hold the tlast beat of the normal map or the fallback of a frame until a number of core
  // cycles after the cycle in which the core sees the next timeline restart. With offset 0 the
  // framer takes the beat in that very cycle.
  function void hold_last_restart(longint unsigned frame, bit fallback, int unsigned offset);
    hold_last(frame, fallback, 0, 0);
    hold_restart  = 1;
    hold_offset   = offset;
    hold_restarts = restarts_seen;
  endfunction

  // Hold every beat of the normal map of a frame, from its header on, until a core cycle
  function void hold_map(longint unsigned frame, longint unsigned cycle);
    map_hold_armed = 1;
    map_hold_frame = frame;
    map_hold_cycle = cycle;
  endfunction

  function bit map_holding(bit valid, bit [63:0] data);
    map_header_t header;
    bit held;
    header = map_header_t'(data);
    if (!map_hold_armed || !valid) return 0;
    held = data[63:60] == MAP_HEADER && header.kind == MAP_NORMAL && header.frame == map_hold_frame;
    if (assembling) held = assembling_frame == map_hold_frame;
    if (!held) return 0;
    if (core_cycle < map_hold_cycle) return 1;
    map_hold_armed = 0;
    info($sformatf("framer %0d takes the map of frame %0d again", channel, map_hold_frame));
    return 0;
  endfunction

  function bit holding(bit valid, bit last);
    if (!hold_armed || !valid || !last || !assembling) return 0;
    if (assembling_frame != hold_frame || assembling_fallback != hold_fallback) return 0;
    if (hold_restart) begin
      if (!(hold_offset == 0 && restart_now) &&
          !(restarts_seen > hold_restarts && core_cycle >= restart_cycle + hold_offset)) begin
        return 1;
      end
    end
    if (word_now >= hold_word && core_cycle >= hold_cycle) begin
      hold_armed = 0;
      hold_taken_cycle = core_cycle;
      info($sformatf(
           "framer %0d takes the last beat of frame %0d in word %0d of frame %0d",
           channel,
           hold_frame,
           word_now % FRAME_WORDS,
           word_now / FRAME_WORDS
           ));
      return 0;
    end
    return 1;
  endfunction

  // Decide what the framer holds for a frame at the tick after its build
  function int unsigned outcome(longint unsigned frame);
    elw_tb_frame_maps maps;
    maps = state(frame);
    maps.finalized = 1;
    maps.settled_cycle = core_cycle;
    if (maps.fallback_complete && !maps.fallback_discarded) maps.outcome = COMMIT_FALLBACK;
    else if (maps.normal_complete && !maps.normal_discarded) maps.outcome = COMMIT_NORMAL;
    else maps.outcome = COMMIT_LOST;
    if (assembling && assembling_frame == frame && maps.outcome != COMMIT_LOST) begin
      check(0, $sformatf(
            "channel %0d frame %0d still assembling at the settle point", channel, frame));
    end
    return maps.outcome;
  endfunction

  // Choose tready for the coming cycle
  function bit ready(bit valid, bit [63:0] data, bit last = 0);
    map_header_t header;
    longint unsigned release_cycle;
    if (map_holding(valid, data) || holding(valid, last)) return 0;
    if (ready_mode == READY_STALL && stall_armed && valid && data[63:60] == MAP_HEADER) begin
      header = map_header_t'(data);
      if (header.kind == MAP_NORMAL && header.frame == stall_frame) begin
        stall_armed = 0;
        stall_left  = stall_cycles;

        // Release a number of cycles before the next frame start instead, when one is given
        if (stall_before_start != 0) begin
          release_cycle = frame_start_cycle + FRAME_CORE_CYCLES - stall_before_start;
          stall_left = (release_cycle > core_cycle) ? int'(release_cycle - core_cycle) : 0;
          stall_before_start = 0;
        end
        info(
            $sformatf(
            "framer %0d stalls %0d cycles at the map of frame %0d", channel, stall_left, stall_frame
            ));
      end
    end
    if (stall_left > 0) begin
      stall_left--;
      return 0;
    end
    if (ready_mode == READY_RANDOM) return $urandom_range(99, 0) < ready_percent;
    return 1;
  endfunction
endclass
