// Register map, access type, same-cycle and reset tests, included in lfa_test

typedef enum int {
  ACC_RO,
  ACC_RW,
  ACC_W1C,
  ACC_COUNTER
} csr_access_e;

typedef struct {
  int addr;
  csr_access_e access;
  int mask;
  int reset;
  // Status that follows the links or the peers, checked only with every link down
  bit follows;
} csr_entry_t;

csr_entry_t csr_map[$];

// APB transfers seen at the port, by the cycle of their access phase
longint apb_done_cycle[PORTS][$];
int apb_done_addr[PORTS][$];
longint irq_rise[PORTS][$];
bit watching_csr;

// First words after a reset ends, per link
longint link_rx_offered[PORTS][NUM_LINKS];
longint link_rx_taken[PORTS][NUM_LINKS];
longint link_tx_first[PORTS][NUM_LINKS];

function void add_csr(int addr, csr_access_e access, int mask, int reset, bit follows = 1'b0);
  csr_entry_t entry;
  entry.addr = addr;
  entry.access = access;
  entry.mask = mask;
  entry.reset = reset;
  entry.follows = follows;
  csr_map.push_back(entry);
endfunction

// The register table of the specification, large [small] values by build
function void build_csr_map();
  bit small_build = NUM_LINKS == 4;
  int slot_mask = small_build ? 'h1FF : 'h7FF;
  int chunk_mask = small_build ? 'h3F : 'hFF;
  int links_mask = (1 << NUM_LINKS) - 1;
  csr_map.delete();
  add_csr('h000, ACC_RO, -1, 'h4C46_4101);
  add_csr('h004, ACC_RO, -1, small_build ? 'h0010_1041 : 'h0020_4080);
  add_csr('h008, ACC_RW, 'h1, 0);
  add_csr('h00C, ACC_RW, (1 << NODE_W) - 1, 0);
  add_csr('h010, ACC_RW, small_build ? 'hFFFF : -1, 0);
  add_csr('h014, ACC_RW, small_build ? 0 : -1, 0);
  for (int cls = 0; cls < NUM_CLASSES; cls++)
  add_csr('h020 + 4 * cls, ACC_RW, slot_mask, (small_build ? 8 : 32) * (cls == 3 ? 2 : 1));
  for (int cls = 0; cls < NUM_CLASSES; cls++) add_csr('h030 + 4 * cls, ACC_RW, 'hF0F, 'h506);
  for (int cls = 0; cls < 3; cls++) add_csr('h040 + 4 * cls, ACC_RW, 'hFFFF, 2048);
  add_csr('h04C, ACC_RW, 'hFF_FFFF, 'h0001_0101);
  add_csr('h050, ACC_RW, 'hF_FFFF, 4096);
  add_csr('h054, ACC_RW, 'hF_FFFF, 2048);
  add_csr('h058, ACC_RW, 'hF_FFFF, 256);
  add_csr('h05C, ACC_RW, 'hF_FFFF, 8192);
  add_csr('h060, ACC_RW, 'hF_FFFF, 1024);
  add_csr('h064, ACC_RW, 'hF_FFFF, 'hF_FFFF);
  add_csr('h068, ACC_RW, 'hFFF, small_build ? 256 : 512);
  add_csr('h06C, ACC_RW, 'hF_FFFF, 0);
  add_csr('h070, ACC_RW, 'h7, 1);
  add_csr('h074, ACC_RW, chunk_mask, small_build ? 2 : 4);
  for (int cls = 0; cls < NUM_CLASSES; cls++)
  add_csr('h080 + 4 * cls, ACC_RW, chunk_mask, small_build ? 4 : 16);
  add_csr('h090, ACC_RW, -1, 'h2020_2020);
  add_csr('h094, ACC_RW, 'hF_FFFF, 256);
  add_csr('h098, ACC_RW, 'hF_FFFF, 1024);
  add_csr('h0A0, ACC_W1C, 'h1F, 0);
  add_csr('h0A4, ACC_RW, 'h1F, 0);
  add_csr('h0B0, ACC_RW, 'h1, 1);
  add_csr('h0B4, ACC_RW, 'hF, 2);
  add_csr('h0B8, ACC_RW, 'hFF, 128);
  add_csr('h0BC, ACC_RW, 'hFF, 192);
  add_csr('h0C0, ACC_RW, 'h1F, 15);
  add_csr('h0C4, ACC_RW, 'hF_FFFF, 2048);
  add_csr('h0C8, ACC_RW, links_mask, 0);
  add_csr('h0CC, ACC_RO, 'h0FFF_FFFF, NUM_LINKS << 24, 1'b1);
  add_csr('h0D0, ACC_RO, 'hFFF, 0, 1'b1);
  add_csr('h100, ACC_RO, 'hFFFF, 0, 1'b1);
  add_csr('h108, ACC_RO, -1, 0, 1'b1);
  add_csr('h10C, ACC_RO, -1, 0, 1'b1);
  add_csr('h110, ACC_RO, -1, 0, 1'b1);
  add_csr('h114, ACC_RO, -1, 0, 1'b1);
  for (int index = 0; index < NUM_COUNTERS; index++)
  if (index < 29 || index > 31) add_csr(REG_COUNTER0 + 4 * index, ACC_COUNTER, -1, 0);
endfunction

function int csr_index(int addr);
  foreach (csr_map[index]) if (csr_map[index].addr == addr) return index;
  return -1;
endfunction

// Value a read-write register holds after a write, with the two clamped fields
function int csr_stored(csr_entry_t entry, int written);
  int value = written & entry.mask;
  if (entry.addr == 'h0B4) begin
    if (value < 2) value = 2;
    if (value > NUM_LINKS) value = NUM_LINKS;
  end
  if (entry.addr == 'h0C0 && value > 20) value = 20;
  return value;
endfunction

task automatic csr_fail(string what);
  $display("ERROR: %s: %s", name, what);
  env.apb[0].mismatches++;
endtask

// Completed transfers and interrupt edges, sampled as the clock edge sees them
task automatic watch_csr_ports();
  logic irq_last[PORTS];
  watching_csr = 1'b1;
  forever begin
    @(negedge env.apb_vif[0].clk);
    #4;
    for (int port = 0; port < PORTS; port++) begin
      if (env.apb_vif[port].psel === 1'b1 && env.apb_vif[port].penable === 1'b1 &&
          env.apb_vif[port].pready === 1'b1) begin
        apb_done_cycle[port].push_back(env.cycle);
        apb_done_addr[port].push_back(int'(env.apb_vif[port].paddr));
      end
      if (env.apb_vif[port].irq === 1'b1 && irq_last[port] !== 1'b1)
        irq_rise[port].push_back(env.cycle);
      irq_last[port] = env.apb_vif[port].irq;
    end
  end
endtask

// Wait for the falling edge that opens a given cycle, then step just past it
task automatic to_cycle(longint target);
  do begin
    @(negedge env.apb_vif[0].clk);
    #1;
  end while (env.cycle < target);
  if (env.cycle != target) $fatal(1, "%s: missed cycle %0d, now %0d", name, target, env.cycle);
endtask

function longint last_done(int port, int addr);
  for (int index = apb_done_cycle[port].size() - 1; index >= 0; index--)
  if (apb_done_addr[port][index] == addr) return apb_done_cycle[port][index];
  return -1;
endfunction

function longint rise_after(int port, longint cycle);
  foreach (irq_rise[port][index]) if (irq_rise[port][index] > cycle) return irq_rise[port][index];
  return -1;
endfunction

// One packet refused for its destination, the event of the same-cycle trials. kind 0 only
// measures. Kinds 1 and 2 clear the BAD_DEST counter or W1C the DROP bit with the access cycle
// offset from the event cycle. Kinds 3 and 4 read the counter or INT_STATUS with the setup cycle
// offset from it. The event cycle is the one before irq_o rises.
task automatic race_trial(int kind, int offset, int latency, output int delay);
  int port = 0;
  int addr = kind == 2 || kind == 4 ? REG_INT_STATUS : REG_COUNTER0 + 4 * CNT_BAD_DEST;
  int value;
  int expected;
  longint start;
  longint beat;
  longint event_cycle;
  longint done;
  longint setup;
  lfa_packet packet = new(7, 0, 1);
  env.ingress[port].paused = 1'b1;
  env.ingress[port].push(packet);
  @(negedge env.apb_vif[0].clk);
  #1;
  start = env.cycle;

  // The beat goes out at the falling edge that opens its cycle, and the transfer may start first
  beat  = start + 6;
  setup = beat + latency + offset - (kind == 1 || kind == 2 ? 1 : 0);
  if (kind != 0 && setup <= start)
    $fatal(1, "%s: event latency %0d too short for offset %0d", name, latency, offset);
  fork
    begin
      to_cycle(beat - 1);
      env.ingress[port].paused = 1'b0;
    end
    if (kind != 0) begin
      to_cycle(setup);
      if (kind == 1 || kind == 2)
        env.apb[port].write(addr, kind == 2 ? 1 : 'h5A5A_5A5A, 1'b0, 1'b1);
      else env.apb[port].read(addr, value, 1'b0, 1'b1);
    end
  join
  wait_cycles(40);
  env.ingress[port].paused = 1'b1;
  if (packet.first_cycle != beat)
    $fatal(1, "%s: refused beat taken in cycle %0d, expected %0d", name, packet.first_cycle, beat);
  if (rise_after(port, beat) < 0) $fatal(1, "%s: irq_o did not rise after a BAD_DEST packet", name);
  event_cycle = rise_after(port, beat) - 1;
  delay = int'(event_cycle - beat);
  done = last_done(port, addr);

  case (kind)
    1: begin
      int actual = int'(done - event_cycle);
      env.apb[port].read(addr, value);
      expected = actual < 0 ? 1 : 0;
      if (value != expected)
        csr_fail($sformatf(
                 "counter clear %0d cycles from its event: BAD_DEST reads %0d, expected %0d",
                 actual,
                 value,
                 expected
                 ));
      $display("%s: counter clear at %0d cycles from the event, BAD_DEST %0d", name, actual, value);
    end
    2: begin
      int actual = int'(done - event_cycle);
      env.apb[port].read(addr, value);
      expected = actual <= 0 ? 1 : 0;
      if ((value & 1) != expected)
        csr_fail($sformatf(
                 "W1C %0d cycles from its event: INT_STATUS.DROP %0d, expected %0d",
                 actual,
                 value & 1,
                 expected
                 ));
      $display("%s: W1C at %0d cycles from the event, DROP %0d", name, actual, value & 1);
    end
    3, 4: begin
      int actual = int'(done - 1 - event_cycle);
      expected = actual <= 0 ? 0 : 1;
      if ((value & 1) != expected)
        csr_fail($sformatf(
                 "%s read with its setup %0d cycles from the event returned %0d, expected %0d",
                 kind == 3 ? "BAD_DEST" : "INT_STATUS",
                 actual,
                 value & 1,
                 expected
                 ));
      $display("%s: %s read with setup at %0d cycles from the event, %0d", name,
               kind == 3 ? "BAD_DEST" : "INT_STATUS", actual, value & 1);
    end
    default: ;
  endcase

  // Back to a clear counter and status bit
  env.apb[port].write(REG_COUNTER0 + 4 * CNT_BAD_DEST, 0);
  m_clear_counter(port, CNT_BAD_DEST);
  env.apb[port].write(REG_INT_STATUS, 'hF);
  wait_cycles(4);
  if (env.apb_vif[port].irq !== 1'b0) csr_fail("irq_o high with INT_STATUS cleared");
endtask

task automatic same_cycle_trials();
  int latency;
  int delay;
  env.apb[0].write(REG_INT_ENABLE, 1);
  env.apb[0].write(REG_INT_STATUS, 'hF);
  wait_cycles(4);
  if (env.apb_vif[0].irq !== 1'b0) csr_fail("irq_o high with INT_STATUS cleared");
  race_trial(0, 0, 0, latency);
  $display("%s: BAD_DEST event %0d cycles after the refused beat", name, latency);
  for (int offset = -2; offset <= 2; offset++) begin
    race_trial(1, offset, latency, delay);
    race_trial(2, offset, latency, delay);
  end
  for (int offset = -1; offset <= 2; offset++) begin
    race_trial(3, offset, latency, delay);
    race_trial(4, offset, latency, delay);
  end
  env.apb[0].write(REG_INT_ENABLE, 0);
  env.ingress[0].paused = 1'b0;
endtask

// Reads every register back to back, against the reset values, the links all down
task automatic check_reset_values(int port);
  foreach (csr_map[index]) begin
    int value;
    int mask = csr_map[index].mask;
    // PARK_STATUS: whether a down link counts as parked in bits 7:0 is not stated for the register
    if (csr_map[index].addr == 'h0CC) mask &= ~'hFF;
    env.apb[port].read(csr_map[index].addr, value, 1'b0, 1'b1);
    if ((value & mask) != (csr_map[index].reset & mask) || (value & ~csr_map[index].mask) != 0)
      csr_fail($sformatf(
               "reset value of %03x is %08x, expected %08x",
               csr_map[index].addr,
               value,
               csr_map[index].reset
               ));
    if (csr_map[index].addr == 'h0CC)
      $display("%s: PARK_STATUS after reset with every link down %08x", name, value);
  end
endtask

// Access types on an adapter that is reset, disabled and has every link down
task automatic check_access_types(int port);
  int shadow  [$];
  int patterns[4] = '{-1, 0, 'hA5A5_A5A5, 'h5A5A_5A5A};
  int value;

  // Read-write fields, with the clamps of MIN_LINKS and LOAD_SHIFT. CTRL stays disabled, and each
  // register gets its reset value back at once, so the software rules that tie registers together
  // are broken only for a few cycles of an idle block. Peers are only ever enabled, never
  // disabled and enabled again, to keep the rule on GUARD_TIME.
  env.apb[port].random_prot = 1'b1;
  foreach (csr_map[index]) begin
    csr_entry_t entry = csr_map[index];
    bit peers = entry.addr == REG_PEER_MASK_LO || entry.addr == REG_PEER_MASK_HI;
    if (entry.access != ACC_RW) continue;
    foreach (patterns[step]) begin
      int written = entry.addr == 'h008 ? patterns[step] & ~1 : patterns[step];
      if (peers && step < 2) continue;
      if (peers) written = step == 2 ? 'hA5A5_A5A5 : -1;

      env.apb[port].write(entry.addr, written, 1'b0, 1'($urandom_range(1)));
      env.apb[port].read(entry.addr, value, 1'b0, 1'($urandom_range(1)));
      if (value != csr_stored(entry, written))
        csr_fail($sformatf(
                 "RW %03x written %08x reads %08x, expected %08x",
                 entry.addr,
                 written,
                 value,
                 csr_stored(
                     entry, written
                 )
                 ));
    end
    if (!peers) env.apb[port].write(entry.addr, entry.reset, 1'b0, 1'b1);
  end
  begin
    int status;
    int enable;
    env.apb[port].read(REG_INT_STATUS, status);
    env.apb[port].read(REG_INT_ENABLE, enable, 1'b0, 1'b1);
    if (env.apb_vif[port].irq !== ((status & enable) != 0))
      csr_fail(
          $sformatf(
          "irq_o %0d with INT_STATUS %0x and INT_ENABLE %0x", env.apb_vif[port].irq, status, enable
          ));
  end

  // Byte strobes on LINK_ALLOC, the 24-bit EGRESS_WEIGHT and the 20-bit UNPARK_WAIT. LINK_ALLOC
  // takes values outside its software rule here, which is allowed on a disabled adapter.
  env.apb[port].write(REG_LINK_ALLOC, 0);
  env.apb[port].write(REG_LINK_ALLOC, 'h1122_3344, 1'b0, 1'b1, 4'b0101);
  env.apb[port].expect_read(REG_LINK_ALLOC, 'h0022_0044, -1, 1'b0, 1'b1);
  env.apb[port].write(REG_LINK_ALLOC, 'h5566_7788, 1'b0, 1'b1, 4'b1000);
  env.apb[port].expect_read(REG_LINK_ALLOC, 'h5522_0044, -1, 1'b0, 1'b1);
  env.apb[port].write(REG_LINK_ALLOC, 'h2020_2020, 1'b0, 1'b1);
  env.apb[port].write(REG_EGRESS_WEIGHT, 0);
  env.apb[port].write(REG_EGRESS_WEIGHT, 'h1122_3344, 1'b0, 1'b1, 4'b0101);
  env.apb[port].expect_read(REG_EGRESS_WEIGHT, 'h0022_0044, -1, 1'b0, 1'b1);
  env.apb[port].write(REG_EGRESS_WEIGHT, 'h5566_7788, 1'b0, 1'b1, 4'b1010);
  env.apb[port].expect_read(REG_EGRESS_WEIGHT, 'h0022_7744, -1, 1'b0, 1'b1);
  env.apb[port].write(REG_EGRESS_WEIGHT, 'hFFFF_FFFF, 1'b0, 1'b1, 4'b0000);
  env.apb[port].expect_read(REG_EGRESS_WEIGHT, 'h0022_7744, -1, 1'b0, 1'b1);
  env.apb[port].write(REG_UNPARK_WAIT, 'h0000_1234);
  env.apb[port].write(REG_UNPARK_WAIT, 'hFFFF_FFFF, 1'b0, 1'b1, 4'b0100);
  env.apb[port].expect_read(REG_UNPARK_WAIT, 'h000F_1234, -1, 1'b0, 1'b1);
  env.apb[port].write(REG_EGRESS_WEIGHT, 'h0001_0101, 1'b0, 1'b1);
  env.apb[port].write(REG_UNPARK_WAIT, 2048, 1'b0, 1'b1);

  // Snapshot of the whole map, then read-only, W1C and counter writes
  foreach (csr_map[index]) begin
    env.apb[port].read(csr_map[index].addr, value, 1'b0, 1'b1);
    shadow.push_back(value);
  end
  foreach (csr_map[index]) begin
    csr_entry_t entry = csr_map[index];
    case (entry.access)
      ACC_RO: begin
        env.apb[port].write(entry.addr, ~shadow[index], 1'b1, 1'($urandom_range(1)));
        env.apb[port].expect_read(entry.addr, shadow[index], -1, 1'b0, 1'b1);
      end
      ACC_W1C: begin
        env.apb[port].write(entry.addr, entry.mask, 1'b0, 1'($urandom_range(1)));
        env.apb[port].expect_read(entry.addr, 0, -1, 1'b0, 1'b1);
      end
      ACC_COUNTER: begin
        env.apb[port].write(entry.addr, 'hFFFF_FFFF, 1'b0, 1'($urandom_range(1)));
        env.apb[port].expect_read(entry.addr, 0, -1, 1'b0, 1'b1);
      end
      default: ;
    endcase
  end

  // Every unmapped word address and every unaligned address raises pslverr and changes nothing
  for (int addr = 0; addr < 4096; addr++) begin
    bit mapped = csr_index(addr) >= 0;
    if (mapped) continue;
    if (addr[1:0] != 0 && csr_index(addr & ~3) < 0 && $urandom_range(3) != 0) continue;
    env.apb[port].read(addr, value, 1'b1, 1'($urandom_range(1)));
    if (value != 0) csr_fail($sformatf("unmapped read of %03x returned %08x", addr, value));
    env.apb[port].write(addr, -1, 1'b1, 1'($urandom_range(1)));
  end
  foreach (csr_map[index]) begin
    env.apb[port].read(csr_map[index].addr, value, 1'b0, 1'($urandom_range(1)));
    if (value != shadow[index])
      csr_fail($sformatf(
               "%03x changed from %08x to %08x after the unmapped writes",
               csr_map[index].addr,
               shadow[index],
               value
               ));
  end
  env.apb[port].random_prot = 1'b0;
endtask

// Counters read back to back while traffic runs never go backwards
task automatic read_while_counting(int rounds);
  int previous[PORTS][NUM_COUNTERS];
  for (int round = 0; round < rounds; round++)
    for (int port = 0; port < PORTS; port++)
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        int value;
        if (index >= 29 && index <= 31) continue;
        env.apb[port].read(REG_COUNTER0 + 4 * index, value, 1'b0, index != 0);
        if (longint'(unsigned'(value)) < longint'(unsigned'(previous[port][index])))
          csr_fail($sformatf(
                   "node %0d counter %0d went back from %0d to %0d",
                   env.node[port],
                   index,
                   previous[port][index],
                   value
                   ));
        previous[port][index] = value;
      end
endtask

// Every counter against the model while the run is still clean
task automatic counter_audit();
  int values[NUM_COUNTERS];
  for (int port = 0; port < PORTS; port++) begin
    model_check(m_final(port));
    env.read_counters(port, values);
    if (m_check_counters(port, values, 1) != 0) begin
      for (int index = 0; index < NUM_COUNTERS; index++)
      if (values[index] != 0)
        $display("node %0d counter %0d = %0d", env.node[port], index, values[index]);
      model_check(1);
    end
  end
endtask

// Park and unpark one link by PARK_MASK and follow PARK_STATUS
task automatic park_one(int port, int link);
  int status;
  longint start = env.cycle;
  env.apb[port].write(REG_PARK_MASK, 1 << link);
  do begin
    env.apb[port].read(REG_PARK_STATUS, status);
    if (env.cycle - start > 20_000) $fatal(1, "%s: link %0d never parked", name, link);
  end while (status[link] !== 1'b1);
  if (status[16+link] !== 1'b1 || status[8+link] !== 1'b0 || status[27:24] != NUM_LINKS)
    csr_fail($sformatf("PARK_STATUS %08x with link %0d parked", status, link));
  env.apb[port].write(REG_PARK_MASK, 0);
  start = env.cycle;
  do begin
    env.apb[port].read(REG_PARK_STATUS, status);
    if (env.cycle - start > 20_000) $fatal(1, "%s: link %0d never unparked", name, link);
  end while (status[8+link] !== 1'b1);
  if (status[7:0] != 0 || status[23:16] != 0)
    csr_fail($sformatf("PARK_STATUS %08x after the unpark", status));
  expect_counter(port, CNT_PARK_DONE, 1, "PARK_DONE");
  expect_counter(port, CNT_UNPARK_DONE, 1, "UNPARK_DONE");
  expect_counter(port, CNT_PARK_RETRY, 0, "PARK_RETRY");
endtask

// Hand reset with every port busy, observed until each link has had its first transfers
task automatic reset_in_traffic(int victim, bit with_write);
  int value;
  longint released;
  int drain_read;
  lfa_packet packet;
  @(negedge env.apb_vif[victim].clk);
  env.apb_vif[victim].rst_n = 1'b0;
  env.in_reset[victim] = 1'b1;
  env.enabled[victim] = 1'b0;
  env.fabric.in_reset[victim] = 1'b1;
  m_adapter_reset(victim);
  env.fabric.adapter_reset(victim);
  env.ingress[victim].clear();
  env.apb[victim].idle();
  packet = env.packet_to(victim, 3, 300);
  env.ingress[victim].push(packet);
  repeat (6) @(negedge env.apb_vif[victim].clk);

  // An APB transfer started in reset waits and completes in the first cycle after it
  fork
    begin
      env.apb[victim].wait_allowed = 1;
      if (with_write) env.apb[victim].write(REG_NODE_ID, 5, 1'b0, 1'b1);
      else env.apb[victim].read(REG_DRAIN_TIME, drain_read, 1'b0, 1'b1);
    end
    begin
      repeat (10) @(negedge env.apb_vif[victim].clk);

      // The switch has a cell waiting on every link, so each link offers a word in the first cycle
      for (int link = 0; link < NUM_LINKS; link++)
      if (env.fabric.link_enable[victim][link])
        env.fabric.local_queue[victim][link].push_back(CT_LINK_CREDIT);
      repeat (2) @(negedge env.apb_vif[victim].clk);
      for (int link = 0; link < NUM_LINKS; link++) begin
        link_rx_offered[victim][link] = -1;
        link_rx_taken[victim][link]   = -1;
        link_tx_first[victim][link]   = -1;
      end
      env.apb_vif[victim].rst_n = 1'b1;
      env.in_reset[victim] = 1'b0;
      env.reset_end[victim] = env.cycle;
      env.fabric.in_reset[victim] = 1'b0;
    end
  join
  released = env.release_cycle[victim];
  if (last_done(victim, with_write ? REG_NODE_ID : REG_DRAIN_TIME) != released + 2)
    csr_fail($sformatf(
             "APB transfer started in reset completed in cycle %0d, rst_ni rose in cycle %0d",
             last_done(
                 victim, with_write ? REG_NODE_ID : REG_DRAIN_TIME
             ),
             released
             ));
  if (with_write) env.apb[victim].expect_read(REG_NODE_ID, 5, -1, 1'b0, 1'b1);
  else if (drain_read != 256) csr_fail($sformatf("DRAIN_TIME read %0d after reset", drain_read));
  env.apb[victim].expect_read(REG_CTRL, 0, -1, 1'b0, 1'b1);
  env.apb[victim].expect_read(REG_RESYNC_PERIOD, 4096, -1, 1'b0, 1'b1);

  // Each link: LINK_INIT goes out soon after the reset ends, and words offered are taken once
  // the receive memory is initialised
  wait_cycles(600);
  for (int link = 0; link < NUM_LINKS; link++) begin
    if (!env.fabric.link_enable[victim][link]) continue;
    $display(
        "%s: node %0d link %0d: first receive word offered %0d and taken %0d, first transmit %0d cycles after rst_ni rose",
        name, env.node[victim], link, link_rx_offered[victim][link] - released,
        link_rx_taken[victim][link] - released, link_tx_first[victim][link] - released);
    if (link_rx_offered[victim][link] != released + 2)
      csr_fail($sformatf(
               "link %0d.%0d: the switch model offered no word in the first cycle", victim, link));
    if (link_tx_first[victim][link] < 0 || link_tx_first[victim][link] > released + 2 + 64)
      csr_fail($sformatf("link %0d.%0d sent nothing in the 64 cycles after reset", victim, link));
    if (env.fabric.first_type_after_reset[victim][link] != CT_LINK_INIT)
      csr_fail($sformatf(
               "link %0d.%0d: first cell after reset has type %0d, not LINK_INIT",
               victim,
               link,
               env.fabric.first_type_after_reset[victim][link]
               ));
    if (link_rx_offered[victim][link] >= 0 &&
        (link_rx_taken[victim][link] < 0 || link_rx_taken[victim][link] > released + 2 + 512))
      csr_fail($sformatf(
               "link %0d.%0d took no receive word in the 512 cycles after reset", victim, link));
  end
  if (packet.first_cycle != 0) csr_fail("ingress beat taken before CTRL.enable");
endtask

// Receive and transmit transfers per link after a reset
task automatic watch_links_after_reset();
  logic rst_last[PORTS];
  longint rise[PORTS];
  forever begin
    @(negedge env.apb_vif[0].clk);
    #4;
    for (int port = 0; port < PORTS; port++) begin
      if (env.apb_vif[port].rst_n === 1'b1 && rst_last[port] !== 1'b1) rise[port] = env.cycle;
      rst_last[port] = env.apb_vif[port].rst_n;
    end
    for (int port = 0; port < PORTS; port++)
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (env.apb_vif[port].rst_n !== 1'b1 || env.cycle - rise[port] < 2) continue;
      if (env.fabric.vif[port].rx_valid[link] === 1'b1 && link_rx_offered[port][link] < 0)
        link_rx_offered[port][link] = env.cycle;
      if (env.fabric.vif[port].rx_valid[link] === 1'b1 &&
          env.fabric.vif[port].rx_ready[link] === 1'b1 && link_rx_taken[port][link] < 0)
        link_rx_taken[port][link] = env.cycle;
      if (env.fabric.vif[port].tx_valid[link] === 1'b1 &&
          env.fabric.vif[port].tx_ready[link] === 1'b1 && link_tx_first[port][link] < 0)
        link_tx_first[port][link] = env.cycle;
    end
  end
endtask

task automatic run_csr();
  case (name)
    "smoke_counters": begin
      env.event_counters = 1'b1;
      env.start();
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        env.send(0, cls, 64);
        env.send(1, cls, 300);
      end
    end

    "csr_map": begin
      build_csr_map();
      all_links();
      env.event_counters = 1'b1;
      fork
        watch_csr_ports();
      join_none
      env.start();
      same_cycle_trials();

      // Counters read while traffic runs, then every counter against the model
      random_traffic(60, 1, 3000);
      faulty(0, 600, FAULT_KEEP_HOLE, 2);
      faulty(1, 900, FAULT_SHORT_BEAT, 1);
      read_while_counting(4);
      env.wait_drained();
      park_one(0, NUM_LINKS - 1);
      // Idle VOQs return credit about IDLE_TIME after the last delivery, so the counters are
      // compared once those returns have gone out
      wait_cycles(env.idle_time + 2 * env.resync_period);
      counter_audit();

      // Reset values and access types with every link of node 0 down
      env.strict = 1'b0;
      m_set_strict(0);
      for (int link = 0; link < NUM_LINKS; link++) env.fabric.link_enable[0][link] = 1'b0;
      wait_cycles(50);
      env.reset_adapter(0);
      check_reset_values(0);
      check_access_types(0);

      // Links back, a fresh reset, and LINK in INT_STATUS once every link is UP. Parking is on
      // after reset and would take links down while we wait, so it is switched off at once.
      all_links();
      env.reset_adapter(0);
      env.apb[0].write(REG_PARK_CTRL, 0);
      begin
        int status;
        longint start = env.cycle;
        do begin
          env.apb[0].read(REG_LINK_STATUS, status);
          if (env.cycle - start > 5000) $fatal(1, "%s: links not UP after the reset", name);
        end while (status[15:8] != 8'((1 << NUM_LINKS) - 1));
        if (status[7:0] != 8'((1 << NUM_LINKS) - 1))
          csr_fail($sformatf("LINK_STATUS %08x with every link up", status));
        env.apb[0].expect_read(REG_INT_STATUS, 'h8, 'h8);
        env.apb[0].write(REG_INT_ENABLE, 'h8);
        wait_cycles(2);
        if (env.apb_vif[0].irq !== 1'b1) csr_fail("irq_o low with LINK set and enabled");
        env.apb[0].write(REG_INT_STATUS, 'h7);
        env.apb[0].expect_read(REG_INT_STATUS, 'h8, 'h8);
        env.apb[0].write(REG_INT_STATUS, 'h8);
        env.apb[0].expect_read(REG_INT_STATUS, 0, 'h8);
        wait_cycles(2);
        if (env.apb_vif[0].irq !== 1'b0) csr_fail("irq_o high after LINK was cleared");
        env.apb[0].write(REG_INT_ENABLE, 0);
        env.apb[0].read(REG_PARK_STATUS, status);
        if (status[15:8] != 8'((1 << NUM_LINKS) - 1) || status[7:0] != 0 || status[23:16] != 0 ||
            status[27:24] != NUM_LINKS)
          csr_fail($sformatf("PARK_STATUS %08x with every link UP and no park asked", status));
      end
      env.configure(0);
      env.apb[0].expect_read(REG_CTRL, 1);
      env.wait_synced();
      random_traffic(40, 1, 3000);
    end

    "reset_ports": begin
      // Each adapter is reset alone while every port of it carries traffic
      all_links();
      env.strict = 1'b0;
      env.event_counters = 1'b1;
      env.knobs.class_switch_pct = 20;
      fork
        watch_csr_ports();
        watch_links_after_reset();
      join_none
      env.start();
      for (int victim = 0; victim < PORTS && victim < 2; victim++) begin
        m_arm_holdoff(victim);
        random_traffic(60, 1, 3000);
        wait_cycles(3000);
        reset_in_traffic(victim, victim == 1);
        random_traffic(20, 1, 3000);
        env.configure(victim);
        env.wait_synced();
      end
      random_traffic(40, 1, 3000);
    end

    default: run_c3();
  endcase
endtask
