// Two adapters, the switch model, host drivers and the model checks

class lfa_env;
  lfa_tb_knobs knobs;
  virtual lfa_host_if host_vif[PORTS];
  virtual lfa_apb_if apb_vif[PORTS];
  lfa_apb_driver apb[PORTS];
  lfa_ingress_driver ingress[PORTS];
  lfa_ingress_monitor ingress_monitor[PORTS];
  lfa_egress_sink egress[PORTS];
  lfa_switch fabric;

  int node[PORTS] = '{3, 12};
  bit in_reset[PORTS];
  bit enabled[PORTS];
  longint reset_end[PORTS];
  longint cycle;
  longint last_progress;
  longint progress_mark;
  longint max_cycles = 2_000_000;
  int watchdog_cycles = 30_000;
  // Admission drops are legal whenever a class backs up, so a run ends when it goes quiet and the
  // packets never sent must then match ADMIT_DROP exactly.
  bit allow_missing = 1'b1;
  int sync_timeout = 40_000;
  longint hung_since;
  bit strict = 1'b1;

  // Register values the tests program before enable
  int resync_period = 256;
  int guard_time = 1024;
  int drain_time = 64;
  int link_sync_period = 256;
  int link_alloc = 32;
  int extra_addr[$];
  int extra_data[$];
  longint unsigned extra_peers[PORTS];
  int ghost_node = -1;

  // Whole packets matched at egress, and their latency from the last ingress beat
  longint matched[PORTS];
  longint latencies[PORTS][NUM_CLASSES][$];

  function new(virtual lfa_host_if host0, virtual lfa_host_if host1, virtual lfa_apb_if apb0,
               virtual lfa_apb_if apb1, virtual lfa_link_if link0, virtual lfa_link_if link1);
    knobs = new;
    host_vif[0] = host0;
    host_vif[1] = host1;
    apb_vif[0] = apb0;
    apb_vif[1] = apb1;
    fabric = new(link0, link1, knobs);
    for (int port = 0; port < PORTS; port++) begin
      apb[port] = new(apb_vif[port]);
      ingress[port] = new(host_vif[port], knobs);
      ingress_monitor[port] = new(host_vif[port], port);
      egress[port] = new(host_vif[port], knobs, port);
    end
  endfunction

  function int other(int port);
    return 1 - port;
  endfunction

  function longint progress();
    return ingress[0].beats_accepted + ingress[1].beats_accepted + egress[0].beats + egress[1].beats +
        fabric.e2e_words;
  endfunction

  function bit busy();
    if (!ingress[0].idle() || !ingress[1].idle()) return 1'b1;
    if (m_pending_cells() != 0) return 1'b1;
    return !allow_missing && m_pending_packets() != 0;
  endfunction

  // One cycle: drive after the falling edge, sample just before the rising edge
  task run_clock();
    forever begin
      @(negedge apb_vif[0].clk);
      cycle++;
      m_set_cycle(cycle);
      fabric.drive(cycle);
      for (int port = 0; port < PORTS; port++) begin
        ingress[port].drive();
        egress[port].drive();
      end
      #4;
      fabric.sample(cycle);
      for (int port = 0; port < PORTS; port++) begin
        ingress_monitor[port].sample(in_reset[port]);
        ingress[port].sample(cycle);
        egress[port].sample(cycle, in_reset[port]);
        if (egress[port].packet_done) match_packet(port);
        port_checks(port);
      end

      // Watchdog
      if (progress() != progress_mark) begin
        progress_mark = progress();
        last_progress = cycle;
      end else if (hung_since == 0 && cycle - last_progress > watchdog_cycles && cycle % 64 == 0 && busy()) begin
        // The test thread reads the counters for the report and then fails the run
        m_dump();
        $display("watchdog: no progress for %0d cycles (pending packets %0d, cells %0d)",
                 watchdog_cycles, m_pending_packets(), m_pending_cells());
        hung_since = cycle;
      end
      if (hung_since != 0 && cycle - hung_since > 20_000) $fatal(1, "watchdog: no progress");
      if (cycle > max_cycles) $fatal(1, "cycle limit %0d reached", max_cycles);
    end
  endtask

  // Ready rules outside reset: tready high while enabled, rx_ready high once initialised
  function void port_checks(int port);
    if (in_reset[port]) return;
    if (enabled[port] && host_vif[port].in_tready !== 1'b1)
      $fatal(1, "ingress %0d: tready low while enabled", port);
    if (cycle > reset_end[port] + 520)
      for (int link = 0; link < NUM_LINKS; link++)
      if (fabric.link_enable[port][link] && fabric.vif[port].rx_ready[link] !== 1'b1)
        $fatal(1, "link %0d.%0d: rx_ready low after initialisation", port, link);
  endfunction

  // An egress packet must be one host packet, whole or (cut short) a prefix of it
  function void match_packet(int port);
    lfa_egress_sink sink = egress[port];
    int source = other(port);
    int cls = sink.done_class;
    int length = sink.done_bytes.size();
    int found = -1;
    if (length == 0) return;
    foreach (ingress[source].accepted[cls][index]) begin
      lfa_packet packet = ingress[source].accepted[cls][index];
      bit same = 1'b1;
      if (packet.length < length || (!sink.done_cut && packet.length != length)) continue;
      for (int offset = 0; offset < length && same; offset++)
      same = packet.data[offset] == sink.done_bytes[offset];
      if (same) begin
        found = index;
        break;
      end
    end
    if (found < 0)
      $fatal(
          1,
          "egress %0d: class %0d packet of %0d bytes (cut_short %0d) is no host packet or prefix of one",
          port,
          cls,
          length,
          sink.done_cut
      );
    if (!sink.done_cut) ingress[source].accepted[cls][found].delivered = 1'b1;
    if (!sink.done_cut)
      latencies[port][cls].push_back(
          sink.last_beat_cycle - ingress[source].accepted[cls][found].done_cycle + 1);
    matched[port]++;
    for (int index = 0; index <= found; index++) void'(ingress[source].accepted[cls].pop_front());
  endfunction

  function longint percentile(int port, int cls, int percent);
    longint sorted[$] = latencies[port][cls];
    int rank;
    if (sorted.size() == 0) return -1;
    sorted.sort();
    rank = (sorted.size() * percent + 99) / 100 - 1;
    if (rank < 0) rank = 0;
    return sorted[rank];
  endfunction

  task reset_adapter(int port, int cycles = 16);
    @(negedge apb_vif[port].clk);
    apb_vif[port].rst_n = 1'b0;
    in_reset[port] = 1'b1;
    enabled[port] = 1'b0;
    fabric.in_reset[port] = 1'b1;
    apb[port].wait_allowed = 1;
    m_adapter_reset(port);
    fabric.adapter_reset(port);
    ingress[port].clear();
    apb[port].idle();
    repeat (cycles) @(negedge apb_vif[port].clk);
    apb_vif[port].rst_n = 1'b1;
    in_reset[port] = 1'b0;
    reset_end[port] = cycle;
    fabric.in_reset[port] = 1'b0;
  endtask

  task configure(int port, bit enable = 1'b1);
    longint unsigned mask = (longint'(1) << node[other(port)]) | extra_peers[port];
    apb[port].write(REG_NODE_ID, node[port]);
    apb[port].write(REG_PEER_MASK_LO, int'(mask[31:0]));
    apb[port].write(REG_PEER_MASK_HI, int'(mask[63:32]));
    apb[port].write(REG_RESYNC_PERIOD, resync_period);
    apb[port].write(REG_GUARD_TIME, guard_time);
    apb[port].write(REG_DRAIN_TIME, drain_time);
    apb[port].write(REG_LINK_SYNC_PERIOD, link_sync_period);
    apb[port].write(REG_LINK_ALLOC, {4{8'(link_alloc)}});
    foreach (extra_addr[index]) apb[port].write(extra_addr[index], extra_data[index]);
    for (int cls = 0; cls < NUM_CLASSES; cls++) m_set_alloc(port, cls, link_alloc);
    m_set_guard(port, guard_time);
    m_config(port, node[port], longint'(mask), int'(enable));
    if (enable) begin
      apb[port].write(REG_CTRL, 1);
      enabled[port] = 1'b1;
    end
  endtask

  task start();
    // Random initial values may leave rst_n already low, and then the asynchronous reset sees no
    // edge before the first clock. Drive it high and then low so the reset asserts at once.
    for (int port = 0; port < PORTS; port++) apb_vif[port].rst_n = 1'b1;
    #1;
    m_init(int'(NUM_LINKS == 4), int'(strict));
    if (ghost_node >= 0) m_set_ghost(ghost_node);
    fabric.set_init_start(knobs.switch_init_start);
    for (int port = 0; port < PORTS; port++) begin
      m_config(port, node[port], longint'((longint'(1) << node[other(port)]) | extra_peers[port]),
               0);
      fabric.node_port[node[port]] = port;
      egress[port].own_node = node[port];
      egress[port].source_node = node[other(port)];
      fabric.link_enable[port][0] = 1'b1;
      apb_vif[port].rst_n = 1'b0;
      apb[port].idle();
      host_vif[port].in_tvalid = 1'b0;
      host_vif[port].in_tdata = '0;
      host_vif[port].in_tkeep = '0;
      host_vif[port].in_tlast = 1'b0;
      host_vif[port].in_tid = '0;
      host_vif[port].in_tdest = '0;
      host_vif[port].in_tuser = '0;
      host_vif[port].out_tready = 1'b0;
      in_reset[port] = 1'b1;
      fabric.in_reset[port] = 1'b1;
    end
    fork
      run_clock();
    join_none
    fork
      reset_adapter(0);
      reset_adapter(1);
    join
    fork
      configure(0);
      configure(1);
    join
    wait_synced();
  endtask

  // Both directions finish the restart handshake before traffic starts
  task wait_synced();
    longint limit = cycle + sync_timeout;
    while (m_all_synced() == 0) begin
      repeat (16) @(negedge apb_vif[0].clk);
      if (cycle > limit) begin
        m_dump();
        $fatal(1, "restart: the adapters did not synchronise within %0d cycles", sync_timeout);
      end
    end
  endtask

  function lfa_packet packet_to(int port, int cls, int length);
    lfa_packet packet = new(node[other(port)], cls, length);
    return packet;
  endfunction

  function void send(int port, int cls, int length);
    ingress[port].push(packet_to(port, cls, length));
  endfunction

  task read_counters(int port, output int values[NUM_COUNTERS]);
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      if (index >= 29 && index <= 31) values[index] = 0;
      else apb[port].read(REG_COUNTER0 + 4 * index, values[index]);
    end
  endtask

  task checkpoint();
    int values[NUM_COUNTERS];
    for (int port = 0; port < PORTS; port++) begin
      if (in_reset[port]) continue;
      read_counters(port, values);
      model_check(m_check_counters(port, values, 0));
    end
  endtask

  task wait_drained(int quiet_cycles = 8192);
    longint next_checkpoint = cycle + 16384;
    forever begin
      repeat (64) @(negedge apb_vif[0].clk);
      if (hung_since != 0) begin
        int values[NUM_COUNTERS];
        for (int port = 0; port < PORTS; port++) begin
          read_counters(port, values);
          for (int index = 0; index < NUM_COUNTERS; index++)
          if (values[index] != 0)
            $display("node %0d counter %0d = %0d", node[port], index, values[index]);
        end
        $fatal(1, "watchdog: no progress for %0d cycles", watchdog_cycles);
      end
      if (cycle >= next_checkpoint) begin
        checkpoint();
        next_checkpoint = cycle + 16384;
      end
      if (!ingress[0].idle() || !ingress[1].idle() || m_pending_cells() != 0) continue;
      if (m_pending_packets() == 0) break;
      if (allow_missing && cycle - last_progress > quiet_cycles) break;
    end
  endtask

  task finish();
    int values[NUM_COUNTERS];
    wait_drained();

    // Let both ends refresh LINK_CREDIT with every cell returned
    repeat (3 * link_sync_period + 3 * knobs.switch_sync_period) @(negedge apb_vif[0].clk);
    // Packets never sent are admission drops, so settle them before the counters are compared
    for (int port = 0; port < PORTS; port++) model_check(m_final(port));
    for (int port = 0; port < PORTS; port++) begin
      model_check(m_check_link_idle(port, 0));
      read_counters(port, values);
      if (m_check_counters(port, values, 1) != 0) begin
        for (int index = 0; index < NUM_COUNTERS; index++)
        if (values[index] != 0)
          $display("node %0d counter %0d = %0d", node[port], index, values[index]);
        model_check(1);
      end
    end
    $display("cycles %0d, ingress beats %0d/%0d, egress packets %0d/%0d, peak granted chunks %0d",
             cycle, ingress[0].beats_accepted, ingress[1].beats_accepted, egress[0].packets,
             egress[1].packets, m_max_rob_chunks());
    if (apb[0].mismatches + apb[1].mismatches != 0)
      $fatal(
          1,
          "%0d register reads differed from the expected values",
          apb[0].mismatches + apb[1].mismatches
      );
    $display("TEST PASSED");
    $finish;
  endtask
endclass
