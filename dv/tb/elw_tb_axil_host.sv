// AXI4-Lite host model

module elw_tb_axil_host
  import elw_pkg::*;
  import elw_tb_pkg::*;
(
    input  logic         clk_i,
    input  word_t        word_count_i,
    output logic         awvalid_o,
    input  logic         awready_i,
    output logic  [15:0] awaddr_o,
    output logic  [ 2:0] awprot_o,
    output logic         wvalid_o,
    input  logic         wready_i,
    output logic  [31:0] wdata_o,
    output logic  [ 3:0] wstrb_o,
    input  logic         bvalid_i,
    output logic         bready_o,
    input  logic  [ 1:0] bresp_i,
    output logic         arvalid_o,
    input  logic         arready_i,
    output logic  [15:0] araddr_o,
    output logic  [ 2:0] arprot_o,
    input  logic         rvalid_i,
    output logic         rready_o,
    input  logic  [31:0] rdata_i,
    input  logic  [ 1:0] rresp_i
);

  localparam int unsigned TIMEOUT = 200_000;
  localparam int unsigned TICK_GUARD = 300;

  // Knobs the tests may change
  int unsigned delay_max = 3;
  bit tick_guard = 1;
  bit quiet = 1;

  int unsigned writes_done;
  int unsigned reads_done;

  // Set while one process owns the bus, so a background event drain can share it with a test
  bit bus_busy;

  initial begin
    awvalid_o = 0;
    awaddr_o  = '0;
    awprot_o  = '0;
    wvalid_o  = 0;
    wdata_o   = '0;
    wstrb_o   = '0;
    bready_o  = 0;
    arvalid_o = 0;
    araddr_o  = '0;
    arprot_o  = '0;
    rready_o  = 0;
    bus_busy  = 0;
  end

  task automatic acquire();
    while (bus_busy) @(negedge clk_i);
    bus_busy = 1;
  endtask

  function automatic void release_bus();
    bus_busy = 0;
  endfunction

  function automatic int unsigned pick_delay();
    return (delay_max == 0) ? 0 : $urandom_range(delay_max, 0);
  endfunction

  // Keep register writes away from the frame tick, so the model sees them on the same side
  task automatic wait_clear_of_tick();
    if (!tick_guard) return;
    while (word_count_i < TICK_GUARD || word_count_i >= WORDS_PER_FRAME - TICK_GUARD) begin
      @(negedge clk_i);
    end
  endtask

  // Drive the write address channel
  task automatic send_address(bit [15:0] address, output bit timed_out);
    int unsigned cycles;
    cycles = 0;
    timed_out = 0;
    @(negedge clk_i);
    repeat (pick_delay()) @(negedge clk_i);
    awvalid_o = 1;
    awaddr_o  = address;
    awprot_o  = 3'($urandom_range(7, 0));
    forever begin
      @(posedge clk_i);
      if (awready_i) break;
      if (++cycles > TIMEOUT) begin
        timed_out = 1;
        break;
      end
    end
    @(negedge clk_i);
    awvalid_o = 0;
  endtask

  // Drive the write data channel
  task automatic send_data(bit [31:0] data, bit [3:0] strobe, output bit timed_out);
    int unsigned cycles;
    cycles = 0;
    timed_out = 0;
    @(negedge clk_i);
    repeat (pick_delay()) @(negedge clk_i);
    wvalid_o = 1;
    wdata_o  = data;
    wstrb_o  = strobe;
    forever begin
      @(posedge clk_i);
      if (wready_i) break;
      if (++cycles > TIMEOUT) begin
        timed_out = 1;
        break;
      end
    end
    @(negedge clk_i);
    wvalid_o = 0;
  endtask

  // Take the write response after a random delay
  task automatic take_response(output bit [1:0] response, output bit timed_out);
    int unsigned wait_cycles;
    int unsigned cycles;
    wait_cycles = pick_delay();
    cycles = 0;
    timed_out = 0;
    @(negedge clk_i);
    forever begin
      if (bvalid_i) begin
        if (wait_cycles == 0) bready_o = 1;
        else wait_cycles--;
      end
      @(posedge clk_i);
      if (bvalid_i && bready_o) begin
        response = bresp_i;
        break;
      end
      if (++cycles > TIMEOUT) begin
        timed_out = 1;
        response  = 2'b11;
        break;
      end
      @(negedge clk_i);
    end
    @(negedge clk_i);
    bready_o = 0;
  endtask

  // Drive the read address channel
  task automatic send_read(bit [15:0] address, output bit timed_out);
    int unsigned cycles;
    cycles = 0;
    timed_out = 0;
    @(negedge clk_i);
    repeat (pick_delay()) @(negedge clk_i);
    arvalid_o = 1;
    araddr_o  = address;
    arprot_o  = 3'($urandom_range(7, 0));
    forever begin
      @(posedge clk_i);
      if (arready_i) break;
      if (++cycles > TIMEOUT) begin
        timed_out = 1;
        break;
      end
    end
    @(negedge clk_i);
    arvalid_o = 0;
  endtask

  // Take the read data after a random delay
  task automatic take_read(output bit [31:0] data, output bit [1:0] response, output bit timed_out);
    int unsigned wait_cycles;
    int unsigned cycles;
    wait_cycles = pick_delay();
    cycles = 0;
    timed_out = 0;
    @(negedge clk_i);
    forever begin
      if (rvalid_i) begin
        if (wait_cycles == 0) rready_o = 1;
        else wait_cycles--;
      end
      @(posedge clk_i);
      if (rvalid_i && rready_o) begin
        data = rdata_i;
        response = rresp_i;
        break;
      end
      if (++cycles > TIMEOUT) begin
        timed_out = 1;
        data = '0;
        response = 2'b11;
        break;
      end
      @(negedge clk_i);
    end
    @(negedge clk_i);
    rready_o = 0;
  endtask

  // Tell the model and the table mirror about a write that took effect
  function automatic void record_write(bit [15:0] address, bit [31:0] data, bit [1:0] response);
    writes_done++;
    progress();
    if (response != 2'b00) return;
    model.host_write(address, data);
    env.tables.host_write(address, data);
  endfunction

  // Write one word on the bus and return the response, without telling the model. A test that
  // times a write near a frame tick calls record_write itself once the model has ticked.
  task automatic write_bus(input bit [15:0] address, input bit [31:0] data,
                           output bit [1:0] response, input bit [3:0] strobe = 4'hF);
    bit timed_out;
    bit data_timed_out;
    bit response_timed_out;
    acquire();
    wait_clear_of_tick();
    fork
      send_address(address, timed_out);
      send_data(data, strobe, data_timed_out);
      take_response(response, response_timed_out);
    join
    release_bus();
    check(!timed_out && !data_timed_out && !response_timed_out, $sformatf(
          "write of 0x%04h completed", address));
  endtask

  // Write one word and return the response
  task automatic write(input bit [15:0] address, input bit [31:0] data, output bit [1:0] response,
                       input bit [3:0] strobe = 4'hF);
    write_bus(address, data, response, strobe);
    record_write(address, data, response);
    if (!quiet)
      info($sformatf("host write 0x%04h = 0x%08h, response %0d", address, data, response));
  endtask

  // Read one word
  task automatic read(input bit [15:0] address, output bit [31:0] data, output bit [1:0] response);
    acquire();
    read_owned(address, data, response);
    release_bus();
  endtask

  task automatic read_owned(input bit [15:0] address, output bit [31:0] data,
                            output bit [1:0] response);
    bit timed_out;
    bit data_timed_out;
    fork
      send_read(address, timed_out);
      take_read(data, response, data_timed_out);
    join
    check(!timed_out && !data_timed_out, $sformatf("read of 0x%04h completed", address));
    reads_done++;
    progress();
  endtask

  // Pop the event FIFO head and, when it is valid, read its data and with with_frame set its
  // frame, with no access between them
  task automatic read_event(output bit [31:0] event_word, output bit [31:0] data,
                            output bit [31:0] frame, input bit with_frame = 0);
    bit [1:0] response;
    acquire();
    read_owned(REG_EVENT_LO, event_word, response);
    check(response == RESP_OKAY, $sformatf("read of EVENT_LO returned response %0d", response));
    data  = '0;
    frame = '0;
    if (event_word[31]) begin
      read_owned(REG_EVENT_DATA, data, response);
      check(response == RESP_OKAY, $sformatf("read of EVENT_DATA returned response %0d", response));
    end
    if (event_word[31] && with_frame) begin
      read_owned(REG_EVENT_HI, frame, response);
      check(response == RESP_OKAY, $sformatf("read of EVENT_HI returned response %0d", response));
    end
    release_bus();
  endtask

  // Present a write and a read in the same cycle
  task automatic write_and_read(input bit [15:0] write_address, input bit [31:0] data,
                                input bit [15:0] read_address, output bit [1:0] write_response,
                                output bit [31:0] read_data, output bit [1:0] read_response);
    int unsigned saved_delay;
    bit address_timeout;
    bit data_timeout;
    bit response_timeout;
    bit read_timeout;
    bit read_data_timeout;
    acquire();
    saved_delay = delay_max;
    delay_max   = 0;
    wait_clear_of_tick();
    fork
      send_address(write_address, address_timeout);
      send_data(data, 4'hF, data_timeout);
      take_response(write_response, response_timeout);
      send_read(read_address, read_timeout);
      take_read(read_data, read_response, read_data_timeout);
    join
    delay_max = saved_delay;
    release_bus();
    check(
        !(address_timeout || data_timeout || response_timeout || read_timeout || read_data_timeout),
        "simultaneous write and read completed");
    record_write(write_address, data, write_response);
    reads_done++;
  endtask

  // Checked forms
  task automatic write_expect(bit [15:0] address, bit [31:0] data, bit [1:0] expected,
                              bit [3:0] strobe = 4'hF);
    bit [1:0] response;
    write(address, data, response, strobe);
    check(response == expected, $sformatf(
          "write of 0x%04h returned response %0d, expected %0d", address, response, expected));
  endtask

  task automatic read_expect(bit [15:0] address, bit [31:0] expected, bit [31:0] mask = '1,
                             bit [1:0] expected_response = 2'b00);
    bit [31:0] data;
    bit [ 1:0] response;
    read(address, data, response);
    check(response == expected_response, $sformatf(
          "read of 0x%04h returned response %0d, expected %0d", address, response, expected_response
          ));
    if (expected_response == 2'b00) begin
      check((data & mask) == (expected & mask), $sformatf(
            "read of 0x%04h returned 0x%08h, expected 0x%08h under mask 0x%08h",
            address,
            data,
            expected,
            mask
            ));
    end
  endtask

endmodule
