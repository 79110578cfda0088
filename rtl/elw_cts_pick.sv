// Latest occurrence pick

module elw_cts_pick
  import elw_pkg::*;
#(
    parameter  int unsigned CANDIDATES = 4,
    localparam int unsigned INDEX_W    = $clog2(CANDIDATES),
    localparam int unsigned AHEAD_W    = $clog2(BOOKING_HORIZON)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic [BOOKING_HORIZON-1:0] open_i  [CANDIDATES],
    input  logic [     CANDIDATES-1:0] beats_i [CANDIDATES],
    output logic                       found_o,
    output logic [        AHEAD_W-1:0] ahead_o,
    output logic [        INDEX_W-1:0] winner_o
);

  `include "elw_assert.svh"

  logic [BOOKING_HORIZON-1:0] frame_open;
  logic [CANDIDATES-1:0] member;
  logic [CANDIDATES-1:0] win;

  // Take the latest frame with an open occurrence
  always_comb begin
    for (int k = 0; k < BOOKING_HORIZON; k++) begin
      frame_open[k] = 1'b0;
      for (int i = 0; i < CANDIDATES; i++) begin
        frame_open[k] = frame_open[k] || open_i[i][k];
      end
    end

    found_o = 1'b0;
    ahead_o = '0;
    for (int k = 0; k < BOOKING_HORIZON; k++) begin
      if (frame_open[k]) begin
        found_o = 1'b1;
        ahead_o = AHEAD_W'(k);
      end
    end
  end

  // Within that frame take the latest offset, the lower channel on a tie.
  // Bit j of beats_i[i] is set when occurrence j comes after occurrence i.
  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      member[i] = open_i[i][ahead_o];
    end

    for (int i = 0; i < CANDIDATES; i++) begin
      win[i] = member[i] && ((member & beats_i[i]) == '0);
    end

    winner_o = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      if (win[i]) begin
        winner_o = INDEX_W'(i);
      end
    end
  end

  `ELW_ASSERT(winner_open, clk_i, rst_ni, found_o |-> open_i[winner_o][ahead_o])

endmodule
