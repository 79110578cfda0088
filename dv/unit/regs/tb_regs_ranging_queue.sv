// Ranging queue stand-in

// Counts the request pulses of each channel like the ranging queues of elw_rng and raises the
// full flag latency_i cycles after the pulse that fills a queue, the latest elw_regs allows.
module tb_regs_ranging_queue #(
    parameter int CHANNELS = 2,
    parameter int DEPTH    = 16
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                request_i,
    input  logic                channel_i,
    input  int                  latency_i,
    output logic [CHANNELS-1:0] full_o
);

  longint cycle = 0;
  longint pulse_cycles[CHANNELS][$];
  int shown[CHANNELS];
  int held[CHANNELS];
  int overfills = 0;
  int stray_pulses = 0;

  // Empty or preload one queue, as if elw_rng had removed or taken requests
  function automatic void set_level(int channel, int level);
    pulse_cycles[channel].delete();
    shown[channel] = level;
    held[channel]  = level;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_o <= '0;
      for (int c = 0; c < CHANNELS; c++) begin
        set_level(c, 0);
      end
    end else begin
      cycle <= cycle + 1;

      // Take a pulse and count a queue that would overflow
      if (request_i) begin
        if (int'(channel_i) >= CHANNELS) begin
          stray_pulses++;
        end else begin
          pulse_cycles[int'(channel_i)].push_back(cycle);
          held[int'(channel_i)]++;
          if (held[int'(channel_i)] > DEPTH) overfills++;
        end
      end

      // Show each pulse in the full flag latency_i cycles after it
      for (int c = 0; c < CHANNELS; c++) begin
        while (pulse_cycles[c].size() > 0 && pulse_cycles[c][0] + latency_i <= cycle + 1) begin
          void'(pulse_cycles[c].pop_front());
          shown[c]++;
        end
        full_o[c] <= (shown[c] >= DEPTH);
      end
    end
  end

endmodule
