// Link reset and link timers, and egress timing of class 3 and of small cells, included in lfa_test

// A period of 1 makes a link-local cell due at every cell boundary. We allow this many cycles
// between two starts, for the other link-local cells that share the boundaries.
localparam int TimerGapBound = 16;

// A cell may leave this many cycles later than on an idle port before an idle egress cycle
// counts against it
localparam int EgressSlack = 2;

string link_errors[$];

function automatic void link_error(string text);
  $display("ERROR: %s", text);
  link_errors.push_back(text);
endfunction

// Link-local cells of one type that an adapter started on a link in [from, to), and the longest
// stretch of the window without one
function automatic int link_cells(int port, int link, int ctype, longint from, longint to,
                                  output longint gap);
  int count = 0;
  longint last = from;
  gap = 0;
  foreach (env.fabric.link_log_cycle[port][link][index]) begin
    longint at = env.fabric.link_log_cycle[port][link][index];
    if (at < from || at >= to || env.fabric.link_log_type[port][link][index] != ctype) continue;
    count++;
    if (at - last > gap) gap = at - last;
    last = at;
  end
  if (to - last > gap) gap = to - last;
  return count;
endfunction

// Cycle in which the last word of a data cell of a flow reached the destination adapter
function automatic longint arrival_of(int dest, int source, int cls, int seq);
  foreach (env.fabric.arrival_cycle[dest][index])
  if (env.fabric.arrival_source[dest][index] == source &&
      env.fabric.arrival_class[dest][index] == cls && env.fabric.arrival_seq[dest][index] == seq)
    return env.fabric.arrival_cycle[dest][index];
  return -1;
endfunction

// First and last beat cycles at one egress of the packets of one source and class, in order
function automatic void packet_spans(int dest, int source, int cls, output longint first[$],
                                     output longint last[$]);
  lfa_egress_sink sink = env.egress[dest];
  first.delete();
  last.delete();
  foreach (sink.beat_log_cycle[index])
  if (sink.beat_log_class[index] == cls && sink.beat_log_source[index] == env.node[source]) begin
    if (sink.beat_log_first[index]) begin
      first.push_back(sink.beat_log_cycle[index]);
      last.push_back(sink.beat_log_cycle[index]);
    end else begin
      last[last.size()-1] = sink.beat_log_cycle[index];
    end
  end
endfunction

// First-beat cycles at one egress of the packets of one source and class, in delivery order
function automatic void first_beats(int dest, int source, int cls, output longint cycles[$]);
  longint last[$];
  packet_spans(dest, source, cls, cycles, last);
endfunction

