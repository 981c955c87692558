// Throughput traffic and admission tests, included in lfa_test

localparam int ShiftReset = 'h0506;
localparam int ShiftOpen = 'h0F0F;
localparam int RegPeerMaskLo = 'h010;
localparam int RegPeerMaskHi = 'h014;

// Every packet each host queued, in order
lfa_packet queued[PORTS][$];

// Egress cycles with a beat, per port, over the measuring window
bit egress_busy[PORTS][$];

// Source node of the open egress packet of classes 0 to 2 per cycle, a byte each, 0 when none
int egress_open[PORTS][$];

function void queue_packet(int port, int dest_port, int cls, int length);
  lfa_packet packet = new(env.node[dest_port], cls, length);
  env.ingress[port].push(packet);
  queued[port].push_back(packet);
endfunction

// Cells of a packet that took a slot: all of an admitted packet, up to the abort of a cut one
function bit cell_admitted(lfa_packet packet, int index);
  if (packet.delivered) return 1'b1;
  return packet.cut && index * CELL_BYTES < packet.cut_length;
endfunction

function bit refused(lfa_packet packet);
  return !packet.delivered && !packet.cut;
endfunction

// Slots held per class at a source just before a cycle, from the host beats and the cells seen
// leaving on the links. A slot is counted from the first beat of its cell until the switch sees
// the cell's header, so a cell being read out is counted a few cycles longer than in the design.
function void occupancy_at(int port, lfa_packet refused_packet, output int occupancy[NUM_CLASSES],
                           output int voq_cells);
  lfa_ingress_driver host = env.ingress[port];
  longint cycle = refused_packet.first_cycle;
  int dest_node = refused_packet.dst;
  int dest_port = env.port_of(dest_node);
  int voq_class = refused_packet.cls;
  foreach (occupancy[cls]) occupancy[cls] = 0;
  voq_cells = 0;
  foreach (host.cell_start_cycle[index]) begin
    lfa_packet packet = host.cell_start_packet[index];
    if (host.cell_start_cycle[index] >= cycle) break;
    if (!cell_admitted(packet, host.cell_start_index[index])) continue;
    occupancy[packet.cls]++;
    if (packet.dst == dest_node && packet.cls == voq_class) voq_cells++;
  end
  foreach (env.fabric.departure_cycle[port][index]) begin
    int cls = env.fabric.departure_class[port][index];
    if (env.fabric.departure_cycle[port][index] >= cycle) break;
    occupancy[cls]--;
    if (env.fabric.departure_dest[port][index] == dest_port && cls == voq_class) voq_cells--;
  end
endfunction

// Free shared slots for the given reserves
function int shared_free(int occupancy[NUM_CLASSES], int reserve[NUM_CLASSES]);
  int held = 0;
  foreach (occupancy[cls]) held += occupancy[cls] > reserve[cls] ? occupancy[cls] : reserve[cls];
  return held > IBUF_SLOTS ? 0 : IBUF_SLOTS - held;
endfunction

// Admitted host bytes of one port inside a window. The host offers a beat in every cycle, so
// a packet's beats are spread evenly over its first to its last beat.
function longint admitted_in(int port, longint start, longint stop);
  real total = 0.0;
  foreach (queued[port][index]) begin
    lfa_packet packet = queued[port][index];
    longint low;
    longint high;
    int bytes;
    if (refused(packet) || packet.done_cycle < start || packet.first_cycle > stop) continue;
    bytes = packet.delivered ? packet.length : packet.cut_length;
    low   = packet.first_cycle > start ? packet.first_cycle : start;
    high  = packet.done_cycle < stop ? packet.done_cycle : stop;
    total += real'(bytes) * real'(high - low + 1) / real'(packet.done_cycle - packet.first_cycle + 1);
  end
  return longint'(total);
endfunction

