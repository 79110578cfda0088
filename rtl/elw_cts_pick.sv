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
    input  logic                       valid_i,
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
  end

  elw_cts_first #(
      .WIDTH  (BOOKING_HORIZON),
      .HIGHEST(1'b1)
  ) u_latest (
      .bits_i (frame_open),
      .found_o(found_o),
      .index_o(ahead_o)
  );

  // Within that frame take the latest offset, the lower channel on a tie.
  // Bit j of beats_i[i] is set when occurrence j comes after occurrence i.
  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      member[i] = open_i[i][ahead_o];
    end

    for (int i = 0; i < CANDIDATES; i++) begin
      win[i] = member[i] && ((member & beats_i[i]) == '0);
    end

    // Encode the winner. The order is strict, so at most one occurrence wins.
    winner_o = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      winner_o = winner_o | (win[i] ? INDEX_W'(i) : '0);
    end
  end

  `ELW_ASSERT_F(one_winner, clk_i, rst_ni, !valid_i || $onehot0(win))
  `ELW_ASSERT(winner_open, clk_i, rst_ni, (valid_i && found_o) |-> open_i[winner_o][ahead_o])

endmodule
