// Register address decode

module elw_regs_decode
  import elw_pkg::*;
  import elw_regs_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = 1,
    localparam int unsigned PORT_W       = $clog2(TABLE_PORTS)
) (
    input  logic    [                    15:0] access_addr_i,
    output target_e                            target_o,
    output logic    [                     7:0] register_offset_o,
    output table_e                             table_id_o,
    output logic                               table_channel_o,
    output logic    [                     9:0] table_index_o,
    output logic    [                     1:0] table_word_o,
    output logic    [              PORT_W-1:0] table_port_o,
    output logic                               table_read_only_o,
    output logic                               table_shadowed_o,
    output logic    [$clog2(NUM_PROFILES)-1:0] profile_index_o,
    output logic                               profile_word_o,
    output onu_t                               onu_index_o
);

  logic [15:0] access_addr;
  target_e target;
  logic [7:0] register_offset;
  table_e table_id;
  logic table_channel;
  logic [9:0] table_index;
  logic [1:0] table_word;
  logic [PORT_W-1:0] table_port;
  logic table_read_only;
  logic table_shadowed;

  logic unused_inputs;

  assign access_addr = access_addr_i;
  assign unused_inputs = ^access_addr[1:0];
  assign register_offset = {access_addr[7:2], 2'b00};

  // Split the address into a target and its table fields
  always_comb begin
    target = TARGET_UNMAPPED;
    table_id = TBL_EVENT;
    table_channel = 1'b0;
    table_index = '0;
    table_word = '0;
    table_port = PORT_W'(TPORT_EVT);
    table_read_only = 1'b0;
    table_shadowed = 1'b0;

    unique case (access_addr[15:12])
      // Control, status and event registers
      4'h0: begin
        if (access_addr[11:8] == 4'h0) begin
          case (register_offset)
            OFFSET_ID, OFFSET_BUILD, OFFSET_CONTROL, OFFSET_STATUS, OFFSET_MAP_LEAD,
            OFFSET_MAP_DEADLINE, OFFSET_DRIFT_MARGIN, OFFSET_QUANTUM, OFFSET_ROUND_LIMIT,
            OFFSET_AGE_LIMIT, OFFSET_FILTER_COUNT, OFFSET_FRONTHAUL_MARGIN, OFFSET_REPORT_POLL,
            OFFSET_DISCOVERY, OFFSET_DISCOVERY_WINDOW, OFFSET_RANGING, OFFSET_COMMIT,
            OFFSET_COMMIT_STATUS, OFFSET_FRAME, OFFSET_NEXT_FRAME, OFFSET_TOD_SECONDS_LO,
            OFFSET_TOD_SECONDS_HI, OFFSET_TOD_NANOSECONDS, OFFSET_TOD_FRAME,
            OFFSET_PPS_SECONDS_LO, OFFSET_PPS_SECONDS_HI, OFFSET_PPS_NANOSECONDS,
            OFFSET_PPS_COUNT, OFFSET_DISCOVERY_LENGTH, OFFSET_RANGING_WINDOW,
            OFFSET_WINDOW_DEFERRED, OFFSET_WINDOW_FORCED, OFFSET_ITEMS_SUSPENDED,
            OFFSET_COMMIT_FRAME: begin
              target = TARGET_REGISTER;
            end
            OFFSET_EVENT_LO: begin
              target = TARGET_TABLE;
              table_read_only = 1'b1;
            end
            OFFSET_EVENT_HI: begin
              target = TARGET_TABLE;
              table_word = 2'd1;
              table_read_only = 1'b1;
            end
            OFFSET_EVENT_STATUS: begin
              target = TARGET_TABLE;
              table_word = 2'd2;
              table_read_only = 1'b1;
            end
            OFFSET_EVENT_DATA: begin
              target = TARGET_TABLE;
              table_word = 2'd3;
              table_read_only = 1'b1;
            end
            OFFSET_IRQ_STATUS, OFFSET_IRQ_MASK: begin
              target = TARGET_TABLE;
              table_index = 10'd1;
              table_word = {1'b0, access_addr[2]};
            end
            default: begin
              target = TARGET_UNMAPPED;
            end
          endcase
        end
      end

      // Profile table and report counters
      4'h1: begin
        if (access_addr[11:5] == 7'h00) begin
          target = TARGET_PROFILE;
        end else if (access_addr[11:5] == 7'h08) begin
          target = TARGET_TABLE;
          table_id = TBL_COUNTERS;
          table_index = 10'(access_addr[4:2]);
          table_port = PORT_W'(TPORT_RPT);
          table_read_only = 1'b1;
        end else if (access_addr[11:10] == 2'd1) begin
          target = TARGET_TABLE;
          table_id = TBL_FRONTHAUL;
          table_index = 10'(access_addr[9:4]);
          table_word = access_addr[3:2];
          table_port = PORT_W'(TPORT_CTS);
          table_read_only = 1'b1;
        end
      end

      // ONU table and ONU statistics, whose 258 entries end at 0x2807
      4'h2: begin
        if (access_addr[11:10] == 2'd0) begin
          target = TARGET_ONU;
        end else if (access_addr[11:10] == 2'd1 ||
                     (access_addr[11:10] == 2'd2 && access_addr[9:3] == 7'h00)) begin
          target = TARGET_TABLE;
          table_id = TBL_ONU_STATS;
          table_index = 10'({access_addr[11], access_addr[9:2]});
          table_read_only = 1'b1;
        end
      end

      // Periodic and EqD tables per channel
      4'h3: begin
        target = TARGET_TABLE;
        table_channel = access_addr[10];
        if (!access_addr[11]) begin
          table_id = TBL_PERIODIC;
          table_index = 10'(access_addr[9:3]);
          table_word = {1'b0, access_addr[2]};
          table_port = PORT_W'(TPORT_PLC) + PORT_W'(access_addr[10]);
          table_shadowed = 1'b1;
        end else begin
          table_id = TBL_EQD;
          table_index = 10'(access_addr[9:2]);
          table_port = PORT_W'(TPORT_RNG) + PORT_W'(access_addr[10]);
        end
        if (access_addr[10] && NUM_CHANNELS == 1) begin
          target = TARGET_UNMAPPED;
        end
      end

      // Queue statistics
      4'h4, 4'h5, 4'h6, 4'h7: begin
        target = TARGET_TABLE;
        table_id = TBL_QUEUE_STATS;
        table_index = access_addr[13:4];
        table_word = access_addr[3:2];
        table_read_only = 1'b1;
      end

      // Service table
      4'h8, 4'h9, 4'hA, 4'hB: begin
        target = TARGET_TABLE;
        table_id = TBL_SERVICE;
        table_index = access_addr[13:4];
        table_word = access_addr[3:2];
        table_port = PORT_W'(TPORT_SLA);
        table_shadowed = 1'b1;
      end

      // Queue state
      4'hC, 4'hD, 4'hE, 4'hF: begin
        target = TARGET_TABLE;
        table_id = TBL_QUEUE_STATE;
        table_index = access_addr[13:4];
        table_word = access_addr[3:2];
        table_port = PORT_W'(TPORT_RPT);
        table_read_only = 1'b1;
      end
    endcase
  end
  assign target_o = target;
  assign register_offset_o = register_offset;
  assign table_id_o = table_id;
  assign table_channel_o = table_channel;
  assign table_index_o = table_index;
  assign table_word_o = table_word;
  assign table_port_o = table_port;
  assign table_read_only_o = table_read_only;
  assign table_shadowed_o = table_shadowed;
  assign profile_index_o = access_addr[4:3];
  assign profile_word_o = access_addr[2];
  assign onu_index_o = access_addr[9:2];

endmodule
