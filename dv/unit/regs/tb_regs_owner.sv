// Behavioral table owner for the register tests

module tb_regs_owner
  import elw_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic       clk,
    input  logic       rst_n,
    input  int         mode_i,
    input  int         slow_delay_i,
    input  table_req_t req,
    output table_rsp_t rsp,
    input  logic       swap_i,
    output int         served_o,
    output int         abandoned_o,
    output int         errors_o
);

  localparam int OWNER_RANDOM = 0;
  localparam int OWNER_SLOW = 1;
  localparam int OWNER_NEVER = 2;
  localparam int OWNER_REFUSE = 3;

  int          served = 0;
  int          abandoned = 0;
  int          protocol_errors = 0;
  logic [31:0] memory              [logic [23:0]];
  logic [31:0] active              [logic [23:0]];

  assign served_o = served;
  assign abandoned_o = abandoned;
  assign errors_o = protocol_errors;

  // Port that owns a table, as the table bus assigns them
  function automatic int port_of(table_req_t r);
    case (r.table_id)
      TBL_SERVICE: return TPORT_SLA;
      TBL_QUEUE_STATE, TBL_COUNTERS: return TPORT_RPT;
      TBL_QUEUE_STATS, TBL_ONU_STATS, TBL_EVENT: return TPORT_EVT;
      TBL_FRONTHAUL: return TPORT_CTS;
      TBL_PERIODIC: return TPORT_PLC + int'(r.channel);
      TBL_EQD: return TPORT_RNG + int'(r.channel);
      default: return -1;
    endcase
  endfunction

  function automatic logic [23:0] key_of(table_req_t r);
    return {4'(r.table_id), 7'd0, r.channel, r.index, r.word};
  endfunction

  // Value of a word never written, unique per location
  function automatic logic [31:0] default_value(table_req_t r);
    return {4'hA, 4'(PORT), 4'(r.table_id), 3'd0, r.channel, r.word, r.index, 4'h5};
  endfunction

  function automatic logic [31:0] read_value(table_req_t r);
    logic [23:0] key = key_of(r);
    if (memory.exists(key)) return memory[key];
    return default_value(r);
  endfunction

  // Answer one request after the delay of the current mode
  task automatic serve();
    table_req_t held = req;
    int delay;
    logic [23:0] key = key_of(held);
    case (mode_i)
      OWNER_SLOW: delay = slow_delay_i;
      OWNER_NEVER: delay = -1;
      default: delay = $urandom_range(0, 6);
    endcase

    if (delay < 0) begin
      while (rst_n && req.valid) @(posedge clk);
      abandoned++;
      return;
    end

    repeat (delay) begin
      @(posedge clk);
      if (!rst_n) return;
      if (!req.valid) begin
        abandoned++;
        return;
      end
      if (req != held) protocol_errors++;
    end

    if (held.write && mode_i == OWNER_REFUSE) begin
      // Refuse the write and keep the table as it was
      rsp <= '{ack: 1'b1, refused: 1'b1, rdata: $urandom};
    end else if (held.write) begin
      // IRQ_STATUS clears the bits written as one
      if (held.table_id == TBL_EVENT && held.index == 10'd1 && held.word == 2'd0) begin
        memory[key] = read_value(held) & ~held.wdata;
      end else begin
        memory[key] = held.wdata;
      end
      rsp <= '{ack: 1'b1, refused: 1'b0, rdata: $urandom};
    end else begin
      rsp <= '{ack: 1'b1, refused: 1'b0, rdata: read_value(held)};
    end
    served++;
    @(posedge clk);
    rsp <= '0;
  endtask

  // Give the scheduler's view of a shadowed table, which follows the host writes at each swap
  function automatic logic [31:0] active_value(table_e id, logic channel, logic [9:0] index,
                                               logic [1:0] word);
    table_req_t r = '0;
    logic [23:0] key;
    r.table_id = id;
    r.channel = channel;
    r.index = index;
    r.word = word;
    key = key_of(r);
    if (active.exists(key)) return active[key];
    return default_value(r);
  endfunction

  // Copy the host view into the active view at each swap
  always @(posedge clk) begin
    if (rst_n && swap_i) active = memory;
  end

  initial begin
    rsp = '0;
    forever begin
      @(posedge clk);
      if (rst_n && req.valid && port_of(req) == int'(PORT)) serve();
    end
  end

endmodule
