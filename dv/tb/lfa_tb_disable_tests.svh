// Block disable and peer clear while the PCS holds transmit ready low, included in lfa_test

// Transmit ready of every link of one adapter held low, or let go. A hold also takes ready low in
// the cycle it is called in, whether or not the switch has driven that cycle yet.
function automatic void hold_ready(int port, bit on);
  for (int link = 0; link < NUM_LINKS; link++) begin
    env.fabric.tx_hold[port][link] = on;
    if (on) env.fabric.vif[port].tx_ready[link] = 1'b0;
  end
endfunction

// Ready held low on every link of one adapter, and a register written with its access cycle
// `lead` cycles after the first cycle of the hold (0 to 3)
task automatic hold_then_write(int port, int lead, int address, int value, output longint access);
  longint held = 0;
  fork
    begin
      repeat (lead == 0 ? 2 : 1) @(negedge env.apb_vif[0].clk);
      #1;
      hold_ready(port, 1'b1);
      held = env.cycle;
    end
    begin
      repeat (lead == 0 ? 0 : lead - 1) @(negedge env.apb_vif[0].clk);
      env.apb[port].write(address, value);
    end
  join
  access = env.write_cycle[port];
  if (access != held + lead)
    $fatal(
        1,
        "%s: write access in cycle %0d, %0d cycles after the hold began, expected %0d",
        name,
        access,
        access - held,
        lead
    );
endtask

// Words each link of an adapter has on offer and not taken
function automatic int words_held(int port);
  int count = 0;
  for (int link = 0; link < NUM_LINKS; link++)
  count += env.fabric.vif[port].tx_valid[link] === 1'b1;
  return count;
endfunction

// Ready comes back on every link 2 to 20 cycles after the access cycle of the enabling write
task automatic release_ready(int port, longint enabled);
  int delay = $urandom_range(20, 2);
  while (env.cycle < enabled + delay - 1) @(negedge env.apb_vif[0].clk);
  #1;
  hold_ready(port, 1'b0);
  $display("%s: ready back on every link of node %0d %0d cycles after the enable", name,
           env.node[port], env.cycle + 1 - enabled);
endtask

// Packets of every class both ways once the pair has restarted, each of which must arrive whole
task automatic fresh_traffic(int port, int peer, string what);
  lfa_packet packets[$];
  env.wait_synced();
  for (int cls = 0; cls < NUM_CLASSES; cls++) begin
    lfa_packet out = new(env.node[peer], cls, pick_length(200, 3 * CELL_BYTES));
    lfa_packet back = new(env.node[port], cls, pick_length(200, 3 * CELL_BYTES));
    env.ingress[port].push(out);
    env.ingress[peer].push(back);
    packets.push_back(out);
    packets.push_back(back);
  end
  wait_whole(packets, env.cycle, 30_000, what);
endtask

task automatic run_disable();
  int port = 0;
  int peer = 1;
  int done_before;
  int epoch_before;
  longint access;
  longint enabled;
  // Traffic both ways in the first epoch, the adapter's host done before the write so that no
  // packet of it is open at ingress. One link is up, so the host backs up behind it and the link
  // queues are full at the write. Peer b of the peer clear is a node that never answers.
  env.strict = 1'b0;
  if (name == "peer_disable_ready_low") begin
    env.ghost_node = 7;
    env.extra_peers[port] = longint'(1) << env.ghost_node;
  end
  env.start();
  for (int count = 0; count < 8; count++) begin
    env.send(port, $urandom_range(NUM_CLASSES - 1), pick_length(300, 4000));
    env.send(peer, $urandom_range(NUM_CLASSES - 1), pick_length(300, 4000));
  end
  wait_idle(port);
  epoch_before = m_flow_epoch(port, peer);
  read_counter(peer, CNT_RESTART_DONE, done_before);

  case (name)
    "disable_ready_low": begin
      // Ready falls on every link in the access cycle of the CTRL.enable clear
      env.enabled[port] = 1'b0;
      hold_then_write(port, 0, REG_CTRL, 0, access);
      m_config(port, env.node[port], longint'(env.peer_mask(port)), 0);
      m_peer_disabled(port, env.node[peer]);
      $display("%s: CTRL.enable cleared in cycle %0d with %0d words on offer", name, access,
               words_held(port));
      while (env.cycle < access + env.guard_time + 50) @(negedge env.apb_vif[0].clk);
      set_enable(port, 1'b1);
      enabled = env.write_cycle[port];
    end

    "peer_disable_ready_low": begin
      // Peers a and b enabled. Ready falls on every link, and 1 to 3 cycles later one write
      // clears the bit of a, which is set again after the guard time.
      longint unsigned mask = env.peer_mask(port) & ~(longint'(1) << env.node[peer]);
      int lead = $urandom_range(3, 1);
      hold_then_write(port, lead, REG_PEER_MASK_LO, int'(mask[31:0]), access);
      m_config(port, env.node[port], longint'(mask), 1);
      m_peer_disabled(port, env.node[peer]);
      $display(
          "%s: node %0d cleared in cycle %0d, %0d cycles into the hold, with %0d words on offer",
          name, env.node[peer], access, lead, words_held(port));
      while (env.cycle < access + env.guard_time + 50) @(negedge env.apb_vif[0].clk);
      mask = env.peer_mask(port);
      env.apb[port].write(REG_PEER_MASK_LO, int'(mask[31:0]));
      m_config(port, env.node[port], longint'(mask), 1);
      enabled = env.write_cycle[port];
    end

    default: $fatal(1, "unknown test %s", name);
  endcase

  release_ready(port, enabled);
  fresh_traffic(port, peer, "sent once both sides had restarted");
  expect_new_restart(port, peer, epoch_before, done_before, "the enable");
endtask
