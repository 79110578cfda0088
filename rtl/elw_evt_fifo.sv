// Event FIFO with drop count

module elw_evt_fifo
  import elw_pkg::*;
#(
    parameter  int unsigned SOURCES      = 4,
    parameter  int unsigned DEEP_SOURCES = 1,
    localparam int unsigned DEPTH        = 64,
    localparam int unsigned LEVEL_W      = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // One-cycle pulses, several per cycle
    input event_t event_i[SOURCES],

    // Host pop
    input  logic   pop_i,
    output logic   pop_done_o,
    output event_t pop_event_o,

    // Status
    output logic [LEVEL_W-1:0] level_o,
    output logic [       15:0] drops_o,
    output logic               drop_o
);

  `include "elw_assert.svh"

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned HOLD_DEPTH = 2;
  localparam int unsigned DEEP_DEPTH = 8;

  typedef struct packed {
    event_type_e event_type;
    logic [EVENT_ID_W-1:0] id;
    rframe_t frame;
    logic [EVENT_DATA_W-1:0] data;
  } entry_t;

  // Holding FIFOs
  logic [SOURCES-1:0] hold_push;
  logic [SOURCES-1:0] hold_ready;
  logic [SOURCES-1:0] hold_valid;
  logic [SOURCES-1:0] hold_pop;
  logic [SOURCES-1:0] overflow;
  entry_t hold_head[SOURCES];
  logic [SOURCES-1:0] grant;
  entry_t chosen;

  // Main FIFO
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [LEVEL_W-1:0] level_q;
  logic full;
  logic take;
  logic push;
  logic pop;
  logic main_drop;
  entry_t read_entry;
  logic pop_pending_q;
  logic pop_had_entry_q;
  logic [$clog2(SOURCES+2)-1:0] drop_count;
  logic [16:0] drop_sum;

  // ---------------------------------------------------------------------------
  // Holding FIFOs, one per source
  // ---------------------------------------------------------------------------

  // The last sources carry receiver results, which can come in every cycle,
  // so they get deeper holding FIFOs than the unit event pulses
  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    localparam int unsigned SOURCE_DEPTH = (s >= SOURCES - DEEP_SOURCES) ? DEEP_DEPTH : HOLD_DEPTH;

    logic [$clog2(SOURCE_DEPTH+1)-1:0] level;

    assign hold_push[s] = event_i[s].valid;
    assign overflow[s]  = hold_push[s] && !hold_ready[s];

    elw_fifo_sync #(
        .WIDTH($bits(entry_t)),
        .DEPTH(SOURCE_DEPTH)
    ) u_hold (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(1'b0),
        .wr_valid_i(hold_push[s]),
        .wr_ready_o(hold_ready[s]),
        .wr_data_i(entry_t
'{
            event_type: event_i[s].event_type,
            id: event_i[s].id,
            frame: event_i[s].frame,
            data: event_i[s].data
        }
        ),
        .rd_valid_o(hold_valid[s]),
        .rd_ready_i(hold_pop[s]),
        .rd_data_o(hold_head[s]),
        .level_o(level)
    );

    `ELW_ASSERT_F(hold_level_bound, clk_i, rst_ni, 32'(level) <= SOURCE_DEPTH)
  end

  elw_evt_arbiter #(
      .WIDTH(SOURCES)
  ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(hold_valid),
      .advance_i(1'b1),
      .grant_o  (grant)
  );

  // Move one held event per cycle, and drop it when the main FIFO is full
  assign hold_pop = grant;
  assign take = (grant != '0);

  always_comb begin
    chosen = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (grant[s]) begin
        chosen = hold_head[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Main FIFO
  // ---------------------------------------------------------------------------

  assign full = (level_q == LEVEL_W'(DEPTH));
  assign push = take && !full;
  assign main_drop = take && full;
  assign pop = pop_i && (level_q != '0);

  elw_ram_1r1w #(
      .WIDTH($bits(entry_t)),
      .DEPTH(DEPTH)
  ) u_entries (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (pop),
      .raddr_i(read_ptr_q),
      .rdata_o(read_entry),
      .write_i(push),
      .waddr_i(write_ptr_q),
      .wdata_i(chosen)
  );

  always_comb begin
    drop_count = '0;
    for (int s = 0; s < SOURCES; s++) begin
      drop_count = drop_count + overflow[s];
    end
    drop_count = drop_count + main_drop;
  end

  assign drop_sum = {1'b0, drops_o} + 17'(drop_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      level_q <= '0;
      drops_o <= '0;
      drop_o <= 1'b0;
      pop_pending_q <= 1'b0;
      pop_had_entry_q <= 1'b0;
      pop_done_o <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      level_q <= level_q + LEVEL_W'(push) - LEVEL_W'(pop);
      drops_o <= drop_sum[16] ? '1 : drop_sum[15:0];
      drop_o <= (drop_count != '0);

      pop_pending_q <= pop_i;
      pop_had_entry_q <= pop;
      pop_done_o <= pop_pending_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_pending_q) begin
      pop_event_o <= '0;
      if (pop_had_entry_q) begin
        pop_event_o <= event_t'{
            valid: 1'b1,
            event_type: read_entry.event_type,
            id: read_entry.id,
            frame: read_entry.frame,
            data: read_entry.data
        };
      end
    end
  end

  assign level_o = level_q;

  `ELW_ASSERT_F(level_bound, clk_i, rst_ni, level_q <= LEVEL_W'(DEPTH))

endmodule
