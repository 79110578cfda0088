// Sweep receiver and ONU totals

module elw_plc_sweep
  import elw_pkg::*;
#(
    parameter int unsigned CHANNEL = 0,
    localparam int unsigned SWEEP_INDEX_W = $clog2(MAX_GRANTS),
    localparam int unsigned TOTAL_W = LEN_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Build control
    input logic start_i,
    input logic abort_i,

    // Final sweep of the allocator
    input  logic         sweep_valid_i,
    output logic         sweep_ready_o,
    input  sweep_grant_t sweep_i,

    // Sweep buffer writes
    output logic                             store_o,
    output logic         [SWEEP_INDEX_W-1:0] store_addr_o,
    output sweep_grant_t                     store_data_o,

    // ONU totals
    input  logic                     onu_read_i,
    input  onu_t                     onu_addr_i,
    output logic [      TOTAL_W-1:0] onu_total_o,
    output logic [SWEEP_INDEX_W-1:0] onu_first_o,
    output logic [GRANT_COUNT_W-1:0] onu_count_o,
    output logic [     NUM_ONUS-1:0] present_o,

    // Records past the buffer
    output logic    refund_valid_o,
    input  logic    refund_ready_i,
    output refund_t refund_o,

    // Results
    output logic [GRANT_COUNT_W-1:0] record_count_o,
    output logic                     done_o
);

  `include "elw_assert.svh"

  localparam logic [TOTAL_W-1:0] TOTAL_MAX = '1;

  typedef struct packed {
    logic [TOTAL_W-1:0]       total;
    logic [SWEEP_INDEX_W-1:0] first;
    logic [GRANT_COUNT_W-1:0] count;
  } onu_total_t;

  typedef enum logic [1:0] {
    SWEEP_IDLE,
    SWEEP_RUN,
    SWEEP_DONE
  } sweep_state_e;

  sweep_state_e state_q;
  logic [GRANT_COUNT_W-1:0] count_q;
  logic [NUM_ONUS-1:0] present_q;
  logic run_open_q;
  onu_t run_onu_q;
  logic [TOTAL_W-1:0] run_total_q;
  logic [SWEEP_INDEX_W-1:0] run_first_q;
  logic [GRANT_COUNT_W-1:0] run_count_q;
  logic refund_valid_q;
  refund_t refund_q;

  logic accept;
  logic beat_record;
  logic beat_store;
  logic beat_overflow;
  logic new_run;
  logic close_run;
  logic [TOTAL_W:0] run_sum;
  onu_total_t close_data;
  onu_total_t read_data;

  // Accept beats while no overflow refund waits
  assign sweep_ready_o = (state_q == SWEEP_RUN) && !refund_valid_q;
  assign accept = sweep_valid_i && sweep_ready_o;
  assign beat_record = accept && !sweep_i.last && (sweep_i.words != '0);
  assign beat_store = beat_record && (count_q < GRANT_COUNT_W'(MAX_GRANTS));
  assign beat_overflow = beat_record && (count_q >= GRANT_COUNT_W'(MAX_GRANTS));
  assign new_run = beat_store && (!run_open_q || (sweep_i.onu != run_onu_q));
  assign close_run = run_open_q && (new_run || (accept && sweep_i.last));
  assign run_sum = (TOTAL_W + 1)'(run_total_q) + (TOTAL_W + 1)'(sweep_i.words);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SWEEP_IDLE;
      count_q <= '0;
      present_q <= '0;
      run_open_q <= 1'b0;
      run_onu_q <= '0;
      run_total_q <= '0;
      run_first_q <= '0;
      run_count_q <= '0;
      refund_valid_q <= 1'b0;
      refund_q <= '0;
    end else begin
      if (refund_valid_q && refund_ready_i) begin
        refund_valid_q <= 1'b0;
      end

      // Store and total the records per ONU
      if (beat_store) begin
        count_q <= count_q + 1'b1;
        if (new_run) begin
          present_q[sweep_i.onu] <= 1'b1;
          run_open_q <= 1'b1;
          run_onu_q <= sweep_i.onu;
          run_total_q <= TOTAL_W'(sweep_i.words);
          run_first_q <= SWEEP_INDEX_W'(count_q);
          run_count_q <= GRANT_COUNT_W'(1);
        end else begin
          run_total_q <= run_sum[TOTAL_W] ? TOTAL_MAX : run_sum[TOTAL_W-1:0];
          run_count_q <= run_count_q + 1'b1;
        end
      end

      // Hand records past the buffer straight back
      if (beat_overflow) begin
        refund_valid_q <= 1'b1;
        refund_q <= '{queue: sweep_i.queue, words: sweep_i.words};
      end

      if (accept && sweep_i.last) begin
        run_open_q <= 1'b0;
        state_q <= SWEEP_DONE;
      end

      if (abort_i) begin
        state_q <= SWEEP_IDLE;
        run_open_q <= 1'b0;
        refund_valid_q <= 1'b0;
      end
      if (start_i) begin
        state_q <= SWEEP_RUN;
        count_q <= '0;
        present_q <= '0;
        run_open_q <= 1'b0;
      end
    end
  end

  // Keep the totals of each ONU run
  assign close_data = '{total: run_total_q, first: run_first_q, count: run_count_q};

  elw_ram_1r1w #(
      .WIDTH($bits(onu_total_t)),
      .DEPTH(NUM_ONUS)
  ) u_onu_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (onu_read_i),
      .raddr_i(onu_addr_i),
      .rdata_o(read_data),
      .write_i(close_run),
      .waddr_i(run_onu_q),
      .wdata_i(close_data)
  );

  assign onu_total_o = read_data.total;
  assign onu_first_o = read_data.first;
  assign onu_count_o = read_data.count;
  assign present_o = present_q;

  assign store_o = beat_store;
  assign store_addr_o = SWEEP_INDEX_W'(count_q);
  assign store_data_o = sweep_i;

  assign refund_valid_o = refund_valid_q;
  assign refund_o = refund_q;
  assign record_count_o = count_q;
  assign done_o = (state_q == SWEEP_DONE) && !refund_valid_q;

  // Sweep checks
  `ELW_ASSERT(sweep_channel, clk_i, rst_ni,
              sweep_valid_i && sweep_ready_o |-> (sweep_i.channel == 1'(CHANNEL)))
  `ELW_ASSERT(sweep_end_empty, clk_i, rst_ni,
              sweep_valid_i && sweep_ready_o && sweep_i.last |-> (sweep_i.words == '0))
  `ELW_ASSERT(onu_runs_contiguous, clk_i, rst_ni, new_run |-> !present_q[sweep_i.onu])
  `ELW_ASSERT_F(count_bound, clk_i, rst_ni, count_q <= GRANT_COUNT_W'(MAX_GRANTS))
  `ELW_ASSERT(refund_held, clk_i, rst_ni,
              refund_valid_o && !refund_ready_i && !abort_i |=> refund_valid_o && $stable(refund_o))

endmodule
