// Host table mirror

class elw_tb_tables;
  profile_entry_t profile_shadow[NUM_PROFILES];
  profile_entry_t profile_active[NUM_PROFILES];
  service_entry_t service_shadow[NUM_QUEUES];
  service_entry_t service_active[NUM_QUEUES];
  int unsigned onu_queues[NUM_ONUS][$];
  int unsigned drift_margin_written;
  int unsigned drift_margin;
  int unsigned map_lead_written;
  int unsigned map_lead;
  bit swap_pending;

  function new();
    reset();
  endfunction

  function void reset();
    foreach (profile_shadow[i]) begin
      profile_shadow[i] = '0;
      profile_active[i] = '0;
    end
    foreach (onu_queues[i]) onu_queues[i] = {};
    foreach (service_shadow[i]) begin
      service_shadow[i] = '0;
      service_active[i] = '0;
    end
    drift_margin_written = 1;
    drift_margin = 1;
    map_lead_written = 4;
    map_lead = 4;
    swap_pending = 0;
  endfunction

  // Mirror one write that completed with OKAY
  function void host_write(bit [15:0] address, bit [31:0] data);
    int unsigned index;
    int unsigned word;
    bit [63:0] wide;
    bit [127:0] service;
    case (address)
      16'h0010: map_lead_written = data[3:0];
      16'h0018: drift_margin_written = data[2:0];
      default:  ;
    endcase
    if (address >= 16'h1000 && address < 16'h1020) begin
      index = (address - 16'h1000) >> 3;
      word = address[2];
      wide = profile_shadow[index];
      wide[32*word+:32] = data;
      profile_shadow[index] = wide;
    end else if (address >= 16'h8000 && address < 16'hC000) begin
      index = (address - 16'h8000) >> 4;
      word = address[3:2];
      service = service_shadow[index];
      service[32*word+:32] = data;
      service_shadow[index] = service;
    end
  endfunction

  function void commit_accepted();
    swap_pending = 1;
  endfunction

  // Apply an accepted commit and latch registers, as the tick does
  function void frame_tick();
    drift_margin = drift_margin_written;
    map_lead = map_lead_written;
    if (!swap_pending) return;
    swap_pending   = 0;
    profile_active = profile_shadow;
    service_active = service_shadow;
    foreach (onu_queues[o]) onu_queues[o] = {};
    foreach (service_active[q]) begin
      if (service_active[q].valid) onu_queues[service_active[q].onu].push_back(q);
    end
  endfunction

  // Words of guard, preamble and delimiter
  function int unsigned burst_head(int unsigned profile);
    return profile_active[profile].guard + profile_active[profile].preamble +
        profile_active[profile].delimiter;
  endfunction

  function int unsigned footprint_head(int unsigned profile);
    return drift_margin + burst_head(profile);
  endfunction

  function int unsigned overhead(int unsigned profile);
    return 2 * drift_margin + burst_head(profile);
  endfunction

  // Overhead from the tables as written, before they are committed
  function int unsigned overhead_shadow(int unsigned profile);
    return 2 * drift_margin_written + profile_shadow[profile].guard +
        profile_shadow[profile].preamble + profile_shadow[profile].delimiter;
  endfunction
endclass
