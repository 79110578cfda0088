// Register block

module elw_regs
  import elw_pkg::*;
  import elw_regs_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [15:0] s_axil_awaddr_i,
    input  logic [ 2:0] s_axil_awprot_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    output logic [ 1:0] s_axil_bresp_o,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    input  logic [15:0] s_axil_araddr_i,
    input  logic [ 2:0] s_axil_arprot_i,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,

    // Time base
    input logic      frame_tick_i,
    input frame_t    tick_frame_i,
    input snapshot_t snapshot_i,
    input logic      word_up_i,
    input logic      timeline_restart_i,

    // Configuration and shadowed tables
    output config_t        config_o,
    output config_t        config_shadow_o,
    output onu_entry_t     onu_active_o    [    NUM_ONUS],
    output onu_entry_t     onu_shadow_o    [    NUM_ONUS],
    output profile_entry_t profile_active_o[NUM_PROFILES],
    output profile_entry_t profile_shadow_o[NUM_PROFILES],

    // Commit and frame schedule
    output frame_t                           rx_frame_o,
    output logic                             check_start_o,
    output frame_t                           check_frame_o,
    input  logic           [CHECK_PORTS-1:0] check_done_i,
    input  commit_status_e                   check_status_i   [CHECK_PORTS],
    output logic                             commit_accepted_o,
    output frame_t                           commit_frame_o,
    output logic                             commit_swap_o,
    output logic                             build_start_o,
    output frame_t                           build_frame_o,

    // Directed ranging and quiet window counters
    input  logic [NUM_CHANNELS-1:0] ranging_full_i,
    output logic                    ranging_request_o,
    output onu_t                    ranging_onu_o,
    output logic                    ranging_channel_o,
    input  logic [            15:0] window_deferred_i[NUM_CHANNELS],
    input  logic [            15:0] window_forced_i  [NUM_CHANNELS],
    input  logic [            15:0] items_suspended_i[NUM_CHANNELS],

    // Host table bus
    output table_req_t table_req_o,
    input  table_rsp_t table_rsp_i[TABLE_PORTS],

    // Events
    output event_t event_o
);

  `include "elw_assert.svh"

  localparam int unsigned PORT_W = $clog2(TABLE_PORTS);

  // Front end access
  logic                                      access_valid;
  logic                                      access_write;
  logic           [                    15:0] access_addr;
  logic           [                    31:0] access_wdata;
  logic                                      access_full_strobe;
  logic                                      access_done;
  logic           [                     1:0] access_resp;
  logic           [                    31:0] access_rdata;

  // Decode
  target_e                                   target;
  logic           [                     7:0] register_offset;
  table_e                                    table_id;
  logic                                      table_channel;
  logic           [                     9:0] table_index;
  logic           [                     1:0] table_word;
  logic           [              PORT_W-1:0] table_port;
  logic                                      table_read_only;
  logic                                      table_shadowed;
  logic           [$clog2(NUM_PROFILES)-1:0] profile_index;
  logic                                      profile_word;
  onu_t                                      onu_index;

  // Execution
  logic                                      ranging_wait;
  logic                                      register_hold;
  logic                                      local_access;
  logic                                      write_allowed;
  logic                                      register_refused;
  logic           [                    31:0] register_rdata;
  logic                                      lead_refusal;
  logic                                      profile_write;
  logic                                      onu_write;
  logic           [                    31:0] profile_rdata;
  logic           [                    31:0] onu_rdata;
  logic                                      table_issue;
  table_req_t                                table_request;
  logic                                      table_busy;
  logic                                      table_done;
  logic                                      table_ok;
  logic           [                    31:0] table_rdata;

  // Registers
  config_t                                   config_written;
  config_t                                   config_active;
  logic                                      lead_event_q;
  event_t                                    event_q;

  // Sequencer
  logic                                      commit_request;
  logic                                      commit_pending;
  commit_status_e                            commit_status;
  logic                                      commit_swap;
  event_t                                    commit_event;
  logic                                      profile_fail;
  frame_t                                    rx_frame;
  frame_t                                    next_frame;
  frame_t                                    commit_frame;

  logic                                      unused_inputs;

  assign unused_inputs = ^{s_axil_awprot_i, s_axil_arprot_i};

  // ---------------------------------------------------------------------------
  // AXI4-Lite front end
  // ---------------------------------------------------------------------------

  elw_regs_axi u_axi (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .s_axil_awvalid_i    (s_axil_awvalid_i),
      .s_axil_awready_o    (s_axil_awready_o),
      .s_axil_awaddr_i     (s_axil_awaddr_i),
      .s_axil_wvalid_i     (s_axil_wvalid_i),
      .s_axil_wready_o     (s_axil_wready_o),
      .s_axil_wdata_i      (s_axil_wdata_i),
      .s_axil_wstrb_i      (s_axil_wstrb_i),
      .s_axil_bvalid_o     (s_axil_bvalid_o),
      .s_axil_bready_i     (s_axil_bready_i),
      .s_axil_bresp_o      (s_axil_bresp_o),
      .s_axil_arvalid_i    (s_axil_arvalid_i),
      .s_axil_arready_o    (s_axil_arready_o),
      .s_axil_araddr_i     (s_axil_araddr_i),
      .s_axil_rvalid_o     (s_axil_rvalid_o),
      .s_axil_rready_i     (s_axil_rready_i),
      .s_axil_rdata_o      (s_axil_rdata_o),
      .s_axil_rresp_o      (s_axil_rresp_o),
      .access_valid_o      (access_valid),
      .access_write_o      (access_write),
      .access_addr_o       (access_addr),
      .access_wdata_o      (access_wdata),
      .access_full_strobe_o(access_full_strobe),
      .access_done_i       (access_done),
      .access_resp_i       (access_resp),
      .access_rdata_i      (access_rdata)
  );


  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  elw_regs_decode #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_decode (
      .access_addr_i    (access_addr),
      .target_o         (target),
      .register_offset_o(register_offset),
      .table_id_o       (table_id),
      .table_channel_o  (table_channel),
      .table_index_o    (table_index),
      .table_word_o     (table_word),
      .table_port_o     (table_port),
      .table_read_only_o(table_read_only),
      .table_shadowed_o (table_shadowed),
      .profile_index_o  (profile_index),
      .profile_word_o   (profile_word),
      .onu_index_o      (onu_index)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  // Hold a RANGING write until the full flag of its channel has settled
  assign register_hold = access_valid && access_write && (target == TARGET_REGISTER) &&
      ranging_wait;
  assign local_access = access_valid && !table_busy && !register_hold;
  assign write_allowed = local_access && access_write && access_full_strobe;
  assign profile_write = write_allowed && (target == TARGET_PROFILE) && !commit_pending;
  assign onu_write = write_allowed && (target == TARGET_ONU) && !commit_pending;

  elw_regs_config #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_config (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .write_i           (write_allowed && (target == TARGET_REGISTER)),
      .read_i            (local_access && !access_write && (target == TARGET_REGISTER)),
      .register_offset_i (register_offset),
      .access_wdata_i    (access_wdata),
      .register_refused_o(register_refused),
      .lead_refusal_o    (lead_refusal),
      .commit_request_o  (commit_request),
      .register_rdata_o  (register_rdata),
      .snapshot_i        (snapshot_i),
      .word_up_i         (word_up_i),
      .frame_tick_i      (frame_tick_i),
      .commit_swap_i     (commit_swap),
      .commit_pending_i  (commit_pending),
      .commit_status_i   (commit_status),
      .rx_frame_i        (rx_frame),
      .next_frame_i      (next_frame),
      .commit_frame_i    (commit_frame),
      .window_deferred_i (window_deferred_i),
      .window_forced_i   (window_forced_i),
      .items_suspended_i (items_suspended_i),
      .config_o          (config_active),
      .config_written_o  (config_written),
      .ranging_full_i    (ranging_full_i),
      .ranging_wait_o    (ranging_wait),
      .ranging_request_o (ranging_request_o),
      .ranging_onu_o     (ranging_onu_o),
      .ranging_channel_o (ranging_channel_o)
  );

  assign config_o = config_active;
  assign config_shadow_o = config_written;

  // ---------------------------------------------------------------------------
  // Shadowed tables
  // ---------------------------------------------------------------------------

  elw_regs_tables u_tables (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .profile_write_i (profile_write),
      .profile_index_i (profile_index),
      .profile_word_i  (profile_word),
      .profile_rdata_o (profile_rdata),
      .onu_write_i     (onu_write),
      .onu_index_i     (onu_index),
      .onu_rdata_o     (onu_rdata),
      .wdata_i         (access_wdata),
      .commit_swap_i   (commit_swap),
      .profile_fail_o  (profile_fail),
      .onu_active_o    (onu_active_o),
      .onu_shadow_o    (onu_shadow_o),
      .profile_active_o(profile_active_o),
      .profile_shadow_o(profile_shadow_o)
  );


  // ---------------------------------------------------------------------------
  // Host table bus
  // ---------------------------------------------------------------------------

  assign table_issue = local_access && (target == TARGET_TABLE) &&
      (!access_write || (access_full_strobe && !table_read_only &&
                         !(table_shadowed && commit_pending)));

  always_comb begin
    table_request = '0;
    table_request.write = access_write;
    table_request.table_id = table_id;
    table_request.channel = table_channel;
    table_request.index = table_index;
    table_request.word = table_word;
    table_request.wdata = access_wdata;
  end

  elw_regs_bus u_bus (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .issue_i    (table_issue),
      .request_i  (table_request),
      .port_i     (table_port),
      .busy_o     (table_busy),
      .done_o     (table_done),
      .ok_o       (table_ok),
      .rdata_o    (table_rdata),
      .table_req_o(table_req_o),
      .table_rsp_i(table_rsp_i)
  );

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  always_comb begin
    access_done  = 1'b0;
    access_resp  = RESP_OKAY;
    access_rdata = '0;
    if (table_busy) begin
      access_done  = table_done;
      access_resp  = table_ok ? RESP_OKAY : RESP_SLVERR;
      access_rdata = (table_ok && !access_write) ? table_rdata : '0;
    end else if (local_access) begin
      access_done = !table_issue;
      case (target)
        TARGET_REGISTER: begin
          if (access_write) begin
            access_resp = (access_full_strobe && !register_refused) ? RESP_OKAY : RESP_SLVERR;
          end else begin
            access_rdata = register_rdata;
          end
        end
        TARGET_PROFILE: begin
          if (access_write) begin
            access_resp = profile_write ? RESP_OKAY : RESP_SLVERR;
          end else begin
            access_rdata = profile_rdata;
          end
        end
        TARGET_ONU: begin
          if (access_write) begin
            access_resp = onu_write ? RESP_OKAY : RESP_SLVERR;
          end else begin
            access_rdata = onu_rdata;
          end
        end
        TARGET_TABLE: begin
          access_resp = RESP_SLVERR;
        end
        default: begin
          access_resp = RESP_DECERR;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Commit and frame sequencer
  // ---------------------------------------------------------------------------

  elw_regs_seq u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .frame_tick_i      (frame_tick_i),
      .tick_frame_i      (tick_frame_i),
      .word_up_i         (word_up_i),
      .timeline_restart_i(timeline_restart_i),
      .enable_i          (config_written.enable),
      .lead_i            (config_active.map_lead),
      .commit_request_i  (commit_request),
      .profile_fail_i    (profile_fail),
      .check_start_o     (check_start_o),
      .check_frame_o     (check_frame_o),
      .check_done_i      (check_done_i),
      .check_status_i    (check_status_i),
      .commit_pending_o  (commit_pending),
      .commit_status_o   (commit_status),
      .commit_accepted_o (commit_accepted_o),
      .commit_frame_o    (commit_frame),
      .commit_swap_o     (commit_swap),
      .commit_event_o    (commit_event),
      .rx_frame_o        (rx_frame),
      .build_start_o     (build_start_o),
      .build_frame_o     (build_frame_o),
      .next_frame_o      (next_frame)
  );

  assign commit_swap_o = commit_swap;
  assign commit_frame_o = commit_frame;
  assign rx_frame_o = rx_frame;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  // Hold a lead refusal for one cycle when a commit event takes the bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_event_q <= 1'b0;
      event_q <= '0;
    end else begin
      event_q <= '0;
      if (commit_event.valid) begin
        event_q <= commit_event;
      end else if (lead_event_q) begin
        event_q.valid <= 1'b1;
        event_q.event_type <= EVT_LEAD_REFUSED;
        event_q.frame <= rframe_t'(rx_frame);
      end

      if (lead_refusal) begin
        lead_event_q <= 1'b1;
      end else if (!commit_event.valid) begin
        lead_event_q <= 1'b0;
      end
    end
  end

  assign event_o = event_q;
  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `ELW_ASSERT(one_access_path, clk_i, rst_ni, table_issue |-> !access_done)
  `ELW_ASSERT(held_write_waits, clk_i, rst_ni, register_hold |-> !access_done)
  `ELW_ASSERT_KNOWN(event_known, clk_i, rst_ni, event_o.valid)

endmodule
