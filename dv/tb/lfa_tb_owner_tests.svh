// Egress owner protection and class 3 standing credit, included in lfa_test

// Host beats of every adapter. Resync messages keep the fabric busy in a hang, so the
// watchdog of these tests looks at the hosts alone.
function automatic longint host_beats();
  longint total = 0;
  for (int port = 0; port < PORTS; port++)
  total += env.ingress[port].beats_accepted + env.egress[port].beats;
  return total;
endfunction

task automatic wait_all_delivered(int limit, string what);
  longint last = host_beats();
  longint moved = env.cycle;
  while (!env.hosts_idle() || m_pending_packets() != 0) begin
    @(negedge env.apb_vif[0].clk);
    if (host_beats() != last) begin
      last  = host_beats();
      moved = env.cycle;
    end else if (env.cycle - moved > limit) begin
      m_dump();
      $fatal(1, "%s: %s, no host beat for %0d cycles with %0d packets pending", name, what, limit,
             m_pending_packets());
    end
  end
endtask

function automatic int whole_packets(lfa_packet packets[$]);
  int count = 0;
  foreach (packets[index]) count += packets[index].delivered;
  return count;
endfunction

task automatic expect_no_cut(int port);
  expect_counter(port, CNT_CUT_SHORT, 0, "CUT_SHORT");
  expect_counter(port, CNT_OWNER_IDLE, 0, "OWNER_IDLE");
endtask

