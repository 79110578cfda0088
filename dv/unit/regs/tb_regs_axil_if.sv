// AXI4-Lite host for the register tests

interface tb_regs_axil_if (
    input logic clk,
    input logic rst_n
);

  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;

  // Cycles a response waits for ready, and the largest skew between AW and W
  int          response_delay = 0;
  int          channel_skew = 0;
  int          protocol_errors = 0;
  bit          aborted = 0;

  task automatic clear();
    awvalid <= 1'b0;
    awaddr  <= '0;
    awprot  <= '0;
    wvalid  <= 1'b0;
    wdata   <= '0;
    wstrb   <= '0;
    bready  <= 1'b0;
    arvalid <= 1'b0;
    araddr  <= '0;
    arprot  <= '0;
    rready  <= 1'b0;
  endtask

  // Send one address or data beat, giving up when reset comes
  task automatic send_aw(input logic [15:0] addr);
    awvalid <= 1'b1;
    awaddr  <= addr;
    awprot  <= 3'($urandom);
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1;
        break;
      end
      if (awready) break;
    end
    awvalid <= 1'b0;
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb);
    wvalid <= 1'b1;
    wdata  <= data;
    wstrb  <= strb;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1;
        break;
      end
      if (wready) break;
    end
    wvalid <= 1'b0;
  endtask

  task automatic send_ar(input logic [15:0] addr);
    arvalid <= 1'b1;
    araddr  <= addr;
    arprot  <= 3'($urandom);
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1;
        break;
      end
      if (arready) break;
    end
    arvalid <= 1'b0;
  endtask

  // Take a response after holding ready low, checking that it holds
  task automatic receive_b(output logic [1:0] resp);
    int held = 0;
    logic [1:0] first = '0;
    resp = 2'bxx;
    bready <= (response_delay == 0);
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1;
        break;
      end
      if (bvalid && bready) begin
        resp = bresp;
        if (held > 0 && bresp != first) protocol_errors++;
        break;
      end
      if (bvalid) begin
        if (held == 0) first = bresp;
        else if (bresp != first) protocol_errors++;
        held++;
        if (held >= response_delay) bready <= 1'b1;
      end else if (held > 0) begin
        protocol_errors++;
      end
    end
    bready <= 1'b0;
  endtask

  task automatic receive_r(output logic [31:0] data, output logic [1:0] resp);
    int held = 0;
    logic [33:0] first = '0;
    data = 'x;
    resp = 2'bxx;
    rready <= (response_delay == 0);
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1;
        break;
      end
      if (rvalid && rready) begin
        data = rdata;
        resp = rresp;
        if (held > 0 && {rresp, rdata} != first) protocol_errors++;
        break;
      end
      if (rvalid) begin
        if (held == 0) first = {rresp, rdata};
        else if ({rresp, rdata} != first) protocol_errors++;
        held++;
        if (held >= response_delay) rready <= 1'b1;
      end else if (held > 0) begin
        protocol_errors++;
      end
    end
    rready <= 1'b0;
  endtask

  // Full transactions
  // Write server
  typedef struct {
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    logic [1:0]  resp;
  } write_args_t;

  write_args_t write_args;
  bit          write_busy = 0;

  // Hand every write to one process. Verilator copies an interface task into each call site, and
  // the register tests write from nearly 300 places.
  task automatic write(input logic [15:0] addr, input logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strb = 4'hF);
    write_args = '{addr, data, strb, 2'bxx};
    write_busy = 1'b1;
    wait (!write_busy);
    resp = write_args.resp;
  endtask

  initial begin
    forever begin
      wait (write_busy);
      write_now(write_args.addr, write_args.data, write_args.resp, write_args.strb);
      write_busy = 1'b0;
    end
  end

  task automatic write_now(input logic [15:0] addr, input logic [31:0] data,
                           output logic [1:0] resp, input logic [3:0] strb);
    int aw_wait = 0;
    int w_wait = 0;
    aborted = 0;
    resp = 2'bxx;
    if (channel_skew > 0) begin
      aw_wait = $urandom_range(0, channel_skew);
      w_wait  = $urandom_range(0, channel_skew);
    end
    fork
      begin
        repeat (aw_wait) @(posedge clk);
        send_aw(addr);
      end
      begin
        repeat (w_wait) @(posedge clk);
        send_w(data, strb);
      end
    join
    if (!aborted) receive_b(resp);
  endtask

  // Send writes back to back, each address and data beat offered as soon as the last is taken,
  // and take every response at once. Each valid gets one assignment per cycle, because two in
  // one time step do not resolve in program order here.
  task automatic write_stream(input logic [15:0] addrs[$], input logic [31:0] values[$],
                              output logic [1:0] resps[$]);
    int aw_index = 0;
    int w_index = 0;
    aborted = 0;
    resps.delete();
    if (addrs.size() == 0) return;
    awvalid <= 1'b1;
    awaddr  <= addrs[0];
    wvalid  <= 1'b1;
    wdata   <= values[0];
    wstrb   <= 4'hF;
    bready  <= 1'b1;
    while (resps.size() < addrs.size()) begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1;
        break;
      end

      // Offer the next address and data once the current ones are taken
      if (aw_index < addrs.size() && awready) begin
        aw_index++;
        if (aw_index < addrs.size()) awaddr <= addrs[aw_index];
        else awvalid <= 1'b0;
      end
      if (w_index < addrs.size() && wready) begin
        w_index++;
        if (w_index < addrs.size()) wdata <= values[w_index];
        else wvalid <= 1'b0;
      end

      // Collect a response
      if (bvalid) resps.push_back(bresp);
    end
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    aborted = 0;
    data = 'x;
    resp = 2'bxx;
    send_ar(addr);
    if (!aborted) receive_r(data, resp);
  endtask

endinterface
