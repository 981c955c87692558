// Restart protocol between two adapters, included in lfa_test

// PEER_MASK of one adapter with the bit of one peer set or cleared, and the model told
task automatic set_peer(int port, int peer, bit on);
  longint unsigned mask = env.peer_mask(port);
  if (!on) mask &= ~(longint'(1) << env.node[peer]);
  env.apb[port].write(REG_PEER_MASK_LO, int'(mask[31:0]));
  env.apb[port].write(REG_PEER_MASK_HI, int'(mask[63:32]));
  m_config(port, env.node[port], longint'(mask), 1);
  if (!on) m_peer_disabled(port, env.node[peer]);
endtask

// CTRL.enable of one adapter. A clear makes both directions with every peer unsynchronised at
// once, and is followed by 300 idle cycles, so that the register writes callers make next come
// after the flushes of the disable.
task automatic set_enable(int port, bit on);
  if (!on) env.enabled[port] = 1'b0;
  env.apb[port].write(REG_CTRL, int'(on));
  m_config(port, env.node[port], longint'(env.peer_mask(port)), int'(on));
  if (on) env.enabled[port] = 1'b1;
  if (on) return;
  for (int peer = 0; peer < PORTS; peer++) if (peer != port) m_peer_disabled(port, env.node[peer]);
  wait_cycles(300);
endtask

function automatic string describe(logic [HDR_W-1:0] header);
  case (int'(header[3:0]))
    CT_DATA:
    return $sformatf(
        "DATA class %0d epoch %0d seq %04x first %0d",
        header[5:4],
        header[7:6],
        header[39:24],
        header[48]
    );
    CT_VOQ_STATE:
    return $sformatf(
        "VOQ_STATE class %0d epoch %0d sent %04x demand %04x skip %04x restart %0d",
        header[5:4],
        header[7:6],
        header[39:24],
        header[55:40],
        header[71:56],
        header[72]
    );
    default:
    return $sformatf(
        "GRANT class %0d epoch %0d grant_edge %0d sent_edge %04x restart %0d restart_ack %0d",
        header[5:4],
        header[7:6],
        header[37:24],
        header[55:40],
        header[38],
        header[39]
    );
  endcase
endfunction

function automatic bit message_to(logic [HDR_W-1:0] header, int ctype, int peer);
  return int'(header[3:0]) == ctype && int'(header[15:8]) == env.node[peer];
endfunction

// Index of the first message of a type from one adapter to a peer at or after a cycle, with the
// GRANT restart_ack or VOQ_STATE restart bit set when restart is set, or -1
function automatic int find_message(int port, int peer, int ctype, longint from, bit restart);
  foreach (env.fabric.message_header[port][index]) begin
    logic [HDR_W-1:0] header = env.fabric.message_header[port][index];
    bit flag = ctype == CT_GRANT ? header[39] : header[72];
    if (env.fabric.message_cycle[port][index] >= from && message_to(
            header, ctype, peer
        ) && flag == restart)
      return index;
  end
  return -1;
endfunction

task automatic wait_message(int port, int peer, int ctype, longint from, bit restart, int limit,
                            string what, output longint seen);
  int index = -1;
  while (index < 0) begin
    index = find_message(port, peer, ctype, from, restart);
    if (index >= 0) break;
    @(negedge env.apb_vif[0].clk);
    if (env.cycle - from > limit)
      $fatal(
          1,
          "%s: node %0d sent no %s to node %0d within %0d cycles",
          name,
          env.node[port],
          what,
          env.node[peer],
          limit
      );
  end
  seen = env.fabric.message_cycle[port][index];
endtask

task automatic wait_whole(lfa_packet packets[$], longint from, int limit, string what);
  int count;
  do begin
    count = 0;
    foreach (packets[index]) count += packets[index].delivered;
    if (count == packets.size()) break;
    @(negedge env.apb_vif[0].clk);
  end while (env.cycle - from <= limit);
  if (count != packets.size())
    $fatal(
        1,
        "%s: %0d of %0d packets %s arrived whole within %0d cycles",
        name,
        count,
        packets.size(),
        what,
        limit
    );
endtask

task automatic expect_new_restart(int source, int dest, int epoch_before, int done_before,
                                  string what);
  int done;
  read_counter(dest, CNT_RESTART_DONE, done);
  if (done <= done_before)
    $fatal(
        1,
        "%s: node %0d finished no restart of node %0d after %s (RESTART_DONE %0d)",
        name,
        env.node[dest],
        env.node[source],
        what,
        done
    );
  if (m_flow_epoch(source, dest) == epoch_before)
    $fatal(
        1,
        "%s: the flows of node %0d to node %0d kept epoch %0d after %s",
        name,
        env.node[source],
        env.node[dest],
        epoch_before,
        what
    );
endtask

task automatic run_sync();
  int source = 0;
  int dest = 1;
  case (name)
    "guard_mask_toggle", "guard_peer_reset": begin
      // The source Y has a guard time of 900 and the destination X one of 6,000, and both resync
      // every 500 cycles. Y leaves the flows to X in epoch 1 before X's guard has run out, by a
      // PEER_MASK toggle of its own guard time or by a reset, and must then restart them.
      int cls = $urandom_range(2);
      int guard_long = 6000;
      int epoch_before;
      int done_before;
      string what;
      lfa_packet packets[$];
      longint synced;
      longint back;
      env.strict = 1'b0;
      env.resync_period = 500;
      env.guard_time = 900;
      env.port_addr[dest] = '{REG_GUARD_TIME};
      env.port_data[dest] = '{guard_long};
      env.start();
      synced = env.cycle;
      m_arm_holdoff(source);

      for (int count = 0; count < (name == "guard_mask_toggle" ? 6 : 20); count++)
      env.send(source, cls, pick_length(300, 3000));
      if (name == "guard_mask_toggle") wait_packets(dest, cls, 6, 20_000);
      else wait_cycles(1000);
      epoch_before = m_flow_epoch(source, dest);
      read_counter(dest, CNT_RESTART_DONE, done_before);

      if (name == "guard_mask_toggle") begin
        what = "the PEER_MASK toggle";
        set_peer(source, dest, 1'b0);
        wait_cycles(env.guard_time);
        set_peer(source, dest, 1'b1);
        back = env.cycle;
      end else begin
        what = "the reset";
        env.reset_adapter(source);
        env.configure(source);
        back = env.reset_end[source] + 2 * env.guard_time;
      end
      if (back - synced > guard_long - 500)
        $fatal(
            1,
            "%s: node %0d came back %0d cycles after the restart, outside the guard of node %0d",
            name,
            env.node[source],
            back - synced,
            env.node[dest]
        );
      $display("%s: node %0d came back %0d cycles after the first restart, epoch %0d", name,
               env.node[source], back - synced, epoch_before);

      // After a reset the restart is over once both directions have synchronised again
      if (name == "guard_peer_reset") begin
        env.wait_synced();
        expect_new_restart(source, dest, epoch_before, done_before, what);
      end

      for (int count = 0; count < 6; count++) begin
        lfa_packet packet = env.packet_to(
            source,
            name == "guard_mask_toggle" ? cls : 2,
            count == 0 ? 22 * CELL_BYTES : pick_length(
                300, 3000)
        );
        packets.push_back(packet);
        env.ingress[source].push(packet);
      end
      // Traffic the other way makes the destination restart its own flows to Y
      env.send(dest, 0, 300);
      wait_whole(packets, env.cycle, 30_000, $sformatf(
                 "of node %0d sent after %s", env.node[source], what));
      if (name == "guard_mask_toggle")
        expect_new_restart(source, dest, epoch_before, done_before, what);
      env.wait_synced();
    end

    "restart_grant_fields": begin
      // CTRL.enable cleared for longer than the guard time and set again, with traffic towards
      // the adapter only. Every GRANT restart carries epoch 0 and the sender's GUARD_TIME in its
      // edge fields.
      int checked = 0;
      int guard = env.guard_of(source);
      lfa_packet packets[$];
      longint disabled;
      env.strict = 1'b0;
      env.start();
      env.fabric.log_messages = 1'b1;
      // Class 0 of the peer stays without credit, so the packet after the enable has to ask
      for (int count = 0; count < 10; count++)
      env.send(dest, $urandom_range(3, 1), pick_length(100, 2000));
      wait_cycles(1000);
      disabled = env.cycle;
      set_enable(source, 1'b0);
      while (env.cycle - disabled < env.guard_time + 50) @(negedge env.apb_vif[0].clk);
      set_enable(source, 1'b1);
      packets.push_back(env.packet_to(dest, 0, 300));
      env.ingress[dest].push(packets[0]);
      wait_whole(packets, env.cycle, 20_000,
                 "sent to the adapter after its CTRL.enable was set again");
      foreach (env.fabric.message_header[source][index]) begin
        logic [HDR_W-1:0] header = env.fabric.message_header[source][index];
        if (env.fabric.message_cycle[source][index] < disabled || !message_to(
                header, CT_GRANT, dest
            ) || !header[38])
          continue;
        checked++;
        if (header[5:4] != 2'd3 || header[7:6] != 2'd0 || header[37:24] != 14'(guard[19:16]) ||
            header[55:40] != guard[15:0])
          $fatal(
              1,
              "%s: node %0d sent %s at cycle %0d, expected class 3, epoch 0 and GUARD_TIME %0d",
              name,
              env.node[source],
              describe(
                  header
              ),
              env.fabric.message_cycle[source][index],
              guard
          );
      end
      if (checked == 0)
        $fatal(
            1,
            "%s: node %0d sent no GRANT restart after CTRL.enable was set again",
            name,
            env.node[source]
        );
      $display("%s: %0d GRANT restart checked", name, checked);
    end

    "restart_enable_toggle": begin
      // CTRL.enable cleared for the guard time and 50 cycles with traffic both ways. No peer is
      // synchronised meanwhile, and after the enable the source restarts before it sends any data
      // cell or VOQ_STATE of the old epoch.
      int old_epoch;
      int next = 0;
      int value;
      bit restarted = 1'b0;
      bit watching = 1'b1;
      bit started[NUM_CLASSES];
      lfa_packet packets[$];
      longint disabled;
      longint enabled;
      env.strict = 1'b0;
      env.start();
      env.fabric.log_messages = 1'b1;
      // Class 0 of the peer stays without credit, so its packet after the enable has to ask
      random_traffic(40, 300, 3000, 'hE);
      wait_cycles(1500);
      old_epoch = m_flow_epoch(source, dest);
      disabled  = env.cycle;
      set_enable(source, 1'b0);
      foreach (started[cls]) started[cls] = 1'b0;

      for (int offset = 0; offset < 8; offset += 4) begin
        env.apb[source].read(REG_TX_SYNC_LO + offset, value);
        if (value != 0)
          $fatal(
              1,
              "%s: node %0d TX_SYNC at %03x reads %08x while CTRL.enable is 0",
              name,
              env.node[source],
              REG_TX_SYNC_LO + offset,
              value
          );
        env.apb[source].read(REG_RX_SYNC_LO + offset, value);
        if (value != 0)
          $fatal(
              1,
              "%s: node %0d RX_SYNC at %03x reads %08x while CTRL.enable is 0",
              name,
              env.node[source],
              REG_RX_SYNC_LO + offset,
              value
          );
      end
      while (env.cycle - disabled < env.guard_time + 50) @(negedge env.apb_vif[0].clk);
      set_enable(source, 1'b1);
      enabled = env.cycle;
      packets.push_back(env.packet_to(source, 1, 600));
      env.ingress[source].push(packets[0]);
      env.send(dest, 0, 300);

      // Messages of the source to the peer as they leave
      fork
        while (watching) begin
          @(negedge env.apb_vif[0].clk);
          while (next < env.fabric.message_header[source].size()) begin
            logic [HDR_W-1:0] header = env.fabric.message_header[source][next];
            longint at = env.fabric.message_cycle[source][next];
            int ctype = int'(header[3:0]);
            next++;
            if (at < disabled || ctype == CT_GRANT || int'(header[15:8]) != env.node[dest])
              continue;
            // While disabled only a restart request counts, and the model checks the data cells
            if (at < enabled) begin
              restarted |= ctype == CT_VOQ_STATE && header[72];
              continue;
            end
            if (!restarted && !(ctype == CT_VOQ_STATE && header[72]))
              $fatal(
                  1,
                  "%s: node %0d sent %s to node %0d %0d cycles after CTRL.enable was set, before a VOQ_STATE restart",
                  name,
                  env.node[source],
                  describe(
                      header
                  ),
                  env.node[dest],
                  at - enabled
              );
            if (ctype == CT_VOQ_STATE && header[72]) begin
              if (header[39:24] != 0 || header[71:56] != 0)
                $fatal(
                    1,
                    "%s: node %0d sent %s, expected sent 0 and skip 0",
                    name,
                    env.node[source],
                    describe(
                        header
                    )
                );
              restarted = 1'b1;
              continue;
            end
            if (int'(header[7:6]) == old_epoch)
              $fatal(
                  1,
                  "%s: node %0d sent %s of the old epoch %0d cycles after CTRL.enable was set",
                  name,
                  env.node[source],
                  describe(
                      header
                  ),
                  at - enabled
              );
            if (ctype == CT_DATA && !started[header[5:4]]) begin
              started[header[5:4]] = 1'b1;
              if (header[39:24] != 0 || !header[48])
                $fatal(
                    1,
                    "%s: node %0d restarted class %0d with %s, expected seq 0 and first",
                    name,
                    env.node[source],
                    header[5:4],
                    describe(
                        header
                    )
                );
            end
          end
        end
      join_none

      wait_whole(packets, enabled, 30_000, "sent after CTRL.enable was set again");
      env.wait_synced();
      random_traffic(20, 300, 3000);
      env.wait_drained();
      watching = 1'b0;
      wait_cycles(1);
      if (!restarted)
        $fatal(
            1,
            "%s: node %0d sent no VOQ_STATE restart after CTRL.enable was set",
            name,
            env.node[source]
        );
    end

    "restart_report_fields": begin
      // The peer resets while cells of every class wait for it. The VOQ_STATE restart that
      // follows its hold-off carries class 3, sent 0, and the source's GUARD_TIME in demand and
      // skip in place of the queued cells.
      int checked = 0;
      int guard = env.guard_of(source);
      longint seen;
      env.strict = 1'b0;
      env.start();
      env.fabric.log_messages = 1'b1;
      m_arm_holdoff(dest);
      env.reset_adapter(dest);
      env.configure(dest);
      for (int cls = 0; cls < NUM_CLASSES; cls++)
      for (int count = 0; count < 3; count++) env.send(source, cls, 4 * CELL_BYTES);
      wait_message(source, dest, CT_VOQ_STATE, env.reset_end[dest], 1'b1,
                   2 * env.guard_time + 10_000, "VOQ_STATE restart", seen);
      env.wait_synced();
      foreach (env.fabric.message_header[source][index]) begin
        logic [HDR_W-1:0] header = env.fabric.message_header[source][index];
        if (env.fabric.message_cycle[source][index] < seen || !message_to(
                header, CT_VOQ_STATE, dest
            ) || !header[72])
          continue;
        checked++;
        if (header[5:4] != 2'd3 || header[39:24] != 0 || header[55:40] != guard[15:0] ||
            header[71:56] != 16'(guard[19:16]))
          $fatal(
              1,
              "%s: node %0d sent %s at cycle %0d, expected class 3, sent 0 and GUARD_TIME %0d in demand and skip",
              name,
              env.node[source],
              describe(
                  header
              ),
              env.fabric.message_cycle[source][index],
              guard
          );
      end
      $display("%s: %0d VOQ_STATE restart checked", name, checked);
    end

    "restart_drain_report": begin
      // A VOQ_STATE of the old epoch is held in the switch and reaches the destination 400 cycles
      // after the source's restart, while the destination drains for DRAIN_TIME.
      int cls = $urandom_range(2);
      int index;
      longint restart_seen;
      longint answer_seen;
      env.strict = 1'b0;
      env.drain_time = 1500;
      env.start();
      env.fabric.log_messages = 1'b1;
      env.fabric.hold_type = CT_VOQ_STATE;
      env.fabric.hold_source = source;
      env.fabric.hold_class = cls;
      env.fabric.hold_seq = m_flow_next_seq(source, dest, cls);
      env.fabric.hold_count = 1;
      env.fabric.hold_cycles = 1_000_000;
      env.send(source, cls, 300);
      wait_packets(dest, cls, 1, 20_000);
      if (env.fabric.hold_count != 0) $fatal(1, "%s: no VOQ_STATE was held", name);
      wait_idle(source);
      wait_cycles(200);

      set_peer(source, dest, 1'b0);
      wait_cycles(env.guard_time + 100);
      set_peer(source, dest, 1'b1);
      wait_message(source, dest, CT_VOQ_STATE, env.cycle - 10, 1'b1, 4 * env.resync_period,
                   "VOQ_STATE restart", restart_seen);
      if (env.fabric.held_cells.size() != 1) $fatal(1, "%s: the held VOQ_STATE went early", name);
      env.fabric.held_cells[0].first_cycle = restart_seen + 400 - env.knobs.switch_latency;
      wait_message(dest, source, CT_GRANT, restart_seen, 1'b1, 2 * env.drain_time + 5000,
                   "GRANT restart_ack", answer_seen);
      if (env.fabric.held_cells.size() != 0 || answer_seen < restart_seen + 500)
        $fatal(
            1,
            "%s: the held VOQ_STATE did not reach node %0d while it drained",
            name,
            env.node[dest]
        );
      foreach (env.fabric.message_header[dest][index]) begin
        logic [HDR_W-1:0] header = env.fabric.message_header[dest][index];
        longint at = env.fabric.message_cycle[dest][index];
        if (at >= restart_seen && at <= answer_seen && message_to(
                header, CT_GRANT, source
            ) && header[38])
          $fatal(
              1,
              "%s: node %0d sent %s %0d cycles after the VOQ_STATE restart left node %0d, while it drained",
              name,
              env.node[dest],
              describe(
                  header
              ),
              at - restart_seen,
              env.node[source]
          );
      end
      $display("%s: restart answered %0d cycles after it left node %0d", name,
               answer_seen - restart_seen, env.node[source]);
      env.send(source, cls, 1000);
      env.send(dest, 0, 300);
      env.wait_synced();
    end

    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
