// Class-3 latency on two links and lost VOQ_STATE repeats, included in lfa_test

// Cycles between two resync visits of one VOQ, at most
function automatic int lap_cycles();
  return env.resync_period + 4 * NUM_NODES * NUM_CLASSES;
endfunction

// Park every link but 0 and 1 through PARK_MASK on every adapter
task automatic keep_two_links();
  int mask = ((1 << NUM_LINKS) - 1) & ~'b11;
  for (int port = 0; port < PORTS; port++) env.apb[port].write(REG_PARK_MASK, mask);
  for (int port = 0; port < PORTS; port++)
    wait_park_status(port, 'hFFFF, (mask << 0) | ('b11 << 8), "links 0 and 1 alone usable");
endtask

// Class-3 commands at a fixed period, one class-0 packet from each side every class0_period
// cycles meanwhile when class0_period is not 0
task automatic paced_commands(int commands, int period, int class0_period);
  longint next_class0 = env.cycle;
  for (int count = 0; count < commands; count++) begin
    env.send(0, 3, 200);
    for (int step = 0; step < period; step++) begin
      if (class0_period != 0 && env.cycle >= next_class0) begin
        env.send(0, 0, 4114);
        env.send(1, 0, 4114);
        next_class0 += class0_period;
      end
      @(negedge env.apb_vif[0].clk);
    end
  end
endtask

// Wait until each pick has matched, the first within first_limit cycles of the cycle given and
// every later one within next_limit cycles of the one before
task automatic wait_picks(int picks[$], longint from, int first_limit, int next_limit, string what);
  foreach (picks[index]) begin
    longint since = index == 0 ? from : env.fabric.pick_cycle[picks[index-1]];
    int limit = index == 0 ? first_limit : next_limit;
    while (env.fabric.pick_cycle[picks[index]] == 0 && env.cycle - since <= limit)
    @(negedge env.apb_vif[0].clk);
    if (env.fabric.pick_cycle[picks[index]] == 0 ||
        env.fabric.pick_cycle[picks[index]] - since > limit)
      $fatal(
          1,
          "%s: %s %0d did not come within %0d cycles of cycle %0d",
          name,
          what,
          index + 1,
          limit,
          since
      );
  end
endtask

