// Stream rule checker

module elw_tb_axis_check
  import elw_tb_pkg::*;
#(
    parameter int unsigned WIDTH = 64,
    parameter string NAME = "stream"
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             valid_i,
    input logic             ready_i,
    input logic [WIDTH-1:0] payload_i
);

  logic held;
  logic [WIDTH-1:0] held_payload;
  int unsigned beats;

  initial begin
    held  = 0;
    beats = 0;
  end

  // Check that a waiting beat stays valid and stable until it is taken
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      held = 0;
    end else begin
      if ($isunknown(valid_i) || $isunknown(ready_i)) begin
        check(0, $sformatf("%s valid or ready unknown", NAME));
      end
      if (held) begin
        if (!valid_i) check(0, $sformatf("%s dropped valid before the beat was taken", NAME));
        else if (payload_i != held_payload) check(0, $sformatf("%s changed a waiting beat", NAME));
      end
      if (valid_i && ready_i) beats++;
      held = valid_i && !ready_i;
      held_payload = payload_i;
    end
  end

endmodule
