// Two-port RAM view comparison

module tb_ram_pair_1r1w #(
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

  logic read;
  logic [ADDR_W-1:0] raddr;
  logic write;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] macro_rdata;
  logic [WIDTH-1:0] plain_rdata;

  bit written[DEPTH];
  logic [ADDR_W-1:0] recent[RECENT];
  logic [ADDR_W-1:0] last_waddr;
  bit last_write;
  bit compare;

  // Map every configuration onto macros, including those that the design
  // keeps in flops unless it asks for macros
  elw_ram_1r1w #(
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .ON_MACROS(1'b1)
  ) u_macro (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (read),
      .raddr_i(raddr),
      .rdata_o(macro_rdata),
      .write_i(write),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  elw_ram_1r1w_plain #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_plain (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (read),
      .raddr_i(raddr),
      .rdata_o(plain_rdata),
      .write_i(write),
      .waddr_i(waddr),
      .wdata_i(wdata)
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

  // Pick a read address that often meets a recent or pending write
  function automatic logic [ADDR_W-1:0] read_address();
    int unsigned choice;
    choice = $urandom_range(9);
    if (choice < 4) begin
      return recent[$urandom_range(RECENT-1)];
    end else if (choice < 6 && write) begin
      return waddr;
    end else if (choice < 8 && last_write) begin
      return last_waddr;
    end
    return random_address();
  endfunction

  initial begin
    done_o = 1'b0;
    compared_o = 0;
    errors_o = 0;
    compare = 1'b0;
    last_write = 1'b0;
    last_waddr = '0;
    read = 1'b0;
    write = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    for (int unsigned i = 0; i < RECENT; i++) begin
      recent[i] = random_address();
    end

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);

      // Score the read issued in the previous cycle before its write lands
      if (read) begin
        compare = written[raddr];
      end
      if (write) begin
        written[waddr] = 1'b1;
        recent[$urandom_range(RECENT-1)] = waddr;
      end
      last_write = write;
      last_waddr = waddr;

      // Compare the held or fresh read data
      if (compare) begin
        compared_o++;
        if (macro_rdata !== plain_rdata) begin
          errors_o++;
          if (errors_o <= 5) begin
            $display("tb_ram_pair_1r1w %0dx%0d: cycle %0d read data %h, plain view %h", WIDTH,
                     DEPTH, cycle, macro_rdata, plain_rdata);
          end
        end
      end

      // Drive the next cycle
      write = ($urandom_range(1) == 0);
      waddr = ($urandom_range(3) == 0) ? recent[$urandom_range(RECENT-1)] : random_address();
      wdata = random_word();
      read  = ($urandom_range(3) != 0);
      raddr = read_address();
    end

    @(negedge clk_i);
    read   = 1'b0;
    write  = 1'b0;
    done_o = 1'b1;
  end

endmodule
