// Receiver slot properties

module elw_brx_slots_props
  import elw_brx_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            arm_write_i,
    input logic            retire_o,
    input logic [SLOT_W:0] slots_used_o
);

  `include "elw_formal.svh"

  // Count the armed slots from the writes and retirements
  logic [SLOT_W+1:0] armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
    end else begin
      armed_q <= armed_q + (SLOT_W + 2)'(arm_write_i) - (SLOT_W + 2)'(retire_o);
    end
  end

  // No slot written while all are armed, none retired while none is, and the count reported
  `ELW_PROPERTY(brx_slot_free_on_arm, clk_i, rst_ni,
                !(arm_write_i && (armed_q >= (SLOT_W + 2)'(SLOTS))))
  `ELW_PROPERTY(brx_slots_in_range, clk_i, rst_ni, armed_q <= (SLOT_W + 2)'(SLOTS))
  `ELW_PROPERTY(brx_retire_armed, clk_i, rst_ni, !(retire_o && (armed_q == '0)))
  `ELW_PROPERTY(brx_slots_reported, clk_i, rst_ni, (SLOT_W + 2)'(slots_used_o) == armed_q)

endmodule

bind elw_brx_slots elw_brx_slots_props u_slots_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .arm_write_i (arm_write_i),
    .retire_o    (retire_o),
    .slots_used_o(slots_used_o)
);
