// Map merge

module elw_plc_merge
  import elw_pkg::*;
#(
    localparam int unsigned POS_W = LEN_W + 2,
    localparam int unsigned RL_DEPTH = PERIODIC_ENTRIES + 2,
    localparam int unsigned RL_INDEX_W = $clog2(RL_DEPTH),
    localparam int unsigned SWEEP_INDEX_W = $clog2(MAX_GRANTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Build control
    input logic                  start_i,
    input logic                  abort_i,
    input logic [RL_INDEX_W-1:0] item_count_i,

    // Costs and plan of the build
    input logic          [POS_W-1:0] margin_i,
    input logic          [POS_W-1:0] pre_i     [NUM_PROFILES],
    input logic          [POS_W-1:0] limit_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The window's ONU, kind and length do not matter to the invariants
    input frame_slices_t             slices_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [POS_W-1:0] head_end_i,
    input logic                      overlap_i,

    // Reserved list reads
    output logic                           rl_read_o,
    output logic       [   RL_INDEX_W-1:0] rl_read_addr_o,
    input  map_entry_t                     rl_record_i,
    input  logic                           rl_appended_i,
    input  logic       [SWEEP_INDEX_W-1:0] rl_first_i,
    input  logic       [GRANT_COUNT_W-1:0] rl_count_i,

    // Sweep buffer reads for appended records
    output logic                             sweep_read_o,
    output logic         [SWEEP_INDEX_W-1:0] sweep_addr_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // The ONU and profile come from the fixed entry that takes the records
    input  sweep_grant_t                     sweep_rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Cursor records
    input  logic       dyn_valid_i,
    output logic       dyn_ready_o,
    input  map_grant_t dyn_i,
    input  logic       dyn_done_i,

    // Map buffer
    output logic       build_valid_o,
    input  logic       build_ready_i,
    output map_entry_t build_o,
    output logic       build_last_o,

    // Results
    output logic             done_o,
    output logic [POS_W-1:0] tail_end_o
);

  `include "elw_assert.svh"

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    map_entry_t record;
    logic appended;
    logic [SWEEP_INDEX_W-1:0] first;
    logic [GRANT_COUNT_W-1:0] count;
  } item_t;

  logic running_q;

  // Reserved list walk
  logic [RL_INDEX_W-1:0] walk_addr_q;
  logic walk_read_q;
  logic walk_issue;
  logic walk_finished;
  item_t item_push;
  logic item_valid;
  logic item_pop;
  item_t item_head;
  logic [LEVEL_W-1:0] item_level;

  // Appended record expansion
  logic expand_q;
  logic [SWEEP_INDEX_W-1:0] expand_addr_q;
  logic [GRANT_COUNT_W-1:0] expand_left_q;
  word_t expand_start_q;
  onu_t expand_onu_q;
  profile_t expand_profile_q;
  logic expand_issue;
  logic expand_read_q;
  map_entry_t appended_record;
  logic reserved_push;
  map_entry_t reserved_push_data;
  logic reserved_valid;
  logic reserved_pop;
  map_entry_t reserved_head;
  logic [LEVEL_W-1:0] reserved_level;
  logic reserved_finished;

  // Cursor records
  logic dynamic_valid;
  logic dynamic_pop;
  map_grant_t dynamic_head;

  /* verilator lint_off UNUSEDSIGNAL */
  // Pushes are gated by level, so the write sides are always ready
  logic item_wready;
  logic reserved_wready;
  logic [LEVEL_W-1:0] dynamic_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Output
  logic take_reserved;
  logic take_dynamic;
  logic take_last;
  logic load;
  map_entry_t next_record;
  logic [POS_W-1:0] reserved_end;
  logic [POS_W-1:0] dynamic_end;
  logic out_valid_q;
  logic out_last_q;
  map_entry_t out_q;
  logic [POS_W-1:0] out_end_q;
  logic last_sent_q;
  logic done_q;
  logic accepted;

  // Invariant state
  logic [POS_W-1:0] tail_end_q;
  logic [POS_W-1:0] prev_end_q;
  word_t prev_start_q;
  logic have_prev_q;
  logic [GRANT_COUNT_W-1:0] count_q;
  logic out_record;
  logic out_window;
  logic out_empty_window;
  logic out_dynamic;
  logic [POS_W-1:0] out_pre;
  logic [POS_W-1:0] out_foot_start;
  logic [POS_W-1:0] window_start;
  logic [POS_W-1:0] window_end;
  logic [POS_W-1:0] tail_slice_end;

  // Walk the extended reserved list
  assign walk_issue = running_q && (walk_addr_q < item_count_i) &&
      ((LEVEL_W + 1)'(item_level) + (LEVEL_W + 1)'(walk_read_q) < (LEVEL_W + 1)'(FIFO_DEPTH));
  assign walk_finished = (walk_addr_q == item_count_i) && !walk_read_q;
  assign rl_read_o = walk_issue;
  assign rl_read_addr_o = walk_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_addr_q <= '0;
      walk_read_q <= 1'b0;
    end else if (start_i || abort_i) begin
      walk_addr_q <= '0;
      walk_read_q <= 1'b0;
    end else begin
      walk_read_q <= walk_issue;
      if (walk_issue) begin
        walk_addr_q <= walk_addr_q + 1'b1;
      end
    end
  end

  // Leave out the carried tail, which is reserved but not a record
  assign item_push = '{
          record: rl_record_i,
          appended: rl_appended_i,
          first: rl_first_i,
          count: rl_count_i
      };

  elw_fifo_sync #(
      .WIDTH($bits(item_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_item_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (start_i || abort_i),
      .wr_valid_i(walk_read_q && (rl_record_i.grant.rec_type == MAP_GRANT)),
      .wr_ready_o(item_wready),
      .wr_data_i (item_push),
      .rd_valid_o(item_valid),
      .rd_ready_i(item_pop),
      .rd_data_o (item_head),
      .level_o   (item_level)
  );

  // Send each item, then read the records appended to it. An item waits while the last appended
  // read returns, so the queue takes one push per cycle.
  assign item_pop = running_q && item_valid && !expand_q && !expand_read_q &&
      (reserved_level < LEVEL_W'(FIFO_DEPTH));
  assign expand_issue = running_q && expand_q && (expand_left_q != '0) &&
      ((LEVEL_W + 1)'(reserved_level) + (LEVEL_W + 1)'(expand_read_q) < (LEVEL_W + 1)'(FIFO_DEPTH));
  assign sweep_read_o = expand_issue;
  assign sweep_addr_o = expand_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expand_q <= 1'b0;
      expand_addr_q <= '0;
      expand_left_q <= '0;
      expand_read_q <= 1'b0;
    end else if (start_i || abort_i) begin
      expand_q <= 1'b0;
      expand_left_q <= '0;
      expand_read_q <= 1'b0;
    end else begin
      expand_read_q <= expand_issue;
      if (item_pop && item_head.appended && (item_head.count != '0)) begin
        expand_q <= 1'b1;
        expand_addr_q <= item_head.first;
        expand_left_q <= item_head.count;
      end
      if (expand_issue) begin
        expand_addr_q <= expand_addr_q + 1'b1;
        expand_left_q <= expand_left_q - 1'b1;
        if (expand_left_q == GRANT_COUNT_W'(1)) begin
          expand_q <= 1'b0;
        end
      end
    end
  end

  // Appended records follow the fixed payload with no gap
  always_ff @(posedge clk_i) begin
    if (item_pop) begin
      expand_start_q <= item_head.record.grant.start_word + item_head.record.grant.length;
      expand_onu_q <= item_head.record.grant.onu;
      expand_profile_q <= item_head.record.grant.profile;
    end else if (expand_read_q) begin
      expand_start_q <= expand_start_q + sweep_rdata_i.words;
    end
  end

  always_comb begin
    appended_record = '0;
    appended_record.grant.rec_type = MAP_GRANT;
    appended_record.grant.queue = sweep_rdata_i.queue;
    appended_record.grant.onu = expand_onu_q;
    appended_record.grant.start_word = expand_start_q;
    appended_record.grant.length = sweep_rdata_i.words;
    appended_record.grant.profile = expand_profile_q;
  end

  assign reserved_push = item_pop || expand_read_q;
  assign reserved_push_data = expand_read_q ? appended_record : item_head.record;
  assign reserved_finished = walk_finished && !item_valid && !expand_q && !expand_read_q;

  elw_fifo_sync #(
      .WIDTH($bits(map_entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_reserved_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (start_i || abort_i),
      .wr_valid_i(reserved_push),
      .wr_ready_o(reserved_wready),
      .wr_data_i (reserved_push_data),
      .rd_valid_o(reserved_valid),
      .rd_ready_i(reserved_pop),
      .rd_data_o (reserved_head),
      .level_o   (reserved_level)
  );

  elw_fifo_sync #(
      .WIDTH($bits(map_grant_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_dynamic_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (start_i || abort_i),
      .wr_valid_i(dyn_valid_i),
      .wr_ready_o(dyn_ready_o),
      .wr_data_i (dyn_i),
      .rd_valid_o(dynamic_valid),
      .rd_ready_i(dynamic_pop),
      .rd_data_o (dynamic_head),
      .level_o   (dynamic_level)
  );

  // Take the lower start word, reserved records first on a tie
  assign load = running_q && (!out_valid_q || build_ready_i);
  assign take_reserved = load && reserved_valid &&
      (dynamic_valid ? (reserved_head.grant.start_word <= dynamic_head.start_word) : dyn_done_i);
  assign take_dynamic = load && dynamic_valid &&
      (reserved_valid ? (dynamic_head.start_word < reserved_head.grant.start_word) :
                        reserved_finished);
  assign take_last = load && !reserved_valid && !dynamic_valid && reserved_finished &&
      dyn_done_i && !last_sent_q;
  assign reserved_pop = take_reserved;
  assign dynamic_pop = take_dynamic;
  assign next_record = take_reserved ? reserved_head : '{
          placeholder: 1'b0,
          entry: '0,
          grant: dynamic_head
      };
  assign accepted = out_valid_q && build_ready_i;

  // Add both candidate ends beside the start comparison, so only a select follows it. A window
  // ends in T with its opening slice, and its later slices are reserved by the frames they cover.
  assign reserved_end = reserved_head.grant.flags.ranging ? POS_W'(slices_i.open_end) :
      POS_W'(reserved_head.grant.start_word) + POS_W'(reserved_head.grant.length) + margin_i;
  assign dynamic_end = POS_W'(dynamic_head.start_word) + POS_W'(dynamic_head.length) + margin_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_last_q <= 1'b0;
      last_sent_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      if (load) begin
        out_valid_q <= take_reserved || take_dynamic || take_last;
        out_last_q  <= take_last;
      end
      if (take_last) begin
        last_sent_q <= 1'b1;
      end
      if (accepted && out_last_q) begin
        running_q <= 1'b0;
        done_q <= 1'b1;
      end
      if (abort_i) begin
        running_q <= 1'b0;
        out_valid_q <= 1'b0;
        out_last_q <= 1'b0;
        done_q <= 1'b0;
      end
      if (start_i) begin
        running_q <= 1'b1;
        out_valid_q <= 1'b0;
        out_last_q <= 1'b0;
        last_sent_q <= 1'b0;
        done_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_q <= take_last ? '0 : next_record;
      out_end_q <= take_reserved ? reserved_end : dynamic_end;
    end
  end

  assign build_valid_o = out_valid_q;
  assign build_o = out_q;
  assign build_last_o = out_last_q;

  // Track the tail and the last footprint
  assign out_record = out_valid_q && !out_last_q;
  assign out_window = out_q.grant.flags.ranging;
  assign out_empty_window = out_window && (out_q.grant.length == '0) &&
      (out_q.grant.length_high == '0);
  assign out_dynamic = !out_q.grant.flags.fixed && !out_q.grant.flags.fronthaul && !out_window;
  assign out_pre = (out_window || !out_q.grant.flags.first) ? '0 : pre_i[out_q.grant.profile];
  assign out_foot_start = (POS_W'(out_q.grant.start_word) > out_pre) ?
      POS_W'(out_q.grant.start_word) - out_pre : '0;
  assign window_start = POS_W'(slices_i.open.start);
  assign window_end = POS_W'(slices_i.open_end);
  assign tail_slice_end = POS_W'(slices_i.tail_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_end_q <= '0;
      prev_end_q <= '0;
      prev_start_q <= '0;
      have_prev_q <= 1'b0;
      count_q <= '0;
    end else if (start_i) begin
      tail_end_q <= '0;
      prev_end_q <= head_end_i;
      prev_start_q <= '0;
      have_prev_q <= 1'b0;
      count_q <= '0;
    end else if (accepted && !out_last_q) begin
      count_q <= count_q + 1'b1;
      if (out_end_q > tail_end_q) begin
        tail_end_q <= out_end_q;
      end
      if (!out_empty_window) begin
        prev_end_q   <= out_end_q;
        prev_start_q <= out_q.grant.start_word;
        have_prev_q  <= 1'b1;
      end
    end
  end

  assign done_o = done_q;
  assign tail_end_o = tail_end_q;

  // Collision freedom of the merged map. Reserved items are collision free only when the commit
  // checks hold, so a list that overlaps itself is exempt.
  `ELW_ASSERT_F(
      map_ascending, clk_i, rst_ni,
      !(out_record && !overlap_i && !out_empty_window && have_prev_q && (out_q.grant.start_word <= prev_start_q)))
  `ELW_ASSERT_F(
      map_no_overlap, clk_i, rst_ni,
      !(out_record && !overlap_i && !out_empty_window && (out_q.grant.flags.first ? (out_foot_start < prev_end_q) : (POS_W'(out_q.grant.start_word) + margin_i != prev_end_q))))
  `ELW_ASSERT_F(
      map_quiet_window, clk_i, rst_ni,
      !(out_record && !overlap_i && !out_window && slices_i.open.valid && (out_foot_start < window_end) && (out_end_q > window_start)))
  `ELW_ASSERT_F(map_quiet_tail, clk_i, rst_ni,
                !(out_record && !overlap_i && (out_foot_start < tail_slice_end)))
  `ELW_ASSERT_F(map_window_in_frame, clk_i, rst_ni,
                !(out_record && out_window && (out_end_q > POS_W'(WORDS_PER_FRAME))))
  `ELW_ASSERT_F(map_dynamic_limit, clk_i, rst_ni,
                !(out_record && out_dynamic && (out_end_q > limit_i)))
  `ELW_ASSERT_F(map_record_bound, clk_i, rst_ni, count_q <= GRANT_COUNT_W'(MAX_GRANTS))
  `ELW_ASSERT(build_held, clk_i, rst_ni,
              build_valid_o && !build_ready_i && !abort_i && !start_i |=> build_valid_o && $stable
              (build_o) && $stable(build_last_o))

endmodule