// Both adapters joined link by link. Adapter 0 is reset for four cycles while it sends full data
// cells on some links, link-up staying high at both ends.
task automatic link_reset_cell();
  int init_timeout = 1024;
  int all_up = (1 << NUM_LINKS) - 1;
  int status[PORTS];
  int lost[PORTS];
  int cut[PORTS];
  int value;
  int cut_links[$];
  bit ready;
  longint start;
  longint deadline;
  lfa_packet fresh[$];

  env.strict = 1'b0;
  env.guard_time = 1200;
  env.knobs.class_switch_pct = 20;
  env.fabric.direct = 1'b1;
  all_links();
  env.start();

  // Both adapters left reset together, so the far end took every fill between cells
  for (int port = 0; port < PORTS; port++) begin
    int counters[3] = '{CNT_HDR_FAIL, CNT_HUNT_WORD, CNT_CRC_FAIL};
    foreach (counters[index]) begin
      read_counter(port, counters[index], value);
      if (value != 0)
        $fatal(
            1,
            "%s: node %0d counter %0d is %0d after a clean start",
            name,
            env.node[port],
            counters[index],
            value
        );
    end
    env.apb[port].read(REG_INT_STATUS, value);
    if (value[0])
      $fatal(1, "%s: node %0d INT_STATUS.DROP set after a clean start", name, env.node[port]);
  end

  for (int count = 0; count < 24; count++) begin
    env.send(0, count % NUM_CLASSES, pick_length(3000, 9000));
    env.send(1, count % NUM_CLASSES, pick_length(3000, 9000));
  end

  // Reset a few words into full data cells on two links
  start = env.cycle;
  do begin
    @(negedge env.apb_vif[0].clk);
    cut_links.delete();
    for (int link = 0; link < NUM_LINKS; link++)
    if (env.fabric.tx_type[0][link] == CT_DATA && env.fabric.tx_length[0][link] == FullCellWords &&
        env.fabric.tx_position[0][link] inside {[3 : 8]})
      cut_links.push_back(link);
    if (env.cycle - start > 20_000)
      $fatal(1, "%s: node %0d never sent full cells on two links at once", name, env.node[0]);
  end while (cut_links.size() < 2);
  $display("%s: reset at cycle %0d, %0d and %0d words into full cells on links %0d and %0d", name,
           env.cycle, env.fabric.tx_position[0][cut_links[0]],
           env.fabric.tx_position[0][cut_links[1]], cut_links[0], cut_links[1]);
  env.reset_adapter(0, 4);
  env.configure(0);

  // Every link UP at both ends within two LINK_INIT_TIMEOUTs
  deadline = env.reset_end[0] + 2 * init_timeout;
  do begin
    ready = 1'b1;
    for (int port = 0; port < PORTS; port++) begin
      env.apb[port].read(REG_LINK_STATUS, status[port]);
      ready &= status[port][15:8] == all_up;
    end
  end while (!ready && env.cycle < deadline);
  if (!ready)
    $fatal(
        1,
        "%s: %0d cycles after the reset the UP links are %02x at node %0d and %02x at node %0d, expected %02x",
        name,
        env.cycle - env.reset_end[0],
        status[0][15:8],
        env.node[0],
        status[1][15:8],
        env.node[1],
        all_up
    );
  $display("%s: every link UP at both ends %0d cycles after the reset", name,
           env.cycle - env.reset_end[0]);

  env.wait_synced();
  for (int port = 0; port < PORTS; port++) begin
    env.apb[port].expect_read(REG_TX_SYNC_LO, 1 << env.node[env.other(port)]);
    env.apb[port].expect_read(REG_RX_SYNC_LO, 1 << env.node[env.other(port)]);
  end

  // Fresh packets once the old ones have gone and both egress ports have been quiet
  start = env.cycle;
  while (!env.hosts_idle() || env.cycle - env.egress[0].last_beat_cycle < 3000 ||
         env.cycle - env.egress[1].last_beat_cycle < 3000) begin
    @(negedge env.apb_vif[0].clk);
    if (env.cycle - start > 60_000) $fatal(1, "%s: the egress ports never went quiet", name);
  end
  for (int port = 0; port < PORTS; port++) begin
    read_counter(port, CNT_LOST_CELL, lost[port]);
    read_counter(port, CNT_CUT_SHORT, cut[port]);
  end
  for (int count = 0; count < 16; count++) begin
    lfa_packet packet = env.packet_to(count % PORTS, count / 2 % NUM_CLASSES, pick_length(1, 6000));
    env.ingress[count%PORTS].push(packet);
    fresh.push_back(packet);
  end
  env.wait_drained();
  foreach (fresh[index])
    if (!fresh[index].delivered)
      $fatal(
          1,
          "%s: fresh class %0d packet of %0d bytes to node %0d was not delivered whole",
          name,
          fresh[index].cls,
          fresh[index].length,
          fresh[index].dst
      );
  for (int port = 0; port < PORTS; port++) begin
    read_counter(port, CNT_LOST_CELL, value);
    if (value != lost[port])
      $fatal(
          1,
          "%s: node %0d LOST_CELL rose by %0d with fresh packets",
          name,
          env.node[port],
          value - lost[port]
      );
    read_counter(port, CNT_CUT_SHORT, value);
    if (value != cut[port])
      $fatal(
          1,
          "%s: node %0d CUT_SHORT rose by %0d with fresh packets",
          name,
          env.node[port],
          value - cut[port]
      );
  end
endtask

