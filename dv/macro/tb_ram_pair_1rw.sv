// One-port RAM view comparison

module tb_ram_pair_1rw #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned CYCLES = 20000,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned compared_o,
    output int unsigned errors_o
);

  localparam int unsigned RECENT = 8;

  logic req;
  logic write;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] macro_rdata;
  logic [WIDTH-1:0] plain_rdata;

  bit written[DEPTH];
  logic [ADDR_W-1:0] recent[RECENT];
  bit compare;

  // Map every configuration onto macros, including those that the design
  // keeps in flops unless it asks for macros
  elw_ram_1rw #(
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .ON_MACROS(1'b1)
  ) u_macro (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req),
      .write_i(write),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(macro_rdata)
  );

  elw_ram_1rw_plain #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_plain (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req),
      .write_i(write),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(plain_rdata)
  );

  // Draw a random word
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Draw an address below DEPTH
  function automatic logic [ADDR_W-1:0] random_address();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    done_o = 1'b0;
    compared_o = 0;
    errors_o = 0;
    compare = 1'b0;
    req = 1'b0;
    write = 1'b0;
    addr = '0;
    wdata = '0;
    for (int unsigned i = 0; i < RECENT; i++) begin
      recent[i] = random_address();
    end

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);

      // Score the request issued in the previous cycle
      if (req && !write) begin
        compare = written[addr];
      end
      if (req && write) begin
        written[addr] = 1'b1;
        recent[$urandom_range(RECENT-1)] = addr;
      end

      // Compare the held or fresh read data
      if (compare) begin
        compared_o++;
        if (macro_rdata !== plain_rdata) begin
          errors_o++;
          if (errors_o <= 5) begin
            $display("tb_ram_pair_1rw %0dx%0d: cycle %0d read data %h, plain view %h", WIDTH,
                     DEPTH, cycle, macro_rdata, plain_rdata);
          end
        end
      end

      // Drive the next cycle, half of the addresses from recent writes
      req   = ($urandom_range(4) != 0);
      write = ($urandom_range(2) == 0);
      wdata = random_word();
      addr  = ($urandom_range(1) == 0) ? recent[$urandom_range(RECENT-1)] : random_address();
    end

    @(negedge clk_i);
    req = 1'b0;
    done_o = 1'b1;
  end

endmodule
