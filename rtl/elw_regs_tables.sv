// Shadowed ONU and profile tables

module elw_regs_tables
  import elw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Host access to the shadow banks
    input  logic                            profile_write_i,
    input  logic [$clog2(NUM_PROFILES)-1:0] profile_index_i,
    input  logic                            profile_word_i,
    output logic [                    31:0] profile_rdata_o,
    input  logic                            onu_write_i,
    input  onu_t                            onu_index_i,
    output logic [                    31:0] onu_rdata_o,
    input  logic [                    31:0] wdata_i,

    // Commit
    input  logic commit_swap_i,
    output logic profile_fail_o,

    // Banks
    output onu_entry_t     onu_active_o    [    NUM_ONUS],
    output onu_entry_t     onu_shadow_o    [    NUM_ONUS],
    output profile_entry_t profile_active_o[NUM_PROFILES],
    output profile_entry_t profile_shadow_o[NUM_PROFILES]
);

  `include "elw_assert.svh"

  // Host words keep reserved profile bits at zero
  localparam profile_entry_t PROFILE_FIELDS = '{
      reserved1: '0,
      cdr_lock_offset: '1,
      agc_reset_offset: '1,
      rx_reset_offset: '1,
      reserved0: '0,
      delimiter: '1,
      preamble: '1,
      guard: '1
  };

  profile_entry_t        profile_shadow_q[NUM_PROFILES];
  profile_entry_t        profile_active_q[NUM_PROFILES];
  onu_entry_t            onu_shadow_q    [    NUM_ONUS];
  onu_entry_t            onu_active_q    [    NUM_ONUS];
  logic           [63:0] profile_written;

  // Merge the host word into its entry
  always_comb begin
    profile_written = profile_shadow_q[profile_index_i];
    if (profile_word_i) begin
      profile_written[63:32] = wdata_i;
    end else begin
      profile_written[31:0] = wdata_i;
    end
    profile_written = profile_written & 64'(PROFILE_FIELDS);
  end

  // Write shadow and copy it at the swap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NUM_PROFILES; p++) begin
        profile_shadow_q[p] <= '0;
        profile_active_q[p] <= '0;
      end
    end else begin
      if (profile_write_i) begin
        profile_shadow_q[profile_index_i] <= profile_written;
      end
      if (commit_swap_i) begin
        profile_active_q <= profile_shadow_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NUM_ONUS; i++) begin
        onu_shadow_q[i] <= '0;
        onu_active_q[i] <= '0;
      end
    end else begin
      if (onu_write_i) begin
        onu_shadow_q[onu_index_i] <= wdata_i[$bits(onu_entry_t)-1:0];
      end
      if (commit_swap_i) begin
        onu_active_q <= onu_shadow_q;
      end
    end
  end

  assign profile_shadow_o = profile_shadow_q;
  assign profile_active_o = profile_active_q;
  assign onu_shadow_o = onu_shadow_q;
  assign onu_active_o = onu_active_q;

  // Read the shadow banks
  assign profile_rdata_o = profile_word_i ? profile_shadow_q[profile_index_i][63:32] :
      profile_shadow_q[profile_index_i][31:0];
  assign onu_rdata_o = 32'(onu_shadow_q[onu_index_i]);

  // Check strobe offsets against the burst overhead
  always_comb begin
    profile_fail_o = 1'b0;
    for (int unsigned p = 0; p < NUM_PROFILES; p++) begin
      logic [9:0] overhead;
      overhead = 10'(profile_shadow_q[p].guard) + 10'(profile_shadow_q[p].preamble) +
          10'(profile_shadow_q[p].delimiter);
      if (10'(profile_shadow_q[p].cdr_lock_offset) > overhead ||
          10'(profile_shadow_q[p].agc_reset_offset) > overhead ||
          10'(profile_shadow_q[p].rx_reset_offset) > overhead) begin
        profile_fail_o = 1'b1;
      end
    end
  end

  // Table checks
  for (genvar p = 0; p < NUM_PROFILES; p++) begin : g_profile_check
    `ELW_ASSERT_F(reserved_zero, clk_i, rst_ni,
                  profile_shadow_q[p].reserved0 == '0 && profile_shadow_q[p].reserved1 == '0)
  end
  `ELW_ASSERT(no_write_at_swap, clk_i, rst_ni, commit_swap_i |-> !(profile_write_i || onu_write_i))

endmodule