// LINK_SYNC_PERIOD and LINK_INIT_TIMEOUT of 0 must act as 1, which we run first for comparison
task automatic link_timer_zero();
  int spare = NUM_LINKS - 1;
  int values[2] = '{1, 0};
  int count;
  longint gap;
  longint from;
  longint first_init;

  for (int port = 0; port < PORTS; port++)
    for (int link = 0; link < spare; link++) env.fabric.link_enable[port][link] = 1'b1;
  env.fabric.log_link = 1'b1;
  env.start();

  // LINK_SYNC on idle links, every one UP
  foreach (values[index]) begin
    env.apb[0].write(REG_LINK_SYNC_PERIOD, values[index]);
    wait_cycles(env.link_sync_period + 50);
    from = env.cycle;
    wait_cycles(400);
    for (int link = 0; link < spare; link++) begin
      count = link_cells(0, link, CT_LINK_SYNC, from, env.cycle, gap);
      $display("%s: LINK_SYNC_PERIOD %0d, link %0d: %0d LINK_SYNC in 400 cycles, longest gap %0d",
               name, values[index], link, count, gap);
      if (gap > TimerGapBound)
        link_error($sformatf(
                   "%s: LINK_SYNC_PERIOD %0d: link %0d sent %0d LINK_SYNC in 400 cycles, longest gap %0d cycles, bound %0d",
                   name,
                   values[index],
                   link,
                   count,
                   gap,
                   TimerGapBound
                   ));
    end
  end
  env.apb[0].write(REG_LINK_SYNC_PERIOD, env.link_sync_period);

  // LINK_INIT repeats on a link whose far end never answers
  env.fabric.silent[0][spare] = 1'b1;
  foreach (values[index]) begin
    env.apb[0].write(REG_LINK_INIT_TIMEOUT, values[index]);
    env.fabric.link_enable[0][spare] = 1'b1;
    from = env.cycle;

    // The first LINK_INIT follows the fill
    first_init = -1;
    while (first_init < 0 && env.cycle < from + 200) begin
      @(negedge env.apb_vif[0].clk);
      foreach (env.fabric.link_log_cycle[0][spare][entry])
      if (first_init < 0 && env.fabric.link_log_cycle[0][spare][entry] >= from &&
          env.fabric.link_log_type[0][spare][entry] == CT_LINK_INIT)
        first_init = env.fabric.link_log_cycle[0][spare][entry];
    end
    if (first_init < 0) begin
      link_error($sformatf(
                 "%s: LINK_INIT_TIMEOUT %0d: no LINK_INIT within 200 cycles of link-up",
                 name,
                 values[index]
                 ));
      first_init = from;
    end
    while (env.cycle < first_init + 400) @(negedge env.apb_vif[0].clk);
    count = link_cells(0, spare, CT_LINK_INIT, first_init, first_init + 400, gap);
    $display("%s: LINK_INIT_TIMEOUT %0d: %0d LINK_INIT in 400 cycles, longest gap %0d", name,
             values[index], count, gap);
    if (gap > TimerGapBound)
      link_error($sformatf(
                 "%s: LINK_INIT_TIMEOUT %0d: link %0d sent %0d LINK_INIT in 400 cycles with no answer, longest gap %0d cycles, bound %0d",
                 name,
                 values[index],
                 spare,
                 count,
                 gap,
                 TimerGapBound
                 ));
    env.fabric.link_enable[0][spare] = 1'b0;
    wait_cycles(40);
  end
  env.fabric.silent[0][spare] = 1'b0;
  env.apb[0].write(REG_LINK_INIT_TIMEOUT, 1024);

  // The links still carry traffic
  random_traffic(40, 1, 3000);
  env.wait_drained();
  if (link_errors.size() != 0) $fatal(1, "%s", link_errors[0]);
endtask