// Egress cycles of a port inside the window with no beat while a complete admitted cell for it
// waited at a source, that is, its last beat was in and the switch had not yet seen it
// Such cycles are counted in stretches, and apart where no cell for the port had left any source in
// the 64 cycles before, which points at credit rather than cells in transit.
function longint idle_with_cells(int dest_port, longint start, output longint waiting_cycles,
                                 output longint stretches, output longint longest,
                                 output longint starved);
  longint ready[$];
  longint gone[$];
  longint idle = 0;
  longint stretch = 0;
  longint last_gone = -1_000_000;
  int ready_next = 0;
  int gone_next = 0;
  longint waiting = 0;
  waiting_cycles = 0;
  stretches = 0;
  longest = 0;
  starved = 0;
  for (int port = 0; port < PORTS; port++) begin
    lfa_ingress_driver host = env.ingress[port];
    foreach (host.cell_end_cycle[index])
    if (host.cell_end_packet[index].dst == env.node[dest_port] && cell_admitted(
            host.cell_end_packet[index], host.cell_end_index[index]
        ))
      ready.push_back(host.cell_end_cycle[index]);
    foreach (env.fabric.departure_cycle[port][index])
    if (env.fabric.departure_dest[port][index] == dest_port)
      gone.push_back(env.fabric.departure_cycle[port][index]);
  end
  ready.sort();
  gone.sort();
  foreach (egress_busy[dest_port][offset]) begin
    longint cycle = start + offset;
    while (ready_next < ready.size() && ready[ready_next] < cycle) begin
      waiting++;
      ready_next++;
    end
    while (gone_next < gone.size() && gone[gone_next] <= cycle) begin
      waiting--;
      last_gone = gone[gone_next];
      gone_next++;
    end
    if (waiting > 0) waiting_cycles++;
    if (waiting > 0 && !egress_busy[dest_port][offset]) begin
      idle++;
      if (cycle - last_gone > 64) starved++;
      if (stretch++ == 0) stretches++;
      if (stretch > longest) longest = stretch;
    end else stretch = 0;
  end
  return idle;
endfunction

