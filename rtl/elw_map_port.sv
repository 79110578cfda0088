// Map port register

module elw_map_port
  import elw_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Beats offered by the emitter
    input logic              load_header_i,
    input logic              load_eqd_i,
    input logic              load_grant_i,
    input logic              record_last_i,
    input map_kind_e         kind_i,
    input logic       [10:0] count_i,
    input frame_t            frame_i,
    input onu_t              eqd_onu_i,
    input eqd_t              eqd_value_i,
    input map_grant_t        grant_i,
    input logic              interrupt_i,
    input logic              timeline_restart_i,

    // Port state
    output logic port_free_o,
    output logic commit_beat_o,
    output logic fallback_o,
    output logic abort_owed_o,

    // Framer stream
    output logic        m_grant_tvalid_o,
    input  logic        m_grant_tready_i,
    output logic [63:0] m_grant_tdata_o,
    output logic        m_grant_tlast_o
);

  `include "elw_assert.svh"

  localparam int unsigned MAX_MAP_RECORDS = MAX_GRANTS + MAX_EQD_PER_FRAME;

  logic out_valid_q;
  logic [63:0] out_data_q;
  logic out_last_q;
  logic out_commit_q;
  logic out_fallback_q;
  logic open_q;
  frame_t open_frame_q;
  logic abort_owed_q;
  frame_t abort_frame_q;
  logic load_abort;
  logic load_record;

  assign port_free_o   = !out_valid_q || m_grant_tready_i;
  assign commit_beat_o = out_valid_q && m_grant_tready_i && out_commit_q;
  assign fallback_o    = out_fallback_q;
  assign abort_owed_o  = abort_owed_q;
  assign load_record   = load_eqd_i || load_grant_i;
  assign load_abort    = abort_owed_q && port_free_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_last_q <= 1'b0;
      out_commit_q <= 1'b0;
      out_fallback_q <= 1'b0;
      open_q <= 1'b0;
      abort_owed_q <= 1'b0;
    end else begin
      if (commit_beat_o) begin
        open_q <= 1'b0;
      end

      if (load_abort) begin
        out_valid_q <= 1'b1;
        out_last_q <= 1'b1;
        out_commit_q <= 1'b0;
        abort_owed_q <= 1'b0;
        open_q <= 1'b0;
      end else if (load_header_i || load_record) begin
        out_valid_q <= 1'b1;
        out_last_q <= load_header_i ? (count_i == '0) : record_last_i;
        out_commit_q <= load_header_i ? (count_i == '0) : record_last_i;
        out_fallback_q <= (kind_i == MAP_FALLBACK);
      end else if (m_grant_tready_i) begin
        out_valid_q <= 1'b0;
      end

      if (load_header_i) begin
        open_q <= 1'b1;
      end

      // The held beat still goes out, but it no longer commits the map
      if (interrupt_i || timeline_restart_i) begin
        out_commit_q <= 1'b0;
        if (open_q && !commit_beat_o) begin
          abort_owed_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_header_i) begin
      open_frame_q <= frame_i;
    end
    if ((interrupt_i || timeline_restart_i) && open_q && !commit_beat_o) begin
      abort_frame_q <= open_frame_q;
    end

    if (load_abort) begin
      out_data_q <= map_abort_t'{rec_type: MAP_ABORT, reserved: '0, frame: abort_frame_q};
    end else if (load_header_i) begin
      out_data_q <= map_header_t'{
          rec_type: MAP_HEADER,
          kind: kind_i,
          reserved: '0,
          count: count_i,
          frame: frame_i
      };
    end else if (load_eqd_i) begin
      out_data_q <= map_eqd_t'{
          rec_type: MAP_EQD,
          onu: eqd_onu_i,
          eqd: eqd_value_i,
          reserved: '0,
          effective_frame: frame_i
      };
    end else if (load_grant_i) begin
      out_data_q <= grant_i;
    end
  end

  assign m_grant_tvalid_o = out_valid_q;
  assign m_grant_tdata_o  = out_data_q;
  assign m_grant_tlast_o  = out_last_q;

  // Follow the accepted beats of the port for the checks below
  logic check_open_q;
  logic [10:0] check_left_q;
  logic check_prev_valid_q;
  word_t check_prev_start_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Checker views of the port register, which look at a few fields only
  map_header_t out_header;
  map_grant_t out_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_is_record;
  logic out_is_header;
  logic out_is_grant;
  logic check_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_open_q <= 1'b0;
      check_left_q <= '0;
      check_prev_valid_q <= 1'b0;
      check_prev_start_q <= '0;
    end else if (out_valid_q && m_grant_tready_i) begin
      if (out_header.rec_type == MAP_HEADER) begin
        check_open_q <= !out_last_q;
        check_left_q <= out_header.count;
        check_prev_valid_q <= 1'b0;
      end else if (out_header.rec_type == MAP_ABORT || out_last_q) begin
        check_open_q <= 1'b0;
      end else begin
        check_left_q <= check_left_q - 1'b1;
      end
      if (out_grant.rec_type == MAP_GRANT) begin
        check_prev_valid_q <= 1'b1;
        check_prev_start_q <= out_grant.start_word;
      end
    end
  end

  assign out_header = map_header_t'(out_data_q);
  assign out_grant = map_grant_t'(out_data_q);
  assign out_is_record = (out_grant.rec_type == MAP_GRANT) || (out_grant.rec_type == MAP_EQD);
  assign out_is_header = out_valid_q && (out_header.rec_type == MAP_HEADER);
  assign out_is_grant = out_valid_q && (out_grant.rec_type == MAP_GRANT);
  assign check_last = (check_left_q == 11'd1);

  `ELW_ASSERT_STREAM(grant_stream, clk_i, rst_ni, m_grant_tvalid_o, m_grant_tready_i, {
                     m_grant_tdata_o, m_grant_tlast_o})

  `ELW_ASSERT_F(header_count_bound, clk_i, rst_ni,
                !(out_is_header && out_header.count > 11'(MAX_MAP_RECORDS)))

  `ELW_ASSERT_F(header_last, clk_i, rst_ni,
                !(out_is_header && (out_last_q != (out_header.count == '0))))

  `ELW_ASSERT_F(record_in_map, clk_i, rst_ni, !(out_valid_q && out_is_record && !check_open_q))

  `ELW_ASSERT_F(tlast_on_last_record, clk_i, rst_ni,
                !(out_valid_q && out_is_record && check_open_q && (out_last_q != check_last)))

  `ELW_ASSERT_F(abort_last, clk_i, rst_ni,
                !(out_valid_q && out_header.rec_type == MAP_ABORT && !out_last_q))

  `ELW_ASSERT_F(start_ascending, clk_i, rst_ni,
                !(out_is_grant && check_prev_valid_q && out_grant.start_word <= check_prev_start_q))

  `ELW_ASSERT(no_map_while_abort_owed, clk_i, rst_ni, !(load_header_i && abort_owed_q))
  `ELW_ASSERT(no_beat_over_held, clk_i, rst_ni,
              (load_header_i || load_record || load_abort) |-> port_free_o)

endmodule
