// Register map definitions

package elw_regs_pkg;

  import elw_pkg::*;

  localparam logic [31:0] BLOCK_ID = 32'h454C_5744;
  localparam logic [7:0] BLOCK_VERSION = 8'd1;
  localparam int unsigned DEADLINE_MIN = 1000;
  localparam int unsigned DEADLINE_MAX = 70000;

  // A RANGING write is decided no earlier than this many cycles after the request pulse of the
  // last write to its channel, so ranging_full_i must count a request by then
  localparam int unsigned RANGING_SETTLE = 4;

  // A commit takes effect this many frames after NEXT_FRAME at its check start, the first frame
  // beyond the booking horizon of the build after that
  localparam int unsigned COMMIT_FRAMES_AHEAD = BOOKING_HORIZON + 1;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Register offsets
  localparam logic [7:0] OFFSET_ID = 8'h00;
  localparam logic [7:0] OFFSET_BUILD = 8'h04;
  localparam logic [7:0] OFFSET_CONTROL = 8'h08;
  localparam logic [7:0] OFFSET_STATUS = 8'h0C;
  localparam logic [7:0] OFFSET_MAP_LEAD = 8'h10;
  localparam logic [7:0] OFFSET_MAP_DEADLINE = 8'h14;
  localparam logic [7:0] OFFSET_DRIFT_MARGIN = 8'h18;
  localparam logic [7:0] OFFSET_QUANTUM = 8'h1C;
  localparam logic [7:0] OFFSET_ROUND_LIMIT = 8'h20;
  localparam logic [7:0] OFFSET_AGE_LIMIT = 8'h24;
  localparam logic [7:0] OFFSET_FILTER_COUNT = 8'h28;
  localparam logic [7:0] OFFSET_FRONTHAUL_MARGIN = 8'h2C;
  localparam logic [7:0] OFFSET_REPORT_POLL = 8'h30;
  localparam logic [7:0] OFFSET_DISCOVERY = 8'h34;
  localparam logic [7:0] OFFSET_DISCOVERY_WINDOW = 8'h38;
  localparam logic [7:0] OFFSET_RANGING = 8'h3C;
  localparam logic [7:0] OFFSET_COMMIT = 8'h40;
  localparam logic [7:0] OFFSET_COMMIT_STATUS = 8'h44;
  localparam logic [7:0] OFFSET_FRAME = 8'h48;
  localparam logic [7:0] OFFSET_NEXT_FRAME = 8'h4C;
  localparam logic [7:0] OFFSET_IRQ_STATUS = 8'h50;
  localparam logic [7:0] OFFSET_IRQ_MASK = 8'h54;
  localparam logic [7:0] OFFSET_EVENT_LO = 8'h58;
  localparam logic [7:0] OFFSET_EVENT_HI = 8'h5C;
  localparam logic [7:0] OFFSET_EVENT_STATUS = 8'h60;
  localparam logic [7:0] OFFSET_TOD_SECONDS_LO = 8'h70;
  localparam logic [7:0] OFFSET_TOD_SECONDS_HI = 8'h74;
  localparam logic [7:0] OFFSET_TOD_NANOSECONDS = 8'h78;
  localparam logic [7:0] OFFSET_TOD_FRAME = 8'h7C;
  localparam logic [7:0] OFFSET_PPS_SECONDS_LO = 8'h80;
  localparam logic [7:0] OFFSET_PPS_SECONDS_HI = 8'h84;
  localparam logic [7:0] OFFSET_PPS_NANOSECONDS = 8'h88;
  localparam logic [7:0] OFFSET_PPS_COUNT = 8'h8C;
  localparam logic [7:0] OFFSET_DISCOVERY_LENGTH = 8'h64;
  localparam logic [7:0] OFFSET_RANGING_WINDOW = 8'h68;
  localparam logic [7:0] OFFSET_EVENT_DATA = 8'h6C;
  localparam logic [7:0] OFFSET_WINDOW_DEFERRED = 8'h90;
  localparam logic [7:0] OFFSET_WINDOW_FORCED = 8'h94;
  localparam logic [7:0] OFFSET_ITEMS_SUSPENDED = 8'h98;
  localparam logic [7:0] OFFSET_COMMIT_FRAME = 8'h9C;

  localparam config_t CONFIG_RESET = '{
      enable: 1'b0,
      map_lead: LEAD_W'(4),
      map_deadline: DEADLINE_W'(60000),
      drift_margin: MARGIN_W'(1),
      quantum: QUANTUM_W'(64),
      round_limit: 4'd4,
      age_limit: '0,
      filter_count: FILTER_W'(4),
      fronthaul_margin: '0,
      report_interval: '0,
      report_grant_words: '0,
      discovery_enable: 1'b0,
      discovery_period: '0,
      discovery_offset: '0,
      discovery_length: '0,
      max_deferral: '0,
      ranging_offset: '0,
      ranging_length: '0
  };

  // Access targets of the address decode
  typedef enum logic [2:0] {
    TARGET_UNMAPPED,
    TARGET_REGISTER,
    TARGET_PROFILE,
    TARGET_ONU,
    TARGET_TABLE
  } target_e;

endpackage
