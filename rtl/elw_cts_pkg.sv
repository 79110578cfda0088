// Cooperative path types

package elw_cts_pkg;

  import elw_pkg::*;

  localparam int unsigned HEAD_W = 10;

  // Region descriptor, the placement fields of a fronthaul entry with the
  // guard, preamble and delimiter of its ONU's profile in head
  typedef struct packed {
    onu_t                     onu;
    logic [PERIOD_LOG2_W-1:0] period_log2;
    logic [PHASE_W-1:0]       phase;
    logic [HEAD_W-1:0]        head;
    word_t                    offset;
    len_t                     length;
  } region_desc_t;

  // Operation on the booking store's read port
  typedef enum logic [1:0] {
    OP_REQUEST = 2'd0,
    OP_LOOKUP  = 2'd1,
    OP_SWEEP   = 2'd2
  } op_kind_e;

endpackage
