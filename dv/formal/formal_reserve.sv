// Reserve proof harness

module formal_reserve
  import elw_pkg::*;
#(
    localparam int unsigned POS_W = LEN_W + 2,
    localparam int unsigned RL_DEPTH = PERIODIC_ENTRIES + 2,
    localparam int unsigned RL_INDEX_W = $clog2(RL_DEPTH)
) (
    input logic clk_i,

    // Free inputs
    input logic                           start_i,
    input logic                           abort_i,
    input logic            [ PHASE_W-1:0] phase_i,
    input logic                           head_shadow_i,
    input logic            [   POS_W-1:0] margin_i,
    input logic            [   POS_W-1:0] pre_i           [NUM_PROFILES],
    input logic            [   POS_W-1:0] ovh_max_i,
    input onu_entry_t                     onu_active_i    [    NUM_ONUS],
    input logic            [NUM_ONUS-1:0] blocked_onus_i,
    input onu_entry_t                     onu_shadow_i    [    NUM_ONUS],
    input profile_entry_t                 profile_shadow_i[NUM_PROFILES],
    input logic                           slices_ready_i,
    input frame_slices_t                  slices_prev_i,
    input frame_slices_t                  slices_this_i,
    input frame_slices_t                  slices_next_i,
    input logic            [   POS_W-1:0] tail_length_i,
    input logic                           walk_valid_i,
    input logic                           walk_build_i,
    input entry_index_t                   walk_index_i,
    input periodic_entry_t                walk_entry_i,
    input periodic_entry_t                active_rdata_i,
    input logic                           preload_ready_i
);

  `include "elw_formal.svh"

  // Hold reset for the first cycle
  logic rst_n;

  initial rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // Unit
  logic active_req;
  entry_index_t active_addr;
  logic rl_write;
  logic [RL_INDEX_W-1:0] rl_write_addr;
  map_entry_t rl_record;
  logic [POS_W-1:0] rl_start;
  logic [POS_W-1:0] rl_end;
  logic done;

  elw_plc_reserve u_reserve (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .start_i         (start_i),
      .abort_i         (abort_i),
      .phase_i         (phase_i),
      .head_shadow_i   (head_shadow_i),
      .margin_i        (margin_i),
      .pre_i           (pre_i),
      .ovh_max_i       (ovh_max_i),
      .onu_active_i    (onu_active_i),
      .blocked_onus_i  (blocked_onus_i),
      .onu_shadow_i    (onu_shadow_i),
      .profile_shadow_i(profile_shadow_i),
      .slices_ready_i  (slices_ready_i),
      .slices_prev_i   (slices_prev_i),
      .slices_this_i   (slices_this_i),
      .slices_next_i   (slices_next_i),
      .tail_length_i   (tail_length_i),
      .walk_valid_i    (walk_valid_i),
      .walk_build_i    (walk_build_i),
      .walk_index_i    (walk_index_i),
      .walk_entry_i    (walk_entry_i),
      .active_req_o    (active_req),
      .active_addr_o   (active_addr),
      .active_rdata_i  (active_rdata_i),
      .rl_write_o      (rl_write),
      .rl_write_addr_o (rl_write_addr),
      .rl_record_o     (rl_record),
      .rl_start_o      (rl_start),
      .rl_end_o        (rl_end),
      .preload_valid_o (),
      .preload_ready_i (preload_ready_i),
      .preload_o       (),
      .budget_valid_o  (),
      .budget_o        (),
      .drop_valid_o    (),
      .suspend_valid_o (),
      .event_queue_o   (),
      .done_o          (done),
      .limit_o         (),
      .head_end_o      (),
      .item_count_o    (),
      .record_count_o  (),
      .overlap_o       ()
  );

  // Properties
  elw_plc_reserve_props u_reserve_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .start_i         (start_i),
      .abort_i         (abort_i),
      .phase_i         (phase_i),
      .margin_i        (margin_i),
      .pre_i           (pre_i),
      .window_onu_i    (onu_active_i[slices_this_i.open.onu]),
      .slices_this_i   (slices_this_i),
      .tail_length_i   (tail_length_i),
      .done_o          (done),
      .active_req_o    (active_req),
      .active_rdata_i  (active_rdata_i),
      .rdata_onu_i     (onu_active_i[active_rdata_i.onu]),
      .rl_write_o      (rl_write),
      .rl_write_addr_o (rl_write_addr),
      .rl_record_o     (rl_record),
      .rl_start_o      (rl_start),
      .rl_end_o        (rl_end),
      // Compare the state with the values of its enum, which read_slang does not resolve here
      .busy_i          ((u_reserve.state_q != 3'd0) && (u_reserve.state_q != 3'd6)),
      .waiting_i       ((u_reserve.state_q == 3'd1) || (u_reserve.state_q == 3'd2)),
      .scanning_i      (u_reserve.state_q == 3'd3),
      .this_phase_i    (u_reserve.this_phase_q),
      .scan_addr_i     (u_reserve.scan_addr_q),
      .inflight_i      (u_reserve.inflight_q),
      .tail_pending_i  (u_reserve.tail_pending_q),
      .window_pending_i(u_reserve.window_pending_q),
      .head_end_i      (u_reserve.head_end_q),
      .write_count_i   (u_reserve.write_count_q),
      .read_valid_i    (u_reserve.read_valid_q),
      .entry_valid_i   (u_reserve.entry_valid_q),
      .entry_i         (u_reserve.entry_q),
      .entry_onu_i     (u_reserve.entry_onu_q),
      .foot_valid_i    (u_reserve.foot_valid_q),
      .foot_entry_i    (u_reserve.foot_q.entry),
      .foot_profile_i  (u_reserve.foot_q.profile),
      .foot_fixed_i    (u_reserve.foot_q.fixed),
      .foot_fronthaul_i(u_reserve.foot_q.fronthaul),
      .foot_start_i    (u_reserve.foot_q.start),
      .foot_stop_i     (u_reserve.foot_q.stop),
      .foot_low_i      (u_reserve.foot_low_q),
      .foot_high_i     (u_reserve.foot_high_q),
      .meet_valid_i    (u_reserve.meet_valid_q),
      .meet_entry_i    (u_reserve.meet_q.entry),
      .meet_profile_i  (u_reserve.meet_q.profile),
      .meet_fixed_i    (u_reserve.meet_q.fixed),
      .meet_fronthaul_i(u_reserve.meet_q.fronthaul),
      .meet_start_i    (u_reserve.meet_q.start),
      .meet_stop_i     (u_reserve.meet_q.stop),
      .meet_hit_i      (u_reserve.meet_hit_q),
      .lead_i          (u_reserve.lead_q),
      .margin_frame_i  (u_reserve.margin_frame_q),
      .slice_low_i     (u_reserve.slice_low_q),
      .slice_high_i    (u_reserve.slice_high_q),
      .item_level_i    (u_reserve.item_level),
      .item_read_ptr_i (u_reserve.u_item_fifo.read_ptr_q),
      .item_write_ptr_i(u_reserve.u_item_fifo.write_ptr_q),
      .item_storage_i  (u_reserve.u_item_fifo.storage_q)
  );

  // Show a build that writes the tail, the window and an entry
  logic [2:0] kinds_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n || start_i || abort_i) begin
      kinds_q <= '0;
    end else if (rl_write) begin
      kinds_q <= kinds_q | {u_reserve_props.is_entry, u_reserve_props.is_window,
                            u_reserve_props.is_tail};
    end
  end

  cover_all_kinds :
  cover property (@(posedge clk_i) rst_n && (kinds_q == 3'b111));

endmodule
