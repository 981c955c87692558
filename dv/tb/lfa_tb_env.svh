// Adapters, the switch model, host drivers and the model checks

class lfa_env;
  lfa_tb_knobs knobs;
  virtual lfa_host_if host_vif[PORTS];
  virtual lfa_apb_if apb_vif[PORTS];
  lfa_apb_driver apb[PORTS];
  lfa_ingress_driver ingress[PORTS];
  lfa_ingress_monitor ingress_monitor[PORTS];
  lfa_egress_sink egress[PORTS];
  lfa_switch fabric;

  int node[PORTS];
  bit in_reset[PORTS];
  bit enabled[PORTS];
  longint reset_end[PORTS];
  // First sampled cycle with rst_ni high, and the rst_ni value of the last sample
  longint release_cycle[PORTS];
  logic last_rst_n[PORTS];
  // CTRL.enable and PEER_MASK as the writes seen on each APB port leave them
  bit enable_register[PORTS];
  longint unsigned mask_register[PORTS];
  // Access cycle of the last APB write on each port
  longint write_cycle[PORTS];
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
  // Control messages, park handshakes, receive errors and cell fates checked at the end of the run
  bit event_counters;
  // Cells lost in the fabric are allowed, and a cell in flight for longer than this is taken as lost
  int loss_stale_cycles = 0;
  // Loss and orphan counters against the fate of every cell, in runs with loss and no restart
  bit fate_checks;

  // Register values the tests program before enable
  int resync_period = 256;
  int guard_time = 1024;
  int drain_time = 64;
  int link_sync_period = 256;
  int link_alloc = 32;
  int idle_time = 1024;
  bit settle_check;
  // First cycle of the stretch in which every credit balance has been settled, or 0
  longint settled_since;
  // Targets a test missed, printed at once and failed after the end-of-run checks
  string missed[$];
  int extra_addr[$];
  int extra_data[$];
  // PARK_CTRL written at configuration, or -1 to keep the reset value. Parking is
  // on after reset, and tests that do not measure it run with every link.
  int park_ctrl = 0;
  // Registers of one adapter alone, written after the common ones
  int port_addr[PORTS][$];
  int port_data[PORTS][$];
  longint unsigned extra_peers[PORTS];
  int ghost_node = -1;
  int more_ghosts[$];

  // Whole packets matched at egress, and their latency from the last ingress beat
  longint matched[PORTS];
  longint delivered_from[PORTS];
  longint latencies[PORTS][NUM_CLASSES][$];
  longint first_beat_latencies[PORTS][NUM_CLASSES][$];

  function new();
    int nodes[4] = '{3, 12, 5, 9};
    knobs  = new;
    fabric = new(knobs);
    for (int port = 0; port < PORTS; port++) node[port] = nodes[port];
  endfunction

  function void attach(int port, virtual lfa_host_if host, virtual lfa_apb_if apb_bus,
                       virtual lfa_link_if link);
    host_vif[port] = host;
    apb_vif[port] = apb_bus;
    fabric.vif[port] = link;
    apb[port] = new(apb_bus);
    ingress[port] = new(host, knobs);
    ingress_monitor[port] = new(host, port);
    egress[port] = new(host, knobs, port);
  endfunction

  // The default peer of a port, the next one round the ring
  function int other(int port);
    return (port + 1) % PORTS;
  endfunction

  function int port_of(int node_id);
    for (int port = 0; port < PORTS; port++) if (node[port] == node_id) return port;
    return -1;
  endfunction

  function longint unsigned peer_mask(int port);
    longint unsigned mask = extra_peers[port];
    for (int peer = 0; peer < PORTS; peer++) if (peer != port) mask |= longint'(1) << node[peer];
    return mask;
  endfunction

  function longint progress();
    longint total = fabric.e2e_words;
    for (int port = 0; port < PORTS; port++)
    total += ingress[port].beats_accepted + egress[port].beats;
    return total;
  endfunction

  function bit busy();
    for (int port = 0; port < PORTS; port++) if (!ingress[port].idle()) return 1'b1;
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
        if (apb_vif[port].rst_n === 1'b1 && last_rst_n[port] !== 1'b1) release_cycle[port] = cycle;
        if (apb_vif[port].rst_n === 1'b1 && apb_vif[port].psel && apb_vif[port].penable &&
            apb_vif[port].pready && apb_vif[port].pwrite && apb_vif[port].pstrb[0] &&
            apb_vif[port].paddr == REG_NODE_ID)
          m_node_written(port, apb_vif[port].pwdata);
        watch_disable(port);
        last_rst_n[port] = apb_vif[port].rst_n;
        ingress_monitor[port].sample(in_reset[port]);
        ingress[port].sample(cycle);
        egress[port].sample(cycle, in_reset[port]);
        if (egress[port].packet_done) match_packet(port);
        port_checks(port);
      end

      if (loss_stale_cycles != 0 && cycle % 128 == 0) model_check(m_resolve_gaps());
      if (settle_check) begin
        bit settled = 1'b1;
        for (int port = 0; port < PORTS; port++) if (m_check_settled(port) != 0) settled = 1'b0;
        if (!settled) settled_since = 0;
        else if (settled_since == 0) settled_since = cycle;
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

  // A write that clears CTRL.enable, or a PEER_MASK bit while the block is enabled, starts the
  // model's quiet for the peers it disables in its access cycle
  function void watch_disable(int port);
    longint unsigned mask = mask_register[port];
    longint unsigned peers = NUM_NODES >= 64 ? '1 : (longint'(1) << NUM_NODES) - 1;
    if (apb_vif[port].rst_n !== 1'b1) begin
      enable_register[port] = 1'b0;
      mask_register[port]   = '0;
      return;
    end
    if (!(apb_vif[port].psel && apb_vif[port].penable && apb_vif[port].pready &&
          apb_vif[port].pwrite))
      return;
    write_cycle[port] = cycle;
    if (apb_vif[port].paddr == REG_PEER_MASK_LO || apb_vif[port].paddr == REG_PEER_MASK_HI) begin
      int shift = apb_vif[port].paddr == REG_PEER_MASK_HI ? 32 : 0;
      for (int lane = 0; lane < 4; lane++)
      if (apb_vif[port].pstrb[lane]) mask[shift+8*lane+:8] = apb_vif[port].pwdata[8*lane+:8];
      mask &= peers;
      if (enable_register[port])
        for (int peer = 0; peer < NUM_NODES; peer++)
        if (mask_register[port][peer] && !mask[peer]) m_quiet(port, peer, cycle);
      mask_register[port] = mask;
    end
    if (apb_vif[port].paddr == REG_CTRL && apb_vif[port].pstrb[0]) begin
      if (enable_register[port] && !apb_vif[port].pwdata[0])
        for (int peer = 0; peer < NUM_NODES; peer++)
        if (mask_register[port][peer]) m_quiet(port, peer, cycle);
      enable_register[port] = apb_vif[port].pwdata[0];
    end
  endfunction

  // The block stays in reset for two edges after rst_ni rises, and no port moves a transfer then
  function bit held_in_reset(int port);
    return apb_vif[port].rst_n !== 1'b1 || cycle - release_cycle[port] < 2;
  endfunction

  // Ready rules: nothing moves in reset, pready always high outside it, tready high while enabled,
  // rx_ready high once initialised
  function void port_checks(int port);
    if (held_in_reset(port)) begin
      if (host_vif[port].in_tready !== 1'b0) $fatal(1, "ingress %0d: tready high in reset", port);
      if (host_vif[port].out_tvalid !== 1'b0) $fatal(1, "egress %0d: tvalid high in reset", port);
      if (apb_vif[port].pready !== 1'b0) $fatal(1, "apb %0d: pready high in reset", port);
      for (int link = 0; link < NUM_LINKS; link++)
      if (fabric.vif[port].tx_valid[link] !== 1'b0 || fabric.vif[port].rx_ready[link] !== 1'b0)
        $fatal(1, "link %0d.%0d: tx_valid or rx_ready high in reset", port, link);
      return;
    end
    if (apb_vif[port].pready !== 1'b1) $fatal(1, "apb %0d: pready low outside reset", port);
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
    int source = port_of(sink.done_source);
    int cls = sink.done_class;
    int length = sink.done_bytes.size();
    int found = -1;
    if (length == 0) return;
    if (source < 0) $fatal(1, "egress %0d: packet from unknown node %0d", port, sink.done_source);
    foreach (ingress[source].accepted[cls][index]) begin
      lfa_packet packet = ingress[source].accepted[cls][index];
      bit same = 1'b1;
      if (packet.dst != node[port]) continue;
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
    if (sink.done_cut) begin
      ingress[source].accepted[cls][found].cut = 1'b1;
      ingress[source].accepted[cls][found].cut_length = length;
    end
    if (!sink.done_cut) delivered_from[source] += length;
    if (!sink.done_cut) begin
      latencies[port][cls].push_back(
          sink.last_beat_cycle - ingress[source].accepted[cls][found].done_cycle + 1);
      first_beat_latencies[port][cls].push_back(
          sink.last_beat_cycle - ingress[source].accepted[cls][found].first_cycle + 1);
    end
    matched[port]++;
    for (int index = found; index >= 0; index--)
    if (ingress[source].accepted[cls][index].dst == node[port])
      ingress[source].accepted[cls].delete(index);
  endfunction

  function longint percentile(int port, int cls, int percent, bit from_first = 1'b0);
    longint sorted[$] = from_first ? first_beat_latencies[port][cls] : latencies[port][cls];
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
    longint unsigned mask = peer_mask(port);
    apb[port].write(REG_NODE_ID, node[port]);
    apb[port].write(REG_PEER_MASK_LO, int'(mask[31:0]));
    apb[port].write(REG_PEER_MASK_HI, int'(mask[63:32]));
    apb[port].write(REG_RESYNC_PERIOD, resync_period);
    apb[port].write(REG_GUARD_TIME, guard_time);
    apb[port].write(REG_DRAIN_TIME, drain_time);
    apb[port].write(REG_LINK_SYNC_PERIOD, link_sync_period);
    apb[port].write(REG_LINK_ALLOC, {4{8'(link_alloc)}});
    if (park_ctrl >= 0) apb[port].write(REG_PARK_CTRL, park_ctrl);
    foreach (extra_addr[index]) begin
      apb[port].write(extra_addr[index], extra_data[index]);
      if (extra_addr[index] >= 'h020 && extra_addr[index] < 'h030)
        m_set_admission(port, (extra_addr[index] - 'h020) / 4, extra_data[index], -1);
      if (extra_addr[index] >= 'h030 && extra_addr[index] < 'h040)
        m_set_admission(port, (extra_addr[index] - 'h030) / 4, -1, extra_data[index]);
    end
    for (int index = 0; index < port_addr[port].size(); index++)
      apb[port].write(port_addr[port][index], port_data[port][index]);
    for (int cls = 0; cls < NUM_CLASSES; cls++) m_set_alloc(port, cls, link_alloc);
    fabric.adapter_alloc = link_alloc;
    m_set_guard(port, guard_of(port));
    m_set_standing(port, standing_of(port));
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
    m_init(int'(NUM_LINKS == 4), int'(strict), PORTS);
    m_set_loss_mode(loss_stale_cycles);
    m_set_event_checks(int'(event_counters));
    m_set_fate_checks(int'(fate_checks));
    if (ghost_node >= 0) m_set_ghost(ghost_node);
    foreach (more_ghosts[index]) m_set_ghost(more_ghosts[index]);
    fabric.set_init_start(knobs.switch_init_start);
    fabric.spread_links();
    for (int port = 0; port < PORTS; port++) begin
      m_config(port, node[port], longint'(peer_mask(port)), 0);
      fabric.node_port[node[port]] = port;
      egress[port].own_node = node[port];
      egress[port].source_node = PORTS == 2 ? node[other(port)] : -1;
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
    // Adapters are reset and configured in parallel. The outer fork keeps run_clock out of wait fork.
    fork
      begin
        for (int port = 0; port < PORTS; port++)
        fork
          automatic int index = port;
          reset_adapter(index);
        join_none
        wait fork;
      end
    join
    fork
      begin
        for (int port = 0; port < PORTS; port++)
        fork
          automatic int index = port;
          configure(index);
        join_none
        wait fork;
      end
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

  function void send_to(int port, int dest_port, int cls, int length);
    lfa_packet packet = new(node[dest_port], cls, length);
    ingress[port].push(packet);
  endfunction

  function bit hosts_idle();
    for (int port = 0; port < PORTS; port++) if (!ingress[port].idle()) return 1'b0;
    return 1'b1;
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
      m_snapshot(port);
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
      if (!hosts_idle() || m_pending_cells() != 0) continue;
      if (m_pending_packets() == 0) break;
      if (allow_missing && cycle - last_progress > quiet_cycles) break;
    end
  endtask

  function int guard_of(int port);
    int value = guard_time;
    for (int index = 0; index < port_addr[port].size(); index++)
    if (port_addr[port][index] == REG_GUARD_TIME) value = port_data[port][index];
    return value;
  endfunction

  // STANDING as configure leaves it, which every restart_ack of the adapter carries
  function int standing_of(int port);
    int value = programmed(REG_STANDING, 1);
    for (int index = 0; index < port_addr[port].size(); index++)
    if (port_addr[port][index] == REG_STANDING) value = port_data[port][index];
    return value & 7;
  endfunction

  // Value a test programmed into a register before enable, or its reset value
  function int programmed(int address, int reset_value);
    foreach (extra_addr[index]) if (extra_addr[index] == address) return extra_data[index];
    return reset_value;
  endfunction

  // A cell lost in the fabric is marked lost within the loss timeout once its context has evidence,
  // which a resync VOQ_STATE gives at the latest. Losses are judged only after two resync periods
  // and two loss timeouts with their sweep bound have passed since the last fault.
  task wait_recovery();
    longint recovery = 2 * resync_period + 2 * (programmed(REG_LOSS_TIMEOUT, 2048) + 8 * NUM_NODES);
    while (cycle < fabric.last_fault_cycle + recovery) @(negedge apb_vif[0].clk);
  endtask

  // Link credit is judged once both ends have refreshed LINK_CREDIT after the last cell that costs
  // credit. Credit returns and their GRANT answers still run for about IDLE_TIME after the last
  // delivery, so we wait for the fabric to go quiet as well.
  task wait_link_quiet();
    int quiet = 3 * link_sync_period + 3 * knobs.switch_sync_period;
    longint limit = cycle + 2 * idle_time + 4 * resync_period + 2 * quiet;
    repeat (quiet) @(negedge apb_vif[0].clk);
    while (cycle - fabric.last_cost_cycle < quiet) begin
      if (cycle > limit)
        $fatal(
            1,
            "link credit: cells that cost credit still reach the adapters at cycle %0d",
            fabric.last_cost_cycle
        );
      @(negedge apb_vif[0].clk);
    end
  endtask

  // A missed target is printed in one line, which the known-issues list quotes. The run goes on
  // to its end-of-run checks and fails after them.
  function void missed_target(string line);
    missed.push_back(line);
    $display("MISSED: %s", line);
  endfunction

  function longint last_delivery();
    longint last = 0;
    for (int port = 0; port < PORTS; port++)
    if (egress[port].last_beat_cycle > last) last = egress[port].last_beat_cycle;
    return last;
  endfunction

  // Credit balances must be back within two resync periods of the last delivery. A flow that
  // stopped inside a granted chunk returns the rest only once its VOQ has been empty for
  // IDLE_TIME, so that time is allowed on top. We wait out the bound, and if the balances have
  // not settled by then, as long again, so that a late settle is still measured.
  task settle();
    longint idle = programmed(REG_IDLE_TIME, 1024);
    longint bound = 2 * resync_period + idle;
    longint last = last_delivery();
    longint figure;
    while (cycle < last + bound || (settled_since == 0 && cycle < last + 2 * bound))
      @(negedge apb_vif[0].clk);
    for (int port = 0; port < PORTS; port++) model_check(m_check_settled(port));
    figure = settled_since > last ? settled_since - last : 0;
    $display(
        "credit settled %0d cycles after the last delivery (settled from cycle %0d, last delivery at cycle %0d), bound %0d (two resync periods of %0d and IDLE_TIME %0d)",
        figure, settled_since, last, bound, resync_period, idle);
    if (figure > bound)
      missed_target($sformatf(
                    "credit settled %0d cycles after the last delivery, target %0d (two resync periods and IDLE_TIME)",
                    figure,
                    bound
                    ));
  endtask

  task finish();
    int values[NUM_COUNTERS];
    wait_drained();
    if (settle_check) settle();

    // Faults stop here, so that control cells of an idle fabric cannot keep moving the last
    // fault and the recovery wait ends
    knobs.drop_one_in  = 0;
    knobs.error_one_in = 0;
    if (loss_stale_cycles != 0) wait_recovery();
    wait_link_quiet();
    // Packets never sent are admission drops, so settle them before the counters are compared
    for (int port = 0; port < PORTS; port++) model_check(m_final(port));
    for (int port = 0; port < PORTS; port++) begin
      if (loss_stale_cycles == 0) model_check(m_check_link_idle(port, 0));
      for (int link = 0; link < NUM_LINKS; link++)
      if (!fabric.direct && fabric.link_enable[port][link] && fabric.link_is_up[port][link] &&
          !fabric.parked[port][link] && fabric.check_idle_credit(
              port, link, link_alloc
          ) != 0)
        $fatal(1, "link %0d.%0d: credit not restored at the end of the run", port, link);
      read_counters(port, values);

      // Every packet cut short or missing at this destination has a lost cell or an owner timeout
      if (loss_stale_cycles != 0) begin
        longint affected = m_loss_affected(port);
        longint counted = longint'(values[CNT_LOST_CELL]) + longint'(values[CNT_OWNER_IDLE]);
        $display(
            "node %0d: %0d packets affected by loss, LOST_CELL %0d, CUT_SHORT %0d, CRC_FAIL %0d, HDR_FAIL %0d, LATE_DROP %0d, ORPHAN_DROP %0d",
            node[port], affected, values[CNT_LOST_CELL], values[CNT_CUT_SHORT],
            values[CNT_CRC_FAIL], values[CNT_HDR_FAIL], values[CNT_LATE_DROP],
            values[CNT_ORPHAN_DROP]);
        if (affected > counted)
          $fatal(
              1,
              "node %0d: %0d packets lost or cut short, only %0d losses counted",
              node[port],
              affected,
              counted
          );
      end
      if (m_check_counters(port, values, 1) != 0) begin
        for (int index = 0; index < NUM_COUNTERS; index++)
        if (values[index] != 0)
          $display("node %0d counter %0d = %0d", node[port], index, values[index]);
        model_check(1);
      end
      model_check(m_check_fates(port, values, programmed(REG_LOSS_TIMEOUT, 2048)));
    end
    for (int port = 0; port < PORTS; port++)
      $display(
          "node %0d: ingress beats %0d, egress packets %0d",
          node[port],
          ingress[port].beats_accepted,
          egress[port].packets
      );
    $display("cycles %0d, peak granted chunks %0d", cycle, m_max_rob_chunks());
    for (int port = 0; port < PORTS; port++)
      if (apb[port].mismatches != 0)
        $fatal(1, "%0d register reads differed from the expected values", apb[port].mismatches);
    if (missed.size() != 0) begin
      foreach (missed[index]) $display("MISSED: %s", missed[index]);
      $fatal(1, "TEST FAILED: %0d missed targets, end-of-run checks passed", missed.size());
    end
    $display("TEST PASSED");
    $finish;
  endtask
endclass
