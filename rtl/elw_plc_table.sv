// Periodic table banks

module elw_plc_table
  import elw_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Acceptance, swap and build requests
    input logic commit_accepted_i,
    input logic commit_swap_i,

    // Active and shadow ONU and profile tables for the fronthaul heads
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the profile of each ONU and the head of each profile are read
    input onu_entry_t     onu_active_i    [    NUM_ONUS],
    input profile_entry_t profile_active_i[NUM_PROFILES],
    input onu_entry_t     onu_shadow_i    [    NUM_ONUS],
    input profile_entry_t profile_shadow_i[NUM_PROFILES],
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic walk_build_i,
    input  logic walk_shadow_i,
    output logic ready_o,
    output logic shadow_busy_o,

    // Walk over the active bank, or the shadow bank for the head of a commit's first frame
    output logic            walk_valid_o,
    output logic            walk_build_o,
    output entry_index_t    walk_index_o,
    output periodic_entry_t walk_entry_o,

    // Active bank reads of the reserved-list scan
    input  logic            active_req_i,
    input  entry_index_t    active_addr_i,
    output periodic_entry_t active_rdata_o,

    // Reads of both banks at one address for the commit check
    input  logic            check_active_i,
    input  logic            check_req_i,
    input  entry_index_t    check_addr_i,
    output logic            check_grant_o,
    output periodic_entry_t shadow_rdata_o,

    // Host table bus
    input  table_req_t table_req_i,
    output table_rsp_t table_rsp_o,

    // Fronthaul entries of the active bank after a swap, and of the committed
    // bank after an acceptance, on one data bus
    output logic      fh_entry_valid_o,
    output logic      fh_commit_valid_o,
    output fh_entry_t fh_entry_o
);

  `include "elw_assert.svh"

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned NUM_WORDS = 2;
  localparam entry_index_t LAST_ENTRY = entry_index_t'(PERIODIC_ENTRIES - 1);
  localparam int unsigned HEAD_W = 10;

  // Bank ports
  logic [NUM_BANKS-1:0][NUM_WORDS-1:0] bank_req;
  logic [NUM_BANKS-1:0] bank_write;
  entry_index_t [NUM_BANKS-1:0] bank_addr;
  logic [NUM_BANKS-1:0][NUM_WORDS-1:0][31:0] bank_wdata;
  logic [NUM_BANKS-1:0][NUM_WORDS-1:0][31:0] bank_rdata;

  // Role ports
  logic [NUM_WORDS-1:0] active_op_req;
  logic active_op_write;
  entry_index_t active_op_addr;
  logic [NUM_WORDS-1:0] shadow_op_req;
  logic shadow_op_write;
  entry_index_t shadow_op_addr;
  logic [NUM_WORDS-1:0][31:0] shadow_op_wdata;

  logic active_bank_q;
  logic active_read_bank_q;
  logic shadow_read_bank_q;

  // Clear after reset
  logic clear_q;
  entry_index_t clear_addr_q;

  // Walk
  logic walk_active_q;
  entry_index_t walk_addr_q;
  logic walk_copy_q;
  logic walk_build_q;
  logic walk_shadow_q;
  logic walk_stream_q;
  logic copy_pending_q;
  logic build_pending_q;
  logic shadow_pending_q;
  logic stream_pending_q;
  logic accepted_q;
  logic walk_start;
  logic walk_copy;
  logic walk_stream;
  logic beat_valid_q;
  logic beat_copy_q;
  logic beat_build_q;
  logic beat_shadow_q;
  logic beat_stream_q;
  entry_index_t beat_index_q;
  periodic_entry_t beat_entry;

  // Fronthaul stream
  logic fh_hold_valid_q;
  entry_index_t fh_hold_index_q;
  periodic_entry_t fh_hold_entry_q;
  profile_t fh_hold_profile_q;
  logic [HEAD_W-1:0] head_q[NUM_PROFILES];
  logic [HEAD_W-1:0] head_shadow_q[NUM_PROFILES];
  logic [HEAD_W-1:0] fh_hold_head;
  logic fh_beat;
  logic fh_flush_q;
  logic fh_valid_q;
  logic fh_commit_q;
  fh_entry_t fh_q;

  // Commit check reads
  logic active_free;
  logic check_go;

  // Host access
  logic host_hit;
  logic host_go;
  logic host_in_range;
  logic host_ack_q;
  logic host_guard_q;
  logic host_read_q;
  logic host_range_q;
  logic host_word_q;
  logic [31:0] host_rdata;
  periodic_entry_t host_entry;

  // Instantiate the banks. Every access reads or writes one entry, so a bank
  // word goes on a macro once it reaches the flop limit, which it does at full size.
  localparam bit BANK_ON_MACROS = 32 * PERIODIC_ENTRIES >= RAM_FLOP_MAX_BITS;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar w = 0; w < NUM_WORDS; w++) begin : g_word
      elw_ram_1rw #(
          .WIDTH    (32),
          .DEPTH    (PERIODIC_ENTRIES),
          .ON_MACROS(BANK_ON_MACROS)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .req_i  (bank_req[b][w]),
          .write_i(bank_write[b]),
          .addr_i (bank_addr[b]),
          .wdata_i(bank_wdata[b][w]),
          .rdata_o(bank_rdata[b][w])
      );
    end
  end

  // Route role ports to banks
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (1'(b) == active_bank_q) begin
        bank_req[b]   = active_op_req;
        bank_write[b] = active_op_write;
        bank_addr[b]  = active_op_addr;
        bank_wdata[b] = '0;
      end else begin
        bank_req[b]   = shadow_op_req;
        bank_write[b] = shadow_op_write;
        bank_addr[b]  = shadow_op_addr;
        bank_wdata[b] = shadow_op_wdata;
      end
    end
  end

  // Read data follows the bank that was read, so a swap between request and data is harmless
  assign active_rdata_o = periodic_entry_t'(bank_rdata[active_read_bank_q]);
  assign shadow_rdata_o = periodic_entry_t'(bank_rdata[shadow_read_bank_q]);
  assign beat_entry = beat_shadow_q ? shadow_rdata_o : active_rdata_o;

  // Swap banks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_bank_q <= 1'b0;
      active_read_bank_q <= 1'b0;
      shadow_read_bank_q <= 1'b1;
    end else begin
      active_read_bank_q <= active_bank_q;
      shadow_read_bank_q <= !active_bank_q;
      if (commit_swap_i) begin
        active_bank_q <= !active_bank_q;
      end
    end
  end

  // Clear both banks after reset, because the table resets to all entries unused
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b1;
      clear_addr_q <= '0;
    end else if (clear_q) begin
      clear_addr_q <= clear_addr_q + 1'b1;
      if (clear_addr_q == LAST_ENTRY) begin
        clear_q <= 1'b0;
      end
    end
  end

  assign ready_o = !clear_q;

  // Start a walk for a copy-back, a build or both. A build walk over the shadow bank cannot carry
  // a copy-back, which then waits for the next walk. The committed stream walks the shadow bank
  // alone, after both.
  assign walk_start = !walk_active_q && !clear_q &&
      (copy_pending_q || build_pending_q || walk_build_i || stream_pending_q);
  assign walk_copy = copy_pending_q && !(walk_build_i ? walk_shadow_i : shadow_pending_q);
  assign walk_stream = !copy_pending_q && !build_pending_q && !walk_build_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_addr_q <= '0;
      walk_copy_q <= 1'b0;
      walk_build_q <= 1'b0;
      walk_shadow_q <= 1'b0;
      walk_stream_q <= 1'b0;
      copy_pending_q <= 1'b0;
      build_pending_q <= 1'b0;
      shadow_pending_q <= 1'b0;
      stream_pending_q <= 1'b0;
      accepted_q <= 1'b0;
    end else begin
      if (commit_swap_i) begin
        copy_pending_q <= 1'b1;
      end

      // Stream the committed bank once per acceptance, unless a swap comes first
      accepted_q <= commit_accepted_i;
      if (commit_accepted_i && !accepted_q) begin
        stream_pending_q <= 1'b1;
      end else if (!commit_accepted_i || commit_swap_i || (walk_start && walk_stream)) begin
        stream_pending_q <= 1'b0;
      end
      if (walk_build_i && !walk_start) begin
        build_pending_q  <= 1'b1;
        shadow_pending_q <= walk_shadow_i;
      end

      if (walk_start) begin
        walk_active_q <= 1'b1;
        walk_addr_q <= '0;
        walk_copy_q <= walk_copy;
        walk_build_q <= build_pending_q || walk_build_i;
        walk_shadow_q <= walk_stream || ((build_pending_q || walk_build_i) &&
            (walk_build_i ? walk_shadow_i : shadow_pending_q));
        walk_stream_q <= walk_stream;
        copy_pending_q <= commit_swap_i || (copy_pending_q && !walk_copy);
        build_pending_q <= 1'b0;
        shadow_pending_q <= 1'b0;
      end else if (walk_active_q) begin
        walk_addr_q <= walk_addr_q + 1'b1;
        if (walk_addr_q == LAST_ENTRY) begin
          walk_active_q <= 1'b0;
        end
      end
    end
  end

  // Register walk beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q  <= 1'b0;
      beat_copy_q   <= 1'b0;
      beat_build_q  <= 1'b0;
      beat_shadow_q <= 1'b0;
      beat_stream_q <= 1'b0;
      beat_index_q  <= '0;
    end else begin
      beat_valid_q  <= walk_active_q;
      beat_copy_q   <= walk_active_q && walk_copy_q;
      beat_build_q  <= walk_active_q && walk_build_q;
      beat_shadow_q <= walk_active_q && walk_shadow_q;
      beat_stream_q <= walk_active_q && walk_stream_q;
      beat_index_q  <= walk_addr_q;
    end
  end

  assign walk_valid_o = beat_valid_q;
  assign walk_build_o = beat_build_q;
  assign walk_index_o = beat_index_q;
  assign walk_entry_o = beat_entry;

  // Drive the active port, the commit check last
  assign active_free  = !clear_q && !(walk_active_q && !walk_shadow_q) && !active_req_i;

  always_comb begin
    active_op_req   = '0;
    active_op_write = 1'b0;
    active_op_addr  = active_addr_i;
    if (clear_q) begin
      active_op_req   = '1;
      active_op_write = 1'b1;
      active_op_addr  = clear_addr_q;
    end else if (walk_active_q && !walk_shadow_q) begin
      active_op_req  = '1;
      active_op_addr = walk_addr_q;
    end else if (active_req_i) begin
      active_op_req = '1;
    end else if (check_go) begin
      active_op_req  = '1;
      active_op_addr = check_addr_i;
    end
  end

  // Serve the host
  assign host_hit = table_req_i.valid && (table_req_i.table_id == TBL_PERIODIC) &&
      (table_req_i.channel == 1'(CHANNEL));
  assign shadow_busy_o = clear_q || copy_pending_q || (walk_active_q && (walk_copy_q || walk_shadow_q)) ||
      beat_copy_q;
  assign host_go = host_hit && !shadow_busy_o && !host_ack_q && !host_guard_q &&
      !(table_req_i.write && check_active_i);
  assign host_in_range = (table_req_i.index < 10'(PERIODIC_ENTRIES)) &&
      (table_req_i.word < 2'(NUM_WORDS));

  // Place the host word in both halves and store no reserved bits
  always_comb begin
    host_entry = periodic_entry_t'({NUM_WORDS{table_req_i.wdata}});
    host_entry.reserved = '0;
  end

  // Drive the shadow port
  always_comb begin
    shadow_op_req   = '0;
    shadow_op_write = 1'b0;
    shadow_op_addr  = check_addr_i;
    shadow_op_wdata = '0;
    check_grant_o   = 1'b0;
    if (clear_q) begin
      shadow_op_req   = '1;
      shadow_op_write = 1'b1;
      shadow_op_addr  = clear_addr_q;
    end else if (beat_copy_q) begin
      shadow_op_req   = '1;
      shadow_op_write = 1'b1;
      shadow_op_addr  = beat_index_q;
      shadow_op_wdata = beat_entry;
    end else if (host_go && host_in_range) begin
      shadow_op_req[table_req_i.word[0]] = 1'b1;
      shadow_op_write = table_req_i.write;
      shadow_op_addr = entry_index_t'(table_req_i.index);
      shadow_op_wdata = host_entry;
    end else if (walk_active_q && walk_shadow_q) begin
      shadow_op_req  = '1;
      shadow_op_addr = walk_addr_q;
    end else if (check_go) begin
      shadow_op_req = '1;
      check_grant_o = 1'b1;
    end
  end

  // Grant the check a read only when both banks are free
  assign check_go = check_req_i && !shadow_busy_o && !host_go && active_free;

  // Acknowledge the host one cycle later and skip the cycle after, while the bus drops the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_ack_q   <= 1'b0;
      host_guard_q <= 1'b0;
      host_read_q  <= 1'b0;
      host_range_q <= 1'b0;
      host_word_q  <= 1'b0;
    end else begin
      host_ack_q   <= host_go;
      host_guard_q <= host_ack_q;
      if (host_go) begin
        host_read_q  <= !table_req_i.write;
        host_range_q <= host_in_range;
        host_word_q  <= table_req_i.word[0];
      end
    end
  end

  assign host_rdata = bank_rdata[shadow_read_bank_q][host_word_q];
  assign table_rsp_o.ack = host_ack_q;
  assign table_rsp_o.rdata = (host_read_q && host_range_q) ? host_rdata : '0;
  assign table_rsp_o.refused = 1'b0;

  // Add guard, preamble and delimiter of each active and shadow profile
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_PROFILES; p++) begin
      head_q[p] <= HEAD_W'(profile_active_i[p].guard) + HEAD_W'(profile_active_i[p].preamble) +
          HEAD_W'(profile_active_i[p].delimiter);
      head_shadow_q[p] <= HEAD_W'(profile_shadow_i[p].guard) +
          HEAD_W'(profile_shadow_i[p].preamble) + HEAD_W'(profile_shadow_i[p].delimiter);
    end
  end

  // Stream fronthaul entries after a swap or an acceptance, holding one back to mark the last.
  // The committed stream takes its heads from the shadow tables.
  assign fh_beat = beat_copy_q || beat_stream_q;
  assign fh_hold_head = fh_commit_q ? head_shadow_q[fh_hold_profile_q] : head_q[fh_hold_profile_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fh_hold_valid_q <= 1'b0;
      fh_hold_index_q <= '0;
      fh_hold_entry_q <= '0;
      fh_hold_profile_q <= '0;
      fh_flush_q <= 1'b0;
      fh_valid_q <= 1'b0;
      fh_commit_q <= 1'b0;
      fh_q <= '0;
    end else begin
      fh_valid_q <= 1'b0;
      fh_flush_q <= fh_beat && (beat_index_q == LAST_ENTRY);
      if (fh_beat) begin
        fh_commit_q <= beat_stream_q;
      end
      if (fh_beat && (beat_entry.kind == PERIODIC_FRONTHAUL)) begin
        fh_valid_q <= fh_hold_valid_q;
        fh_q <= '{
            last: 1'b0,
            index: fh_hold_index_q,
            entry: fh_hold_entry_q,
            head: fh_hold_head
        };
        fh_hold_valid_q <= 1'b1;
        fh_hold_index_q <= beat_index_q;
        fh_hold_entry_q <= beat_entry;
        fh_hold_profile_q <= beat_stream_q ? onu_shadow_i[beat_entry.onu].profile :
            onu_active_i[beat_entry.onu].profile;
      end
      if (fh_flush_q) begin
        fh_valid_q <= 1'b1;
        fh_hold_valid_q <= 1'b0;
        if (fh_hold_valid_q) begin
          fh_q <= '{
              last: 1'b1,
              index: fh_hold_index_q,
              entry: fh_hold_entry_q,
              head: fh_hold_head
          };
        end else begin
          fh_q <= '{last: 1'b1, index: '0, entry: '0, head: '0};
        end
      end
    end
  end

  assign fh_entry_valid_o = fh_valid_q && !fh_commit_q;
  assign fh_commit_valid_o = fh_valid_q && fh_commit_q;
  assign fh_entry_o = fh_q;

  // Port and walk checks
  `ELW_ASSERT_F(host_ack_pulse, clk_i, rst_ni, !(host_ack_q && host_guard_q))
  `ELW_ASSERT_F(check_after_copy, clk_i, rst_ni, !(check_grant_o && shadow_busy_o))
  `ELW_ASSERT_F(walk_idle_in_clear, clk_i, rst_ni, !(clear_q && walk_active_q))
  `ELW_ASSERT_F(shadow_walk_builds, clk_i, rst_ni,
                !walk_shadow_q || ((walk_build_q != walk_stream_q) && !walk_copy_q))
  `ELW_ASSERT(fh_stream_last, clk_i, rst_ni, fh_flush_q |-> !beat_valid_q)
  `ELW_ASSERT_KNOWN(host_ack_known, clk_i, rst_ni, table_rsp_o.ack)

endmodule
