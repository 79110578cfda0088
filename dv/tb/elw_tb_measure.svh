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

  // Register a queue for the assured-rate target over every 8 frames
  function void add_assured(int unsigned queue, int unsigned words_per_frame,
                            int unsigned overhead_words);
    assured_target[queue] = words_per_frame;
    assured_slack[queue]  = overhead_words + 1;
  endfunction

  // Check every 8-frame window between two frames, both included
  function void check_assured(longint unsigned first, longint unsigned last);
    int unsigned worst_queue;
    longint worst_margin;
    int unsigned windows;
    worst_margin = 64'h7FFF_FFFF_FFFF_FFFF;
    windows = 0;
    foreach (assured_target[q]) begin
      longint unsigned least;
      least = '1;
      for (longint unsigned f = first; f + 7 <= last; f++) begin
        longint unsigned sum;
        longint need;
        sum = 0;
        for (longint unsigned k = f; k < f + 8; k++) begin
          if (received_words[q].exists(k)) sum += received_words[q][k];
        end
        need = 8 * longint'(assured_target[q]) - longint'(assured_slack[q]);
        windows++;
        check(longint'(sum) >= need, $sformatf(
              "assured queue %0d received %0d words in frames %0d to %0d, target %0d",
              q,
              sum,
              f,
              f + 7,
              need
              ));
        if (longint'(sum) - need < worst_margin) begin
          worst_margin = longint'(sum) - need;
          worst_queue  = q;
        end
        if (sum < least) least = sum;
      end
      if (!assured_quiet) begin
        info($sformatf(
             "measure assured queue %0d: least %0d words in 8 frames, target %0d",
             q,
             least,
             8 * longint'(assured_target[q]) - longint'(assured_slack[q])
             ));
      end
    end
    check(windows > 0, "assured rate measured over at least one 8-frame window");
    if (windows > 0) begin
      info($sformatf(
           "measure assured rate: %0d windows of 8 frames, smallest margin %0d words (queue %0d)",
           windows,
           worst_margin,
           worst_queue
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
