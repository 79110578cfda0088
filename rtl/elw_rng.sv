// Equalization and quiet windows

module elw_rng
  import elw_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Configuration and frame schedule
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the equalization and window fields, the drift margin, the profile
    // guard and the low receiver frame bits are used, and the tick is not
    // needed here
    input config_t        config_i,
    input config_t        config_shadow_i,
    input onu_entry_t     onu_active_i      [    NUM_ONUS],
    input profile_entry_t profile_active_i  [NUM_PROFILES],
    input frame_t         rx_frame_i,
    input logic           frame_tick_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           timeline_restart_i,
    input logic           build_start_i,
    input frame_t         build_frame_i,

    // Accepted commit, directed ranging requests and fronthaul entries
    input  logic      commit_accepted_i,
    input  frame_t    commit_frame_i,
    input  logic      commit_swap_i,
    input  logic      ranging_request_i,
    input  onu_t      ranging_onu_i,
    output logic      ranging_full_o,
    input  logic      fh_entry_valid_i,
    input  logic      fh_commit_valid_i,
    input  fh_entry_t fh_entry_i,

    // Slices and blocked ONUs for placement, plans for admission
    output logic                         slices_valid_o,
    output frame_slices_t                slices_prev_o,
    output frame_slices_t                slices_this_o,
    output frame_slices_t                slices_next_o,
    output logic                         quiet_this_o,
    output logic          [NUM_ONUS-1:0] blocked_onus_o,
    output logic          [NUM_ONUS-1:0] eqd_hold_o,
    input  logic                         fh_idle_i,

    // Assured holds, from the service interval, the assured phases and the quiet frames ahead
    input  logic         [         1:0]      interval_log2_i,
    input  logic         [NUM_ONUS-1:0][3:0] assured_phases_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the frames T and T + 2k of the intervals 1, 2 and 4 are read
    input  logic         [         8:0]      quiet_ahead_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [NUM_ONUS-1:0]      held_onus_o,
    output logic                             window_plan_valid_o,
    output window_plan_t                     window_plan_o,

    // EqD update records to the map
    output logic     eqd_valid_o,
    input  logic     eqd_ready_i,
    output map_eqd_t eqd_o,
    output logic     eqd_last_o,

    // Map outcome and receiver results
    input logic        map_commit_valid_i,
    input map_commit_t map_commit_i,
    input logic        rx_event_valid_i,
    input rx_event_t   rx_event_i,

    // Host access to the EqD table
    /* verilator lint_off UNUSEDSIGNAL */
    // An EqD entry has one word, so the word field is not decoded
    input  table_req_t table_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output table_rsp_t table_rsp_o,

    // Window counters and events
    output logic   [15:0] deferred_count_o,
    output logic   [15:0] forced_count_o,
    output event_t        event_o
);

  `include "elw_assert.svh"

  localparam int unsigned SLOT_W = $clog2(MAX_EQD_PER_FRAME);
  localparam int unsigned SLOT_COUNT_W = $clog2(MAX_EQD_PER_FRAME + 1);

  typedef enum logic [3:0] {
    BUILD_IDLE,
    BUILD_WAIT,
    BUILD_NEXT,
    BUILD_TAKE,
    BUILD_GUARD,
    BUILD_READ,
    BUILD_CHECK,
    BUILD_CONTROL,
    BUILD_FINISH
  } build_state_e;

  typedef enum logic [1:0] {
    LIST_EMPTY,
    LIST_INFLIGHT,
    LIST_RETRY
  } list_state_e;

  typedef enum logic [1:0] {
    STREAM_IDLE,
    STREAM_RECORDS,
    STREAM_TERMINATOR
  } stream_state_e;

  typedef enum logic [2:0] {
    HOST_IDLE,
    HOST_READ,
    HOST_READ_DATA,
    HOST_WRITE,
    HOST_ACK
  } host_state_e;

  typedef enum logic [1:0] {
    READER_NONE,
    READER_COMPLETE,
    READER_BUILD,
    READER_HOST
  } reader_e;

  typedef struct packed {
    onu_t onu;
    rframe_t frame;
    logic signed [RESIDUAL_W-1:0] residual;
  } completion_t;

  // Update held until a frame past every booking of its ONU
  typedef struct packed {
    onu_t onu;
    eqd_t eqd;
    rframe_t due_frame;
  } held_update_t;

  // Update kept off a service frame of an assured queue until frame T + k
  typedef struct packed {
    onu_t onu;
    eqd_t eqd;
    rframe_t due_frame;
    logic fronthaul;
  } assured_update_t;

  // EqD table
  logic table_clearing_q;
  onu_t table_clear_onu_q;
  logic table_read;
  onu_t table_read_onu;
  eqd_t table_data;
  logic table_write;
  onu_t table_write_onu;
  eqd_t table_write_data;
  reader_e reader_q;
  reader_e reader;

  // Filter and completions
  logic filter_busy;
  logic control_valid;
  logic control_ready;
  logic control_take;
  onu_t control_onu;
  logic complete_valid;
  completion_t complete;
  logic completion_valid;
  logic completion_pop;
  completion_t completion;
  logic completion_ready;
  logic [3:0] completion_level;
  completion_t pending_completion_q;
  logic signed [EQD_W:0] corrected;
  eqd_t corrected_eqd;

  // Update queues
  logic filter_push;
  logic filter_full;
  logic host_push;
  logic host_full;
  logic update_candidate;
  onu_t candidate_onu;
  eqd_t candidate_eqd;
  logic update_take;
  logic update_taken;
  logic updates_settled;

  // Holds of fronthaul ONUs
  logic fh_onus_valid;
  logic [NUM_ONUS-1:0] fh_onus;
  logic [NUM_ONUS-1:0] hold_q;
  logic [NUM_ONUS-1:0] hold_clear_q;

  // Held update and the decision of a fresh one
  logic wait_valid_q;
  held_update_t wait_q;
  logic wait_due;
  logic fresh_q;
  logic stop_q;
  logic move_large;
  logic needs_hold;
  logic must_stop;
  logic goes_waiting;
  logic [SLOT_COUNT_W-1:0] retry_base;
  logic release_wait;
  logic [NUM_ONUS-1:0] wait_mask;

  // Assured holds
  assured_update_t assured_q[MAX_EQD_PER_FRAME];
  logic [SLOT_COUNT_W-1:0] assured_count_q;
  logic releasing_q;
  logic assured_open_q;
  logic assured_match_q;
  logic phase_hit;
  logic quiet_clear;
  logic assured_match;
  logic assured_due;
  logic release_assured;
  logic goes_assured;
  logic [RFRAME_W-1:0] interval_frames;

  // Build and in-flight list
  build_state_e build_state_q;
  frame_t build_frame_q;
  rframe_t tick_frame_q;
  list_state_e list_state_q;
  frame_t list_frame_q;
  onu_t slot_onu_q[MAX_EQD_PER_FRAME];
  eqd_t slot_eqd_q[MAX_EQD_PER_FRAME];
  logic slot_hold_q[MAX_EQD_PER_FRAME];
  logic [SLOT_COUNT_W-1:0] slot_count_q;
  logic [SLOT_COUNT_W-1:0] retry_count_q;
  logic [SLOT_COUNT_W-1:0] slot_index_q;
  logic [SLOT_W-1:0] slot;
  logic [7:0] guard_q;
  logic signed [EQD_W+1:0] move_low_q;
  logic signed [EQD_W+1:0] move_high_q;
  logic signed [EQD_W+1:0] current_eqd;
  logic window_done_q;
  logic window_done;
  logic slices_done;
  logic stream_start;
  frame_slices_t slices_this;

  // Stream and apply
  stream_state_e stream_state_q;
  logic [SLOT_W-1:0] stream_index_q;
  logic applying_q;
  logic [SLOT_COUNT_W-1:0] apply_index_q;
  logic commit_match;
  logic list_applies;
  logic list_waits;
  logic restart_q;

  // Host access
  host_state_e host_state_q;
  logic host_request;
  logic host_in_range_q;
  logic host_refused_q;
  onu_t host_onu_q;
  eqd_t host_wdata_q;
  logic host_control;

  // Quiet windows and ranging requests
  logic plan_start;
  logic plan_committed;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the window fields of the chosen bank are used
  config_t plan_config;
  /* verilator lint_on UNUSEDSIGNAL */
  logic request_valid;
  onu_t request_onu;
  logic request_hold;
  logic request_mark;
  frame_t request_frame;
  logic forget;
  logic requeue_valid;
  onu_t requeue_onu;
  rframe_t requeue_frame;
  logic requeue_ready;
  logic plan_event_valid;
  event_t plan_event;
  logic plan_event_ready;

  // Events
  logic update_valid;
  logic update_ready;
  logic apply_event;

  assign slot = slot_index_q[SLOT_W-1:0];

  // ---------------------------------------------------------------------------
  // EqD table
  // ---------------------------------------------------------------------------

  // Completions first, so the filter path never backs up
  always_comb begin
    reader = READER_NONE;
    table_read_onu = completion.onu;
    if (!table_clearing_q) begin
      if (completion_valid) begin
        reader = READER_COMPLETE;
        table_read_onu = completion.onu;
      end else if (build_state_q == BUILD_READ) begin
        reader = READER_BUILD;
        table_read_onu = slot_onu_q[slot];
      end else if (host_state_q == HOST_READ) begin
        reader = READER_HOST;
        table_read_onu = host_onu_q;
      end
    end
  end

  assign table_read = (reader != READER_NONE);
  assign completion_pop = (reader == READER_COMPLETE);

  assign table_write = table_clearing_q || apply_event;
  assign table_write_onu = table_clearing_q ? table_clear_onu_q :
      slot_onu_q[apply_index_q[SLOT_W-1:0]];
  assign table_write_data = table_clearing_q ? '0 : slot_eqd_q[apply_index_q[SLOT_W-1:0]];

  elw_ram_1r1w #(
      .WIDTH(EQD_W),
      .DEPTH(NUM_ONUS)
  ) u_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (table_read),
      .raddr_i(table_read_onu),
      .rdata_o(table_data),
      .write_i(table_write),
      .waddr_i(table_write_onu),
      .wdata_i(table_write_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_clearing_q <= 1'b1;
      table_clear_onu_q <= '0;
      reader_q <= READER_NONE;
    end else begin
      reader_q <= reader;
      if (table_clearing_q) begin
        table_clear_onu_q <= table_clear_onu_q + 1'b1;
        if (table_clear_onu_q == onu_t'(NUM_ONUS - 1)) begin
          table_clearing_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Residual filter
  // ---------------------------------------------------------------------------

  assign control_valid = control_take || host_control;
  assign control_take  = (build_state_q == BUILD_TAKE) || (build_state_q == BUILD_CONTROL);
  assign control_onu   = control_take ? slot_onu_q[slot] : host_onu_q;

  elw_rng_filter u_filter (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (timeline_restart_i),
      .filter_count_i     (config_i.filter_count),
      .rx_frame_i         (rx_frame_i[RFRAME_W-1:0]),
      .residual_valid_i   (rx_event_valid_i && rx_event_i.kind == RX_MATCH),
      .residual_onu_i     (rx_event_i.onu),
      .residual_frame_i   (rx_event_i.frame),
      .residual_i         (rx_event_i.residual),
      .control_valid_i    (control_valid),
      .control_ready_o    (control_ready),
      .control_take_i     (control_take),
      .control_onu_i      (control_onu),
      .control_frame_i    (build_frame_q[RFRAME_W-1:0]),
      .complete_valid_o   (complete_valid),
      .complete_onu_o     (complete.onu),
      .complete_frame_o   (complete.frame),
      .complete_residual_o(complete.residual),
      .busy_o             (filter_busy)
  );

  elw_fifo_sync #(
      .WIDTH($bits(completion_t)),
      .DEPTH(8)
  ) u_completions (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (timeline_restart_i),
      .wr_valid_i(complete_valid),
      .wr_ready_o(completion_ready),
      .wr_data_i (complete),
      .rd_valid_o(completion_valid),
      .rd_ready_i(completion_pop),
      .rd_data_o (completion),
      .level_o   (completion_level)
  );

  always_ff @(posedge clk_i) begin
    if (completion_pop) begin
      pending_completion_q <= completion;
    end
  end

  // Queue an update to the current EqD less the residual, kept inside the field
  assign corrected = $signed({1'b0, table_data}) - (EQD_W + 1)'(pending_completion_q.residual);
  assign corrected_eqd = (corrected < 0) ? '0 : corrected[EQD_W-1:0];

  assign filter_push = (reader_q == READER_COMPLETE) && !timeline_restart_i;

  // ---------------------------------------------------------------------------
  // Update queues
  // ---------------------------------------------------------------------------

  assign host_push = (host_state_q == HOST_WRITE) && host_in_range_q && !host_full &&
      control_ready && !control_take && !timeline_restart_i;
  assign update_take = (build_state_q == BUILD_CHECK) && fresh_q && !must_stop;

  elw_rng_updates u_updates (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (timeline_restart_i),
      .tick_frame_i   (tick_frame_q),
      .filter_push_i  (filter_push),
      .filter_onu_i   (pending_completion_q.onu),
      .filter_eqd_i   (corrected_eqd),
      .filter_frame_i (pending_completion_q.frame),
      .filter_full_o  (filter_full),
      .host_push_i    (host_push),
      .host_onu_i     (host_onu_q),
      .host_eqd_i     (host_wdata_q),
      .host_full_o    (host_full),
      .candidate_o    (update_candidate),
      .candidate_onu_o(candidate_onu),
      .candidate_eqd_o(candidate_eqd),
      .take_i         (update_take),
      .taken_o        (update_taken),
      .settled_o      (updates_settled)
  );

  // ---------------------------------------------------------------------------
  // Build with retried updates first, then a released hold, then the oldest
  // eligible ones
  // ---------------------------------------------------------------------------

  assign window_done = window_done_q;
  assign current_eqd = $signed({2'b0, table_data});

  // Release a held update at the first build of a frame past every booking it could meet
  assign retry_base = (list_state_q == LIST_EMPTY) ? '0 : slot_count_q;
  assign wait_due = wait_valid_q && ($signed(build_frame_q[RFRAME_W-1:0] - wait_q.due_frame) >= 0);
  assign release_wait = (build_state_q == BUILD_WAIT) && !table_clearing_q && !filter_busy &&
      !applying_q && stream_state_q == STREAM_IDLE && fh_onus_valid && wait_due &&
      (retry_base != SLOT_COUNT_W'(MAX_EQD_PER_FRAME));

  // Decide a fresh update. A large move of an ONU with a fronthaul entry holds
  // the ONU at admission, and takes effect at once only when no booking exists.
  assign move_large = (current_eqd < move_low_q) || (current_eqd > move_high_q);
  assign needs_hold = move_large && fh_onus[slot_onu_q[slot]];
  assign must_stop = (wait_valid_q && wait_q.onu == slot_onu_q[slot]) ||
      (needs_hold && (hold_q[slot_onu_q[slot]] || (!fh_idle_i && wait_valid_q))) ||
      assured_match_q;
  assign goes_waiting = needs_hold && !fh_idle_i;

  // Keep the hold of a waiting update when an earlier update of its ONU commits
  always_comb begin
    wait_mask = '0;
    wait_mask[wait_q.onu] = wait_valid_q;
    for (int i = 0; i < MAX_EQD_PER_FRAME; i++) begin
      if (SLOT_COUNT_W'(i) < assured_count_q && assured_q[i].fronthaul) begin
        wait_mask[assured_q[i].onu] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assured holds
  // ---------------------------------------------------------------------------

  // Fold the ONU's assured phases modulo 4 into the phase of T at the interval in force
  always_comb begin
    logic [3:0] phases;
    phases = assured_phases_i[slot_onu_q[slot]];
    unique case (interval_log2_i)
      2'd0: phase_hit = |phases;
      2'd1: phase_hit = phases[{1'b0, build_frame_q[0]}] || phases[{1'b1, build_frame_q[0]}];
      2'd2: phase_hit = phases[build_frame_q[1:0]];
      default: phase_hit = 1'b0;
    endcase
  end

  // Require no slice in T nor in T + 2k
  always_comb begin
    unique case (interval_log2_i)
      2'd0: quiet_clear = !quiet_ahead_i[0] && !quiet_ahead_i[2];
      2'd1: quiet_clear = !quiet_ahead_i[0] && !quiet_ahead_i[4];
      2'd2: quiet_clear = !quiet_ahead_i[0] && !quiet_ahead_i[8];
      default: quiet_clear = 1'b0;
    endcase
  end

  // Find an earlier held update of the same ONU
  always_comb begin
    assured_match = 1'b0;
    for (int i = 0; i < MAX_EQD_PER_FRAME; i++) begin
      if (SLOT_COUNT_W'(i) < assured_count_q && assured_q[i].onu == slot_onu_q[slot]) begin
        assured_match = 1'b1;
      end
    end
  end

  // Register the inputs of the decision during the table read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assured_open_q  <= 1'b0;
      assured_match_q <= 1'b0;
    end else if (build_state_q == BUILD_READ) begin
      assured_open_q <= phase_hit && quiet_clear && !blocked_onus_o[slot_onu_q[slot]] &&
          (assured_count_q != SLOT_COUNT_W'(MAX_EQD_PER_FRAME));
      assured_match_q <= fresh_q && assured_match;
    end
  end

  assign interval_frames = RFRAME_W'(1) << interval_log2_i;
  assign goes_assured = (build_state_q == BUILD_CHECK) && fresh_q && !must_stop && !goes_waiting &&
      move_large && assured_open_q;

  // Release the oldest held update once it is due, before any fresh update of the build
  assign assured_due = (assured_count_q != '0) && ($signed(
      build_frame_q[RFRAME_W-1:0] - assured_q[0].due_frame
  ) >= 0);
  assign release_assured = (build_state_q == BUILD_NEXT) && releasing_q &&
      (slot_index_q == retry_count_q) && (slot_index_q != SLOT_COUNT_W'(MAX_EQD_PER_FRAME)) &&
      assured_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_state_q <= BUILD_IDLE;
      list_state_q <= LIST_EMPTY;
      slot_count_q <= '0;
      retry_count_q <= '0;
      slot_index_q <= '0;
      window_done_q <= 1'b0;
      slices_valid_o <= 1'b0;
      quiet_this_o <= 1'b0;
      blocked_onus_o <= '0;
      applying_q <= 1'b0;
      apply_index_q <= '0;
      hold_q <= '0;
      hold_clear_q <= '0;
      wait_valid_q <= 1'b0;
      fresh_q <= 1'b0;
      stop_q <= 1'b0;
      held_onus_o <= '0;
      assured_count_q <= '0;
      releasing_q <= 1'b0;
    end else begin
      slices_valid_o <= 1'b0;
      if (slices_done) begin
        window_done_q <= 1'b1;
      end
      if (build_start_i) begin
        quiet_this_o <= 1'b0;
      end

      unique case (build_state_q)
        // Lift the holds of updates committed since the last build
        BUILD_IDLE: begin
          if (build_start_i) begin
            blocked_onus_o <= '0;
            held_onus_o    <= '0;
            window_done_q  <= 1'b0;
            hold_q         <= hold_q & ~(hold_clear_q & ~wait_mask);
            hold_clear_q   <= '0;
            build_state_q  <= BUILD_WAIT;
          end
        end

        // Take a list that never committed again, ahead of the queues, once
        // the fronthaul entries in force are known
        BUILD_WAIT: begin
          if (!table_clearing_q && !filter_busy && !applying_q &&
              stream_state_q == STREAM_IDLE && fh_onus_valid) begin
            slot_index_q  <= '0;
            retry_count_q <= retry_base + SLOT_COUNT_W'(release_wait);
            slot_count_q  <= retry_base;
            list_state_q  <= LIST_EMPTY;
            fresh_q       <= 1'b0;
            stop_q        <= 1'b0;
            releasing_q   <= 1'b1;
            build_state_q <= BUILD_NEXT;
            if (release_wait) begin
              wait_valid_q <= 1'b0;
            end
          end
        end

        BUILD_NEXT: begin
          if (slot_index_q < retry_count_q) begin
            build_state_q <= BUILD_TAKE;
          end else if (release_assured) begin
            retry_count_q   <= retry_count_q + 1'b1;
            assured_count_q <= assured_count_q - 1'b1;
          end else if (slot_index_q == SLOT_COUNT_W'(MAX_EQD_PER_FRAME) || stop_q) begin
            build_state_q <= BUILD_FINISH;
          end else if (update_candidate) begin
            fresh_q <= 1'b1;
            releasing_q <= 1'b0;
            build_state_q <= BUILD_GUARD;
          end else if (updates_settled) begin
            build_state_q <= BUILD_FINISH;
          end
        end

        BUILD_TAKE: begin
          if (control_ready) begin
            build_state_q <= BUILD_READ;
          end
        end

        BUILD_GUARD: begin
          build_state_q <= BUILD_READ;
        end

        BUILD_READ: begin
          if (reader == READER_BUILD) begin
            build_state_q <= BUILD_CHECK;
          end
        end

        // Block the ONU for this frame when the update moves it past its
        // guard, and hold it when it has a fronthaul entry
        BUILD_CHECK: begin
          if (fresh_q && must_stop) begin
            stop_q <= 1'b1;
          end else if (needs_hold) begin
            hold_q[slot_onu_q[slot]] <= 1'b1;
          end
          if (fresh_q && !must_stop && goes_waiting) begin
            wait_valid_q <= 1'b1;
          end
          if (goes_assured) begin
            held_onus_o[slot_onu_q[slot]] <= 1'b1;
            assured_count_q <= assured_count_q + 1'b1;
          end
          if (fresh_q && (must_stop || goes_waiting || goes_assured)) begin
            fresh_q <= 1'b0;
            build_state_q <= BUILD_NEXT;
          end else begin
            if (move_large) begin
              blocked_onus_o[slot_onu_q[slot]] <= 1'b1;
            end
            if (fresh_q) begin
              build_state_q <= BUILD_CONTROL;
            end else begin
              slot_index_q  <= slot_index_q + 1'b1;
              build_state_q <= BUILD_NEXT;
            end
          end
        end

        BUILD_CONTROL: begin
          if (control_ready) begin
            fresh_q <= 1'b0;
            slot_index_q <= slot_index_q + 1'b1;
            build_state_q <= BUILD_NEXT;
          end
        end

        BUILD_FINISH: begin
          if (window_done) begin
            slices_valid_o <= 1'b1;
            quiet_this_o   <= (slices_this.tail_end != '0) || slices_this.open.valid;
            slot_count_q   <= slot_index_q;
            list_state_q   <= LIST_INFLIGHT;
            build_state_q  <= BUILD_IDLE;
          end
        end

        default: build_state_q <= BUILD_IDLE;
      endcase

      // Apply a committed list, or keep it for the next build when the map is lost
      if (commit_match && map_commit_i.outcome == COMMIT_LOST) begin
        list_state_q <= LIST_RETRY;
      end else if (commit_match) begin
        applying_q <= 1'b1;
        apply_index_q <= '0;

        // Note the holds of the committed list, lifted at the next build start
        for (int i = 0; i < MAX_EQD_PER_FRAME; i++) begin
          if (SLOT_COUNT_W'(i) < slot_count_q && slot_hold_q[i]) begin
            hold_clear_q[slot_onu_q[i]] <= 1'b1;
          end
        end
      end
      if (applying_q && apply_index_q == slot_count_q) begin
        applying_q   <= 1'b0;
        list_state_q <= LIST_EMPTY;
        slot_count_q <= '0;
      end else if (apply_event) begin
        apply_index_q <= apply_index_q + 1'b1;
      end

      // Finish writing a committed list across a restart, because its map
      // already sent the new EqD to the ONUs
      if (timeline_restart_i) begin
        build_state_q   <= BUILD_IDLE;
        retry_count_q   <= '0;
        blocked_onus_o  <= '0;
        held_onus_o     <= '0;
        assured_count_q <= '0;
        releasing_q     <= 1'b0;
        quiet_this_o    <= 1'b0;
        hold_q          <= '0;
        hold_clear_q    <= '0;
        wait_valid_q    <= 1'b0;
        fresh_q         <= 1'b0;
        stop_q          <= 1'b0;
        if (!list_applies && !list_waits) begin
          list_state_q <= LIST_EMPTY;
          slot_count_q <= '0;
        end
      end

      // Drop a list in flight one cycle after the restart, since the commit of
      // a last beat taken in the restart cycle comes through a register
      if (restart_q && !list_applies && list_state_q == LIST_INFLIGHT) begin
        list_state_q <= LIST_EMPTY;
        slot_count_q <= '0;
      end
    end
  end

  assign commit_match = map_commit_valid_i && (map_commit_i.frame == list_frame_q) &&
      (list_state_q == LIST_INFLIGHT) && !applying_q;
  assign list_applies = applying_q || (commit_match && map_commit_i.outcome != COMMIT_LOST);
  assign list_waits = (list_state_q == LIST_INFLIGHT) && !commit_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b0;
    end else begin
      restart_q <= timeline_restart_i;
    end
  end

  assign eqd_hold_o = hold_q;

  always_ff @(posedge clk_i) begin
    if (build_start_i && build_state_q == BUILD_IDLE) begin
      build_frame_q <= build_frame_i;
      tick_frame_q  <= rx_frame_i[RFRAME_W-1:0];
    end
    if (build_state_q == BUILD_NEXT && slot_index_q >= retry_count_q && !stop_q &&
        slot_index_q != SLOT_COUNT_W'(MAX_EQD_PER_FRAME) && update_candidate && !release_assured) begin
      slot_onu_q[slot] <= candidate_onu;
      slot_eqd_q[slot] <= candidate_eqd;
    end
    if (build_state_q == BUILD_CHECK && (fresh_q || needs_hold)) begin
      slot_hold_q[slot] <= needs_hold;
    end
    if (build_state_q == BUILD_TAKE || build_state_q == BUILD_GUARD) begin
      guard_q <= profile_active_i[onu_active_i[slot_onu_q[slot]].profile].guard;
    end

    // Keep a held update until its release, which joins the list after the retries
    if (build_state_q == BUILD_CHECK && fresh_q && !must_stop && goes_waiting) begin
      wait_q <= held_update_t'{
          onu: slot_onu_q[slot],
          eqd: slot_eqd_q[slot],
          due_frame: tick_frame_q + RFRAME_W'(BOOKING_HORIZON + 1)
      };
    end
    if (release_wait) begin
      slot_onu_q[retry_base[SLOT_W-1:0]]  <= wait_q.onu;
      slot_eqd_q[retry_base[SLOT_W-1:0]]  <= wait_q.eqd;
      slot_hold_q[retry_base[SLOT_W-1:0]] <= 1'b1;
    end

    // Move a due assured hold into the list as a retried update, and keep a new one at the tail
    if (release_assured) begin
      slot_onu_q[slot]  <= assured_q[0].onu;
      slot_eqd_q[slot]  <= assured_q[0].eqd;
      slot_hold_q[slot] <= assured_q[0].fronthaul;
      for (int i = 0; i < MAX_EQD_PER_FRAME - 1; i++) begin
        assured_q[i] <= assured_q[i+1];
      end
    end
    if (goes_assured) begin
      assured_q[assured_count_q[SLOT_W-1:0]] <= assured_update_t'{
          onu: slot_onu_q[slot],
          eqd: slot_eqd_q[slot],
          due_frame: build_frame_q[RFRAME_W-1:0] + interval_frames,
          fronthaul: needs_hold
      };
    end

    // Bound the current EqD before it is read, so the check only compares the RAM word
    if (build_state_q == BUILD_READ) begin
      move_low_q  <= $signed({2'b0, slot_eqd_q[slot]}) - $signed({12'b0, guard_q});
      move_high_q <= $signed({2'b0, slot_eqd_q[slot]}) + $signed({12'b0, guard_q});
    end
    if (build_state_q == BUILD_FINISH) begin
      list_frame_q <= build_frame_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Quiet windows
  // ---------------------------------------------------------------------------

  assign plan_start  = build_start_i && (build_state_q == BUILD_IDLE);

  // Take the window registers of the committed bank for a plan at or after E
  assign plan_config = plan_committed ? config_shadow_i : config_i;

  elw_rng_window #(
      .CHANNEL(CHANNEL)
  ) u_window (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .discovery_enable_i (plan_config.discovery_enable),
      .discovery_period_i (plan_config.discovery_period),
      .discovery_offset_i (plan_config.discovery_offset),
      .discovery_length_i (plan_config.discovery_length),
      .ranging_offset_i   (plan_config.ranging_offset),
      .ranging_length_i   (plan_config.ranging_length),
      .max_deferral_i     (plan_config.max_deferral),
      .drift_margin_i     (config_i.drift_margin),
      .timeline_restart_i (timeline_restart_i),
      .commit_accepted_i  (commit_accepted_i),
      .commit_frame_i     (commit_frame_i),
      .commit_swap_i      (commit_swap_i),
      .fh_entry_valid_i   (fh_entry_valid_i),
      .fh_commit_valid_i  (fh_commit_valid_i),
      .fh_entry_i         (fh_entry_i),
      .plan_committed_o   (plan_committed),
      .fh_onus_valid_o    (fh_onus_valid),
      .fh_onus_o          (fh_onus),
      .plan_start_i       (plan_start),
      .plan_frame_i       (build_frame_i),
      .slices_done_o      (slices_done),
      .slices_prev_o      (slices_prev_o),
      .slices_this_o      (slices_this),
      .slices_next_o      (slices_next_o),
      .request_valid_i    (request_valid),
      .request_onu_i      (request_onu),
      .request_hold_o     (request_hold),
      .request_mark_o     (request_mark),
      .request_frame_o    (request_frame),
      .forget_o           (forget),
      .window_plan_valid_o(window_plan_valid_o),
      .window_plan_o      (window_plan_o),
      .event_valid_o      (plan_event_valid),
      .event_o            (plan_event),
      .event_ready_i      (plan_event_ready),
      .deferred_count_o   (deferred_count_o),
      .forced_count_o     (forced_count_o)
  );

  assign slices_this_o = slices_this;

  elw_rng_requests u_requests (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (ranging_request_i),
      .push_onu_i       (ranging_onu_i),
      .full_o           (ranging_full_o),
      .build_start_i    (plan_start),
      .candidate_valid_o(request_valid),
      .candidate_onu_o  (request_onu),
      .hold_i           (request_hold),
      .mark_i           (request_mark),
      .mark_frame_i     (request_frame),
      .commit_valid_i   (map_commit_valid_i),
      .commit_i         (map_commit_i),
      .unmark_all_i     (timeline_restart_i || forget),
      .requeue_valid_o  (requeue_valid),
      .requeue_onu_o    (requeue_onu),
      .requeue_frame_o  (requeue_frame),
      .requeue_ready_i  (requeue_ready)
  );

  // ---------------------------------------------------------------------------
  // EqD record stream
  // ---------------------------------------------------------------------------

  assign stream_start = (build_state_q == BUILD_FINISH) && window_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_state_q <= STREAM_IDLE;
      stream_index_q <= '0;
    end else if (timeline_restart_i) begin
      stream_state_q <= STREAM_IDLE;
      stream_index_q <= '0;
    end else begin
      unique case (stream_state_q)
        STREAM_IDLE: begin
          stream_index_q <= '0;
          if (stream_start) begin
            stream_state_q <= (slot_index_q == '0) ? STREAM_TERMINATOR : STREAM_RECORDS;
          end
        end
        STREAM_RECORDS: begin
          if (eqd_ready_i) begin
            stream_index_q <= stream_index_q + 1'b1;
            if (SLOT_COUNT_W'(stream_index_q) + 1'b1 == slot_count_q) begin
              stream_state_q <= STREAM_TERMINATOR;
            end
          end
        end
        STREAM_TERMINATOR: begin
          if (eqd_ready_i) begin
            stream_state_q <= STREAM_IDLE;
          end
        end
        default: stream_state_q <= STREAM_IDLE;
      endcase
    end
  end

  assign eqd_valid_o = (stream_state_q != STREAM_IDLE);
  assign eqd_last_o  = (stream_state_q == STREAM_TERMINATOR);
  always_comb begin
    eqd_o = '0;
    if (stream_state_q == STREAM_RECORDS) begin
      eqd_o = map_eqd_t'{
          rec_type: MAP_EQD,
          onu: slot_onu_q[stream_index_q],
          eqd: slot_eqd_q[stream_index_q],
          reserved: '0,
          effective_frame: list_frame_q
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Host access
  // ---------------------------------------------------------------------------

  assign host_request = table_req_i.valid && table_req_i.table_id == TBL_EQD &&
      table_req_i.channel == 1'(CHANNEL) && !table_rsp_o.ack;
  assign host_control = (host_state_q == HOST_WRITE) && host_in_range_q && !host_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_state_q <= HOST_IDLE;
      host_refused_q <= 1'b0;
      table_rsp_o <= '0;
    end else begin
      table_rsp_o.ack <= 1'b0;
      unique case (host_state_q)
        HOST_IDLE: begin
          if (host_request) begin
            host_refused_q <= 1'b0;
            host_state_q <= table_req_i.write ? HOST_WRITE :
                (table_req_i.index < 10'(NUM_ONUS)) ? HOST_READ : HOST_ACK;
          end
        end
        HOST_READ: begin
          if (reader == READER_HOST) begin
            host_state_q <= HOST_READ_DATA;
          end
        end
        HOST_READ_DATA: begin
          table_rsp_o  <= table_rsp_t'{ack: 1'b1, refused: 1'b0, rdata: 32'(table_data)};
          host_state_q <= HOST_IDLE;
        end

        // Refuse a write that finds the host update queue full
        HOST_WRITE: begin
          if (!host_in_range_q || host_full || (control_ready && !control_take)) begin
            host_refused_q <= host_in_range_q && host_full;
            host_state_q   <= HOST_ACK;
          end
        end
        HOST_ACK: begin
          table_rsp_o  <= table_rsp_t'{ack: 1'b1, refused: host_refused_q, rdata: '0};
          host_state_q <= HOST_IDLE;
        end
        default: host_state_q <= HOST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (host_state_q == HOST_IDLE && host_request) begin
      host_in_range_q <= (table_req_i.index < 10'(NUM_ONUS));
      host_onu_q <= table_req_i.index[ONU_W-1:0];
      host_wdata_q <= table_req_i.wdata[EQD_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  assign update_valid = applying_q && (apply_index_q != slot_count_q);
  assign apply_event  = update_valid && update_ready;

  elw_rng_events #(
      .CHANNEL(CHANNEL)
  ) u_events (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rx_valid_i     (rx_event_valid_i),
      .rx_event_i     (rx_event_i),
      .requeue_valid_i(requeue_valid),
      .requeue_onu_i  (requeue_onu),
      .requeue_frame_i(requeue_frame),
      .requeue_ready_o(requeue_ready),
      .plan_valid_i   (plan_event_valid),
      .plan_i         (plan_event),
      .plan_ready_o   (plan_event_ready),
      .update_valid_i (update_valid),
      .update_onu_i   (slot_onu_q[apply_index_q[SLOT_W-1:0]]),
      .update_frame_i (list_frame_q[RFRAME_W-1:0]),
      .update_ready_o (update_ready),
      .event_o        (event_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `ELW_ASSERT(eqd_held, clk_i, rst_ni,
              (eqd_valid_o && !eqd_ready_i && !timeline_restart_i) |=> (eqd_valid_o && $stable
              ({eqd_o, eqd_last_o})))
  `ELW_ASSERT(completion_kept, clk_i, rst_ni, complete_valid |-> completion_ready)
  `ELW_ASSERT(filter_update_kept, clk_i, rst_ni, filter_push |-> !filter_full)
  `ELW_ASSERT(build_when_idle, clk_i, rst_ni, build_start_i |-> (build_state_q == BUILD_IDLE))
  `ELW_ASSERT(take_when_picked, clk_i, rst_ni, update_take |-> update_taken)
  `ELW_ASSERT(wait_held, clk_i, rst_ni, wait_valid_q |-> hold_q[wait_q.onu])
  `ELW_ASSERT(read_after_start, clk_i, rst_ni, (build_state_q == BUILD_READ) |-> !build_start_i)
  `ELW_ASSERT(release_before_fresh, clk_i, rst_ni,
              release_assured |-> (!fresh_q && slot_index_q == retry_count_q))
  `ELW_ASSERT(assured_not_waiting, clk_i, rst_ni, goes_assured |-> !goes_waiting)
  `ELW_ASSERT(assured_interval, clk_i, rst_ni, goes_assured |-> (interval_log2_i != 2'd3))
  `ELW_ASSERT_F(assured_bound, clk_i, rst_ni, assured_count_q <= SLOT_COUNT_W'(MAX_EQD_PER_FRAME))
  `ELW_ASSERT_F(slot_bound, clk_i, rst_ni, slot_count_q <= SLOT_COUNT_W'(MAX_EQD_PER_FRAME))
  `ELW_ASSERT_F(completion_level_bound, clk_i, rst_ni, completion_level <= 4'd8)

endmodule