// Class 3 one-cell packets from a third peer while two peers keep the egress of the fourth
// adapter loaded with 64 KB packets of classes 0 to 2
task automatic egress_c3_wait();
  int dest = 3;
  int commander = 2;
  int commands = 12;
  int probes = commands;
  int lengths[$];
  longint idle[$];
  int bound = BEATS_PER_CELL - 1 + 4;
  int base;
  int worst = 0;
  int worst_index = -1;
  longint idle_low = -1;
  longint idle_high = 0;
  longint window_start;
  longint window_end;
  longint lower_beats = 0;
  longint arrived;
  longint first[$];
  lfa_egress_sink sink = env.egress[dest];

  if (PORTS < 4) $fatal(1, "%s needs four adapters", name);
  all_links();
  env.fabric.log_cells = 1'b1;
  sink.log_beats = 1'b1;
  env.start();
  base = m_flow_next_seq(commander, dest, 3);

  // Idle reference, from the last link word of a cell to its first egress beat, one probe of
  // the length of each command, because the idle latency grows with the cell's beats
  for (int count = 0; count < commands; count++) lengths.push_back(pick_length(20, 256));
  for (int count = 0; count < probes; count++) begin
    env.send_to(commander, dest, 3, lengths[count]);
    wait_cycles(400);
  end
  wait_packets(dest, 3, probes, 5000);
  first_beats(dest, commander, 3, first);
  for (int index = 0; index < probes; index++) begin
    longint latency;
    arrived = arrival_of(dest, commander, 3, (base + index) % 65536);
    if (arrived < 0) $fatal(1, "%s: probe %0d never reached node %0d", name, index, env.node[dest]);
    latency = first[index] - arrived;
    idle.push_back(latency);
    if (idle_low < 0 || latency < idle_low) idle_low = latency;
    if (latency > idle_high) idle_high = latency;
  end
  $display("%s: idle latency from the last link word to the first egress beat %0d to %0d cycles",
           name, idle_low, idle_high);

  // Lower load well past the last command
  for (int count = 0; count < BEAT_BYTES / 8; count++)
    for (int peer = 0; peer < 2; peer++) env.send_to(peer, dest, (count + peer) % 3, MAX_PKT_BYTES);
  wait_cycles(2500);
  window_start = env.cycle;
  for (int count = 0; count < commands; count++) begin
    env.send_to(commander, dest, 3, lengths[count]);
    wait_cycles(400 + $urandom_range(300));
  end
  wait_packets(dest, 3, probes + commands, 5000);
  window_end = sink.class_last_cycle[3];

  // Lower beats between the idle-port time of each command and its first beat
  first_beats(dest, commander, 3, first);
  arrived = 0;
  for (int index = probes; index < probes + commands; index++) begin
    longint idle_time;
    longint reached = arrival_of(dest, commander, 3, (base + index) % 65536);
    int lower = 0;
    if (reached < 0)
      $fatal(1, "%s: command %0d never reached node %0d", name, index - probes, env.node[dest]);
    if (reached > arrived) arrived = reached;
    idle_time = arrived + idle[index-probes];
    foreach (sink.beat_log_cycle[entry])
    if (sink.beat_log_class[entry] != 3 && sink.beat_log_cycle[entry] >= idle_time &&
        sink.beat_log_cycle[entry] < first[index])
      lower++;
    if (lower > worst) begin
      worst = lower;
      worst_index = index - probes;
    end
  end
  foreach (sink.beat_log_cycle[entry])
    if (sink.beat_log_class[entry] != 3 && sink.beat_log_cycle[entry] >= window_start &&
      sink.beat_log_cycle[entry] <= window_end)
      lower_beats++;
  $display(
      "%s: at most %0d lower beats left between the idle-port time of a command and its first beat (command %0d), bound %0d, lower classes on %.1f%% of egress cycles",
      name, worst, worst_index, bound,
      100.0 * real'(lower_beats) / real'(window_end - window_start + 1));

  // Commands that met an idle egress would prove nothing
  if (2 * lower_beats < window_end - window_start)
    $fatal(
        1,
        "%s: the lower classes took only %0d of %0d egress cycles",
        name,
        lower_beats,
        window_end - window_start + 1
    );
  if (worst > bound)
    env.missed_target($sformatf(
                      "%s: class 3 command %0d waited behind %0d lower beats after its idle-port time, bound %0d",
                      name,
                      worst_index,
                      worst,
                      bound
                      ));
endtask

