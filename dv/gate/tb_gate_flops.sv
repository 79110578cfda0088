// Flop model comparison

`timescale 1ps / 1ps

module tb_gate_flops;

  localparam int unsigned STEPS = 20000;

  logic clk;
  logic d;
  logic resetn;
  logic setn;
  logic tie_high;

  wire plain_cell;
  wire plain_model;
  wire reset_cell;
  wire reset_model;
  wire set_cell;
  wire set_model;

  integer seed;
  int unsigned choice;
  int unsigned plain_errors;
  int unsigned reset_errors;
  int unsigned set_errors;
  int unsigned passed;
  int unsigned failed;

  assign tie_high = 1'b1;

  // Platform cells and the behavioral models side by side
  DFFHQx4_ASAP7_75t_R u_plain_cell (
      .Q  (plain_cell),
      .D  (d),
      .CLK(clk)
  );

  DFFHQx4_ASAP7_75t_R_model u_plain_model (
      .Q  (plain_model),
      .D  (d),
      .CLK(clk)
  );

  DFFASRHQNx1_ASAP7_75t_R u_reset_cell (
      .QN    (reset_cell),
      .D     (d),
      .RESETN(resetn),
      .SETN  (tie_high),
      .CLK   (clk)
  );

  DFFASRHQNx1_ASAP7_75t_R_model u_reset_model (
      .QN    (reset_model),
      .D     (d),
      .RESETN(resetn),
      .SETN  (tie_high),
      .CLK   (clk)
  );

  DFFASRHQNx1_ASAP7_75t_R u_set_cell (
      .QN    (set_cell),
      .D     (d),
      .RESETN(tie_high),
      .SETN  (setn),
      .CLK   (clk)
  );

  DFFASRHQNx1_ASAP7_75t_R_model u_set_model (
      .QN    (set_model),
      .D     (d),
      .RESETN(tie_high),
      .SETN  (setn),
      .CLK   (clk)
  );

  // Count one check per flop kind
  task automatic count(input string name, input int unsigned errors);
    if (errors == 0) begin
      $display("pass %s model equals the platform cell over %0d steps", name, STEPS);
      passed++;
    end else begin
      $display("FAIL %s model differs from the platform cell in %0d of %0d steps", name, errors,
               STEPS);
      failed++;
    end
  endtask

  // Change one input at a time and compare the outputs, X included
  initial begin
    seed = 1;
    passed = 0;
    failed = 0;
    plain_errors = 0;
    reset_errors = 0;
    set_errors = 0;
    clk = 1'b0;
    d = 1'b0;
    resetn = 1'b1;
    setn = 1'b1;
    $display("gate flops: comparing the flop models with the platform cells");
    for (int step = 0; step < STEPS; step++) begin
      #10;
      choice = $unsigned($random(seed)) % 8;
      case (choice)
        0, 1, 2: clk = ~clk;
        3, 4, 5: d = ~d;
        6: resetn = ~resetn;
        default: setn = ~setn;
      endcase
      #1;
      if (plain_cell !== plain_model) plain_errors++;
      if (reset_cell !== reset_model) reset_errors++;
      if (set_cell !== set_model) set_errors++;
    end
    count("DFFHQx4_ASAP7_75t_R", plain_errors);
    count("DFFASRHQNx1_ASAP7_75t_R with SETN high", reset_errors);
    count("DFFASRHQNx1_ASAP7_75t_R with RESETN high", set_errors);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