// The idle cycles above by the oldest cell that waited: young when it became complete fewer
// than 256 cycles before, else by whether its class had a packet of another source open at
// the egress, a packet of its own source, or none
function void idle_causes(int dest_port, longint start, output longint young,
                          output longint behind_other, output longint behind_own,
                          output longint not_open);
  longint ready_cycle[$];
  longint gone_cycle[$];
  int cell_class[$];
  int cell_source[$];
  int order[$];
  int next_ready = 0;
  int oldest = 0;
  young = 0;
  behind_other = 0;
  behind_own = 0;
  not_open = 0;
  for (int port = 0; port < PORTS; port++)
  for (int cls = 0; cls < NUM_CLASSES; cls++) begin
    lfa_ingress_driver host = env.ingress[port];
    longint ready[$];
    longint gone[$];
    foreach (host.cell_end_cycle[index])
    if (host.cell_end_packet[index].dst == env.node[dest_port] &&
          host.cell_end_packet[index].cls == cls &&
          cell_admitted(
            host.cell_end_packet[index], host.cell_end_index[index]
        ))
      ready.push_back(host.cell_end_cycle[index]);
    foreach (env.fabric.departure_cycle[port][index])
    if (env.fabric.departure_dest[port][index] == dest_port &&
          env.fabric.departure_class[port][index] == cls)
      gone.push_back(env.fabric.departure_cycle[port][index]);
    foreach (ready[index]) begin
      ready_cycle.push_back(ready[index]);
      gone_cycle.push_back(index < gone.size() ? gone[index] : 64'h7FFF_FFFF_FFFF);
      cell_class.push_back(cls);
      cell_source.push_back(env.node[port]);
    end
  end
  foreach (ready_cycle[index]) order.push_back(index);
  order.sort() with (ready_cycle[item]);
  foreach (egress_busy[dest_port][offset]) begin
    longint cycle = start + offset;
    int found = -1;
    if (egress_busy[dest_port][offset]) continue;
    for (int index = oldest; index < order.size(); index++) begin
      int entry = order[index];
      if (ready_cycle[entry] >= cycle) break;
      if (gone_cycle[entry] > cycle) begin
        found = entry;
        break;
      end
      if (index == oldest) oldest++;
    end
    if (found < 0) continue;
    if (cycle - ready_cycle[found] < 256) young++;
    else begin
      int open = (egress_open[dest_port][offset] >> (8 * cell_class[found])) & 'hFF;
      if (cell_class[found] > 2 || open == 0) not_open++;
      else if (open - 1 == cell_source[found]) behind_own++;
      else behind_other++;
    end
  end
endfunction

bit watching_egress;

task automatic watch_egress();
  while (watching_egress) begin
    @(negedge env.apb_vif[0].clk);
    #6;
    for (int port = 0; port < PORTS; port++) begin
      int open = 0;
      for (int cls = 0; cls < 3; cls++)
      open |= ((env.egress[port].open_source[cls] + 1) & 'hFF) << (8 * cls);
      egress_busy[port].push_back(env.egress[port].last_beat_cycle == env.cycle);
      egress_open[port].push_back(open);
    end
  end
endtask

// Four adapters, each host sending back to back in the order generated, class 0 to 2 and a
// uniform random other destination per packet, 64 B to 64 KB
task automatic run_throughput(int packets);
  int classes = 'h7;
  int admit_shift;
  int reserve[NUM_CLASSES] = '{default: 0};
  longint window_start;
  longint window_end;
  longint egress_start[PORTS];
  longint egress_end[PORTS];
  longint offered_start[PORTS];
  longint offered_end[PORTS];
  real lowest_offer = 1.0;
  real highest_offer = 0.0;
  real worst = 1.0;
  all_links();
  void'($value$plusargs("classes=%d", classes));
  void'($value$plusargs("packets=%d", packets));
  if ($value$plusargs("admit_shift=%h", admit_shift))
    for (int cls = 0; cls < NUM_CLASSES; cls++)
      program_admission(cls, default_reserve(cls), admit_shift);
  env.knobs.in_order  = 1'b1;
  env.fabric.log_data = 1'b1;
  for (int port = 0; port < PORTS; port++) env.ingress[port].log_cells = 1'b1;
  env.start();

  foreach (reserve[cls]) reserve[cls] = default_reserve(cls);
  for (int count = 0; count < packets; count++)
    for (int port = 0; port < PORTS; port++) begin
      int cls;
      int dest;
      do cls = $urandom_range(NUM_CLASSES - 1); while (!classes[cls]);
      do dest = $urandom_range(PORTS - 1); while (dest == port);
      queue_packet(port, dest, cls, pick_length(64, MAX_PKT_BYTES));
    end

  // Window from the end of the start-up until the first host runs out of packets
  wait_cycles(4000);
  window_start = env.cycle + 1;
  for (int port = 0; port < PORTS; port++) begin
    egress_start[port]  = total_egress_bytes(port);
    offered_start[port] = offered_to(port);
  end
  watching_egress = 1'b1;
  fork
    watch_egress();
  join_none
  while (all_hosts_busy()) @(negedge env.apb_vif[0].clk);
  watching_egress = 1'b0;
  window_end = window_start + egress_busy[0].size() - 1;
  for (int port = 0; port < PORTS; port++) begin
    egress_end[port]  = total_egress_bytes(port);
    offered_end[port] = offered_to(port);
  end
  env.wait_drained();

  $display("%s: window of %0d cycles, from cycle %0d", name, window_end - window_start + 1,
           window_start);
  for (int port = 0; port < PORTS; port++) begin
    int drops = 0;
    int aborts = 0;
    int admit_drop;
    int ceiling_abort;
    longint waiting_cycles;
    longint stretches;
    longint longest;
    longint starved;
    longint idle = idle_with_cells(port, window_start, waiting_cycles, stretches, longest, starved);
    longint young;
    longint behind_other;
    longint behind_own;
    longint not_open;
    real ingress_rate = line_share(
        admitted_in(port, window_start, window_end), window_start, window_end
    );
    real egress_rate = line_share(egress_end[port] - egress_start[port], window_start, window_end);
    real offered = line_share(offered_end[port] - offered_start[port], window_start, window_end);
    if (offered < lowest_offer) lowest_offer = offered;
    if (offered > highest_offer) highest_offer = offered;
    $display(
        "%s: node %0d admitted ingress %.1f%%, delivered egress %.1f%%, offered to it %.1f%% of line rate",
        name, env.node[port], 100.0 * ingress_rate, 100.0 * egress_rate, 100.0 * offered);
    $display(
        "%s: node %0d egress idle for %0d of %0d cycles in which cells for it waited at a source, in %0d stretches (longest %0d), %0d of them with no cell for it leaving a source in the 64 cycles before",
        name, env.node[port], idle, waiting_cycles, stretches, longest, starved);
    idle_causes(port, window_start, young, behind_other, behind_own, not_open);
    $display(
        "%s: node %0d idle cycles by the oldest waiting cell: %0d complete for under 256 cycles, older ones %0d behind another source's open packet of their class, %0d behind their own source's, %0d with their class not open",
        name, env.node[port], young, behind_other, behind_own, not_open);

    // Every refusal with the buffer state just before its first beat
    foreach (queued[port][index]) begin
      lfa_packet packet = queued[port][index];
      int occupancy[NUM_CLASSES];
      int voq_cells;
      string where;
      if (packet.cut) aborts++;
      if (!refused(packet)) continue;
      drops++;
      occupancy_at(port, packet, occupancy, voq_cells);
      where = packet.first_cycle >= window_start && packet.first_cycle <= window_end ? "" :
          " (outside the window)";
      $display(
          "%s: node %0d refused at cycle %0d%s: class %0d to node %0d, %0d B; class slots %0d %0d %0d %0d, VOQ %0d, free %0d, free shared %0d",
          name, env.node[port], packet.first_cycle, where, packet.cls, packet.dst, packet.length,
          occupancy[0], occupancy[1], occupancy[2], occupancy[3], voq_cells,
          IBUF_SLOTS - occupancy[0] - occupancy[1] - occupancy[2] - occupancy[3], shared_free(
          occupancy, reserve));
    end
    read_counter(port, CNT_ADMIT_DROP, admit_drop);
    read_counter(port, CNT_CEILING_ABORT, ceiling_abort);
    $display(
        "%s: node %0d %0d of %0d packets refused (ADMIT_DROP %0d), %0d cut short (CEILING_ABORT %0d)",
        name, env.node[port], drops, queued[port].size(), admit_drop, aborts, ceiling_abort);
    if (admit_drop != drops)
      $fatal(
          1,
          "%s: node %0d ADMIT_DROP %0d, but %0d packets never arrived",
          name,
          env.node[port],
          admit_drop,
          drops
      );
    if (ingress_rate < worst) worst = ingress_rate;
    if (egress_rate < worst) worst = egress_rate;
  end
  $display("%s: offered load per node from %.1f%% to %.1f%% of line rate", name,
           100.0 * lowest_offer, 100.0 * highest_offer);
  if (worst < 0.97)
    env.missed_target(
        $sformatf("%s: lowest rate %.1f%% of line rate, target at least 97%%", name, 100.0 * worst
        ));
endtask


function int default_reserve(int cls);
  return (IBUF_SLOTS / 32) * (cls == 3 ? 2 : 1);
endfunction

// Independent calculator of the admission rule for ghost traffic, for packets far enough apart that
// the two-cycle-old values and the VOQ sweep have settled
int calc_occupancy[NUM_CLASSES];
int calc_reserve[NUM_CLASSES];
int calc_class_shift[NUM_CLASSES];
int calc_voq_shift[NUM_CLASSES];
int calc_voq[int];
int calc_refused;
int calc_aborted;

function void calc_reset();
  foreach (calc_occupancy[cls]) begin
    calc_occupancy[cls] = 0;
    calc_reserve[cls] = default_reserve(cls);
    calc_class_shift[cls] = ShiftReset & 'hF;
    calc_voq_shift[cls] = (ShiftReset >> 8) & 'hF;
  end
  calc_voq.delete();
  calc_refused = 0;
  calc_aborted = 0;
endfunction

function longint calc_free();
  longint held = 0;
  foreach (calc_occupancy[cls])
  held += calc_occupancy[cls] > calc_reserve[cls] ? calc_occupancy[cls] : calc_reserve[cls];
  return held >= IBUF_SLOTS ? 0 : IBUF_SLOTS - held;
endfunction

function longint calc_scale(int shift, longint value);
  return (value << shift) >> 4;
endfunction

function longint calc_use(int cls);
  return calc_occupancy[cls] > calc_reserve[cls] ? calc_occupancy[cls] - calc_reserve[cls] : 0;
endfunction

// Cells a ghost packet takes: 0 when refused, fewer than its cells when ended at a later cell
function int calc_packet(int node, int cls, int length);
  int cells = (length + CELL_BYTES - 1) / CELL_BYTES;
  int key = node * NUM_CLASSES + cls;
  int queued_cells = calc_voq.exists(key) ? calc_voq[key] : 0;
  if (calc_occupancy[cls] >= calc_reserve[cls]) begin
    longint free_slots = calc_free();
    if (calc_use(
            cls
        ) >= calc_scale(
            calc_class_shift[cls], free_slots
        ) || free_slots == 0 || (queued_cells >= 1 && queued_cells >= calc_scale(
            calc_voq_shift[cls], free_slots
        ))) begin
      calc_refused++;
      return 0;
    end
  end
  for (int index = 0; index < cells; index++) begin
    if (index > 0 && calc_occupancy[cls] >= calc_reserve[cls]) begin
      longint free_slots = calc_free();
      if (free_slots == 0 || calc_use(
              cls
          ) >= calc_scale(
              calc_class_shift[cls], free_slots
          ) + IBUF_SLOTS / 16) begin
        calc_aborted++;
        calc_voq[key] = queued_cells + index;
        return index;
      end
    end
    calc_occupancy[cls]++;
  end
  calc_voq[key] = queued_cells + cells;
  return cells;
endfunction

// Registers before enable, in the model and the calculator too
function void program_admission(int cls, int reserve, int shift);
  env.extra_addr.push_back(REG_RESERVE0 + 4 * cls);
  env.extra_data.push_back(reserve);
  env.extra_addr.push_back(REG_ADMIT_SHIFT0 + 4 * cls);
  env.extra_data.push_back(shift);
  calc_reserve[cls] = reserve;
  calc_class_shift[cls] = shift & 'hF;
  calc_voq_shift[cls] = (shift >> 8) & 'hF;
endfunction

task automatic start_shared();
  env.start();
  for (int port = 0; port < PORTS; port++)
    for (int cls = 0; cls < NUM_CLASSES; cls++)
      m_set_admission(port, cls, calc_reserve[cls],
                      calc_class_shift[cls] | calc_voq_shift[cls] << 8);
endtask

// One ghost packet at a time, with a gap after it longer than a sweep lap
task automatic ghost_push(int port, int node, int cls, int length);
  lfa_packet packet = new(node, cls, length);
  env.ingress[port].push(packet);
  wait_idle(port);
  wait_cycles(NUM_VOQ + 64);
endtask

function int calc_packet_cells(int node, int cls, int length);
  return calc_packet(node, cls, length);
endfunction

task automatic ghost_packet(int port, int node, int cls, int length);
  void'(calc_packet(node, cls, length));
  ghost_push(port, node, cls, length);
endtask

// Ghost packets of class cls until the class holds a given number of slots
task automatic ghost_fill(int port, int node, int cls, int slots);
  while (calc_occupancy[cls] < slots) begin
    int cells = slots - calc_occupancy[cls];
    if (cells > MAX_PKT_BYTES / CELL_BYTES) cells = MAX_PKT_BYTES / CELL_BYTES;
    if (calc_packet_cells(node, cls, cells * CELL_BYTES) == 0)
      $fatal(1, "%s: class %0d fill refused at %0d slots", name, cls, calc_occupancy[cls]);
    ghost_push(port, node, cls, cells * CELL_BYTES);
  end
endtask

// Counters against the model, and the model against the calculator
task automatic expect_admission(int port);
  wait_cycles(100);
  expect_counter(port, CNT_ADMIT_DROP, m_inferred(port, 0), "ADMIT_DROP");
  expect_counter(port, CNT_CEILING_ABORT, m_inferred(port, 1), "CEILING_ABORT");
  if (m_inferred(port, 3) != 0)
    $fatal(
        1, "%s: %0d decisions fell where the VOQ check may go either way", name, m_inferred(port, 3)
    );
  if (m_inferred(port, 0) != calc_refused || m_inferred(port, 1) != calc_aborted)
    $fatal(
        1,
        "%s: model refused %0d and ended %0d packets, the calculator %0d and %0d",
        name,
        m_inferred(
            port, 0
        ),
        m_inferred(
            port, 1
        ),
        calc_refused,
        calc_aborted
    );
  $display("%s: node %0d refused %0d packets and ended %0d, as the model and the calculator say",
           name, env.node[port], calc_refused, calc_aborted);
endtask

// A class-3 packet and a run of one-cell commands to the healthy peer, together the whole class-3
// reserve, each to arrive whole. The environment fails the run if tready falls meanwhile.
task automatic class3_burst(int port, int commands);
  lfa_packet burst[$];
  longint start;
  lfa_packet packet = env.packet_to(port, 3, (calc_reserve[3] - commands) * CELL_BYTES);
  env.ingress[port].push(packet);
  burst.push_back(packet);
  for (int count = 0; count < commands; count++) begin
    packet = env.packet_to(port, 3, 200);
    env.ingress[port].push(packet);
    burst.push_back(packet);
  end
  wait_idle(port);
  start = env.cycle;
  foreach (burst[index])
    while (!burst[index].delivered) begin
      if (env.cycle - start > 20_000)
        $fatal(
            1,
            "%s: class-3 packet %0d of %0d B was not delivered whole",
            name,
            index,
            burst[index].length
        );
      @(negedge env.apb_vif[0].clk);
    end
  $display("%s: class-3 packet of %0d cells and %0d commands delivered whole", name,
           calc_reserve[3] - commands, commands);
endtask

task automatic add_ghost(int port, int node);
  env.extra_peers[port] |= longint'(1) << node;
endtask

task run_admit();
  int ghost = 9;
  int second_ghost = 10;
  calc_reset();
  case (name)
    "throughput4": run_throughput(20);
    "throughput4_long": run_throughput(400);

    "admit_class3_reserve": begin
      // Classes 0 to 2 take every shared slot with ghost traffic, then class 3 must get its whole
      // reserve at once
      env.ghost_node = ghost;
      add_ghost(0, ghost);
      for (int cls = 0; cls < 3; cls++) program_admission(cls, default_reserve(cls), ShiftOpen);
      start_shared();
      ghost_fill(0, ghost, 0, IBUF_SLOTS - calc_reserve[1] - calc_reserve[2] - calc_reserve[3]);
      ghost_fill(0, ghost, 1, calc_reserve[1]);
      ghost_fill(0, ghost, 2, calc_reserve[2]);
      if (calc_free() != 0) $fatal(1, "%s: %0d shared slots still free", name, calc_free());
      ghost_packet(0, ghost, 1, CELL_BYTES);
      ghost_packet(0, ghost, 0, 64);
      if (calc_refused != 2) $fatal(1, "%s: the probes were meant to be refused", name);
      class3_burst(0, calc_reserve[3] / 4);
      expect_admission(0);
    end

    "admit_dynamic_limit": begin
      // Class 0 is admitted at a use it is refused at once class 1 has taken more shared slots.
      // The VOQ limits are lifted so that only the class limit decides.
      int packet_cells = 16;
      int level = IBUF_SLOTS * 5 / 16;
      env.ghost_node = ghost;
      add_ghost(0, ghost);
      program_admission(0, default_reserve(0), ShiftOpen & 'hF00 | ShiftReset & 'hF);
      program_admission(1, default_reserve(1), ShiftOpen);
      start_shared();
      ghost_fill(0, ghost, 0, calc_reserve[0] + level);
      ghost_packet(0, ghost, 0, packet_cells * CELL_BYTES);
      if (calc_refused != 0)
        $fatal(1, "%s: class 0 was meant to be admitted at use %0d", name, level);
      $display("%s: class 0 admitted at use %0d with %0d shared slots free", name, level,
               calc_free());
      ghost_fill(0, ghost, 1,
                 calc_reserve[1] + (IBUF_SLOTS - calc_reserve[0] - calc_reserve[1] -
                 calc_reserve[2] - calc_reserve[3] - calc_use(
                 0)) * 15 / 16);
      $display("%s: class 1 holds %0d slots, %0d shared slots free", name, calc_occupancy[1],
               calc_free());
      ghost_packet(0, ghost, 0, packet_cells * CELL_BYTES);
      if (calc_refused != 1)
        $fatal(
            1,
            "%s: class 0 at use %0d was meant to be refused with %0d shared slots free",
            name,
            calc_use(
                0
            ),
            calc_free()
        );
      expect_admission(0);
    end

    "admit_voq_limit": begin
      // One hot destination: its VOQ stops at twice the free shared count, while a packet of
      // the same class to the healthy peer is still admitted
      int packets = 0;
      lfa_packet other_packet;
      env.ghost_node = ghost;
      add_ghost(0, ghost);
      start_shared();
      while (calc_refused == 0) begin
        ghost_packet(0, ghost, 0, 16 * CELL_BYTES);
        packets++;
        if (packets > IBUF_SLOTS / 16) $fatal(1, "%s: the hot VOQ never stopped", name);
      end
      $display("%s: hot VOQ stopped at %0d cells, class 0 use %0d, %0d shared slots free", name,
               calc_voq[ghost*NUM_CLASSES], calc_use(0), calc_free());
      other_packet = env.packet_to(0, 0, 16 * CELL_BYTES);
      env.ingress[0].push(other_packet);
      wait_idle(0);
      wait_packets(env.other(0), 0, 1, 20_000);
      if (!other_packet.delivered)
        $fatal(1, "%s: the class-0 packet to the healthy peer was not delivered whole", name);
      wait_cycles(NUM_VOQ + 64);
      ghost_packet(0, ghost, 0, 16 * CELL_BYTES);
      if (calc_refused != 2) $fatal(1, "%s: the hot VOQ was meant to stay refused", name);
      expect_admission(0);
    end

    "admit_headroom": begin
      // Maximum-size packets of class 0: a packet admitted below the class limit is ended where
      // its use reaches the limit plus the headroom, and the next one is refused
      env.ghost_node = ghost;
      add_ghost(0, ghost);
      program_admission(0, default_reserve(0), ShiftOpen & 'hF00 | ShiftReset & 'hF);
      start_shared();
      while (calc_refused == 0) begin
        ghost_packet(0, ghost, 0, MAX_PKT_BYTES);
        if (calc_occupancy[0] > IBUF_SLOTS) $fatal(1, "%s: class 0 never stopped", name);
      end
      $display("%s: class 0 stopped at use %0d with %0d shared slots free, %0d packets ended",
               name, calc_use(0), calc_free(), calc_aborted);
      if (calc_aborted != 1) $fatal(1, "%s: one packet was meant to be ended", name);
      expect_admission(0);
    end

    "admit_flush_reserve": begin
      // A flushed VOQ takes class 0 below its reserve while class 1 holds every shared slot. The
      // freed slots must not let class 0 eat into the class-3 reserve.
      longint unsigned mask;
      env.ghost_node = ghost;
      add_ghost(0, ghost);
      add_ghost(0, second_ghost);
      env.more_ghosts.push_back(second_ghost);
      program_admission(1, default_reserve(1), ShiftOpen);
      start_shared();
      ghost_fill(0, ghost, 0, calc_reserve[0] * 5 / 8);
      ghost_fill(0, second_ghost, 1,
                 IBUF_SLOTS - calc_reserve[0] - calc_reserve[2] - calc_reserve[3]);
      ghost_fill(0, second_ghost, 2, calc_reserve[2]);
      if (calc_free() != 0) $fatal(1, "%s: %0d shared slots still free", name, calc_free());

      // Flush, then one-beat class-0 packets and the class-3 burst straight after
      mask = env.peer_mask(0) & ~(longint'(1) << ghost);
      env.apb[0].write(RegPeerMaskLo, int'(mask[31:0]));
      m_peer_disabled(0, ghost);
      calc_occupancy[0] = 0;
      for (int count = 0; count < calc_reserve[0]; count++) env.send(0, 0, 20);
      class3_burst(0, calc_reserve[3] / 4);
      ghost_packet(0, second_ghost, 1, CELL_BYTES);
      if (calc_refused != 1) $fatal(1, "%s: the class-1 probe was meant to be refused", name);
      expect_admission(0);
    end

    "admit_reserve_raise": begin
      // RESERVE[0] is raised while class 1 holds every shared slot. The raise must wait for free
      // shared slots, so class 0 still stops at its old reserve and class 3 keeps its own.
      env.ghost_node = ghost;
      add_ghost(0, ghost);
      program_admission(1, default_reserve(1), ShiftOpen);
      start_shared();
      ghost_fill(0, ghost, 0, calc_reserve[0] / 4);
      ghost_fill(0, ghost, 1, IBUF_SLOTS - calc_reserve[0] - calc_reserve[2] - calc_reserve[3]);
      if (calc_free() != 0) $fatal(1, "%s: %0d shared slots still free", name, calc_free());
      for (int count = 0; count < calc_reserve[3] / 2; count++) env.send(0, 3, 200);
      env.apb[0].write(REG_RESERVE0, calc_reserve[0] * 3);
      wait_idle(0);
      ghost_packet(0, ghost, 0, calc_reserve[0] * CELL_BYTES);
      if (calc_aborted != 1) $fatal(1, "%s: class 0 was meant to stop at its old reserve", name);
      class3_burst(0, calc_reserve[3] / 4);
      expect_admission(0);
    end

    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
