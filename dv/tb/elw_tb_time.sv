// PPS and PTP servo driver

module elw_tb_time
  import elw_pkg::*;
  import elw_tb_pkg::*;
(
    input  logic                    clk_i,
    output logic                    pps_o,
    output logic                    load_valid_o,
    output logic        [SEC_W-1:0] load_seconds_o,
    output logic        [ NS_W-1:0] load_nanoseconds_o,
    output logic                    step_valid_o,
    output logic signed [     31:0] step_ns_o,
    output logic                    slew_valid_o,
    output logic signed [     31:0] slew_ns_o,
    output logic                    trim_valid_o,
    output logic signed [     31:0] trim_o
);


  initial begin
    pps_o = 0;
    load_valid_o = 0;
    load_seconds_o = '0;
    load_nanoseconds_o = '0;
    step_valid_o = 0;
    step_ns_o = '0;
    slew_valid_o = 0;
    slew_ns_o = '0;
    trim_valid_o = 0;
    trim_o = '0;
  end

  task automatic load(bit [SEC_W-1:0] seconds, bit [NS_W-1:0] nanoseconds);
    @(negedge clk_i);
    load_valid_o = 1;
    load_seconds_o = seconds;
    load_nanoseconds_o = nanoseconds;
    @(negedge clk_i);
    load_valid_o = 0;
  endtask

  task automatic step(int signed nanoseconds);
    @(negedge clk_i);
    step_valid_o = 1;
    step_ns_o = nanoseconds;
    @(negedge clk_i);
    step_valid_o = 0;
  endtask

  task automatic slew(int signed nanoseconds);
    @(negedge clk_i);
    slew_valid_o = 1;
    slew_ns_o = nanoseconds;
    @(negedge clk_i);
    slew_valid_o = 0;
  endtask

  task automatic trim(int signed value);
    @(negedge clk_i);
    trim_valid_o = 1;
    trim_o = value;
    @(negedge clk_i);
    trim_valid_o = 0;
  endtask

  // Raise PPS at a point unrelated to the word clock, for a few words
  task automatic pps_pulse(int unsigned words = 8);
    @(negedge clk_i);
    #($urandom_range(2000, 1));
    pps_o = 1;
    repeat (words) @(posedge clk_i);
    #($urandom_range(2000, 1));
    pps_o = 0;
  endtask

endmodule
