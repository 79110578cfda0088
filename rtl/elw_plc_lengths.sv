// Fixed entry lengths of every channel

module elw_plc_lengths
  import elw_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1
) (
    // Streams of the periodic checkers
    input  logic   [NUM_CHANNELS-1:0] fixed_valid_i,
    output logic   [NUM_CHANNELS-1:0] fixed_ready_o,
    input  queue_t                    fixed_queue_i [NUM_CHANNELS],
    input  len_t                      fixed_length_i[NUM_CHANNELS],
    input  logic   [NUM_CHANNELS-1:0] fixed_done_i,

    // One stream to the service check
    output logic   fixed_valid_o,
    input  logic   fixed_ready_i,
    output queue_t fixed_queue_o,
    output len_t   fixed_length_o,
    output logic   fixed_done_o
);

  // Serve the lowest channel with a length waiting
  always_comb begin
    fixed_valid_o  = 1'b0;
    fixed_ready_o  = '0;
    fixed_queue_o  = fixed_queue_i[0];
    fixed_length_o = fixed_length_i[0];
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (fixed_valid_i[c]) begin
        fixed_valid_o  = 1'b1;
        fixed_ready_o  = NUM_CHANNELS'(fixed_ready_i) << c;
        fixed_queue_o  = fixed_queue_i[c];
        fixed_length_o = fixed_length_i[c];
      end
    end
  end

  assign fixed_done_o = &fixed_done_i;

endmodule
