// Booking store read choice

// Synthesis keeps each instance apart, so that every row RAM of the store
// gets its own copy of the choice and no net drives the addresses of all.
(* keep_hierarchy *)
module elw_cts_issue
  import elw_pkg::*;
  import elw_cts_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = 1,
    localparam int unsigned SLOT_W       = $clog2(FH_QUEUES)
) (
    // Pipeline state
    input logic issued_i,
    input logic miss_busy_i,
    input logic exclusive_i,
    input logic run_full_i,

    // Candidates
    input logic                    retry_valid_i,
    input logic [      SLOT_W-1:0] retry_slot_i,
    input logic                    waiting_valid_i,
    input logic [      SLOT_W-1:0] waiting_slot_i,
    input logic [NUM_CHANNELS-1:0] lookup_ready_i,
    input logic [      SLOT_W-1:0] lookup_slot_i  [NUM_CHANNELS],
    input logic                    sweep_ready_i,
    input logic                    sweep_channel_i,
    input logic [      SLOT_W-1:0] sweep_slot_i,

    // Choice
    output logic                  issue_o,
    output op_kind_e              kind_o,
    output logic                  from_retry_o,
    output logic                  channel_o,
    output logic                  lookup_channel_o,
    output logic     [SLOT_W-1:0] slot_o
);

  logic lookup_any;

  assign lookup_any = |lookup_ready_i;

  // Give the lowest ready lookup channel
  always_comb begin
    lookup_channel_o = 1'b0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (lookup_ready_i[c]) begin
        lookup_channel_o = 1'(c);
      end
    end
  end

  // Pick one operation every other cycle
  always_comb begin
    issue_o = 1'b0;
    kind_o = OP_REQUEST;
    from_retry_o = 1'b0;

    if (!issued_i && !miss_busy_i) begin
      if (exclusive_i) begin
        if (sweep_ready_i) begin
          issue_o = 1'b1;
          kind_o  = OP_SWEEP;
        end
      end else if (retry_valid_i) begin
        issue_o = 1'b1;
        from_retry_o = 1'b1;
      end else if (waiting_valid_i && !(run_full_i && (lookup_any || sweep_ready_i))) begin
        issue_o = 1'b1;
      end else if (lookup_any) begin
        issue_o = 1'b1;
        kind_o  = OP_LOOKUP;
      end else if (sweep_ready_i) begin
        issue_o = 1'b1;
        kind_o  = OP_SWEEP;
      end
    end
  end

  // Address the row of the chosen operation
  always_comb begin
    channel_o = 1'b0;
    slot_o = retry_valid_i ? retry_slot_i : waiting_slot_i;
    if (kind_o == OP_LOOKUP) begin
      channel_o = lookup_channel_o;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (lookup_channel_o == 1'(c)) begin
          slot_o = lookup_slot_i[c];
        end
      end
    end else if (kind_o == OP_SWEEP) begin
      channel_o = sweep_channel_i;
      slot_o = sweep_slot_i;
    end
  end

endmodule
