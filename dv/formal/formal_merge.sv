// Map merge proof harness

module formal_merge
  import elw_pkg::*;
#(
    localparam int unsigned POS_W = LEN_W + 2,
    localparam int unsigned RL_DEPTH = PERIODIC_ENTRIES + 2,
    localparam int unsigned RL_INDEX_W = $clog2(RL_DEPTH),
    localparam int unsigned SWEEP_INDEX_W = $clog2(MAX_GRANTS)
) (
    input logic clk_i,

    // Free inputs
    input logic                              start_i,
    input logic                              abort_i,
    input logic          [   RL_INDEX_W-1:0] item_count_i,
    input logic          [        POS_W-1:0] margin_i,
    input logic          [        POS_W-1:0] pre_i        [NUM_PROFILES],
    input logic          [        POS_W-1:0] limit_i,
    input frame_slices_t                     slices_i,
    input logic          [        POS_W-1:0] head_end_i,
    input logic                              overlap_i,
    input map_entry_t                        rl_record_i,
    input logic                              rl_appended_i,
    input logic          [SWEEP_INDEX_W-1:0] rl_first_i,
    input logic          [GRANT_COUNT_W-1:0] rl_count_i,
    input sweep_grant_t                      sweep_rdata_i,
    input logic                              dyn_valid_i,
    input map_grant_t                        dyn_i,
    input logic                              dyn_done_i,
    input logic                              build_ready_i
);

  `include "elw_formal.svh"

  // Hold reset for the first cycle
  logic rst_n;

  initial rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // Merge, with the reserved list, the sweep buffer and the cursor records free under the rules
  // of its checker
  logic rl_read;
  logic [RL_INDEX_W-1:0] rl_read_addr;
  logic sweep_read;
  logic [SWEEP_INDEX_W-1:0] sweep_addr;
  logic dyn_ready;
  logic build_valid;
  map_entry_t build;
  logic build_last;

  elw_plc_merge u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .start_i       (start_i),
      .abort_i       (abort_i),
      .item_count_i  (item_count_i),
      .margin_i      (margin_i),
      .pre_i         (pre_i),
      .limit_i       (limit_i),
      .slices_i      (slices_i),
      .head_end_i    (head_end_i),
      .overlap_i     (overlap_i),
      .rl_read_o     (rl_read),
      .rl_read_addr_o(rl_read_addr),
      .rl_record_i   (rl_record_i),
      .rl_appended_i (rl_appended_i),
      .rl_first_i    (rl_first_i),
      .rl_count_i    (rl_count_i),
      .sweep_read_o  (sweep_read),
      .sweep_addr_o  (sweep_addr),
      .sweep_rdata_i (sweep_rdata_i),
      .dyn_valid_i   (dyn_valid_i),
      .dyn_ready_o   (dyn_ready),
      .dyn_i         (dyn_i),
      .dyn_done_i    (dyn_done_i),
      .build_valid_o (build_valid),
      .build_ready_i (build_ready_i),
      .build_o       (build),
      .build_last_o  (build_last),
      .done_o        (),
      .tail_end_o    ()
  );

  // Give cursor records odd queues and sweep records even ones. The merge never reads a queue, so
  // this loses none of its behaviour, and it tells an appended record from a cursor record that
  // equals it in every other field.
  always_comb begin
    assume (!dyn_valid_i || dyn_i.queue[0]);
    assume (!sweep_rdata_i.queue[0]);
  end

  // Properties
  elw_plc_merge_props u_merge_props (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .start_i             (start_i),
      .abort_i             (abort_i),
      .item_count_i        (item_count_i),
      .rl_read_o           (rl_read),
      .rl_record_i         (rl_record_i),
      .rl_appended_i       (rl_appended_i),
      .rl_count_i          (rl_count_i),
      .sweep_read_o        (sweep_read),
      .sweep_rdata_i       (sweep_rdata_i),
      .dyn_valid_i         (dyn_valid_i),
      .dyn_ready_o         (dyn_ready),
      .dyn_i               (dyn_i),
      .dyn_done_i          (dyn_done_i),
      .build_valid_o       (build_valid),
      .build_ready_i       (build_ready_i),
      .build_o             (build),
      .build_last_o        (build_last),
      .running_i           (u_merge.running_q),
      .walk_addr_i         (u_merge.walk_addr_q),
      .walk_read_i         (u_merge.walk_read_q),
      .item_level_i        (u_merge.item_level),
      .item_read_ptr_i     (u_merge.u_item_fifo.read_ptr_q),
      .item_write_ptr_i    (u_merge.u_item_fifo.write_ptr_q),
      .item_storage_i      (u_merge.u_item_fifo.storage_q),
      .expand_i            (u_merge.expand_q),
      .expand_left_i       (u_merge.expand_left_q),
      .expand_read_i       (u_merge.expand_read_q),
      .expand_start_i      (u_merge.expand_start_q),
      .expand_onu_i        (u_merge.expand_onu_q),
      .expand_profile_i    (u_merge.expand_profile_q),
      .reserved_level_i    (u_merge.reserved_level),
      .reserved_read_ptr_i (u_merge.u_reserved_fifo.read_ptr_q),
      .reserved_write_ptr_i(u_merge.u_reserved_fifo.write_ptr_q),
      .reserved_storage_i  (u_merge.u_reserved_fifo.storage_q),
      .dynamic_level_i     (u_merge.dynamic_level),
      .dynamic_read_ptr_i  (u_merge.u_dynamic_fifo.read_ptr_q),
      .dynamic_write_ptr_i (u_merge.u_dynamic_fifo.write_ptr_q),
      .dynamic_storage_i   (u_merge.u_dynamic_fifo.storage_q),
      .load_i              (u_merge.load),
      .take_dynamic_i      (u_merge.take_dynamic),
      .last_sent_i         (u_merge.last_sent_q)
  );

  // Keep the queue marks on the checker's queued records
  logic marks_kept;

  always_comb begin
    marks_kept = 1'b1;
    for (int d = 0; d < 5; d++) begin
      if ((d < 32'(u_merge_props.dynamics_level_q)) && !u_merge_props.dynamics_q[d].queue[0]) begin
        marks_kept = 1'b0;
      end
    end
    for (int p = 0; p < 5; p++) begin
      if ((p < 32'(u_merge_props.pieces_level_q)) && u_merge_props.pieces_q[p].queue[0]) begin
        marks_kept = 1'b0;
      end
    end
  end

  `ELW_INVARIANT(state_merge_marks, clk_i, rst_n, marks_kept)

  // Show an appended record, a cursor record after a reserved one and a closed build
  logic record;
  logic reserved_sent_q;
  logic closed_q;

  assign record = rst_n && build_valid && build_ready_i && !build_last;

  always_ff @(posedge clk_i) begin
    if (!rst_n || start_i || abort_i) begin
      reserved_sent_q <= 1'b0;
    end else if (record && !u_merge_props.from_dynamic) begin
      reserved_sent_q <= 1'b1;
    end
  end

  cover_appended :
  cover property (@(posedge clk_i) record && u_merge_props.from_chain);
  cover_dynamic_after_reserved :
  cover property (@(posedge clk_i) record && u_merge_props.from_dynamic && reserved_sent_q);
  cover_closed :
  cover property (@(posedge clk_i) rst_n && build_valid && build_ready_i && build_last &&
                  reserved_sent_q);

endmodule
