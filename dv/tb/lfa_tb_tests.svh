// Directed and random tests, picked with +test=<name>

class lfa_test;
  // Park and power registers
  localparam int RegParkCtrl = 'h0B0;
  localparam int RegParkMask = 'h0C8;
  localparam int RegParkStatus = 'h0CC;
  localparam int CntParkDone = 52;
  localparam int IntLink = 3;
  localparam int IntPark = 4;

  lfa_env env;
  string  name;

  function new(lfa_env env, string name);
    this.env  = env;
    this.name = name;
  endfunction

  function int pick_length(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // Random traffic in both directions
  function void random_traffic(int packets, int low, int high, int classes = 'hF);
    for (int count = 0; count < packets; count++) begin
      int cls;
      do cls = $urandom_range(NUM_CLASSES - 1); while (!classes[cls]);
      env.send($urandom_range(PORTS - 1), cls, pick_length(low, high));
    end
  endfunction

  function void profile_traffic(int port, int rounds);
    for (int round = 0; round < rounds; round++) begin
      env.send(port, 3, pick_length(1, 19));
      env.send(port, 2, pick_length(180, 220));
      env.send(port, 0, 4114);
      if (round % 4 == 0) env.send(port, 1, pick_length(8192, 32768));
    end
  endfunction

  function void faulty(int port, int length, fault_e fault, int beat);
    lfa_packet packet = env.packet_to(port, $urandom_range(2), length);
    packet.fault = fault;
    packet.fault_beat = beat;
    packet.alternate_dst = env.node[port];
    env.ingress[port].push(packet);
    env.send(port, packet.cls, pick_length(1, 600));
  endfunction

  task wait_cycles(int cycles);
    repeat (cycles) @(negedge env.apb_vif[0].clk);
  endtask

  task automatic read_counter(int port, int index, output int value);
    env.apb[port].read(REG_COUNTER0 + 4 * index, value);
  endtask

  task automatic expect_counter(int port, int index, longint expected, string what);
    int value;
    read_counter(port, index, value);
    if (longint'(value) != expected)
      $fatal(
          1,
          "%s: node %0d %s counter is %0d, expected %0d",
          name,
          env.node[port],
          what,
          value,
          expected
      );
  endtask

  // LINK and PARK causes after a park change. Every link stayed up, as the switch saw it.
  task automatic expect_causes(int port, bit park_changed, string what);
    int status;
    bit link_changed = 1'b0;
    for (int link = 0; link < NUM_LINKS; link++)
      link_changed |= env.fabric.link_enable[port][link] && !env.fabric.link_is_up[port][link];
    env.apb[port].read(REG_INT_STATUS, status);
    if (status[IntPark] !== park_changed || status[IntLink] !== link_changed)
      $fatal(
          1,
          "%s: node %0d INT_STATUS %02x after the %s, expected PARK %0d and LINK %0d",
          name,
          env.node[port],
          status,
          what,
          park_changed,
          link_changed
      );
  endtask

  // Poll until a class has had a number of beats accepted in its open packet
  task automatic wait_beat(int port, int cls, int beat, int limit = 50_000);
    longint start = env.cycle;
    while (env.ingress[port].beat_index[cls] < beat) begin
      @(negedge env.apb_vif[0].clk);
      if (env.cycle - start > limit)
        $fatal(1, "%s: class %0d never reached beat %0d", name, cls, beat);
    end
  endtask

  task automatic wait_idle(int port, int limit = 200_000);
    longint start = env.cycle;
    while (!env.ingress[port].idle()) begin
      @(negedge env.apb_vif[0].clk);
      if (env.cycle - start > limit)
        $fatal(1, "%s: host %0d still has packets to send", name, port);
    end
  endtask

  task automatic wait_packets(int port, int cls, longint count, int limit);
    longint start = env.cycle;
    while (env.egress[port].class_packets[cls] < count || env.egress[port].open_beats[cls] != 0) begin
      @(negedge env.apb_vif[0].clk);
      if (env.cycle - start > limit)
        $fatal(
            1,
            "%s: node %0d delivered %0d class %0d packets in %0d cycles, expected %0d",
            name,
            env.node[port],
            env.egress[port].class_packets[cls],
            cls,
            limit,
            count
        );
    end
  endtask

  function void all_links();
    for (int port = 0; port < PORTS; port++)
    for (int link = 0; link < NUM_LINKS; link++) env.fabric.link_enable[port][link] = 1'b1;
  endfunction

  // Uniform random destinations from every adapter
  function void uniform_traffic(int packets, int low, int high, int classes = 'hF);
    for (int count = 0; count < packets; count++)
    for (int port = 0; port < PORTS; port++) begin
      int cls;
      int dest;
      do cls = $urandom_range(NUM_CLASSES - 1); while (!classes[cls]);
      do dest = $urandom_range(PORTS - 1); while (dest == port);
      env.send_to(port, dest, cls, pick_length(low, high));
    end
  endfunction

  // Links of different speeds, random gasket stalls and per-cell switch latency
  function void rough_fabric();
    all_links();
    env.knobs.switch_jitter = 48;
    env.knobs.switch_commit_words = 36;
    env.knobs.link_valid_pct = 95;
    env.knobs.link_valid_spread = 30;
    env.knobs.link_stall_permille = 3;
    env.knobs.link_stall_max = 60;
    env.knobs.class_switch_pct = 20;
    env.knobs.out_ready_pct = 90;
  endfunction

  function void lossy_fabric(int one_in);
    env.strict = 1'b0;
    env.loss_stale_cycles = 20_000;
    env.settle_check = 1'b1;
    env.resync_period = 1024;
    env.guard_time = 4096;
    env.knobs.drop_one_in = one_in;
    env.knobs.error_one_in = one_in;
  endfunction

  function void report_spray();
    $display("%s: %0d arrivals overtook an earlier cell of their flow, widest spread %0d cells",
             name, m_reorder_stat(0), m_reorder_stat(1));
    if (m_reorder_stat(0) == 0) $fatal(1, "%s: no cell arrived out of order", name);
  endfunction

  // Bytes per cycle against the host line rate, first beat to last beat
  function real line_share(longint bytes, longint first, longint last);
    if (last <= first) return 0.0;
    return real'(bytes) / real'(last - first + 1) / real'(BEAT_BYTES);
  endfunction

  function longint total_egress_bytes(int port);
    longint total = 0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) total += env.egress[port].class_bytes[cls];
    return total;
  endfunction

  // Host bytes accepted so far towards one adapter, from every other
  function longint offered_to(int port);
    longint total = 0;
    for (int source = 0; source < PORTS; source++)
    if (env.ingress[source].bytes_to.exists(env.node[port]))
      total += env.ingress[source].bytes_to[env.node[port]];
    return total;
  endfunction

  function bit all_hosts_busy();
    for (int port = 0; port < PORTS; port++) if (env.ingress[port].idle()) return 1'b0;
    return 1'b1;
  endfunction

  // Most of the reorder buffer to class 0, within the software rules on pools and owner reserve.
  // The small pools are written first, so that the pools never add up to more than the buffer.
  function int wide_pool();
    int rest = NUM_LINKS == 4 ? 3 : 9;
    int pool = ROB_CHUNKS - 3 * rest - rest - 1;
    for (int cls = 1; cls < NUM_CLASSES; cls++) begin
      env.extra_addr.push_back(REG_CLASS_POOL0 + 4 * cls);
      env.extra_data.push_back(rest);
    end
    env.extra_addr.push_back(REG_CLASS_POOL0);
    env.extra_data.push_back(pool);
    return pool;
  endfunction

  function void stall_everywhere(int percent);
    env.knobs.in_valid_pct   = percent;
    env.knobs.out_ready_pct  = percent;
    env.knobs.link_ready_pct = percent;
    env.knobs.link_valid_pct = percent;
  endfunction

  `include "lfa_tb_extra_tests.svh"
  `include "lfa_tb_loss_tests.svh"
  `include "lfa_tb_csr_tests.svh"
  `include "lfa_tb_admit_tests.svh"
  `include "lfa_tb_c3_tests.svh"
  `include "lfa_tb_c3tx_tests.svh"
  `include "lfa_tb_owner_tests.svh"
  `include "lfa_tb_sync_tests.svh"
  `include "lfa_tb_link_tests.svh"
  `include "lfa_tb_standing_tests.svh"
  `include "lfa_tb_disable_tests.svh"
  `include "lfa_tb_restart_tests.svh"

  task run();
    case (name)
      "smoke": begin
        env.start();
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          env.send(0, cls, 64);
          env.send(1, cls, 300);
        end
      end

      "link_init_echo": begin
        env.knobs.switch_init_start = 'h0100;
        env.start();
        env.send(0, 1, 300);
        env.send(1, 2, 300);
      end

      "single_cell": begin
        env.start();
        random_traffic(300, 1, 256);
      end

      "max_packet": begin
        env.start();
        env.send(0, 0, MAX_PKT_BYTES);
        env.send(1, 1, MAX_PKT_BYTES);
        env.send(0, 3, 40);
        env.send(0, 1, MAX_PKT_BYTES);
        env.send(1, 2, MAX_PKT_BYTES - 1);
      end

      "profiles": begin
        env.start();
        profile_traffic(0, 8);
        profile_traffic(1, 8);
      end

      "mixed_classes": begin
        env.start();
        random_traffic(250, 1, 2000);
      end

      "mixed_long": begin
        env.start();
        random_traffic(2000, 1, 4000);
        profile_traffic(0, 20);
      end

      "class_interleave": begin
        env.knobs.class_switch_pct = 50;
        env.start();
        random_traffic(140, 1, 3000);
        profile_traffic(0, 4);
        env.wait_drained();
        if (m_insertions() == 0) $fatal(1, "class_interleave: no packet was inserted at egress");
        $display("egress insertions %0d", m_insertions());
      end

      "class_interleave_cells": begin
        // Every class sends packets of one full cell and one beat, with a class switch at
        // every beat. The held cells of several classes then close in consecutive beats, each
        // with the one-beat cell behind it, so seg pushes two cells a cycle into its enqueue
        // FIFO, which drains one a cycle.
        env.knobs.class_switch_pct = 100;
        env.start();
        for (int count = 0; count < 30; count++)
        for (int cls = 0; cls < NUM_CLASSES; cls++)
        env.send(count % 2, cls, CELL_BYTES + pick_length(1, BEAT_BYTES));
      end

      "backpressure": begin
        // The switch model serves classes strictly and this traffic keeps the links full, so a
        // class 0 cell can wait there for thousands of cycles. The loss timeout must outlast the
        // fabric, as the software rules ask, or such a cell is taken for lost.
        env.extra_addr = '{REG_LOSS_TIMEOUT};
        env.extra_data = '{32_768};
        stall_everywhere(60);
        env.knobs.class_switch_pct = 30;
        env.start();
        random_traffic(150, 1, 2500);
      end

      "long_backpressure": begin
        // The switch model serves classes strictly and this traffic keeps the links full, so a
        // class 0 cell can wait there for thousands of cycles. The loss timeout must outlast the
        // fabric, as the software rules ask, or such a cell is taken for lost.
        env.extra_addr = '{REG_LOSS_TIMEOUT};
        env.extra_data = '{32_768};
        stall_everywhere(35);
        env.knobs.class_switch_pct = 30;
        env.start();
        random_traffic(1500, 1, 5000);
        profile_traffic(1, 20);
      end

      "malformed_keep": begin
        env.start();
        faulty(0, 100, FAULT_KEEP_HOLE, 0);
        faulty(0, 1000, FAULT_KEEP_HOLE, 3);
        faulty(1, 600, FAULT_KEEP_HOLE, 8);
      end

      "malformed_short": begin
        env.start();
        faulty(0, 500, FAULT_SHORT_BEAT, 0);
        faulty(0, 1000, FAULT_SHORT_BEAT, 5);
        faulty(1, 2000, FAULT_SHORT_BEAT, BEATS_PER_CELL);
      end

      "malformed_field": begin
        env.start();
        faulty(0, 500, FAULT_USER_MISMATCH, 0);
        faulty(0, 1000, FAULT_DEST_CHANGE, 2);
        faulty(1, 2000, FAULT_DEST_CHANGE, BEATS_PER_CELL);
      end

      "malformed_long": begin
        env.start();
        env.send(0, 1, MAX_PKT_BYTES + 3 * BEAT_BYTES);
        env.send(0, 1, 700);
      end

      "malformed_dest": begin
        lfa_packet packet;
        env.start();
        packet = new(7, 0, 300);
        env.ingress[0].push(packet);
        packet = new(env.node[0], 2, 40);
        env.ingress[0].push(packet);
        env.send(0, 0, 800);
      end

      "admit_drop": begin
        // Class 0 gets 12 slots and no shared ones: class 3 takes the rest as its reserve
        env.extra_addr = '{REG_RESERVE0, REG_RESERVE0 + 12};
        env.extra_data = '{12, NUM_LINKS == 4 ? 228 : 948};
        env.egress[1].stall = 1'b1;
        env.start();
        for (int count = 0; count < 120; count++) env.send(0, 0, pick_length(1024, 4096));
        env.send(0, 3, 100);
        repeat (25_000) @(negedge env.apb_vif[0].clk);
        env.checkpoint();
        env.egress[1].stall = 1'b0;
        env.wait_drained();
        if (m_inferred(0, 0) == 0 || m_inferred(0, 1) == 0)
          $fatal(
              1,
              "admit_drop: no admission drop (%0d) or ceiling abort (%0d) took place",
              m_inferred(
                  0, 0
              ),
              m_inferred(
                  0, 1
              )
          );
      end

      "egress_stall": begin
        env.egress[1].stall = 1'b1;
        env.start();
        random_traffic(120, 1, 1024, 'h7);
        profile_traffic(1, 4);
        repeat (20_000) @(negedge env.apb_vif[0].clk);
        env.checkpoint();
        env.egress[1].stall = 1'b0;
      end

      "reset_mid": begin
        lfa_packet packet;
        env.strict = 1'b0;
        env.knobs.class_switch_pct = 20;
        env.start();
        random_traffic(150, 1, 3000);
        repeat (6_000) @(negedge env.apb_vif[0].clk);
        env.reset_adapter(0);

        // APB and AXI access in the first cycle after reset
        packet = env.packet_to(0, 2, 500);
        env.ingress[0].push(packet);
        env.apb[0].expect_read(REG_ID, LFA_ID_VALUE);
        env.apb[0].expect_read(REG_CTRL, 0, 1);
        env.configure(0);
        random_traffic(100, 1, 3000);
      end

      "registers": begin
        int value;
        env.start();
        env.apb[0].expect_read(REG_ID, LFA_ID_VALUE);
        env.apb[1].expect_read(REG_LOSS_TIMEOUT, 2048);
        env.apb[1].expect_read(REG_IDLE_TIME, 1024);
        env.apb[1].expect_read(REG_OWNER_IDLE, (1 << 20) - 1);
        env.apb[1].expect_read(REG_PACER_RATE, NUM_LINKS == 4 ? 256 : 512);
        env.apb[1].expect_read(REG_SOURCE_CAP, 0);
        env.apb[1].expect_read(REG_STANDING, 1);
        env.apb[1].expect_read(REG_OWNER_RESERVE, NUM_LINKS == 4 ? 2 : 4);
        env.apb[1].expect_read(REG_LINK_INIT_TIMEOUT, 1024);
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          env.apb[1].expect_read(REG_RESERVE0 + 4 * cls,
                                 (NUM_LINKS == 4 ? 8 : 32) * (cls == 3 ? 2 : 1));
          env.apb[1].expect_read(REG_ADMIT_SHIFT0 + 4 * cls, 'h506);
          env.apb[1].expect_read(REG_CLASS_POOL0 + 4 * cls, NUM_LINKS == 4 ? 4 : 16);
        end
        for (int cls = 0; cls < 3; cls++) env.apb[1].expect_read(REG_DWRR_QUANTUM0 + 4 * cls, 2048);
        env.apb[1].expect_read(REG_RESYNC_PERIOD, env.resync_period);
        env.apb[1].expect_read(REG_NODE_ID, env.node[1]);
        env.apb[1].expect_read(REG_BUILD, {
                               8'd0, 8'(BEAT_BYTES), 8'(NUM_NODES), 4'(NUM_LINKS), BUILD_CODE});
        env.apb[1].expect_read(REG_EGRESS_WEIGHT, 'h0001_0101);
        env.apb[1].expect_read(REG_LINK_ALLOC, {4{8'(env.link_alloc)}});
        env.apb[1].expect_read(REG_INT_ENABLE, 0);
        env.apb[1].read(REG_COUNTER0 + 4 * 30, value, 1'b1);
        if (value != 0) $fatal(1, "registers: reserved counter 30 read %08x", value);

        // Status after both flows synchronised on link 0
        for (int port = 0; port < PORTS; port++) begin
          int peer_bit = 1 << env.node[env.other(port)];
          env.apb[port].expect_read(REG_TX_SYNC_LO, peer_bit);
          env.apb[port].expect_read(REG_RX_SYNC_LO, peer_bit);
          env.apb[port].expect_read(REG_LINK_STATUS, 'h0101, 'h00FF_FFFF);
        end

        // Read-only and unmapped addresses
        env.apb[0].write(REG_ID, 0, 1'b1);
        env.apb[0].write(REG_BUILD, 0, 1'b1);
        env.apb[0].read(12'hFFC, value, 1'b1);
        if (value != 0) $fatal(1, "registers: unmapped read returned %08x", value);
        env.apb[0].read(12'h300, value, 1'b1);
        env.apb[0].expect_read(REG_ID, LFA_ID_VALUE);

        // Read-write round trip on a field that does not disturb traffic
        env.apb[0].write(REG_INT_ENABLE, 'hFFFF_FFFF);
        env.apb[0].expect_read(REG_INT_ENABLE, 'h1F);
        env.apb[0].write(REG_INT_ENABLE, 0);

        // Counters clear on write
        env.send(0, 3, 20);
        env.wait_drained();
        env.apb[0].expect_read(REG_COUNTER0 + 4 * CNT_PKT_IN0 + 12, 1);
        env.apb[1].expect_read(REG_COUNTER0 + 4 * CNT_PKT_DELIVERED0 + 12, 1);
        env.apb[0].write(REG_COUNTER0 + 4 * CNT_PKT_IN0 + 12, 'h1234);
        env.apb[0].expect_read(REG_COUNTER0 + 4 * CNT_PKT_IN0 + 12, 0);
        m_clear_counter(0, CNT_PKT_IN0 + 3);
      end

      "latency": begin
        longint start_cycle;
        longint elapsed;
        env.start();
        env.send(0, 3, 200);
        env.wait_drained();
        repeat (2_000) @(negedge env.apb_vif[0].clk);
        start_cycle = env.ingress[0].beats_accepted;
        env.send(0, 3, 200);
        wait (env.ingress[0].beats_accepted > start_cycle);
        start_cycle = env.ingress[0].last_beat_cycle;
        env.wait_drained();
        elapsed = env.egress[1].last_beat_cycle - start_cycle + 1;
        $display("latency: 200-byte class-3 packet took %0d cycles (switch latency %0d)", elapsed,
                 env.knobs.switch_latency);
        if (elapsed > 90 + env.knobs.switch_latency)
          env.missed_target(
              $sformatf("latency: %0d cycles, target %0d", elapsed, 90 + env.knobs.switch_latency));
      end

      "review_r2_ceiling": begin
        // Classes 0 to 2 flood a ghost peer that never answers. Each class sends a packet of 5/8 of
        // its ceiling, a second that reaches the ceiling part way, and a third that admission refuses.
        int ceiling_slots = NUM_LINKS == 4 ? 64 : 256;
        int flood_bytes = ceiling_slots * 5 / 8 * CELL_BYTES;
        longint pushed;
        lfa_packet command;
        env.ghost_node = 9;
        env.extra_peers[0] = longint'(1) << env.ghost_node;
        env.knobs.class3_first = 1'b1;
        // Reserves that fill the buffer leave no shared slot, so each class is held to its own
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          env.extra_addr.push_back(REG_RESERVE0 + 4 * cls);
          env.extra_data.push_back(ceiling_slots);
        end
        env.start();
        for (int round = 0; round < 3; round++)
        for (int cls = 0; cls < 3; cls++) begin
          lfa_packet packet = new(env.ghost_node, cls, flood_bytes);
          env.ingress[0].push(packet);
        end

        // Command to the healthy peer once every flooded class sits at its ceiling
        while (env.ingress[0].pending[0].size() > 1 || env.ingress[0].pending[1].size() > 1 ||
               env.ingress[0].pending[2].size() > 1 || env.ingress[0].accepted[0].size() +
               env.ingress[0].accepted[1].size() + env.ingress[0].accepted[2].size() < 7)
        @(negedge env.apb_vif[0].clk);
        command = env.packet_to(0, 3, 200);
        env.ingress[0].push(command);
        pushed = env.cycle;
        while (env.ingress[0].accepted[3].size() == 0) @(negedge env.apb_vif[0].clk);
        if (command.first_cycle - pushed > 1)
          $fatal(
              1,
              "%s: class-3 command waited %0d cycles for its first beat",
              name,
              command.first_cycle - pushed
          );
        wait_packets(1, 3, 1, 5000);
        $display(
            "%s: class-3 command accepted after %0d cycles, delivered %0d cycles after its last beat",
            name, command.first_cycle - pushed, env.latencies[1][3][0]);

        // One ceiling abort and one refusal per flooded class
        wait_idle(0);
        wait_cycles(100);
        expect_counter(0, CNT_CEILING_ABORT, m_inferred(0, 1), "CEILING_ABORT");
        expect_counter(0, CNT_ADMIT_DROP, m_inferred(0, 0), "ADMIT_DROP");
        if (m_inferred(0, 1) != 3 || m_inferred(0, 0) != 3)
          $fatal(
              1,
              "%s: model expects %0d ceiling aborts and %0d refusals, the flood was meant to give 3 each",
              name,
              m_inferred(
                  0, 1
              ),
              m_inferred(
                  0, 0
              )
          );
      end

      "review_r3_host_pause": begin
        longint pause_start;
        env.start();
        env.ingress[0].pause_at[0] = 5 * BEATS_PER_CELL + 3;
        env.send(0, 0, 16 * CELL_BYTES);
        wait_beat(0, 0, 5 * BEATS_PER_CELL + 3);
        env.send(0, 1, MAX_PKT_BYTES);

        // Hold class 0 well past the loss timeout and until class 1 is through
        pause_start = env.cycle;
        wait_packets(1, 1, 1, 30_000);
        while (env.cycle - pause_start < 2 * 2048 + 1000) @(negedge env.apb_vif[0].clk);
        $display("%s: class 0 held for %0d cycles", name, env.cycle - pause_start);
        env.ingress[0].class_paused[0] = 1'b0;
        env.wait_drained();
        if (env.latencies[1][0].size() != 1 || env.latencies[1][1].size() != 1)
          $fatal(
              1,
              "%s: %0d whole class-0 and %0d whole class-1 packets, expected 1 each",
              name,
              env.latencies[1][0].size(),
              env.latencies[1][1].size()
          );
        expect_counter(1, CNT_LOST_CELL, 0, "LOST_CELL");
        expect_counter(1, CNT_CUT_SHORT, 0, "CUT_SHORT");
      end

      "review_r5_credit_return": begin
        // Six whole cells and one beat of the seventh: the VOQ empties at N = 6 inside granted chunk 1
        env.start();
        env.ingress[0].pause_at[0] = 6 * BEATS_PER_CELL + 1;
        env.send(0, 0, 13 * CELL_BYTES - 100);
        wait_beat(0, 0, 6 * BEATS_PER_CELL + 1);
        for (int count = 0; count < 2; count++) env.send(0, 2, 24 * 1024);
        wait_cycles(1024 + 1000);
        expect_counter(0, CNT_CREDIT_RETURN, 1, "CREDIT_RETURN while class 0 waits");
        env.ingress[0].class_paused[0] = 1'b0;
        env.wait_drained();
        if (env.latencies[1][0].size() != 1)
          $fatal(1, "%s: the paused class-0 packet did not arrive whole", name);
        expect_counter(1, CNT_LOST_CELL, 0, "LOST_CELL");
        expect_counter(1, CNT_CUT_SHORT, 0, "CUT_SHORT");
      end

      "review_r8_class3_vs_class0": begin
        // With two adapters the second class-0 flow runs the other way. It shares the links that
        // carry the grants for the class-3 flow. The latency rise is taken against class 3 alone at
        // the same rate, because class 3 is allowed to wait for its own traffic.
        int period = 13;
        int commands = 1000;
        longint alone_p99;
        longint loaded_p99;
        longint start_cycle;
        longint offered;
        real rate;
        all_links();
        env.knobs.class3_first = 1'b1;
        env.start();
        for (int count = 0; count < 300; count++) begin
          env.send(0, 3, 200);
          wait_cycles(period);
        end
        wait_packets(1, 3, 300, 5000);
        alone_p99 = env.percentile(1, 3, 99);
        env.latencies[1][3].delete();

        for (int count = 0; count < 60; count++) env.send(0, 0, 4114);
        for (int count = 0; count < 110; count++) env.send(1, 0, 4114);
        wait_cycles(2000);
        start_cycle = env.cycle;
        offered = env.egress[1].class_bytes[3];
        for (int count = 0; count < commands; count++) begin
          env.send(0, 3, 200);
          wait_cycles(period);
        end
        wait_packets(1, 3, 300 + commands, 20_000);
        rate = real'(env.egress[1].class_bytes[3] - offered) / real'(env.egress[1].class_last_cycle[3] - start_cycle);
        loaded_p99 = env.percentile(1, 3, 99);
        $display(
            "%s: class 3 offered %.1f%% of line rate, delivered %.1f%%, p99 latency %0d cycles alone, %0d under class-0 load",
            name, 100.0 * 200 / period / BEAT_BYTES, 100.0 * rate / BEAT_BYTES, alone_p99,
            loaded_p99);
        $display("%s: class-0 packets delivered %0d and %0d", name, env.egress[1].class_packets[0],
                 env.egress[0].class_packets[0]);
        if (env.latencies[1][3].size() != commands)
          $fatal(
              1,
              "%s: %0d of %0d class-3 packets arrived whole",
              name,
              env.latencies[1][3].size(),
              commands
          );
        if (rate < 0.95 * 200 / period)
          $fatal(
              1, "%s: class 3 delivered %.2f B/cycle of %.2f offered", name, rate, 200.0 / period
          );
        if (loaded_p99 > alone_p99 + 80)
          env.missed_target($sformatf(
                            "%s: class-3 p99 latency rose by %0d cycles under class-0 load, the target is at most 80",
                            name,
                            loaded_p99 - alone_p99
                            ));
      end

      "review_r10_tid": begin
        env.knobs.class_switch_pct = 50;
        env.knobs.out_ready_pct = 70;
        env.start();
        random_traffic(200, 1, 3000);
        profile_traffic(0, 4);
        profile_traffic(1, 4);
        env.wait_drained();
        $display("%s: %0d and %0d class insertions at egress, %0d and %0d packets matched", name,
                 env.egress[0].insertions, env.egress[1].insertions, env.matched[0],
                 env.matched[1]);
        if (env.egress[0].insertions + env.egress[1].insertions == 0)
          $fatal(1, "%s: no class was inserted at egress, so the boundary check saw nothing", name);
      end

      "case_link_reset_alone": begin
        int status;
        longint start;
        env.strict = 1'b0;
        env.event_counters = 1'b1;
        env.knobs.switch_init_start = 'h0200;
        env.knobs.class_switch_pct = 20;
        env.start();
        m_arm_holdoff(0);
        random_traffic(120, 1, 3000);
        wait_cycles(5000);
        env.reset_adapter(0);

        // LINK_INIT comes first, and the link is UP again before the restart
        start = env.cycle;
        while (env.fabric.first_type_after_reset[0][0] < 0) begin
          @(negedge env.apb_vif[0].clk);
          if (env.cycle - start > 2000) $fatal(1, "%s: no cell on link 0 after the reset", name);
        end
        if (env.fabric.first_type_after_reset[0][0] != CT_LINK_INIT)
          $fatal(
              1,
              "%s: first cell after the reset has type %0d, not LINK_INIT",
              name,
              env.fabric.first_type_after_reset[0][0]
          );
        env.configure(0);
        do begin
          env.apb[0].read(REG_LINK_STATUS, status);
          if (env.cycle - start > 5000)
            $fatal(1, "%s: link 0 not UP %0d cycles after the reset", name, env.cycle - start);
        end while (status[8] !== 1'b1);
        $display("%s: link 0 UP %0d cycles after the reset, after %0d LINK_INIT", name,
                 env.cycle - start, env.fabric.inits_after_reset[0][0]);
        env.wait_synced();
        random_traffic(120, 1, 3000);
        env.wait_drained();
        for (int port = 0; port < PORTS; port++) expect_counter(port, CNT_OVERRUN, 0, "OVERRUN");
      end

      "case_double_reset_guard": begin
        lfa_packet old_packet;
        longint synced_cycle;
        env.strict = 1'b0;
        env.start();
        m_arm_holdoff(0);
        old_packet = env.packet_to(0, 0, 64 * CELL_BYTES);
        env.ingress[0].push(old_packet);
        wait_beat(0, 0, 20 * BEATS_PER_CELL);
        env.reset_adapter(0);
        env.configure(0);
        env.wait_synced();
        synced_cycle = env.cycle;

        // Second reset in mid-packet, inside the guard time that the first restart started
        old_packet   = env.packet_to(0, 0, 64 * CELL_BYTES);
        env.ingress[0].push(old_packet);
        wait_beat(0, 0, 8 * BEATS_PER_CELL);
        if (env.cycle - synced_cycle >= env.guard_time)
          $fatal(
              1,
              "%s: second reset %0d cycles after the restart, not inside the guard time",
              name,
              env.cycle - synced_cycle
          );
        env.reset_adapter(0);
        env.configure(0);
        env.wait_synced();
        for (int count = 0; count < 8; count++) begin
          env.send(0, 0, pick_length(300, 3000));
          env.send(0, 1, pick_length(300, 3000));
        end
        env.wait_drained();
        $display("%s: %0d packets matched at node %0d, %0d cut short", name, env.matched[1],
                 env.node[1], m_inferred(1, 2));
        expect_counter(1, CNT_RESTART_DONE, 3, "RESTART_DONE");
      end

      "case_class3_rate": begin
        // Beyond its standing credit class 3 is granted on demand at the pacer rate, which is line
        // rate, so a working design delivers close to it. Standing credit alone gives one chunk per
        // grant round trip, under 30%. We fail below 50%, which separates the two with room for the
        // start-up round trips and the control cells on the links.
        real rate;
        all_links();
        env.start();
        for (int count = 0; count < 48; count++) env.send(0, 3, 8192);
        env.wait_drained();
        rate = real'(env.egress[1].class_bytes[3]) /
            real'(env.egress[1].class_last_cycle[3] - env.egress[1].class_first_cycle[3] + 1);
        $display("%s: class 3 delivered %.2f B/cycle, %.1f%% of line rate", name, rate,
                 100.0 * rate / BEAT_BYTES);
        $display("%s: %0d of 48 packets arrived whole", name, env.latencies[1][3].size());
        if (rate < 0.5 * BEAT_BYTES)
          $fatal(
              1, "%s: class 3 rate %.1f%% of line rate, below 50%%", name, 100.0 * rate / BEAT_BYTES
          );
      end

      "case_reset_first_cycle": begin
        lfa_packet packet;
        int value;
        longint release_cycle;
        env.strict = 1'b0;
        env.event_counters = 1'b1;
        env.knobs.class_switch_pct = 20;
        env.start();
        random_traffic(100, 1, 3000);
        wait_cycles(4000);

        // Reset by hand so the APB setup and the AXI beat go out in the cycle rst_ni rises
        @(negedge env.apb_vif[0].clk);
        env.apb_vif[0].rst_n = 1'b0;
        env.in_reset[0] = 1'b1;
        env.enabled[0] = 1'b0;
        env.fabric.in_reset[0] = 1'b1;
        m_adapter_reset(0);
        env.fabric.adapter_reset(0);
        env.ingress[0].clear();
        env.apb[0].idle();
        env.ingress[0].paused = 1'b1;
        packet = env.packet_to(0, 2, 500);
        env.ingress[0].push(packet);
        repeat (16) @(negedge env.apb_vif[0].clk);
        env.apb_vif[0].rst_n = 1'b1;
        env.in_reset[0] = 1'b0;
        env.reset_end[0] = env.cycle;
        env.fabric.in_reset[0] = 1'b0;
        release_cycle = env.cycle;
        env.ingress[0].paused = 1'b0;
        env.ingress[0].drive();
        fork
          begin
            env.apb[0].wait_allowed = 1;
            env.apb[0].read(REG_RESYNC_PERIOD, value, 1'b0, 1'b1);
          end
          // tready stays low through the reset and until CTRL.enable is set
          for (int count = 0; count < 20; count++) begin
            #4;
            if (env.host_vif[0].in_tready !== 1'b0)
              $fatal(1, "%s: tready high %0d cycles after rst_ni rose", name, count);
            @(negedge env.apb_vif[0].clk);
          end
        join
        // The run goes on after a wrong read so the AXI side is checked too, and fails at the end
        if (env.apb[0].last_waited != 1 || value != 4096) begin
          $display(
              "ERROR: %s: first APB read after reset took %0d wait states and read %0d, expected 1 and 4096",
              name, env.apb[0].last_waited, value);
          env.apb[0].mismatches++;
        end
        env.configure(0);
        env.wait_synced();
        if (packet.first_cycle <= release_cycle + 20)
          $fatal(
              1,
              "%s: beat accepted at cycle %0d, before the port was enabled",
              name,
              packet.first_cycle
          );
        random_traffic(40, 1, 3000);
        env.wait_drained();
        if (!packet.delivered)
          $fatal(1, "%s: the packet offered at reset release was not delivered", name);
      end

      "spray4": begin
        rough_fabric();
        env.settle_check = 1'b1;
        env.start();
        uniform_traffic(40, 1, 5000);
        profile_traffic(0, 3);
        env.wait_drained();
        report_spray();
      end

      "loss4", "loss4_long": begin
        rough_fabric();
        lossy_fabric(name == "loss4" ? 1000 : 10_000);
        env.start();
        uniform_traffic(name == "loss4" ? 40 : 400, 1, 6000);
        env.wait_drained();
        report_spray();
        $display("%s: switch dropped %0d cells and corrupted %0d", name, env.fabric.cells_dropped,
                 env.fabric.cells_corrupted);
        if (env.fabric.cells_dropped == 0 || env.fabric.cells_corrupted == 0)
          $fatal(1, "%s: the fabric lost or corrupted no cell", name);
      end

      "reorder_window": begin
        // One cell of a heavy flow is held back while the rest pass it, until the class pool is used
        int pool;
        all_links();
        pool = wide_pool();
        env.extra_addr.push_back(REG_LOSS_TIMEOUT);
        env.extra_data.push_back(20_000);
        env.fabric.hold_type = CT_DATA;
        env.fabric.hold_source = 0;
        env.fabric.hold_class = 0;
        env.fabric.hold_seq = 9;
        env.fabric.hold_count = 1;
        env.fabric.hold_cycles = 6000;
        env.start();
        for (int count = 0; count < 12; count++) env.send(0, 0, MAX_PKT_BYTES);
        env.wait_drained();
        $display("%s: widest spread %0d cells with a pool of %0d chunks", name, m_reorder_stat(1),
                 pool);
        if (m_reorder_stat(1) < 3 * pool)
          $fatal(
              1,
              "%s: the spread reached only %0d cells, the pool allows %0d",
              name,
              m_reorder_stat(
                  1
              ),
              4 * pool
          );
      end

      "restart4": begin
        lfa_packet packet;
        int value;
        int done_before[PORTS];
        int epoch_to[PORTS];
        int epoch_from[PORTS];
        int victim = 2;
        rough_fabric();
        env.strict = 1'b0;
        env.start();
        m_arm_holdoff(victim);
        for (int port = 0; port < PORTS; port++)
        if (port != victim) read_counter(port, CNT_RESTART_DONE, done_before[port]);
        for (int port = 0; port < PORTS; port++) begin
          epoch_to[port]   = m_flow_epoch(port, victim);
          epoch_from[port] = m_flow_epoch(victim, port);
        end
        uniform_traffic(30, 1, 4000);
        wait_cycles(6000);

        // Reset by hand so that every port sees an access in the first cycle after the reset
        @(negedge env.apb_vif[victim].clk);
        env.apb_vif[victim].rst_n = 1'b0;
        env.in_reset[victim] = 1'b1;
        env.enabled[victim] = 1'b0;
        env.fabric.in_reset[victim] = 1'b1;
        m_adapter_reset(victim);
        env.fabric.adapter_reset(victim);
        env.ingress[victim].clear();
        env.apb[victim].idle();
        env.ingress[victim].paused = 1'b1;
        packet = env.packet_to(victim, 1, 700);
        env.ingress[victim].push(packet);
        repeat (16) @(negedge env.apb_vif[victim].clk);
        env.apb_vif[victim].rst_n = 1'b1;
        env.in_reset[victim] = 1'b0;
        env.reset_end[victim] = env.cycle;
        env.fabric.in_reset[victim] = 1'b0;
        env.ingress[victim].paused = 1'b0;
        env.ingress[victim].drive();
        fork
          begin
            env.apb[victim].wait_allowed = 1;
            env.apb[victim].read(REG_DRAIN_TIME, value, 1'b0, 1'b1);
          end
          for (int count = 0; count < 20; count++) begin
            #4;
            if (env.host_vif[victim].in_tready !== 1'b0)
              $fatal(1, "%s: tready high %0d cycles after rst_ni rose", name, count);
            @(negedge env.apb_vif[victim].clk);
          end
        join
        if (env.apb[victim].last_waited != 1 || value != 256) begin
          $display(
              "ERROR: %s: first APB read after reset took %0d wait states and read %0d, expected 1 and 256",
              name, env.apb[victim].last_waited, value);
          env.apb[victim].mismatches++;
        end

        // The others keep sending to the restarted adapter and receiving from it
        uniform_traffic(10, 1, 4000);
        env.configure(victim);
        env.wait_synced();
        $display("%s: all flows synchronised %0d cycles after the reset", name,
                 env.cycle - env.reset_end[victim]);
        for (int port = 0; port < PORTS; port++)
        if (port != victim) begin
          read_counter(port, CNT_RESTART_DONE, value);
          if (value <= done_before[port])
            $fatal(
                1, "%s: node %0d finished no restart for the reset adapter", name, env.node[port]
            );
          if (m_flow_epoch(
                  port, victim
              ) == epoch_to[port] || m_flow_epoch(
                  victim, port
              ) == epoch_from[port])
            $fatal(
                1,
                "%s: the flows between node %0d and the reset adapter kept their epochs",
                name,
                env.node[port]
            );
        end
        uniform_traffic(20, 1, 4000);
        env.wait_drained();
        if (!packet.delivered)
          $fatal(1, "%s: the packet offered at reset release was not delivered", name);
        for (int port = 0; port < PORTS; port++)
        if (port != victim && m_flow_next_seq(port, victim, 0) > 4096)
          $fatal(1, "%s: node %0d did not restart its sequence numbers", name, env.node[port]);
      end

      "link_flap4": begin
        longint start;
        longint words_before;
        int status;
        int port = 1;
        int link = NUM_LINKS - 2;
        rough_fabric();
        lossy_fabric(0);
        env.start();
        uniform_traffic(60, 1, 5000);
        wait_cycles(500);

        // Link-up falls in the middle of a cell in either direction
        start = env.cycle;
        while (!(env.fabric.sending[port][link] != null && env.fabric.send_index[port][link] > 1 &&
                 env.fabric.sending[port][link].total - env.fabric.send_index[port][link] > 2) &&
               env.fabric.assembling[port][link] == null) begin
          @(negedge env.apb_vif[0].clk);
          if (env.cycle - start > 20_000)
            $fatal(1, "%s: no cell on link %0d.%0d", name, port, link);
        end
        env.fabric.link_enable[port][link] = 1'b0;
        wait_cycles(400);
        env.fabric.link_enable[port][link] = 1'b1;
        start = env.cycle;
        do begin
          env.apb[port].read(REG_LINK_STATUS, status);
          if (env.cycle - start > 5000)
            $fatal(1, "%s: link %0d.%0d not UP again", name, port, link);
        end while (status[8+link] !== 1'b1);
        $display("%s: link %0d.%0d UP %0d cycles after link-up returned", name, port, link,
                 env.cycle - start);
        words_before = env.fabric.rx_words[port][link] + env.fabric.tx_words[port][link];
        uniform_traffic(20, 1, 5000);
        env.wait_drained();
        if (env.fabric.rx_words[port][link] + env.fabric.tx_words[port][link] - words_before < 1000)
          $fatal(1, "%s: link %0d.%0d carried little traffic after it came back", name, port, link);
      end

      "lost_grant": begin
        all_links();
        env.settle_check = 1'b1;
        env.fabric.drop_type = CT_GRANT;
        env.fabric.drop_source = 1;
        env.fabric.drop_class = 0;
        env.fabric.drop_count = 3;
        env.start();
        for (int count = 0; count < 24; count++) env.send(0, 0, pick_length(4000, 12_000));
        env.send(0, 1, 3000);
        env.wait_drained();
        if (env.fabric.drop_count != 0)
          $fatal(1, "%s: only %0d grants dropped", name, 3 - env.fabric.drop_count);
        if (env.latencies[1][0].size() != 24)
          $fatal(
              1, "%s: %0d of 24 class-0 packets arrived whole", name, env.latencies[1][0].size()
          );
      end

      "timeout_race": begin
        int loss_timeout = 400;
        int sweep = 2 * NUM_NODES * 4;
        int outcomes[2];
        env.strict = 1'b0;
        env.loss_stale_cycles = 20_000;
        env.extra_addr = '{REG_LOSS_TIMEOUT};
        env.extra_data = '{loss_timeout};
        all_links();
        env.start();
        for (int offset = -8; offset <= sweep + 24; offset += 4) begin
          int start_count[3];
          int end_count[3];
          int lost;
          int late;
          int base = m_flow_next_seq(0, 1, 0);
          lfa_packet packet = env.packet_to(0, 0, 4 * CELL_BYTES);
          read_counter(1, CNT_LOST_CELL, start_count[0]);
          read_counter(1, CNT_LATE_DROP, start_count[1]);
          read_counter(1, CNT_OUT_OF_WINDOW, start_count[2]);
          env.fabric.hold_type = CT_DATA;
          env.fabric.hold_source = 0;
          env.fabric.hold_class = 0;
          env.fabric.hold_seq = (base + 2) % 65536;
          env.fabric.hold_count = 1;
          env.fabric.hold_cycles = loss_timeout + offset;
          env.ingress[0].push(packet);
          wait_cycles(loss_timeout + sweep + 600);
          read_counter(1, CNT_LOST_CELL, end_count[0]);
          read_counter(1, CNT_LATE_DROP, end_count[1]);
          read_counter(1, CNT_OUT_OF_WINDOW, end_count[2]);
          lost = end_count[0] - start_count[0];
          late = end_count[1] - start_count[1] + end_count[2] - start_count[2];
          if (env.fabric.hold_count != 0) $fatal(1, "%s: offset %0d: no cell held", name, offset);
          if (lost == 0 && (late != 0 || !packet.delivered))
            $fatal(
                1,
                "%s: offset %0d: no loss, but %0d late drops and delivered %0d",
                name,
                offset,
                late,
                packet.delivered
            );
          if (lost == 1 && (late != 1 || packet.delivered))
            $fatal(
                1,
                "%s: offset %0d: one lost cell, but %0d late drops and delivered %0d",
                name,
                offset,
                late,
                packet.delivered
            );
          if (lost > 1) $fatal(1, "%s: offset %0d: %0d cells marked lost", name, offset, lost);
          outcomes[lost]++;
        end
        env.send(0, 0, 4 * CELL_BYTES);
        $display("%s: %0d holds delivered in time, %0d marked lost and dropped late", name,
                 outcomes[0], outcomes[1]);
        if (outcomes[0] == 0 || outcomes[1] == 0)
          $fatal(1, "%s: the holds did not straddle the loss timeout", name);
      end

      "seq_wrap": begin
        // Single-cell packets take one flow past sequence 65,535 inside the window. Class 0 gets
        // most of the reorder buffer and the pacer runs at its highest rate. The host offers a
        // cell in under half the cycles, near what one flow of small cells sustains, to keep
        // admission drops few. Packets of 16 random bytes keep them apart in the model.
        int cells = 65_536 + 4000;
        all_links();
        void'(wide_pool());
        env.extra_addr.push_back(REG_PACER_RATE);
        env.extra_data.push_back(4095);
        env.knobs.in_valid_pct = 45;
        env.start();
        for (int count = 0; count < cells; count++) env.send(0, 0, 16);
        env.send(0, 3, 200);
        env.wait_drained();
        $display("%s: class-0 flow at seq %0d after %0d packets delivered of %0d sent", name,
                 m_flow_next_seq(0, 1, 0), env.latencies[1][0].size(), cells);
        if (env.latencies[1][0].size() < 65_536 + 1000)
          $fatal(
              1,
              "%s: %0d packets arrived whole, too few to cross the wrap",
              name,
              env.latencies[1][0].size()
          );
      end

      "throughput_pair": begin
        // One flow each way at full host rate in 64 KB packets, for comparison with throughput4
        real rate[PORTS];
        all_links();
        env.start();
        for (int count = 0; count < 12; count++) begin
          env.send(0, 0, MAX_PKT_BYTES);
          env.send(1, 0, MAX_PKT_BYTES);
        end
        env.wait_drained();
        for (int port = 0; port < PORTS; port++) begin
          rate[port] = line_share(
              env.egress[port].class_bytes[0],
              env.egress[port].class_first_cycle[0],
              env.egress[port].class_last_cycle[0]
          );
          $display("%s: node %0d egress %.1f%% of line rate, %0d packets whole", name,
                   env.node[port], 100.0 * rate[port], env.latencies[port][0].size());
        end
        if (rate[0] < 0.97 || rate[1] < 0.97) $fatal(1, "%s: egress under 97%% of line rate", name);
      end

      "review_r7_steady_flow": begin
        // A class-0 flow offered at 95% of line rate keeps its credit and its egress rate
        real offered = 0.95;
        real rate;
        all_links();
        env.knobs.in_valid_pct = 95;
        env.start();
        for (int count = 0; count < 80; count++) env.send(0, 0, 4114);
        env.wait_drained();
        rate = line_share(
            env.egress[1].class_bytes[0],
            env.egress[1].class_first_cycle[0],
            env.egress[1].class_last_cycle[0]
        );
        $display("%s: class 0 offered at %.1f%%, delivered at %.1f%% of line rate", name,
                 100.0 * offered, 100.0 * rate);
        if (rate < 0.97 * offered)
          $fatal(
              1,
              "%s: delivered %.1f%% of line rate, under 97%% of the %.1f%% offered",
              name,
              100.0 * rate,
              100.0 * offered
          );
      end

      "review_r13_bit_errors": begin
        // Header errors make the receivers hunt and sometimes lock onto payload. Link credit must
        // neither leak nor inflate.
        all_links();
        lossy_fabric(0);
        env.knobs.error_one_in = 40;
        env.knobs.error_header_only = 1'b1;
        env.start();
        random_traffic(200, 1, 3000);
        env.wait_drained();
        $display("%s: %0d cells corrupted", name, env.fabric.cells_corrupted);
        for (int port = 0; port < PORTS; port++) begin
          int value;
          expect_counter(port, CNT_OVERRUN, 0, "OVERRUN");
          read_counter(port, CNT_HUNT_WORD, value);
          if (value == 0) $fatal(1, "%s: node %0d never hunted", name, env.node[port]);
        end
      end

      "throughput4", "throughput4_long", "admit_class3_reserve", "admit_dynamic_limit",
          "admit_voq_limit", "admit_headroom", "admit_flush_reserve", "admit_reserve_raise":
      run_admit();

      "link_reset_cell", "link_timer_zero", "egress_c3_wait", "egress_small_cells": run_link();
      "restart_meets_flush", "standing_write_disabled", "peer_clear_open_packet":   run_restart();

      "park_class3": begin
        // Software parks one link while class-3 cells are on it in both directions
        int link = NUM_LINKS - 3;
        int status;
        longint start;
        longint words_at_ack;
        all_links();
        env.knobs.switch_jitter = 16;
        env.knobs.switch_commit_words = 36;
        env.start();
        for (int count = 0; count < 400; count++) begin
          env.send(0, 3, pick_length(100, 700));
          env.send(1, 3, pick_length(100, 700));
        end
        env.send(0, 0, 20_000);
        start = env.cycle;
        while (!(env.fabric.sending[0][link] != null && env.fabric.sending[0][link].cls == 3 &&
                 env.fabric.assembling[0][link] != null && env.fabric.assembling[0][link].cls == 3)) begin
          @(negedge env.apb_vif[0].clk);
          if (env.cycle - start > 50_000)
            $fatal(1, "%s: never saw class-3 cells on link %0d both ways", name, link);
        end
        env.apb[0].write(REG_INT_STATUS, 'hFFFF_FFFF);
        env.apb[0].write(RegParkMask, 1 << link);
        start = env.cycle;
        do begin
          env.apb[0].read(RegParkStatus, status);
          if (env.cycle - start > 20_000) $fatal(1, "%s: link %0d never parked", name, link);
        end while (status[link] !== 1'b1);
        if (!env.fabric.parked[0][link])
          $fatal(1, "%s: link %0d parked before the switch took PARK", name, link);
        expect_causes(0, 1'b1, "park");
        words_at_ack = env.fabric.tx_words[0][link];
        $display("%s: link %0d parked %0d cycles after the request", name, link, env.cycle - start);
        wait_cycles(3000);
        if (env.fabric.tx_words[0][link] != words_at_ack)
          $fatal(
              1,
              "%s: the adapter sent %0d words on the parked link",
              name,
              env.fabric.tx_words[0][link] - words_at_ack
          );
        expect_counter(0, CntParkDone, 1, "PARK_DONE");
        env.apb[0].write(REG_INT_STATUS, 'hFFFF_FFFF);
        env.apb[0].write(RegParkMask, 0);
        start = env.cycle;
        do begin
          env.apb[0].read(RegParkStatus, status);
          if (env.cycle - start > 20_000) $fatal(1, "%s: link %0d never unparked", name, link);
        end while (status[link] !== 1'b0);
        if (env.fabric.parked[0][link])
          $fatal(1, "%s: link %0d unparked before the switch took UNPARK", name, link);
        expect_causes(0, 1'b1, "unpark");
        env.wait_drained();
        if (env.latencies[1][3].size() != 400 || env.latencies[0][3].size() != 400)
          $fatal(
              1,
              "%s: %0d and %0d of 400 class-3 packets arrived whole",
              name,
              env.latencies[1][3].size(),
              env.latencies[0][3].size()
          );
      end

      "restart_cut": begin
        // The host pauses a class-0 packet after five cells, and the destination delivers four (the
        // source holds a full cell back until the next beat). The source adapter is then reset, and
        // the restart flush ends that one packet cut short.
        int paused_beats = 5 * BEATS_PER_CELL;
        int delivered_beats = 4 * BEATS_PER_CELL;
        longint start;
        env.strict = 1'b0;
        env.start();
        env.ingress[0].pause_at[0] = paused_beats;
        env.send(0, 0, 40 * CELL_BYTES);
        start = env.cycle;
        while (env.egress[1].open_beats[0] < delivered_beats) begin
          @(negedge env.apb_vif[0].clk);
          if (env.cycle - start > 20_000)
            $fatal(
                1,
                "%s: %0d of %0d beats delivered before the pause",
                name,
                env.egress[1].open_beats[0],
                delivered_beats
            );
        end
        wait_cycles(500);
        if (env.egress[1].open_beats[0] != delivered_beats)
          $fatal(
              1,
              "%s: %0d beats delivered during the pause, expected %0d",
              name,
              env.egress[1].open_beats[0],
              delivered_beats
          );
        env.reset_adapter(0);
        env.ingress[0].class_paused[0] = 1'b0;
        env.configure(0);
        start = env.cycle;
        while (env.egress[1].open_beats[0] != 0) begin
          @(negedge env.apb_vif[0].clk);
          if (env.cycle - start > 50_000) $fatal(1, "%s: the open packet never ended", name);
        end
        if (env.egress[1].cut_packets != 1)
          $fatal(
              1,
              "%s: %0d packets cut short at egress, expected the one open at the reset",
              name,
              env.egress[1].cut_packets
          );
        env.wait_synced();
        env.send(0, 0, 3000);
        env.wait_drained();
        expect_counter(1, CNT_RESTART_CUT, env.egress[1].cut_packets, "RESTART_CUT");
        expect_counter(1, CNT_CUT_SHORT, env.egress[1].cut_packets, "CUT_SHORT");
        expect_counter(1, CNT_LOST_CELL, 0, "LOST_CELL");
        expect_counter(1, CNT_OWNER_IDLE, 0, "OWNER_IDLE");
      end

      "park_low_load", "park_after_full_load": begin
        // Both adapters offer each other 10% of line rate in packets of 64 B to 64 KB, with a
        // 200-byte command every 1,000 cycles, and automatic parking starts with the load. From
        // 20 us (6,667 cycles) after the load starts at most two links may stay active, as the
        // switch sees them, and class 3 keeps its latency targets. In park_after_full_load the
        // adapters first run at full line rate on every link, so the load drops to 10% instead.
        int settle = 6667;
        int load_cycles = settle + 60_000;
        int zero_load = 90 + env.knobs.switch_latency;
        int loaded = zero_load + 80;
        int warmup = name == "park_after_full_load" ? 4000 : 0;
        int status;
        int load;
        int most[PORTS];
        longint down_at[PORTS];
        longint next_packet[PORTS];
        longint next_command;
        longint next_log;
        longint load_start;
        longint probe;
        longint worst = 0;
        bit watching = 1'b1;

        // Parking runs at its reset values from reset on. With +park_settings the settings of
        // the interface specification are written instead and parking starts with the load.
        bit written = $test$plusargs("park_settings");
        if (written) begin
          env.extra_addr = '{
              REG_MIN_LINKS,
              REG_PARK_LOAD,
              REG_UNPARK_LOAD,
              REG_LOAD_SHIFT,
              REG_UNPARK_WAIT
          };
          env.extra_data = '{2, 128, 192, 15, 2048};
        end else begin
          env.park_ctrl = -1;
        end
        $display("%s: park settings %s", name,
                 written ? "written at the load start" : "at reset values");
        all_links();
        env.start();

        // Full load on every link first, where asked, until both hosts have sent everything
        for (int port = 0; port < PORTS; port++) begin
          longint bytes = 0;
          while (bytes < longint'(warmup) * BEAT_BYTES) begin
            int length = pick_length(64, MAX_PKT_BYTES);
            env.send(port, $urandom_range(2), length);
            bytes += length;
          end
        end
        while (!env.hosts_idle()) @(negedge env.apb_vif[0].clk);
        if (written) for (int port = 0; port < PORTS; port++) env.apb[port].write(REG_PARK_CTRL, 1);
        load_start = env.cycle;

        // Active links as the switch sees them, every cycle
        fork
          while (watching) begin
            @(negedge env.apb_vif[0].clk);
            for (int port = 0; port < PORTS; port++) begin
              int active = 0;
              for (int link = 0; link < NUM_LINKS; link++)
              active += env.fabric.link_is_up[port][link] && !env.fabric.parked[port][link];
              if (active <= 2 && down_at[port] == 0) down_at[port] = env.cycle - load_start;
              if (env.cycle - load_start >= settle && active > most[port]) most[port] = active;
            end
            if (env.cycle - load_start == settle)
              for (int port = 0; port < PORTS; port++) env.first_beat_latencies[port][3].delete();
          end
        join_none

        // Bulk packets take 9.375% of line rate and the commands the rest of the 10%
        foreach (next_packet[port]) next_packet[port] = load_start;
        next_command = load_start;
        next_log = load_start;
        while (env.cycle - load_start < load_cycles) begin
          for (int port = 0; port < PORTS; port++)
          if (env.cycle >= next_packet[port]) begin
            int length = pick_length(64, MAX_PKT_BYTES);
            env.send(port, $urandom_range(2), length);
            next_packet[port] += length / 3;
          end
          if (env.cycle >= next_command) begin
            for (int port = 0; port < PORTS; port++) env.send(port, 3, 200);
            next_command += 1000;
          end
          if (env.cycle >= next_log) begin
            env.apb[0].read(REG_PARK_STATUS, status);
            env.apb[0].read(REG_LOAD_AVG, load);
            $display("%s: cycle %0d, T %0d, requested %02x, usable %02x, parked %02x, load %0d",
                     name, env.cycle - load_start, status[27:24], status[23:16], status[15:8],
                     status[7:0], load);
            next_log += 1024;
          end
          @(negedge env.apb_vif[0].clk);
        end
        env.wait_drained();

        // Commands alone on the parked fabric
        for (int count = 0; count < 16; count++) begin
          longint accepted = env.ingress[0].beats_accepted;
          int delivered = env.latencies[1][3].size();
          env.send(0, 3, 200);
          wait (env.ingress[0].beats_accepted > accepted);
          probe = env.ingress[0].last_beat_cycle;
          while (env.latencies[1][3].size() == delivered) @(negedge env.apb_vif[0].clk);
          probe = env.egress[1].last_beat_cycle - probe + 1;
          if (probe > worst) worst = probe;
          wait_cycles(500);
        end
        watching = 1'b0;
        $display("%s: a command alone took at most %0d cycles with links parked, target %0d", name,
                 worst, zero_load);

        for (int port = 0; port < PORTS; port++) begin
          longint p99 = env.percentile(port, 3, 99, 1'b1);
          int parks;
          int unparks;
          read_counter(port, CntParkDone, parks);
          read_counter(port, CntParkDone + 1, unparks);
          $display(
              "%s: node %0d down to two links %0d cycles after the 10%% load started, at most %0d active after 20 us, %0d parks, %0d unparks",
              name, env.node[port], down_at[port], most[port], parks, unparks);
          $display("%s: node %0d class-3 p99 latency %0d cycles over %0d packets, target %0d",
                   name, env.node[port], p99, env.first_beat_latencies[port][3].size(), loaded);
          if (most[port] > 2)
            env.missed_target($sformatf(
                              "%s: node %0d had %0d links active after 20 us, target at most 2",
                              name,
                              env.node[port],
                              most[port]
                              ));
          if (env.first_beat_latencies[port][3].size() < 50)
            $fatal(
                1,
                "%s: node %0d received only %0d commands while links were parked",
                name,
                env.node[port],
                env.first_beat_latencies[port][3].size()
            );
          if (p99 > loaded)
            env.missed_target($sformatf(
                              "%s: node %0d class-3 p99 latency %0d cycles, target %0d",
                              name,
                              env.node[port],
                              p99,
                              loaded
                              ));
        end
        if (worst > zero_load)
          env.missed_target(
              $sformatf("%s: a command alone took %0d cycles, target %0d", name, worst, zero_load));
      end

      "park_backlog_unpark": begin
        // Automatic parking takes both adapters down to two links at the low-load settings of the
        // interface specification. Node 0 then sends more than two links carry, so cells in credit
        // wait for the links and the backlog score must bring the other links back long before the
        // load average would (about 37,000 cycles).
        int bound = 10_000;
        int status;
        int active;
        int unparks;
        longint load_start;
        longint third_at = 0;
        longint sent_bytes = 0;

        env.extra_addr = '{
            REG_MIN_LINKS,
            REG_PARK_LOAD,
            REG_UNPARK_LOAD,
            REG_LOAD_SHIFT,
            REG_UNPARK_WAIT,
            REG_LOSS_TIMEOUT
        };
        // Two links carry more than they can, and the switch model serves classes strictly, so
        // a class 0 cell can wait there longer than the reset loss timeout, which the software
        // rules forbid
        env.extra_data = '{2, 128, 192, 15, 2048, 32_768};
        all_links();
        env.start();
        for (int port = 0; port < PORTS; port++) env.apb[port].write(REG_PARK_CTRL, 1);
        load_start = env.cycle;
        do begin
          @(negedge env.apb_vif[0].clk);
          active = 0;
          for (int link = 0; link < NUM_LINKS; link++)
          active += env.fabric.link_is_up[0][link] && !env.fabric.parked[0][link];
          if (env.cycle - load_start > 10_000)
            $fatal(
                1, "%s: %0d links still active 10,000 cycles after parking started", name, active
            );
        end while (active > 2);
        wait_cycles(500);
        $display("%s: two links active %0d cycles after parking started", name,
                 env.cycle - load_start);

        // 75% of host rate, half as much again as two links carry, for about 17,000 cycles in 16 KB
        // packets of classes 0 to 2. The backlog then stays under the admission thresholds.
        env.knobs.in_valid_pct = 75;
        while (sent_bytes < 416 * 1024) begin
          env.send(0, int'(sent_bytes / (16 * 1024)) % 3, 16 * 1024);
          sent_bytes += 16 * 1024;
        end
        wait (env.ingress[0].beats_accepted > 0);
        load_start = env.ingress[0].first_beat_cycle;
        while (third_at == 0) begin
          @(negedge env.apb_vif[0].clk);
          active = 0;
          for (int link = 0; link < NUM_LINKS; link++)
          active += env.fabric.link_is_up[0][link] && !env.fabric.parked[0][link];
          if (active > 2) third_at = env.cycle - load_start;
          else if (env.cycle - load_start > 4 * bound)
            $fatal(1, "%s: no third link within %0d cycles of saturation", name, 4 * bound);
        end
        env.apb[0].read(RegParkStatus, status);
        $display("%s: a third link came back %0d cycles after the load started, target %0d, T %0d",
                 name, third_at, bound, status[27:24]);
        if (env.ingress[0].idle())
          $fatal(1, "%s: the host had sent everything before a third link came back", name);
        if (third_at > bound)
          env.missed_target(
              $sformatf(
              "%s: a third link came back after %0d cycles, target %0d", name, third_at, bound));
        env.wait_drained();
        read_counter(0, CntParkDone + 1, unparks);
        if (unparks == 0) $fatal(1, "%s: UNPARK_DONE did not count the unpark", name);
      end

      "disable_ready_low", "peer_disable_ready_low": run_disable();

      default: run_extra();
    endcase
    env.finish();
  endtask
endclass