task automatic run_c3();
  case (name)
    "review_r8_two_links": begin
      // The class-3 latency target with links 2 and up parked through PARK_MASK on both
      // adapters. Class 0 is offered 4,114-byte packets in both directions at the full rate of
      // two links on top of a standing backlog, more than the links carry beside class 3, which
      // is offered a quarter of what two links carry so that it is not delayed by its own
      // traffic. The class-0 rate delivered meanwhile is printed and must reach a quarter of the
      // two links, so that the run cannot pass with idle links.
      int period = 52;
      int class0_period = 4114 / (2 * LINK_W / 8);
      int commands = 500;
      longint alone_p99;
      longint loaded_p99;
      longint start_cycle;
      longint class0_start;
      real class0_rate;
      all_links();
      env.knobs.class3_first = 1'b1;
      env.start();
      keep_two_links();

      paced_commands(commands, period, 0);
      wait_packets(1, 3, commands, 5000);
      alone_p99 = env.percentile(1, 3, 99);
      env.latencies[1][3].delete();

      for (int count = 0; count < 12; count++) begin
        env.send(0, 0, 4114);
        env.send(1, 0, 4114);
      end
      wait_cycles(2000);
      start_cycle  = env.cycle;
      class0_start = env.egress[1].class_bytes[0];
      paced_commands(commands, period, class0_period);
      class0_rate = real'(env.egress[1].class_bytes[0] - class0_start) /
          real'(env.cycle - start_cycle);
      wait_packets(1, 3, 2 * commands, 20_000);
      loaded_p99 = env.percentile(1, 3, 99);
      $display(
          "%s: class 3 offered %.1f%% of two links, p99 latency %0d cycles alone, %0d under class-0 load, rise %0d",
          name, 100.0 * 200 / period / (2 * LINK_W / 8), alone_p99, loaded_p99,
          loaded_p99 - alone_p99);
      $display("%s: class 0 delivered %.1f%% of two links during the class-3 commands", name,
               100.0 * class0_rate / (2 * LINK_W / 8));
      wait_park_status(0, 'hFF, ((1 << NUM_LINKS) - 1) & ~'b11, "links still parked", 10);
      if (class0_rate < 0.25 * (2 * LINK_W / 8))
        $fatal(
            1,
            "%s: class 0 carried only %.2f B/cycle, so the links were not loaded",
            name,
            class0_rate
        );
      if (env.latencies[1][3].size() != commands)
        $fatal(
            1,
            "%s: %0d of %0d class-3 packets arrived whole",
            name,
            env.latencies[1][3].size(),
            commands
        );
      if (loaded_p99 > alone_p99 + 80)
        env.missed_target($sformatf(
                          "%s: class-3 p99 latency rose by %0d cycles under class-0 load on two links, the target is at most 80",
                          name,
                          loaded_p99 - alone_p99
                          ));
    end

    "lost_reports_1", "lost_reports_2", "lost_reports_3", "lost_report_enqueue": begin
      // A class-3 and a class-0 flow each send one packet of four cells from a chunk boundary, so
      // no credit return follows. The switch drops the last cell of each and the first reports
      // that carry the final sent edge: one, two or three of them. Every further resync visit must
      // repeat the report, and the destination must mark the cell lost and free its chunk within
      // the bound of the specification for that many lost reports. At the reset value of
      // RESYNC_PERIOD a single lost report must be recovered within two resync periods of it. In
      // lost_report_enqueue three reports are lost, and a new packet of each class is queued
      // about when the class-0 VOQ is due for its fourth report.
      bit enqueue = name == "lost_report_enqueue";
      int lost = enqueue ? 3 : name.substr(13, 13).atoi();
      int loss_timeout = 2048;
      int classes[2] = '{3, 0};
      int base[2];
      int data_pick[2];
      int report_picks[2][$];
      longint first_report;
      longint deadline;
      longint restored;
      longint start;
      env.strict = 1'b0;
      env.resync_period = 4096;
      env.loss_stale_cycles = 8000;
      env.fate_checks = 1'b1;
      env.settle_check = 1'b1;
      env.start();
      foreach (classes[index]) begin
        base[index] = m_flow_next_seq(0, 1, classes[index]);
        if (base[index] % 4 != 0)
          $fatal(
              1,
              "%s: class %0d flow starts at seq %0d, not on a chunk boundary",
              name,
              classes[index],
              base[index]
          );
        data_pick[index] = env.fabric.pick_type.size();
        env.fabric.pick(CT_DATA, 0, classes[index], base[index] + 3);
        for (int count = 0; count < lost; count++) begin
          report_picks[index].push_back(env.fabric.pick_type.size());
          env.fabric.pick(CT_VOQ_STATE, 0, classes[index], base[index] + 4);
        end
        env.send(0, classes[index], 4 * CELL_BYTES);
      end

      // The emptying report may carry an edge one cell short, and then the next visit brings the
      // final edge, so the first dropped report comes within one lap of the last cell
      start = env.cycle;
      foreach (classes[index])
      while (env.fabric.pick_cycle[data_pick[index]] == 0) begin
        @(negedge env.apb_vif[0].clk);
        if (env.cycle - start > 20_000) $fatal(1, "%s: the last cells never went out", name);
      end
      if (enqueue) begin
        longint gap;
        longint push_at;
        // Visits of one VOQ are a lap apart, measured between the second and third lost report
        wait_picks(report_picks[1], env.fabric.pick_cycle[data_pick[1]],
                   lap_cycles() + EmptiedReportCycles, lap_cycles() + 400, "class-0 report");
        gap = env.fabric.pick_cycle[report_picks[1][2]] - env.fabric.pick_cycle[report_picks[1][1]];
        push_at = env.fabric.pick_cycle[report_picks[1][2]] + gap - 16 -
            longint'($urandom_range(48));
        while (env.cycle < push_at) @(negedge env.apb_vif[0].clk);
        env.send(0, 0, 600);
        env.send(0, 3, 200);
        $display("%s: new packets queued at cycle %0d, %0d cycles after the third lost report",
                 name, env.cycle, env.cycle - env.fabric.pick_cycle[report_picks[1][2]]);
      end
      foreach (classes[index])
      wait_picks(report_picks[index], env.fabric.pick_cycle[data_pick[index]],
                 lap_cycles() + EmptiedReportCycles, lap_cycles() + 400, $sformatf(
                 "class %0d report with sent edge %0d", classes[index], base[index] + 4));

      // The loss must be found and the chunk freed within the bound after the first lost report
      first_report = env.fabric.pick_cycle[report_picks[0][0]];
      foreach (classes[index])
      if (env.fabric.pick_cycle[report_picks[index][0]] > first_report)
        first_report = env.fabric.pick_cycle[report_picks[index][0]];
      deadline = first_report + lost * lap_cycles() + loss_timeout + 2 * NUM_NODES * 4 + 400;
      restored = 0;
      while (env.cycle < deadline + 400) begin
        if (restored == 0 && m_flow_grant(0, 1, 3) == (base[0] / 4 + 2) % 16384)
          restored = env.cycle - first_report;
        if (env.cycle == deadline)
          foreach (classes[index])
          if (env.egress[1].open_beats[classes[index]] != 0)
            $fatal(
                1,
                "%s: the class %0d packet is still open %0d cycles after the first lost report, with no loss found",
                name,
                classes[index],
                env.cycle - first_report
            );
        @(negedge env.apb_vif[0].clk);
      end
      if (env.egress[1].cut_packets != 2)
        $fatal(
            1, "%s: %0d packets cut short at egress, expected 2", name, env.egress[1].cut_packets
        );
      expect_counter(1, CNT_LOST_CELL, 2, "LOST_CELL");
      expect_counter(1, CNT_CUT_SHORT, 2, "CUT_SHORT");
      expect_counter(1, CNT_ORPHAN_DROP, 0, "ORPHAN_DROP");

      // The freed chunk renews the class-3 standing credit, unless a new packet took it
      if (!enqueue) begin
        if (restored == 0)
          $fatal(
              1,
              "%s: class-3 grant edge %0d at cycle %0d, expected %0d once the lost cell's chunk is freed",
              name,
              m_flow_grant(
                  0, 1, 3
              ),
              env.cycle,
              base[0] / 4 + 2
          );
        $display("%s: class-3 credit restored %0d cycles after the first lost report", name,
                 restored);
        if (lost == 1 && restored > 2 * env.resync_period)
          $fatal(
              1,
              "%s: credit restored %0d cycles after the lost report, more than two resync periods",
              name,
              restored
          );
        env.send(0, 0, 600);
        env.send(0, 3, 200);
      end
      wait_packets(1, 0, 2, 4 * lap_cycles() + 4000);
      wait_packets(1, 3, 2, 4000);
      if (env.latencies[1][0].size() != 1 || env.latencies[1][3].size() != 1)
        $fatal(
            1,
            "%s: %0d class-0 and %0d class-3 packets after the loss arrived whole",
            name,
            env.latencies[1][0].size(),
            env.latencies[1][3].size()
        );
    end

    "lost_report_flush": begin
      // A class-0 packet of twelve cells waits for its first grant, and the switch drops every
      // VOQ_STATE of the VOQ that asks for it. Once the packet is queued whole, software disables
      // the destination at the source, which flushes the VOQ with every cell in it. A disabled
      // destination is sent no reports, so no report of that VOQ may reach the switch until the
      // destination is enabled again. The flow then restarts and new packets go through.
      int cls = 0;
      int base;
      int picks[$];
      int dropped;
      longint accepted;
      longint start;
      longint disabled;
      longint unsigned mask;
      env.strict = 1'b0;
      env.start();
      base = m_flow_next_seq(0, 1, cls);
      for (int count = 0; count < 4; count++) begin
        picks.push_back(env.fabric.pick_type.size());
        env.fabric.pick(CT_VOQ_STATE, 0, cls, base);
      end
      accepted = env.ingress[0].beats_accepted;
      env.send(0, cls, 12 * CELL_BYTES);
      start = env.cycle;
      while (env.fabric.pick_cycle[picks[0]] == 0 ||
             env.ingress[0].beats_accepted - accepted < 12 * BEATS_PER_CELL) begin
        @(negedge env.apb_vif[0].clk);
        if (env.cycle - start > 20_000) $fatal(1, "%s: no report with sent edge %0d", name, base);
      end
      wait_cycles(20);

      mask = env.peer_mask(0) & ~(longint'(1) << env.node[1]);
      env.apb[0].write(REG_PEER_MASK_LO, int'(mask[31:0]));
      env.apb[0].write(REG_PEER_MASK_HI, int'(mask[63:32]));
      m_config(0, env.node[0], longint'(mask), 1);
      m_peer_disabled(0, env.node[1]);
      disabled = env.cycle;
      $display("%s: destination disabled %0d cycles after the first lost report", name,
               disabled - env.fabric.pick_cycle[picks[0]]);

      // Any report of the VOQ carries the sent edge of the lost one until a cell is numbered
      wait_cycles(env.guard_time + 2 * lap_cycles());
      foreach (picks[index])
      if (env.fabric.pick_cycle[picks[index]] > disabled)
        $fatal(
            1,
            "%s: a report of the flushed VOQ reached the switch at cycle %0d, while its destination was disabled",
            name,
            env.fabric.pick_cycle[picks[index]]
        );
      foreach (picks[index])
      if (env.fabric.pick_cycle[picks[index]] == 0) env.fabric.pick_cycle[picks[index]] = -1;
      read_counter(0, CntTxRestartDrop, dropped);
      $display("%s: TX_RESTART_DROP %0d after the flush", name, dropped);
      if (dropped != 12)
        $fatal(1, "%s: TX_RESTART_DROP %0d, the flush held 12 cells", name, dropped);
      if (env.egress[1].open_beats[cls] != 0 || env.egress[1].class_packets[cls] != 0)
        $fatal(1, "%s: the destination saw cells of the flushed packet", name);

      mask |= longint'(1) << env.node[1];
      env.apb[0].write(REG_PEER_MASK_LO, int'(mask[31:0]));
      env.apb[0].write(REG_PEER_MASK_HI, int'(mask[63:32]));
      m_config(0, env.node[0], longint'(mask), 1);
      env.send(0, cls, 600);
      env.send(1, 0, 300);
      env.wait_synced();
      env.wait_drained();
      if (env.latencies[1][cls].size() != 1)
        $fatal(
            1,
            "%s: %0d whole class-%0d packets after the restart, expected 1",
            name,
            env.latencies[1][cls].size(),
            cls
        );
    end

    default: run_c3tx();
  endcase
endtask
