// Stream register slice

module elw_axis_slice #(
    parameter int unsigned WIDTH = 64
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             s_valid_i,
    output logic             s_ready_o,
    input  logic [WIDTH-1:0] s_data_i,
    output logic             m_valid_o,
    input  logic             m_ready_i,
    output logic [WIDTH-1:0] m_data_o
);

  `include "elw_assert.svh"

  // Main and skid registers give full throughput with registered ready
  logic main_valid_q;
  logic skid_valid_q;
  logic [WIDTH-1:0] main_data_q;
  logic [WIDTH-1:0] skid_data_q;

  assign m_valid_o = main_valid_q;
  assign m_data_o  = main_data_q;
  assign s_ready_o = !skid_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (!main_valid_q || m_ready_i) begin
        main_valid_q <= skid_valid_q || s_valid_i;
        skid_valid_q <= 1'b0;
      end else if (s_valid_i && s_ready_o) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!main_valid_q || m_ready_i) begin
      main_data_q <= skid_valid_q ? skid_data_q : s_data_i;
    end else if (s_valid_i && s_ready_o) begin
      skid_data_q <= s_data_i;
    end
  end

  `ELW_ASSERT_STREAM(output_held, clk_i, rst_ni, m_valid_o, m_ready_i, m_data_o)

endmodule
