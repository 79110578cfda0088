// Top-level testbench classes

package elw_tb_pkg;

  import elw_pkg::*;
  import elw_model_pkg::*;

  // Storage sizes and timing rules of the environment
  localparam int unsigned TB_CHANNELS = 2;
  localparam longint unsigned FRAME_WORDS = 64'(WORDS_PER_FRAME);
  localparam int unsigned FAIL_PRINT_LIMIT = 40;
  localparam int unsigned EQD_TARGET = 200_000;
  localparam longint MICROWORDS = 1_000_000;
  localparam int unsigned TICK_SETTLE = 256;
  localparam int unsigned REPORT_WINDOW_OPEN = 20_000;
  localparam int unsigned REPORT_LAST_START = 64_000;
  localparam int unsigned REPORT_WINDOW_CLOSE = 65_000;
  localparam int unsigned STROBE_LOOKAHEAD = 300;
  localparam int unsigned SPAN_KEEP_FRAMES = 3;
  localparam int unsigned BUILD_BUDGET = 18_000;

  // Core cycles of one frame at the testbench clocks, 48,600 words of 2,572 ps in cycles of 1,739 ps
  localparam int unsigned FRAME_CORE_CYCLES = 71_879;

  // Verdict reason BLOCKING_CHANGED, the code that follows the package's last reason
  localparam bit [3:0] VERDICT_BLOCKING_CHANGED = 4'd10;

  // Register map
  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_BUILD = 16'h0004;
  localparam bit [15:0] REG_CONTROL = 16'h0008;
  localparam bit [15:0] REG_STATUS = 16'h000C;
  localparam bit [15:0] REG_MAP_LEAD = 16'h0010;
  localparam bit [15:0] REG_MAP_DEADLINE = 16'h0014;
  localparam bit [15:0] REG_DRIFT_MARGIN = 16'h0018;
  localparam bit [15:0] REG_QUANTUM = 16'h001C;
  localparam bit [15:0] REG_ROUND_LIMIT = 16'h0020;
  localparam bit [15:0] REG_AGE_LIMIT = 16'h0024;
  localparam bit [15:0] REG_FILTER_COUNT = 16'h0028;
  localparam bit [15:0] REG_FRONTHAUL_MARGIN = 16'h002C;
  localparam bit [15:0] REG_REPORT_POLL = 16'h0030;
  localparam bit [15:0] REG_DISCOVERY = 16'h0034;
  localparam bit [15:0] REG_DISCOVERY_WINDOW = 16'h0038;
  localparam bit [15:0] REG_RANGING = 16'h003C;
  localparam bit [15:0] REG_COMMIT = 16'h0040;
  localparam bit [15:0] REG_COMMIT_STATUS = 16'h0044;
  localparam bit [15:0] REG_FRAME = 16'h0048;
  localparam bit [15:0] REG_NEXT_FRAME = 16'h004C;
  localparam bit [15:0] REG_IRQ_STATUS = 16'h0050;
  localparam bit [15:0] REG_IRQ_MASK = 16'h0054;
  localparam bit [15:0] REG_EVENT_LO = 16'h0058;
  localparam bit [15:0] REG_EVENT_HI = 16'h005C;
  localparam bit [15:0] REG_EVENT_STATUS = 16'h0060;
  localparam bit [15:0] REG_DISCOVERY_LENGTH = 16'h0064;
  localparam bit [15:0] REG_RANGING_WINDOW = 16'h0068;
  localparam bit [15:0] REG_EVENT_DATA = 16'h006C;
  localparam bit [15:0] REG_TOD_SECONDS_LO = 16'h0070;
  localparam bit [15:0] REG_TOD_SECONDS_HI = 16'h0074;
  localparam bit [15:0] REG_TOD_NANOSECONDS = 16'h0078;
  localparam bit [15:0] REG_TOD_FRAME = 16'h007C;
  localparam bit [15:0] REG_PPS_SECONDS_LO = 16'h0080;
  localparam bit [15:0] REG_PPS_SECONDS_HI = 16'h0084;
  localparam bit [15:0] REG_PPS_NANOSECONDS = 16'h0088;
  localparam bit [15:0] REG_PPS_COUNT = 16'h008C;
  localparam bit [15:0] REG_WINDOW_DEFERRED = 16'h0090;
  localparam bit [15:0] REG_WINDOW_FORCED = 16'h0094;
  localparam bit [15:0] REG_ITEMS_SUSPENDED = 16'h0098;

  // Table windows
  localparam bit [15:0] TABLE_PROFILE = 16'h1000;
  localparam bit [15:0] TABLE_REPORT_COUNTERS = 16'h1100;
  localparam bit [15:0] TABLE_ONU = 16'h2000;
  localparam bit [15:0] TABLE_ONU_STATS = 16'h2400;
  localparam bit [15:0] TABLE_PERIODIC = 16'h3000;
  localparam bit [15:0] TABLE_EQD = 16'h3800;
  localparam bit [15:0] TABLE_QUEUE_STATS = 16'h4000;
  localparam bit [15:0] TABLE_SERVICE = 16'h8000;
  localparam bit [15:0] TABLE_QUEUE_STATE = 16'hC000;
  localparam bit [15:0] CHANNEL_STRIDE = 16'h0400;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  localparam bit [31:0] BLOCK_ID = 32'h454C_5744;

  typedef enum int unsigned {
    READY_ALWAYS,
    READY_RANDOM,
    READY_STALL
  } ready_mode_e;

  typedef struct {
    longint unsigned frame;
    int unsigned eqd;
  } eqd_change_t;

  typedef struct {
    longint unsigned start;
    longint unsigned finish;
    int unsigned onu;
    longint unsigned frame;
    bit window;
  } span_t;

  // Strobes of a burst whose residual depends on a match in the words after an EqD commit.
  // Arrival 0 leaves the match out and arrival 1 takes it.
  typedef struct {
    int unsigned onu;
    longint arrival[2];
    int unsigned lead;
    int unsigned rx_reset_offset;
    int unsigned agc_reset_offset;
    int unsigned cdr_lock_offset;
  } undecided_strobes_t;

  // Reference model and run state
  elw_model model;
  int unsigned num_channels = 1;
  int unsigned checks_passed;
  int unsigned checks_failed;
  longint unsigned core_cycle;
  longint unsigned last_progress;
  bit frame_seen;
  longint unsigned frame_start_cycle;
  longint unsigned word_now;
  int unsigned current_frame;
  int unsigned frame_starts;
  int unsigned ticks_done;
  bit verbose;

  // Timeline restart as the core sees it, and the core cycle of the latest one
  bit restart_now;
  longint unsigned restart_cycle;
  int unsigned restarts_seen;

  // Count one check and print the first failures
  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
      return;
    end
    checks_failed++;
    if (checks_failed <= FAIL_PRINT_LIMIT) begin
      $display("[%0t] FAIL %s", $time, what);
    end else if (checks_failed == FAIL_PRINT_LIMIT + 1) begin
      $display("[%0t] FAIL further failures are counted but not printed", $time);
    end
  endfunction

  // Flush each line, so that a slow run shows its progress through tee
  function automatic void info(string what);
    $display("[%0t] %s", $time, what);
    $fflush;
  endfunction

  function automatic void progress();
    last_progress = core_cycle;
  endfunction

  function automatic longint unsigned absolute_word(longint unsigned frame, longint unsigned word);
    return frame * FRAME_WORDS + word;
  endfunction

  function automatic longint unsigned span_max(longint unsigned a, longint unsigned b);
    return (a > b) ? a : b;
  endfunction

  // Decode a map record for failure messages
  function automatic string record_text(bit [63:0] data);
    map_header_t header;
    map_grant_t grant;
    map_eqd_t eqd;
    map_abort_t abort_rec;
    case (data[63:60])
      MAP_HEADER: begin
        header = map_header_t'(data);
        return $sformatf(
            "header kind %0d count %0d frame %0d", header.kind, header.count, header.frame
        );
      end
      MAP_GRANT: begin
        grant = map_grant_t'(data);
        return $sformatf(
            "grant queue %0d onu %0d start %0d length %0d profile %0d flags %05b",
            grant.queue,
            grant.onu,
            grant.start_word,
            grant.length,
            grant.profile,
            grant.flags
        );
      end
      MAP_EQD: begin
        eqd = map_eqd_t'(data);
        return $sformatf(
            "eqd onu %0d eqd %0d effective %0d", eqd.onu, eqd.eqd, eqd.effective_frame
        );
      end
      MAP_ABORT: begin
        abort_rec = map_abort_t'(data);
        return $sformatf("abort frame %0d", abort_rec.frame);
      end
      default: return $sformatf("unknown record %016h", data);
    endcase
  endfunction

  // Compare records bit-exact, whole or as a prefix of the expected map
  function automatic void compare_records(string what, bit [63:0] got[$], bit [63:0] expected[$],
                                          bit prefix);
    int first_bad;
    bit ok;
    first_bad = -1;
    ok = prefix ? (got.size() <= expected.size()) : (got.size() == expected.size());
    foreach (got[i]) begin
      if (i < expected.size() && got[i] != expected[i] && first_bad < 0) first_bad = i;
    end
    if (first_bad >= 0) ok = 0;
    check(ok, $sformatf(
          "%s: %0d records received, %0d expected%s",
          what,
          got.size(),
          expected.size(),
          (first_bad >= 0) ? $sformatf(
              ", first difference at record %0d", first_bad
          ) : ""
          ));
    if (ok || checks_failed > FAIL_PRINT_LIMIT) return;
    if (first_bad < 0) first_bad = (got.size() < expected.size()) ? got.size() : expected.size();
    for (int i = first_bad; i < first_bad + 3; i++) begin
      if (i < got.size()) $display("    received [%0d] %s", i, record_text(got[i]));
      if (i < expected.size()) $display("    expected [%0d] %s", i, record_text(expected[i]));
    end
  endfunction

  // Classes
  `include "elw_tb_tables.svh"
  `include "elw_tb_measure.svh"
  `include "elw_tb_onus.svh"
  `include "elw_tb_receiver.svh"
  `include "elw_tb_maps.svh"
  `include "elw_tb_coop.svh"
  `include "elw_tb_env.svh"

elw_tb_env env;

endpackage
