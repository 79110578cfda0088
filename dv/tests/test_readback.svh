// Register and table read-back tests

// Give the word of a shadowed profile, periodic or service entry as the model holds it
function automatic bit [31:0] shadow_word(bit [15:0] address);
  bit [ 63:0] wide;
  bit [127:0] service;
  if (address >= TABLE_SERVICE && address < TABLE_QUEUE_STATE) begin
    service = model.service_shadow[(address-TABLE_SERVICE)>>4];
    return service[32*address[3:2]+:32];
  end
  if (address >= TABLE_PERIODIC && address < TABLE_EQD) begin
    wide = model.periodic_shadow[address[10]][address[9:3]];
    return wide[32*address[2]+:32];
  end
  wide = model.profile_shadow[(address-TABLE_PROFILE)>>3];
  return wide[32*address[2]+:32];
endfunction

// Write all ones to one word of a shadowed table entry, read it back against the model, whose
// entries keep no reserved bit, then clear the word again
task automatic readback_word(string label, bit [15:0] address);
  bit [31:0] data;
  bit [31:0] expected;
  reg_write(address, 32'hFFFF_FFFF);
  expected = shadow_word(address);
  reg_read(address, data);
  check(data == expected, $sformatf(
        "%s at 0x%04h reads 0x%08h after a write of all ones, 0x%08h expected",
        label,
        address,
        data,
        expected
        ));
  reg_write(address, 32'h0);
endtask

// Addresses past the ONU statistics decode to an error, and reserved bits of the shadowed table
// entries read as 0
task automatic test_register_readback();
  bit [15:0] address;
  bit [15:0] unmapped[$];
  int unsigned queue;
  int unsigned entry;
  int unsigned profile;

  info("register_readback: ONU statistics end at entry 257");
  u_host.read_expect(16'(TABLE_ONU_STATS), 32'h0, 32'h0);
  u_host.read_expect(16'(TABLE_ONU_STATS + 4 * (NUM_ONUS + 1)), 32'h0, 32'h0);
  unmapped = {16'h2808, 16'h280C, 16'h2810, 16'h2A00, 16'h2BF8, 16'h2BFC, 16'h2C00, 16'h2FFC};
  for (int i = 0; i < 4; i++) unmapped.push_back(16'(16'h2808 + 4 * $urandom_range(253, 0)));
  foreach (unmapped[i]) begin
    u_host.read_expect(unmapped[i], 32'h0, 32'h0, RESP_DECERR);
    u_host.write_expect(unmapped[i], 32'hFFFF_FFFF, RESP_DECERR);
  end
  u_host.read_expect(16'h280A, 32'h0, 32'h0, RESP_DECERR);

  info("register_readback: reserved bits of the profile, periodic and service entries");
  profile = $urandom_range(NUM_PROFILES - 1, 0);
  for (int w = 0; w < 2; w++) begin
    address = 16'(TABLE_PROFILE + 8 * profile + 4 * w);
    readback_word($sformatf("profile %0d word %0d", profile, w), address);
  end
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    entry = $urandom_range(PERIODIC_ENTRIES - 1, 0);
    for (int w = 0; w < 2; w++) begin
      address = 16'(TABLE_PERIODIC + c * CHANNEL_STRIDE + 8 * entry + 4 * w);
      readback_word($sformatf("channel %0d periodic %0d word %0d", c, entry, w), address);
    end
  end
  queue = $urandom_range(NUM_QUEUES - 1, 0);
  for (int w = 0; w < 4; w++) begin
    address = 16'(TABLE_SERVICE + 16 * queue + 4 * w);
    readback_word($sformatf("service %0d word %0d", queue, w), address);
  end
endtask
