// Fronthaul entries and window deferral check

module elw_rng_fronthaul
  import elw_pkg::*;
#(
    localparam int unsigned POSITION_W = 21
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    // Fronthaul entries of the active bank after each swap, and of the
    // committed bank at each acceptance, on one data bus
    input  logic      commit_accepted_i,
    input  logic      commit_swap_i,
    input  logic      fh_entry_valid_i,
    input  logic      fh_commit_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The table index of an entry does not matter to the check
    input  fh_entry_t fh_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      swap_owed_o,
    output logic      committed_ready_o,

    // ONUs with a fronthaul entry in the active bank
    output logic [NUM_ONUS-1:0] fh_onus_o,

    // Check of one candidate window on the active or the committed entries,
    // positions relative to word 0 of frame P - 2
    input  logic                         check_start_i,
    input  logic                         check_committed_i,
    input  logic        [   PHASE_W-1:0] check_frame_i,
    input  logic signed [POSITION_W-1:0] window_low_i,
    input  logic signed [POSITION_W-1:0] window_high_i,
    input  logic        [  MARGIN_W-1:0] margin_i,
    output logic                         check_done_o,
    output logic                         check_meet_o
);

  `include "elw_assert.svh"

  localparam int unsigned BANK_ENTRIES = PERIODIC_ENTRIES;
  localparam int unsigned INDEX_W = $clog2(BANK_ENTRIES);
  localparam int unsigned COUNT_W = $clog2(BANK_ENTRIES + 1);
  localparam int unsigned STEP_W = 4;
  localparam int unsigned LAST_STEP = 8;
  localparam int unsigned FRAME_LOW_W = PHASE_W;
  localparam logic signed [POSITION_W-1:0] FRAME_WORDS = POSITION_W'(WORDS_PER_FRAME);

  typedef struct packed {
    logic [PERIOD_LOG2_W-1:0] period_log2;
    logic [PHASE_W-1:0] phase;
    word_t offset;
    len_t length;
    logic [9:0] head;
  } stored_entry_t;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_READ,
    WALK_CAPTURE,
    WALK_PREPARE,
    WALK_FOOTPRINT,
    WALK_SCAN,
    WALK_DRAIN
  } walk_state_e;

  // Stream capture
  logic active_bank_q;
  logic [COUNT_W-1:0] count_q[2];
  logic [COUNT_W-1:0] write_count_q;
  logic swap_owed_q;
  logic committed_ready_q;
  logic stream_valid;
  logic stream_write;
  logic write_bank;
  logic check_bank;
  stored_entry_t stream_entry;
  logic stream_fronthaul;
  logic stream_open_q;
  logic [NUM_ONUS-1:0] onus_q[2];
  logic [NUM_ONUS-1:0] onus_d;

  // Walk
  walk_state_e state_q;
  logic walk_bank_q;
  logic [COUNT_W-1:0] walk_count_q;
  logic [INDEX_W-1:0] index_q;
  logic [STEP_W-1:0] step_q;
  logic signed [POSITION_W-1:0] window_low_q;
  logic signed [POSITION_W-1:0] window_high_q;
  logic [MARGIN_W-1:0] margin_q;
  logic [FRAME_LOW_W-1:0] first_frame_q;
  logic [FRAME_LOW_W-1:0] frame_low_q;
  stored_entry_t read_data;
  stored_entry_t entry_q;
  logic [10:0] pre_q;
  logic [LEN_W:0] stop_q;
  logic [PHASE_W-1:0] mask_q;
  logic signed [POSITION_W-1:0] low_q;
  logic signed [POSITION_W-1:0] high_q;
  logic occurs;
  logic meet_step_q;
  logic hit_q;
  logic hit;
  logic last_entry;

  // ---------------------------------------------------------------------------
  // Stream capture into the spare bank. A swap stream makes the spare bank
  // active at its last beat. A committed stream leaves it spare and marks it
  // ready for plans at or after E, and the swap stream at E rewrites it with
  // the same entries.
  // ---------------------------------------------------------------------------

  assign write_bank = !active_bank_q;
  assign check_bank = check_committed_i ? !active_bank_q : active_bank_q;
  assign stream_valid = fh_entry_valid_i || fh_commit_valid_i;
  assign stream_fronthaul = fh_entry_i.entry.kind == PERIODIC_FRONTHAUL;
  assign stream_write = stream_valid && stream_fronthaul && (write_count_q < COUNT_W'(BANK_ENTRIES));
  assign stream_entry = stored_entry_t'{
          period_log2: fh_entry_i.entry.period_log2,
          phase: fh_entry_i.entry.phase,
          offset: fh_entry_i.entry.offset,
          length: fh_entry_i.entry.length,
          head: fh_entry_i.head
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_bank_q <= 1'b0;
      count_q[0] <= '0;
      count_q[1] <= '0;
      write_count_q <= '0;
      swap_owed_q <= 1'b0;
      committed_ready_q <= 1'b0;
    end else begin
      if (stream_valid) begin
        if (fh_entry_i.last) begin
          count_q[write_bank] <= write_count_q + COUNT_W'(stream_write);
          write_count_q <= '0;
        end else begin
          write_count_q <= write_count_q + COUNT_W'(stream_write);
        end
      end

      // Owe a swap stream from the swap to its last beat
      if (commit_swap_i) begin
        swap_owed_q <= 1'b1;
      end else if (fh_entry_valid_i && fh_entry_i.last) begin
        swap_owed_q   <= 1'b0;
        active_bank_q <= write_bank;
      end

      // Keep the committed entries ready while the acceptance lasts
      if (!commit_accepted_i) begin
        committed_ready_q <= 1'b0;
      end else if (fh_commit_valid_i && fh_entry_i.last) begin
        committed_ready_q <= 1'b1;
      end
    end
  end

  assign swap_owed_o = swap_owed_q;
  assign committed_ready_o = committed_ready_q;

  // Collect the ONUs of a stream into the bank it writes, from an empty set at its first beat
  always_comb begin
    onus_d = stream_open_q ? onus_q[write_bank] : '0;
    if (stream_fronthaul) begin
      onus_d[fh_entry_i.entry.onu] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_open_q <= 1'b0;
      onus_q[0] <= '0;
      onus_q[1] <= '0;
    end else if (stream_valid) begin
      stream_open_q <= !fh_entry_i.last;
      onus_q[write_bank] <= onus_d;
    end
  end

  assign fh_onus_o = onus_q[active_bank_q];

  elw_ram_1r1w #(
      .WIDTH($bits(stored_entry_t)),
      .DEPTH(2 * BANK_ENTRIES)
  ) u_entries (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (state_q == WALK_READ),
      .raddr_i({walk_bank_q, index_q}),
      .rdata_o(read_data),
      .write_i(stream_write),
      .waddr_i({write_bank, write_count_q[INDEX_W-1:0]}),
      .wdata_i(stream_entry)
  );

  // ---------------------------------------------------------------------------
  // Walk of the stored entries, one entry at a time over frames P - 2 to P + 6
  // ---------------------------------------------------------------------------

  assign occurs = ((frame_low_q ^ entry_q.phase) & mask_q) == '0;
  assign hit = hit_q || meet_step_q;
  assign last_entry = (COUNT_W'(index_q) + 1'b1) == walk_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WALK_IDLE;
      walk_bank_q <= 1'b0;
      walk_count_q <= '0;
      index_q <= '0;
      step_q <= '0;
      meet_step_q <= 1'b0;
      hit_q <= 1'b0;
      check_done_o <= 1'b0;
      check_meet_o <= 1'b0;
    end else begin
      check_done_o <= 1'b0;
      meet_step_q  <= 1'b0;

      unique case (state_q)
        WALK_IDLE: begin
          if (check_start_i) begin
            walk_bank_q <= check_bank;
            walk_count_q <= count_q[check_bank];
            index_q <= '0;
            hit_q <= 1'b0;
            if (count_q[check_bank] == '0) begin
              check_done_o <= 1'b1;
              check_meet_o <= 1'b0;
            end else begin
              state_q <= WALK_READ;
            end
          end
        end

        WALK_READ: state_q <= WALK_CAPTURE;
        WALK_CAPTURE: state_q <= WALK_PREPARE;
        WALK_PREPARE: state_q <= WALK_FOOTPRINT;

        WALK_FOOTPRINT: begin
          step_q  <= '0;
          state_q <= WALK_SCAN;
        end

        // Stop early once the window meets an occurrence
        WALK_SCAN: begin
          meet_step_q <= occurs && (low_q < window_high_q) && (high_q > window_low_q);
          step_q <= step_q + 1'b1;
          if (hit_q) begin
            state_q <= WALK_DRAIN;
          end else if (step_q == STEP_W'(LAST_STEP)) begin
            state_q <= WALK_DRAIN;
          end
        end

        WALK_DRAIN: begin
          hit_q <= hit;
          if (hit || last_entry) begin
            check_done_o <= 1'b1;
            check_meet_o <= hit;
            state_q <= WALK_IDLE;
          end else begin
            index_q <= index_q + 1'b1;
            state_q <= WALK_READ;
          end
        end

        default: state_q <= WALK_IDLE;
      endcase

      if (state_q == WALK_SCAN) begin
        hit_q <= hit;
      end

      if (abort_i) begin
        state_q <= WALK_IDLE;
        check_done_o <= 1'b0;
      end
    end
  end

  // Build the footprint of the entry in frame P - 2 and move it one frame a step
  always_ff @(posedge clk_i) begin
    if (check_start_i && state_q == WALK_IDLE) begin
      window_low_q  <= window_low_i;
      window_high_q <= window_high_i;
      margin_q      <= margin_i;
      first_frame_q <= check_frame_i - FRAME_LOW_W'(2);
    end

    if (state_q == WALK_CAPTURE) begin
      entry_q <= read_data;
    end

    if (state_q == WALK_PREPARE) begin
      pre_q  <= 11'(margin_q) + 11'(entry_q.head);
      stop_q <= (LEN_W + 1)'(entry_q.offset) + (LEN_W + 1)'(entry_q.length);
      mask_q <= PHASE_W'((1 << entry_q.period_log2) - 1);
    end

    if (state_q == WALK_FOOTPRINT) begin
      low_q <= $signed(POSITION_W'(entry_q.offset)) - $signed(POSITION_W'(pre_q));
      high_q <= $signed(POSITION_W'(stop_q)) + $signed(POSITION_W'(margin_q));
      frame_low_q <= first_frame_q;
    end

    if (state_q == WALK_SCAN) begin
      low_q <= low_q + FRAME_WORDS;
      high_q <= high_q + FRAME_WORDS;
      frame_low_q <= frame_low_q + 1'b1;
    end
  end

  `ELW_ASSERT(start_when_idle, clk_i, rst_ni, check_start_i |-> (state_q == WALK_IDLE))
  `ELW_ASSERT(stream_spares_walk, clk_i, rst_ni,
              (stream_write && state_q != WALK_IDLE) |-> (write_bank != walk_bank_q))
  `ELW_ASSERT_F(count_bound, clk_i, rst_ni, write_count_q <= COUNT_W'(BANK_ENTRIES))
  `ELW_ASSERT_F(one_stream, clk_i, rst_ni, !(fh_entry_valid_i && fh_commit_valid_i))
  `ELW_ASSERT(committed_when_ready, clk_i, rst_ni,
              (check_start_i && check_committed_i) |-> committed_ready_q)

endmodule
