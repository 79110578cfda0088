// First set bit

module elw_cts_first #(
    parameter  int unsigned WIDTH   = 64,
    parameter  bit          HIGHEST = 1'b0,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1,
    localparam int unsigned LEVELS  = INDEX_W,
    localparam int unsigned LEAVES  = 2 ** LEVELS
) (
    input  logic [  WIDTH-1:0] bits_i,
    output logic               found_o,
    output logic [INDEX_W-1:0] index_o
);

  // Pair neighbours level by level, so the depth grows with the log of the
  // width instead of with the width as a chain of priority muxes would.
  logic [ LEAVES-1:0] valid[LEVELS+1];
  logic [INDEX_W-1:0] index[LEVELS+1] [LEAVES];

  always_comb begin
    for (int n = 0; n < LEAVES; n++) begin
      valid[0][n] = (n < WIDTH) ? bits_i[n] : 1'b0;
      index[0][n] = '0;
    end

    for (int level = 1; level <= LEVELS; level++) begin
      for (int n = 0; n < LEAVES; n++) begin
        valid[level][n] = 1'b0;
        index[level][n] = '0;
      end
      for (int n = 0; n < (LEAVES >> level); n++) begin
        logic low;
        logic high;
        logic take_high;

        low = valid[level-1][2*n];
        high = valid[level-1][2*n+1];
        take_high = HIGHEST ? high : !low;
        valid[level][n] = low || high;
        index[level][n] = take_high ? index[level-1][2*n+1] : index[level-1][2*n];
        index[level][n][level-1] = take_high && high;
      end
    end
  end

  assign found_o = valid[LEVELS][0];
  assign index_o = index[LEVELS][0];

endmodule
