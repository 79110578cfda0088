// Testbench measurements

class elw_tb_measure;
  longint unsigned strobes_expected;
  longint unsigned strobe_errors;
  longint unsigned emission_count;
  longint unsigned emission_sum;
  longint unsigned emission_min;
  longint unsigned emission_max;
  longint unsigned emission_max_frame;
  int unsigned emission_max_channel;
  int unsigned emission_over_budget;
  int unsigned largest_map;
  int unsigned outcomes[3];
  int unsigned received_words[int unsigned][longint unsigned];
  int unsigned assured_target[int unsigned];
  int unsigned assured_slack[int unsigned];
  longint unsigned assured_excused[int unsigned][$];
  bit assured_quiet;

  function new();
    emission_min = '1;
  endfunction

  // Note the core cycles from the frame start to the first header of a normal map
  function void emission(int unsigned channel, longint unsigned frame, longint unsigned cycles);
    emission_count++;
    emission_sum += cycles;
    if (cycles > BUILD_BUDGET) emission_over_budget++;
    if (cycles < emission_min) emission_min = cycles;
    if (cycles > emission_max) begin
      emission_max = cycles;
      emission_max_frame = frame;
      emission_max_channel = channel;
    end
  endfunction

  function void received(int unsigned queue, longint unsigned frame, int unsigned words);
    if (!assured_target.exists(queue)) return;
    if (!received_words[queue].exists(frame)) received_words[queue][frame] = 0;
    received_words[queue][frame] += words;
  endfunction

  // Register a queue for the assured-rate target over every 8 frames. The rate is in words per
  // frame with an 8-bit fraction, and the slack is one burst's overhead plus one word.
  function void add_assured(int unsigned queue, int unsigned words_per_frame,
                            int unsigned overhead_words, int unsigned fraction = 0);
    assured_target[queue] = (words_per_frame << 8) | (fraction & 8'hFF);
    assured_slack[queue]  = overhead_words + 1;
  endfunction

  // Words a queue must receive over any 8 frames
  function longint assured_need(int unsigned queue);
    return ((8 * longint'(assured_target[queue]) + 255) >> 8) - longint'(assured_slack[queue]);
  endfunction

  // Leave out of the check every span of a queue that holds a frame in which the specification
  // lets the queue lose its service
  function void excuse_assured(int unsigned queue, longint unsigned frame);
    assured_excused[queue].push_back(frame);
  endfunction

  function bit span_excused(int unsigned queue, longint unsigned first);
    if (!assured_excused.exists(queue)) return 0;
    foreach (assured_excused[queue][i]) begin
      if (assured_excused[queue][i] >= first && assured_excused[queue][i] < first + 8) return 1;
    end
    return 0;
  endfunction

  function longint unsigned span_words(int unsigned queue, longint unsigned first);
    longint unsigned sum;
    sum = 0;
    for (longint unsigned k = first; k < first + 8; k++) begin
      if (received_words[queue].exists(k)) sum += received_words[queue][k];
    end
    return sum;
  endfunction

  // Check every 8-frame span of every assured queue between two frames, both included
  function void check_assured(longint unsigned first, longint unsigned last);
    int unsigned worst_queue;
    longint unsigned worst_span;
    longint worst_margin;
    int unsigned spans;
    int unsigned short_spans;
    int unsigned short_queues;
    int unsigned excused_spans;
    worst_margin = 64'h7FFF_FFFF_FFFF_FFFF;
    worst_queue = 0;
    worst_span = first;
    spans = 0;
    short_spans = 0;
    short_queues = 0;
    excused_spans = 0;
    foreach (assured_target[q]) begin
      longint unsigned least;
      longint unsigned least_span;
      longint need;
      int unsigned queue_spans;
      int unsigned queue_short;
      least = '1;
      least_span = first;
      queue_spans = 0;
      queue_short = 0;
      need = assured_need(q);

      // Sum each span and keep the least
      for (longint unsigned f = first; f + 7 <= last; f++) begin
        longint unsigned sum;
        if (span_excused(q, f)) begin
          excused_spans++;
          continue;
        end
        sum = span_words(q, f);
        queue_spans++;
        if (longint'(sum) < need) queue_short++;
        if (sum < least) begin
          least = sum;
          least_span = f;
        end
      end
      if (queue_spans == 0) continue;
      spans += queue_spans;
      short_spans += queue_short;
      if (queue_short > 0) short_queues++;
      check(queue_short == 0, $sformatf(
            "assured queue %0d: %0d of %0d spans short, least %0d words in frames %0d to %0d, target %0d",
            q,
            queue_short,
            queue_spans,
            least,
            least_span,
            least_span + 7,
            need
            ));
      if (!assured_quiet) begin
        info($sformatf(
             "measure assured queue %0d: least %0d words in frames %0d to %0d, target %0d",
             q,
             least,
             least_span,
             least_span + 7,
             need
             ));
      end
      if (longint'(least) - need < worst_margin) begin
        worst_margin = longint'(least) - need;
        worst_queue  = q;
        worst_span   = least_span;
      end
    end
    check(spans > 0, "assured rate measured over at least one 8-frame span");
    if (excused_spans > 0) begin
      info($sformatf("measure assured rate: %0d spans left out for services the specification lets a queue lose",
                     excused_spans));
    end
    if (spans > 0) begin
      info($sformatf(
           "measure assured rate: %0d queues, %0d spans of 8 frames in frames %0d to %0d, %0d short in %0d queues, smallest margin %0d words (queue %0d, frames %0d to %0d)",
           assured_target.size(),
           spans,
           first,
           last,
           short_spans,
           short_queues,
           worst_margin,
           worst_queue,
           worst_span,
           worst_span + 7
           ));
    end
  endfunction

  function void report();
    info($sformatf(
         "measure maps: %0d normal, %0d fallback, %0d lost",
         outcomes[COMMIT_NORMAL],
         outcomes[COMMIT_FALLBACK],
         outcomes[COMMIT_LOST]
         ));
    info($sformatf("measure strobes: %0d expected, %0d errors", strobes_expected, strobe_errors));
    info($sformatf("measure largest committed map: %0d records", largest_map));
    if (emission_count > 0) begin
      info($sformatf(
           "measure map emission start after frame start: min %0d, mean %0d, max %0d core cycles over %0d maps",
           emission_min,
           emission_sum / emission_count,
           emission_max,
           emission_count
           ));
      info($sformatf(
           "measure build cycles: largest %0d on channel %0d in frame %0d, %0d maps over %0d",
           emission_max,
           emission_max_channel,
           emission_max_frame,
           emission_over_budget,
           BUILD_BUDGET
           ));
    end
  endfunction
endclass
