// Downstream framer model

module elw_tb_downstream
  import elw_pkg::*;
  import elw_tb_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        tvalid_i,
    output logic        tready_o,
    input  logic [63:0] tdata_i,
    input  logic        tlast_i
);

  initial tready_o = 0;

  // Choose tready for the next edge
  always @(negedge clk_i) begin
    if (!rst_ni || env == null) tready_o = 0;
    else tready_o = env.sinks[CHANNEL].ready(tvalid_i, tdata_i, tlast_i);
  end

  // Take accepted beats and note waiting headers
  always @(posedge clk_i) begin
    if (rst_ni && env != null) begin
      if (tvalid_i) env.sinks[CHANNEL].valid_seen(tdata_i);
      if (tvalid_i && tready_o) env.sinks[CHANNEL].beat(tdata_i, tlast_i);
    end
  end

endmodule
