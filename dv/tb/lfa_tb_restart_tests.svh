// Restarts that meet a flush, a disable or a register write, included in lfa_test

// PEER_MASK of one adapter as a whole. Every node id of both builds lies in the low word.
task automatic write_mask(int port, longint unsigned mask);
  env.apb[port].write(REG_PEER_MASK_LO, int'(mask[31:0]));
  m_config(port, env.node[port], longint'(mask), int'(env.enabled[port]));
endtask

task automatic read_sync(int port, int peer, output bit tx, output bit rx);
  int value;
  env.apb[port].read(REG_TX_SYNC_LO, value);
  tx = value[env.node[peer]];
  env.apb[port].read(REG_RX_SYNC_LO, value);
  rx = value[env.node[peer]];
endtask

// Both directions between an adapter and a peer synchronised, in the registers and in the model
task automatic wait_pair_synced(int port, int peer, longint from, int limit, string what);
  bit tx = 1'b0;
  bit rx = 1'b0;
  while (!(tx && rx && m_all_synced() != 0)) begin
    if (env.cycle - from > limit)
      $fatal(
          1,
          "%s: node %0d and node %0d not synchronised %0d cycles after %s (TX_SYNC %0d, RX_SYNC %0d)",
          name,
          env.node[port],
          env.node[peer],
          env.cycle - from,
          what,
          tx,
          rx
      );
    wait_cycles(16);
    read_sync(port, peer, tx, rx);
  end
endtask

// Peers of one adapter that no adapter answers for, by number, avoiding the adapters. The model
// takes the GRANTs and VOQ_STATEs to them without a flow.
function automatic longint unsigned add_ghosts(int port, int count);
  longint unsigned mask = 0;
  int found = 0;
  for (int node_id = 0; node_id < NUM_NODES && found < count; node_id++) begin
    if (env.port_of(node_id) >= 0) continue;
    mask |= longint'(1) << node_id;
    if (found == 0) env.ghost_node = node_id;
    else env.more_ghosts.push_back(node_id);
    found++;
  end
  env.extra_peers[port] = mask;
  return mask;
endfunction

// A class 3 packet of 16 cells with the destination's egress stopped. Beyond the standing
// credit it is granted on demand from CLASS_POOL[3], so the edge must cover its last cell.
task automatic check_class3_grant(int source, int dest, string what);
  int first;
  int need;
  int grant_edge;
  longint start;
  lfa_packet packet = new(env.node[dest], 3, 16 * CELL_BYTES);
  lfa_packet packets[$];
  env.egress[dest].stall = 1'b1;
  first = m_flow_next_seq(source, dest, 3);
  need = (((first + 15) & 'hFFFF) >> 2) + 1;
  packets.push_back(packet);
  env.ingress[source].push(packet);
  start = env.cycle;
  forever begin
    grant_edge = m_flow_grant(source, dest, 3);
    if ((((grant_edge - need) & 'h3FFF) & 'h2000) == 0) break;
    if (env.cycle - start > 5000)
      $fatal(
          1,
          "%s: %s, class 3 grant edge of node %0d to node %0d stops at %04x with the egress stopped, %04x needed for a 16-cell packet from seq %04x",
          name,
          what,
          env.node[dest],
          env.node[source],
          grant_edge,
          need,
          first
      );
    @(negedge env.apb_vif[0].clk);
  end
  $display("%s: %s, class 3 edge %04x covers the 16 cells from seq %04x after %0d cycles", name,
           what, grant_edge, first, env.cycle - start);
  env.egress[dest].stall = 1'b0;
  wait_whole(packets, env.cycle, 20_000, $sformatf("of class 3 %s", what));
endtask

task automatic wait_no_cells(int limit, string what);
  longint start = env.cycle;
  while (m_pending_cells() != 0) begin
    if (env.cycle - start > limit)
      $fatal(1, "%s: %0d cells still pending %0d cycles %s", name, m_pending_cells(), limit, what);
    wait_cycles(16);
  end
endtask

task automatic run_restart();
  case (name)
    "restart_meets_flush": begin
      // Node 3 clears a ghost peer n, then node 12 (m) a few cycles later, and sets m again
      // near the end of n's flush. m's restart request then reaches the destination about when
      // the sequencer takes up m's flush, which is at an offset of 458 to 461 cycles in both
      // builds, depending on the seed. The offset of the set from the first clear is swept one
      // cycle at a time over 445 to 475, from the middle outwards, so that the likeliest offsets
      // come first.
      // Every attempt starts from a synchronised pair and must synchronise m again.
      // +offset_center moves the range.
      int dest = 1;
      int center = 460;
      int span = 15;
      int answer;
      int bound;
      longint unsigned full;
      longint unsigned ghost;
      longint unsigned peer_bit;
      void'($value$plusargs("offset_center=%d", center));
      env.strict = 1'b0;
      env.guard_time = 400;
      env.resync_period = 120;
      env.drain_time = 500;
      ghost = add_ghosts(0, 1);
      env.start();
      env.fabric.log_messages = 1'b1;
      full = env.peer_mask(0);
      peer_bit = longint'(1) << env.node[dest];

      // Two flushes back to back, a restart request that waits for a resync visit on either
      // side, and a guard time of slack
      bound = 2 * env.drain_time + 2 * (env.resync_period + 4 * NUM_VOQ) + env.guard_time;
      for (int attempt = 0; attempt <= 2 * span; attempt++) begin
        int offset = center + (attempt % 2 == 0 ? attempt / 2 : -(attempt + 1) / 2);
        longint cleared;
        longint restored;
        lfa_packet packets[$];
        cleared = env.cycle;
        write_mask(0, full & ~ghost);
        m_peer_disabled(0, env.ghost_node);
        wait_cycles($urandom_range(1));
        write_mask(0, full & ~ghost & ~peer_bit);
        m_peer_disabled(0, env.node[dest]);
        while (env.cycle - cleared < offset) @(negedge env.apb_vif[0].clk);
        write_mask(0, full & ~ghost);
        restored = env.cycle;

        wait_pair_synced(0, dest, restored, bound, $sformatf(
                         "PEER_MASK set again %0d cycles after the first clear", offset));
        answer = find_message(0, dest, CT_GRANT, restored, 1'b1);
        $display(
            "%s: offset %0d, node %0d answered %0d and synchronised %0d cycles after the first clear, epochs %0d and %0d",
            name, offset, env.node[dest],
            answer < 0 ? -1 : env.fabric.message_cycle[0][answer] - cleared, env.cycle - cleared,
            m_flow_epoch(0, dest), m_flow_epoch(dest, 0));
        packets.push_back(env.packet_to(0, $urandom_range(3), pick_length(64, 1200)));
        packets.push_back(env.packet_to(dest, $urandom_range(3), pick_length(64, 1200)));
        env.ingress[0].push(packets[0]);
        env.ingress[dest].push(packets[1]);
        wait_whole(packets, env.cycle, 5000, $sformatf("after offset %0d", offset));

        // n has been disabled for longer than its guard time. The next attempt's restart of m
        // must fall outside the window of this one.
        write_mask(0, full);
        wait_cycles(env.guard_time);
      end
    end

    "standing_write_disabled": begin
      // STANDING 3 at node 3 with 19 ghost peers (4 in the small build), so that the pools and
      // standing credit fill the reorder buffer to 124 of 128 chunks (31 of 32). The one real
      // peer sends class 3 packets of 6 to 16 cells while the egress takes one beat in five.
      // CTRL.enable is cleared with class 3 held beyond the standing credit, and STANDING is
      // written 1 from 3 to 6 cycles later, as close as one APB port allows.
      int dest = 0;
      int source = 1;
      int old_standing = 3;
      int new_standing = 1;
      int held;
      longint disabled;
      longint written;
      longint start;
      env.strict = 1'b0;
      void'(add_ghosts(dest, NUM_LINKS == 4 ? 4 : 19));
      env.port_addr[dest] = '{REG_STANDING};
      env.port_data[dest] = '{old_standing};
      all_links();
      env.start();
      check_class3_grant(source, dest, "before the write");

      env.knobs.out_ready_pct = 20;
      for (int count = 0; count < 40; count++) env.send(source, 3, pick_length(6, 16) * CELL_BYTES);
      start = env.cycle;
      while (m_held_chunks(
          dest
      ) < old_standing + 2) begin
        if (env.cycle - start > 20_000)
          $fatal(
              1,
              "%s: node %0d holds only %0d class 3 chunks, never beyond its standing credit",
              name,
              env.node[dest],
              m_held_chunks(
                  dest
              )
          );
        @(negedge env.apb_vif[0].clk);
      end
      held = m_held_chunks(dest);

      disabled = env.cycle;
      env.enabled[dest] = 1'b0;
      env.apb[dest].write(REG_CTRL, 0);
      written = env.cycle;
      m_config(dest, env.node[dest], longint'(env.peer_mask(dest)), 0);
      wait_cycles($urandom_range(3));
      env.apb[dest].write(REG_STANDING, new_standing);
      m_set_standing(dest, new_standing);
      $display("%s: CTRL.enable cleared with %0d chunks held, STANDING written %0d cycles later",
               name, held, env.cycle - written);
      wait_cycles(300);
      m_peer_disabled(dest, env.node[source]);
      while (env.cycle - disabled < env.guard_time + 50) @(negedge env.apb_vif[0].clk);
      set_enable(dest, 1'b1);
      env.wait_synced();

      wait_idle(source, 100_000);
      wait_no_cells(60_000, "after the enable");
      env.knobs.out_ready_pct = 100;
      check_class3_grant(source, dest, $sformatf(
                         "after STANDING %0d was written in the disable", new_standing));
    end

    "peer_clear_open_packet": begin
      // Node 3 has node 12 (a) and a ghost (b) as peers, and traffic runs both ways with a.
      // Host packets to a of classes 0 to 2 are open at ingress when a's bit is cleared, and
      // the PCS holds ready low on every link from 1 to 3 cycles before the clear until 2 to 20
      // cycles after the bit is set again, GUARD_TIME + 50 cycles later. No packet to a starts
      // meanwhile, because its first beat would be dropped as a bad destination.
      int dest = 1;
      int open_class = $urandom_range(2);
      longint unsigned full;
      longint cleared;
      lfa_packet packets[$];
      env.strict = 1'b0;
      void'(add_ghosts(0, 1));
      all_links();
      env.start();
      for (int count = 0; count < 12; count++) begin
        env.send(0, $urandom_range(3), pick_length(300, 3000));
        env.send(dest, $urandom_range(3), pick_length(300, 3000));
      end
      wait_idle(0);
      for (int count = 0; count < 12; count++)
      env.send(dest, $urandom_range(3), pick_length(300, 3000));

      // Beats of the open packets interleave, so all three are open at the clear
      env.knobs.class_switch_pct = 50;
      for (int cls = 0; cls < 3; cls++) env.send(0, cls, 24 * CELL_BYTES);
      for (int cls = 0; cls < 3; cls++) wait_beat(0, cls, 1);
      wait_beat(0, open_class, pick_length(2, 6) * BEATS_PER_CELL + pick_length(0, 3));

      full = env.peer_mask(0);
      for (int link = 0; link < NUM_LINKS; link++) env.fabric.tx_hold[0][link] = 1'b1;
      wait_cycles($urandom_range(2));
      for (int cls = 0; cls < 3; cls++)
      if (env.ingress[0].beat_index[cls] == 0)
        $fatal(
            1,
            "%s: the class %0d packet to node %0d is not open at the clear",
            name,
            cls,
            env.node[dest]
        );
      cleared = env.cycle;
      write_mask(0, full & ~(longint'(1) << env.node[dest]));
      m_peer_disabled(0, env.node[dest]);
      $display("%s: node %0d cleared in PEER_MASK with packets open at beats %0d, %0d and %0d",
               name, env.node[dest], env.ingress[0].beat_index[0], env.ingress[0].beat_index[1],
               env.ingress[0].beat_index[2]);
      while (env.cycle - cleared < env.guard_time + 50) @(negedge env.apb_vif[0].clk);
      write_mask(0, full);
      wait_cycles(pick_length(1, 19));
      for (int link = 0; link < NUM_LINKS; link++) env.fabric.tx_hold[0][link] = 1'b0;

      env.knobs.class_switch_pct = 0;
      env.wait_synced();
      for (int count = 0; count < 8; count++) begin
        packets.push_back(env.packet_to(0, $urandom_range(3), pick_length(64, 3000)));
        packets.push_back(env.packet_to(dest, $urandom_range(3), pick_length(64, 3000)));
      end
      foreach (packets[index]) begin
        int port = index % 2 == 0 ? 0 : dest;
        env.ingress[port].push(packets[index]);
      end
      wait_whole(packets, env.cycle, 40_000, "sent after the peer was enabled again");
    end

    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