task automatic run_owner();
  case (name)
    "owner_reserve_zero": begin
      // The owner's host pauses at the chunk boundary after cell 11, and the egress frees every
      // chunk of the owner. A second source then takes the whole pool of the class with a packet
      // that waits behind the open one, and the owner needs a chunk when it resumes. The pause
      // comes one beat into cell 12 because the source holds a full cell back until the next beat
      // of its packet.
      int cls = $urandom_range(2);
      int dest = 0;
      int owner = 1;
      int other = 2;
      int paused_beats = 12 * BEATS_PER_CELL + 1;
      lfa_packet packets[$];
      lfa_packet packet;
      longint started;
      longint start;
      env.extra_addr = '{REG_CLASS_POOL0 + 4 * cls, REG_OWNER_RESERVE};
      env.extra_data = '{2, 0};
      env.start();

      env.ingress[owner].pause_at[cls] = paused_beats;
      packet = new(env.node[dest], cls, 40 * CELL_BYTES);
      packets.push_back(packet);
      env.ingress[owner].push(packet);
      wait_beat(owner, cls, 1);
      started = env.cycle;
      start   = env.cycle;
      while (env.egress[dest].open_beats[cls] < 12 * BEATS_PER_CELL) begin
        @(negedge env.apb_vif[0].clk);
        if (env.cycle - start > 5000)
          $fatal(
              1,
              "%s: %0d beats of the first 12 cells left node %0d",
              name,
              env.egress[dest].open_beats[cls],
              env.node[dest]
          );
      end

      while (env.cycle - started < 600) @(negedge env.apb_vif[0].clk);
      packet = new(env.node[dest], cls, 8 * CELL_BYTES);
      packets.push_back(packet);
      env.ingress[other].push(packet);
      while (env.cycle - started < 2500) @(negedge env.apb_vif[0].clk);
      if (env.egress[dest].open_beats[cls] != 12 * BEATS_PER_CELL)
        $fatal(
            1,
            "%s: %0d beats of node %0d's packet out during the pause, expected %0d",
            name,
            env.egress[dest].open_beats[cls],
            env.node[owner],
            12 * BEATS_PER_CELL
        );
      env.ingress[owner].class_paused[cls] = 1'b0;

      wait_all_delivered(40_000, $sformatf(
                         "class %0d packets of nodes %0d and %0d at OWNER_RESERVE 0 did not drain",
                         cls,
                         env.node[owner],
                         env.node[other]
                         ));
      if (whole_packets(packets) != 2)
        $fatal(
            1, "%s: %0d of 2 class %0d packets arrived whole", name, whole_packets(packets), cls
        );
      expect_no_cut(dest);
    end

    "class3_standing_zero": begin
      // With no standing credit every class 3 chunk comes from CLASS_POOL[3], which holds two.
      // Three sources compete for it while the egress drains at 60%.
      lfa_packet packets[$];
      env.extra_addr = '{
          REG_STANDING,
          REG_OWNER_RESERVE,
          REG_CLASS_POOL0,
          REG_CLASS_POOL0 + 4,
          REG_CLASS_POOL0 + 8,
          REG_CLASS_POOL0 + 12
      };
      env.extra_data = '{0, 1, 2, 2, 2, 2};
      env.knobs.out_ready_pct = 60;
      env.start();

      for (int round = 0; round < 3; round++)
      for (int port = 1; port < PORTS; port++) begin
        lfa_packet packet = new(env.node[0], 3, pick_length(4 * CELL_BYTES + 1, 12 * CELL_BYTES));
        packets.push_back(packet);
        env.ingress[port].push(packet);
      end
      wait_all_delivered(40_000, "class 3 packets at STANDING 0 did not drain");
      if (whole_packets(packets) != packets.size())
        $fatal(
            1,
            "%s: %0d of %0d class 3 packets arrived whole",
            name,
            whole_packets(
                packets
            ),
            packets.size()
        );
      expect_no_cut(0);
    end

    "class3_owner_stall": begin
      // The other source's single cells take every chunk of CLASS_POOL[3] and wait behind the
      // owner's packet, which runs on its standing chunk. The egress port then stalls in the
      // middle of the owner's fourth cell for four owner idle times.
      int owner_idle = 1000 + $urandom_range(2000);
      int stall = 4 * owner_idle;
      int dest = 0;
      int owner = 1;
      int other = 2;
      int value;
      lfa_packet packet;
      longint start;
      env.extra_addr = '{REG_OWNER_IDLE};
      env.extra_data = '{owner_idle};
      env.start();

      for (int count = 0; count < 30; count++)
      env.send_to(other, dest, 3, pick_length(1, CELL_BYTES));
      wait_cycles(20 + $urandom_range(60));
      env.egress[dest].hold_source = env.node[owner];
      env.egress[dest].hold_class = 3;
      env.egress[dest].hold_beat = 3 * BEATS_PER_CELL + BEATS_PER_CELL / 2;
      env.egress[dest].hold_cycles = stall;
      packet = new(env.node[dest], 3, pick_length(10 * CELL_BYTES, 20 * CELL_BYTES));
      env.ingress[owner].push(packet);

      start = env.cycle;
      while (env.egress[dest].hold_source >= 0) begin
        @(negedge env.apb_vif[0].clk);
        if (env.cycle - start > 20_000)
          $fatal(
              1,
              "%s: node %0d's packet never had %0d beats out",
              name,
              env.node[owner],
              env.egress[dest].hold_beat
          );
      end
      $display("%s: egress of node %0d stalled at cycle %0d for %0d cycles, OWNER_IDLE %0d", name,
               env.node[dest], env.cycle, stall, owner_idle);
      wait_cycles(stall - 50);
      read_counter(dest, CNT_OWNER_IDLE, value);
      if (value != 0)
        $fatal(
            1,
            "%s: OWNER_IDLE counted %0d while only tready held node %0d's packet",
            name,
            value,
            env.node[owner]
        );
      wait_all_delivered(40_000, "class 3 packets after the egress stall did not drain");
      if (!packet.delivered)
        $fatal(
            1,
            "%s: node %0d's class 3 packet of %0d bytes did not arrive whole",
            name,
            env.node[owner],
            packet.length
        );
      expect_no_cut(dest);
    end

    default: run_standing();
  endcase
endtask