// One peer sends one-cell packets of one class at host rate, first 64 bytes and then 65
task automatic egress_small_cells();
  int packets = 2000;
  int sizes[2] = '{64, 65};
  int probes = 5;
  int cls = 0;
  int base;
  int delivered;
  longint idle_latency = 0;
  longint arrived;
  longint first[$];
  longint last[$];
  lfa_egress_sink sink = env.egress[1];

  all_links();
  env.fabric.log_cells = 1'b1;
  sink.log_beats = 1'b1;
  env.start();
  base = m_flow_next_seq(0, 1, cls);

  // Idle reference
  for (int count = 0; count < probes; count++) begin
    env.send(0, cls, 64);
    wait_cycles(300);
  end
  wait_packets(1, cls, probes, 5000);
  packet_spans(1, 0, cls, first, last);
  for (int index = 0; index < probes; index++) begin
    arrived = arrival_of(1, 0, cls, (base + index) % 65536);
    if (arrived < 0) $fatal(1, "%s: probe %0d never reached node %0d", name, index, env.node[1]);
    if (first[index] - arrived > idle_latency) idle_latency = first[index] - arrived;
  end
  $display("%s: idle latency from the last link word to the first egress beat %0d cycles", name,
           idle_latency);
  delivered = probes;

  foreach (sizes[step]) begin
    int beats_per_packet = (sizes[step] + BEAT_BYTES - 1) / BEAT_BYTES;
    int arrived_packets;
    int from;
    int to;
    longint quiet_since;
    longint window_start;
    longint window_end;
    longint beats = 0;
    longint stalls = 0;
    longint idle_cycles = 0;
    real share;
    real ingress_share;
    lfa_packet opening;
    lfa_packet closing;
    for (int count = 0; count < packets; count++) begin
      lfa_packet packet = env.packet_to(0, cls, sizes[step]);
      env.ingress[0].push(packet);
      if (count == 0) opening = packet;
      closing = packet;
    end

    // Packets refused at admission never get a sequence number, so delivery order still follows
    // the sequence numbers
    wait_idle(0);
    quiet_since = env.cycle;
    while (m_pending_cells() != 0 || env.cycle - sink.last_beat_cycle < 500) begin
      @(negedge env.apb_vif[0].clk);
      if (env.cycle - quiet_since > 20_000)
        $fatal(1, "%s: %0d-byte cells still in flight", name, sizes[step]);
    end
    packet_spans(1, 0, cls, first, last);
    arrived_packets = first.size() - delivered;
    from = delivered + arrived_packets / 10;
    to = delivered + arrived_packets - arrived_packets / 10;
    if (arrived_packets < packets / 2)
      $fatal(
          1,
          "%s: only %0d of %0d %0d-byte packets arrived",
          name,
          arrived_packets,
          packets,
          sizes[step]
      );

    // Line share in the middle of the stream, away from the credit start and the tail
    window_start = first[from];
    window_end   = first[to];
    foreach (sink.beat_log_cycle[entry])
    if (sink.beat_log_cycle[entry] >= window_start && sink.beat_log_cycle[entry] < window_end)
      beats++;
    share = real'(beats) / real'(window_end - window_start);
    ingress_share = real'(beats_per_packet * packets) /
        real'(closing.done_cycle - opening.first_cycle + 1);

    // Idle egress cycles while the next cell in order was inside the adapter. Each packet is one
    // cell, so the next cell is the rest of the open packet or the next packet.
    for (int index = from; index < to; index++) begin
      longint due;
      arrived = arrival_of(1, 0, cls, (base + index) % 65536);
      if (arrived < 0) $fatal(1, "%s: cell %0d never reached node %0d", name, index, env.node[1]);
      due = arrived + idle_latency + EgressSlack;
      if (last[index-1] + 1 > due) due = last[index-1] + 1;
      if (first[index] > due) stalls += first[index] - due;
      stalls += last[index] - first[index] + 1 - beats_per_packet;
      idle_cycles += last[index] - last[index-1] - beats_per_packet;
    end
    $display(
        "%s: %0d-byte packets: %0d of %0d delivered, %.1f%% of egress cycles carried a beat over %0d cycles, %0d idle cycles, %0d of them with the next cell inside the adapter, ingress %.1f%%",
        name, sizes[step], arrived_packets, packets, 100.0 * share, window_end - window_start,
        idle_cycles, stalls, 100.0 * ingress_share);
    if (share < 0.97)
      env.missed_target($sformatf(
                        "%s: %0d-byte packets: %.1f%% of egress cycles carried a beat, target 97%%",
                        name,
                        sizes[step],
                        100.0 * share
                        ));
    if (stalls != 0)
      env.missed_target($sformatf(
                        "%s: %0d-byte packets: the egress idled %0d cycles while the next cell in order was inside the adapter",
                        name,
                        sizes[step],
                        stalls
                        ));
    delivered += arrived_packets;
  end
  if (link_errors.size() != 0) $fatal(1, "%s", link_errors[0]);
endtask

task automatic run_link();
  case (name)
    "link_reset_cell": link_reset_cell();
    "link_timer_zero": link_timer_zero();
    "egress_c3_wait": egress_c3_wait();
    "egress_small_cells": egress_small_cells();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
