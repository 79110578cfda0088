// Behavioral DFFASRHQNx1 for Verilator

// The set wins over the reset, as in the platform's model. Releasing one
// asynchronous pin while the other stays low is not modelled, because the
// synthesized netlist ties one of the two high on every flop.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end

endmodule
