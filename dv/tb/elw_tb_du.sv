// Distributed unit model

module elw_tb_du
  import elw_pkg::*;
  import elw_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        request_tvalid_o,
    input  logic        request_tready_i,
    output logic [63:0] request_tdata_o,
    output logic        request_tlast_o,
    input  logic        verdict_tvalid_i,
    output logic        verdict_tready_o,
    input  logic [63:0] verdict_tdata_i,
    input  logic        verdict_tlast_i
);

  localparam int unsigned TIMEOUT = 10_000;

  int unsigned ready_percent = 100;
  bit [63:0] expected[$];
  verdict_rec_t verdicts[$];
  longint unsigned verdict_cycles[$];
  longint unsigned request_done_cycle;
  longint unsigned verdict_valid_cycle;
  bit verdict_waiting;

  initial begin
    request_tvalid_o = 0;
    request_tdata_o  = '0;
    request_tlast_o  = 0;
    verdict_tready_o = 0;
    verdict_waiting  = 0;
  end

  // Send one beat and wait until it is taken
  task automatic send_beat(bit [63:0] data, bit last);
    int unsigned cycles;
    cycles = 0;
    @(negedge clk_i);
    request_tvalid_o = 1;
    request_tdata_o  = data;
    request_tlast_o  = last;
    forever begin
      @(posedge clk_i);
      if (request_tready_i) break;
      if (++cycles > TIMEOUT) begin
        check(0, "cooperative request beat taken");
        break;
      end
    end
    request_done_cycle = core_cycle;
    @(negedge clk_i);
    request_tvalid_o = 0;
  endtask

  // Send a cooperative request of two beats
  task automatic request(bit [TAG_W-1:0] tag, queue_t queue, bit [31:0] bytes, bit [31:0] seconds,
                         bit [NS_W-1:0] nanoseconds, bit swap_last = 0);
    coop_req0_t first;
    coop_req1_t second;
    first.tag = tag;
    first.queue = queue;
    first.reserved = '0;
    first.bytes = bytes;
    second.seconds = seconds;
    second.reserved = '0;
    second.nanoseconds = nanoseconds;
    send_beat(64'(first), swap_last);
    send_beat(64'(second), !swap_last);
    expected.push_back(model.du_request(64'(first), swap_last, 64'(second), !swap_last));
    progress();
  endtask

  // Wait for the next verdict and return it with its latency after the last request beat
  task automatic wait_verdict(output verdict_rec_t verdict, output longint unsigned latency);
    int unsigned cycles;
    cycles = 0;
    while (verdicts.size() == 0 && cycles < TIMEOUT) begin
      @(negedge clk_i);
      cycles++;
    end
    check(verdicts.size() > 0, "verdict received");
    if (verdicts.size() == 0) begin
      verdict = '0;
      latency = '1;
      return;
    end
    verdict = verdicts.pop_front();
    latency = verdict_cycles.pop_front() - request_done_cycle;
  endtask

  always @(negedge clk_i) begin
    if (!rst_ni) verdict_tready_o = 0;
    else verdict_tready_o = $urandom_range(99, 0) < ready_percent;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (verdict_tvalid_i && !verdict_waiting) begin
        verdict_waiting = 1;
        verdict_valid_cycle = core_cycle;
      end
      if (verdict_tvalid_i && verdict_tready_o) begin
        check(verdict_tlast_i === 1'b1, "verdict carries tlast");
        if (expected.size() > 0) begin
          check(verdict_tdata_i == expected[0], $sformatf(
                "verdict %016h, model %016h", verdict_tdata_i, expected[0]));
          void'(expected.pop_front());
        end else begin
          check(0, $sformatf("verdict %016h without a request", verdict_tdata_i));
        end
        verdicts.push_back(verdict_rec_t'(verdict_tdata_i));
        verdict_cycles.push_back(verdict_valid_cycle);
        verdict_waiting = 0;
        progress();
      end
    end
  end

endmodule
