// Loss, drop counter and link status tests, included in lfa_test

// Counter indices of the interface specification that no other test reads by name
localparam int CntTxRestartDrop = 7;
localparam int CntStaleVs = 28;
localparam int CntCellIn0 = 36;
// Time allowed for the VOQ_STATE of an emptied queue to follow the queue's last cell onto a link
localparam int EmptiedReportCycles = 256;

// Poll PARK_STATUS until the masked bits read a value
task automatic wait_park_status(int port, int mask, int expected, string what, int limit = 20_000);
  int status;
  longint start = env.cycle;
  do begin
    env.apb[port].read(REG_PARK_STATUS, status);
    if (env.cycle - start > limit)
      $fatal(
          1,
          "%s: node %0d PARK_STATUS %08x after %0d cycles, %s expected %08x under mask %08x",
          name,
          env.node[port],
          status,
          limit,
          what,
          expected,
          mask
      );
  end while ((status & mask) != (expected & mask));
endtask

// A counter against the model's prediction, reported without stopping so that one run shows all
function automatic int model_counter_differs(int port, int index, int value, string what,
                                             bit nonzero = 1'b0);
  longint expected = m_predicted(port, index);
  if (nonzero && expected == 0)
    $fatal(
        1,
        "%s: the model expects no %s at node %0d, so the test provoked none",
        name,
        what,
        env.node[port]
    );
  if (longint'(value) == expected) begin
    $display("%s: node %0d %s %0d as the model expects", name, env.node[port], what, value);
    return 0;
  end
  $display("ERROR: %s: node %0d %s is %0d, the model expects %0d", name, env.node[port], what,
           value, expected);
  return 1;
endfunction

task automatic run_loss();
  case (name)
    "link_overrun": begin
      // The switch takes one full cell of class 0 credit more than the adapters advertise. The
      // receive buffer of a class holds one full cell and part of another at the LINK_ALLOC of
      // the testbench, so a full cell that follows another on a link finds it still there and
      // is discarded as an overrun, and the loss is recovered like any other.
      int overruns;
      longint start;
      lossy_fabric(0);
      env.knobs.credit_overdraw = 1 + CELL_GRANULES;
      env.start();
      m_set_overdraw(env.knobs.credit_overdraw);
      for (int count = 0; count < 4; count++) env.send(0, 0, 4 * CELL_BYTES);
      start = env.cycle;
      do begin
        wait_cycles(200);
        read_counter(1, CNT_OVERRUN, overruns);
        if (env.cycle - start > 20_000) $fatal(1, "%s: no cell overran the receive buffer", name);
      end while (overruns == 0);
      env.knobs.credit_overdraw = 0;
      $display("%s: %0d overruns at node %0d", name, overruns, env.node[1]);
      env.send(0, 0, 3000);
      env.send(1, 0, 3000);
    end

    "lost_last_cell", "lost_last_cell_alone": begin
      // Class 3 and class 0 each send one packet of four cells from sequence 0, so each flow stops
      // on a chunk boundary and no credit return follows. The switch drops the last cell of each
      // and the VOQ_STATE that reports the emptied queue, so only the resync sweep can tell the
      // destination that the cell was sent. In lost_last_cell_alone that VOQ_STATE passes and
      // gives the evidence itself. A class-0 pool of two chunks with one kept for the owner lets
      // the next class-0 packet in only if the chunk of the cut packet was freed.
      bit alone = name == "lost_last_cell_alone";
      int loss_timeout = 1024;
      int classes[2] = '{3, 0};
      int base[2];
      int data_pick[2];
      longint deadline;
      longint start;
      env.strict = 1'b0;
      env.loss_stale_cycles = 8000;
      env.fate_checks = 1'b1;
      env.settle_check = 1'b1;
      // The reserve goes down before the pool, so that it stays below every pool
      env.extra_addr = '{REG_LOSS_TIMEOUT, REG_OWNER_RESERVE, REG_CLASS_POOL0};
      env.extra_data = '{loss_timeout, 1, 2};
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
        if (!alone) env.fabric.pick(CT_VOQ_STATE, 0, classes[index], base[index] + 4);
        env.send(0, classes[index], 4 * CELL_BYTES);
      end
      // Each VOQ_STATE pick follows the pick of its last cell
      start = env.cycle;
      while (env.fabric.pick_cycle[data_pick[0]] == 0 || env.fabric.pick_cycle[data_pick[1]] == 0) begin
        @(negedge env.apb_vif[0].clk);
        if (env.cycle - start > 20_000) $fatal(1, "%s: the last cells never went out", name);
      end
      while (!env.fabric.picks_done()) begin
        @(negedge env.apb_vif[0].clk);
        foreach (classes[index])
        if (env.fabric.pick_cycle[data_pick[index]+1] == 0 &&
            env.cycle - env.fabric.pick_cycle[data_pick[index]] > EmptiedReportCycles)
          $fatal(
              1,
              "%s: no class %0d VOQ_STATE with sent edge %0d within %0d cycles of the last cell, although the queue is empty",
              name,
              classes[index],
              base[index] + 4,
              EmptiedReportCycles
          );
      end

      // Evidence by the emptied-queue report, or else by resync within two periods, then the loss
      // timeout and its sweep
      deadline = env.fabric.last_pick_cycle() + (alone ? EmptiedReportCycles :
          2 * env.resync_period) + loss_timeout + 2 * NUM_NODES * 4 + 400;
      while (env.cycle < deadline) @(negedge env.apb_vif[0].clk);
      foreach (classes[index])
      if (env.egress[1].open_beats[classes[index]] != 0)
        $fatal(
            1,
            "%s: the class %0d packet is still open %0d cycles after the last drop, with no loss found",
            name,
            classes[index],
            env.cycle - env.fabric.last_pick_cycle()
        );
      if (env.egress[1].cut_packets != 2)
        $fatal(
            1, "%s: %0d packets cut short at egress, expected 2", name, env.egress[1].cut_packets
        );
      expect_counter(1, CNT_LOST_CELL, 2, "LOST_CELL");
      expect_counter(1, CNT_CUT_SHORT, 2, "CUT_SHORT");
      expect_counter(1, CNT_ORPHAN_DROP, 0, "ORPHAN_DROP");

      // Freed chunks: class 3 renews its standing credit, class 0 takes a new chunk
      start = env.cycle;
      while (m_flow_grant(
          0, 1, 3
      ) != (base[0] / 4 + 2) % 16384) begin
        @(negedge env.apb_vif[0].clk);
        if (env.cycle - start > 2000)
          $fatal(
              1,
              "%s: class-3 grant edge %0d, expected %0d once the lost cell's chunk is freed",
              name,
              m_flow_grant(
                  0, 1, 3
              ),
              base[0] / 4 + 2
          );
      end
      env.send(0, 0, 600);
      env.send(0, 3, 200);
      wait_packets(1, 0, 2, 4 * env.resync_period + 4000);
      wait_packets(1, 3, 2, 4000);
      if (env.latencies[1][0].size() != 1 || env.latencies[1][3].size() != 1)
        $fatal(
            1,
            "%s: %0d class-0 and %0d class-3 packets after the loss arrived whole",
            name,
            env.latencies[1][0].size(),
            env.latencies[1][3].size()
        );
      $display("%s: both losses found and the packets after them delivered by cycle %0d", name,
               env.cycle);
    end

    "restart_counters": begin
      // Cells queued for a ghost peer are dropped at the source when software clears its
      // PEER_MASK bit. A VOQ_STATE that the switch holds across a restart of its flow reaches a
      // destination that has taken a new epoch. Both counters are checked against the model.
      int held_class = 1;
      int hold = 3 * env.guard_time + 6000;
      int lengths[NUM_CLASSES] = '{300, 1000, 2000, 100};
      int errors = 0;
      longint unsigned mask;
      longint start;
      env.strict = 1'b0;
      env.ghost_node = 9;
      env.extra_peers[0] = longint'(1) << env.ghost_node;
      env.start();
      foreach (lengths[cls]) begin
        lfa_packet packet = new(env.ghost_node, cls, lengths[cls]);
        env.ingress[0].push(packet);
      end
      env.fabric.hold_type = CT_VOQ_STATE;
      env.fabric.hold_source = 0;
      env.fabric.hold_class = held_class;
      env.fabric.hold_seq = m_flow_next_seq(0, 1, held_class);
      env.fabric.hold_count = 1;
      env.fabric.hold_cycles = hold;
      env.send(0, held_class, 300);
      wait_packets(1, held_class, 1, 20_000);
      if (env.fabric.hold_count != 0) $fatal(1, "%s: no VOQ_STATE was held", name);
      wait_idle(0);
      wait_cycles(200);

      // Both peers disabled, the healthy one enabled again after the guard time
      mask = env.peer_mask(0) & ~(longint'(1) << env.ghost_node) & ~(longint'(1) << env.node[1]);
      env.apb[0].write(REG_PEER_MASK_LO, int'(mask[31:0]));
      env.apb[0].write(REG_PEER_MASK_HI, int'(mask[63:32]));
      m_config(0, env.node[0], longint'(mask), 1);
      m_peer_disabled(0, env.ghost_node);
      m_peer_disabled(0, env.node[1]);
      wait_cycles(env.guard_time + 200);
      mask |= longint'(1) << env.node[1];
      env.apb[0].write(REG_PEER_MASK_LO, int'(mask[31:0]));
      env.apb[0].write(REG_PEER_MASK_HI, int'(mask[63:32]));
      m_config(0, env.node[0], longint'(mask), 1);
      // Traffic the other way makes node 12 restart its own flows to node 3 if nothing else does
      env.send(1, 0, 300);
      env.wait_synced();
      if (env.cycle >= env.fabric.held_cycle + hold)
        $fatal(1, "%s: the held VOQ_STATE went before the restart finished", name);

      // The ghost's class-2 cells held 8 slots. With a class-2 reserve of 8 and class 3 reserving
      // every other slot, a new class-2 packet is admitted only if the disable gave those back.
      env.apb[0].write(REG_RESERVE0 + 8, 8);
      env.apb[0].write(REG_RESERVE0 + 12, NUM_LINKS == 4 ? 232 : 952);
      // A raised reserve climbs one slot a cycle through the free shared slots
      wait_cycles(1000);
      env.send(0, 2, 500);
      start = env.cycle;
      while (env.latencies[1][2].size() == 0 && env.cycle - start < 5000)
      @(negedge env.apb_vif[0].clk);
      if (env.latencies[1][2].size() == 0) begin
        $display(
            "ERROR: %s: a class-2 packet was not delivered with RESERVE[2] at 8, so the ghost's cells may still hold their slots",
            name);
        errors++;
      end
      env.apb[0].write(REG_RESERVE0 + 12, NUM_LINKS == 4 ? 16 : 64);
      env.apb[0].write(REG_RESERVE0 + 8, NUM_LINKS == 4 ? 8 : 32);
      start = env.cycle;
      while (env.fabric.held_cells.size() != 0) begin
        @(negedge env.apb_vif[0].clk);
        if (env.cycle - start > hold) $fatal(1, "%s: the held VOQ_STATE never went", name);
      end
      wait_cycles(1000);

      for (int port = 0; port < PORTS; port++) begin
        int values[NUM_COUNTERS];
        env.read_counters(port, values);
        errors += model_counter_differs(
            port, CntTxRestartDrop, values[CntTxRestartDrop], "TX_RESTART_DROP", port == 0
        );
        errors += model_counter_differs(
            port, CntStaleVs, values[CntStaleVs], "STALE_VS", port == 1
        );
        if (port == 0)
          $display(
              "%s: node %0d CELL_IN %0d %0d %0d %0d",
              name,
              env.node[port],
              values[CntCellIn0],
              values[CntCellIn0+1],
              values[CntCellIn0+2],
              values[CntCellIn0+3]
          );
      end
      if (errors != 0) $fatal(1, "%s: %0d checks failed", name, errors);
      env.send(0, held_class, 300);
      env.send(1, 2, 700);
    end

    "loss_counters", "loss_counters_long": begin
      // Cells are dropped and corrupted on the links of two adapters. At the end the model checks
      // every drop counter. Exact: ADMIT_DROP, CEILING_ABORT, the malformed causes, CRC_FAIL,
      // HDR_FAIL and CUT_SHORT, zero for the restart, window, chunk, duplicate, epoch, overrun and
      // flush drops, and LOST_CELL, ORPHAN_DROP and LATE_DROP from the fate of every cell. The
      // last three become bounds if a cell took within 512 cycles of LOSS_TIMEOUT to cross, since
      // it may then have been marked lost before it came. HUNT_WORD is a bound, because the
      // specification does not say whether the first word of a failed header counts as hunted.
      rough_fabric();
      lossy_fabric(name == "loss_counters" ? 300 : 3000);
      env.event_counters = 1'b1;
      env.fate_checks = 1'b1;
      env.start();
      random_traffic(name == "loss_counters" ? 120 : 1200, 1, 3000);
      env.wait_drained();
      $display("%s: switch dropped %0d cells and corrupted %0d", name, env.fabric.cells_dropped,
               env.fabric.cells_corrupted);
      if (env.fabric.cells_dropped == 0 || env.fabric.cells_corrupted == 0)
        $fatal(1, "%s: the fabric lost or corrupted no cell", name);
    end

    "link_down_status": begin
      // Link 0 loses link-up on a running adapter. PARK_STATUS and LINK_STATUS must show it as
      // unusable and never requested for parking, with software and automatic parking, and the
      // lowest links kept by automatic parking must step over it. Whether a down link reads as
      // parked or as UP is not stated, so those two bits are only printed.
      int down = 0;
      int masked = NUM_LINKS - 1;
      int all = (1 << NUM_LINKS) - 1;
      int up_links = all & ~(1 << down);
      int status;
      all_links();
      env.extra_addr = '{REG_UNPARK_WAIT};
      env.extra_data = '{64};
      env.start();
      env.send(0, 1, 3000);
      env.send(1, 2, 3000);
      env.wait_drained();
      wait_cycles(500);

      env.fabric.link_enable[0][down] = 1'b0;
      wait_cycles(100);
      env.apb[0].read(REG_LINK_STATUS, status);
      $display("%s: LINK_STATUS %08x with link %0d down, PARK_STATUS follows", name, status, down);
      if (status[7:0] != 8'(up_links) || (status[15:8] & 8'(up_links)) != 8'(up_links))
        $fatal(
            1,
            "%s: LINK_STATUS %08x with link %0d down, expected link_up %02x and those links UP",
            name,
            status,
            down,
            up_links
        );
      env.apb[0].read(REG_PARK_STATUS, status);
      $display("%s: PARK_STATUS %08x with link %0d down, parking off", name, status, down);
      if (status[15:8] != 8'(up_links) || status[23:16] != 0 || status[27:24] != NUM_LINKS ||
          (status[7:0] & 8'(up_links)) != 0)
        $fatal(
            1,
            "%s: PARK_STATUS %08x with link %0d down and parking off, expected usable %02x, none parked or requested, T %0d",
            name,
            status,
            down,
            up_links,
            NUM_LINKS
        );

      // PARK_MASK on the down link and on one up link: only the up link is requested and parks
      env.apb[0].write(REG_PARK_MASK, (1 << down) | (1 << masked));
      wait_park_status(0, 'hFF_0000 | (1 << masked), (1 << (16 + masked)) | (1 << masked),
                       "masked link parked and requested alone");
      env.apb[0].read(REG_PARK_STATUS, status);
      if (status[23:16] != 8'(1 << masked) || status[8+down] || status[8+masked])
        $fatal(
            1,
            "%s: PARK_STATUS %08x with links %0d (down) and %0d masked",
            name,
            status,
            down,
            masked
        );
      env.apb[0].write(REG_PARK_MASK, 0);
      wait_park_status(0, 'hFF_0000 | (1 << (8 + masked)), 1 << (8 + masked),
                       "masked link usable again");

      // Automatic parking keeps the two lowest available links, which are links 1 and 2
      env.apb[0].write(REG_PARK_CTRL, 1);
      wait_park_status(0, 'hFFF_0000, (2 << 24) | ((up_links & ~'b110) << 16),
                       "T 2 and every up link but 1 and 2 requested");
      wait_park_status(0, up_links & ~'b110, up_links & ~'b110, "surplus up links parked");
      env.apb[0].read(REG_PARK_STATUS, status);
      $display("%s: PARK_STATUS %08x with link %0d down, automatic parking", name, status, down);
      if (status[15:8] != 8'b110)
        $fatal(1, "%s: PARK_STATUS %08x, expected only links 1 and 2 usable", name, status);

      // Link-up returns: the link is initialised, raises LINK, and becomes a kept link
      env.apb[0].write(REG_INT_STATUS, 'hFFFF_FFFF);
      env.fabric.link_enable[0][down] = 1'b1;
      begin
        longint start = env.cycle;
        do begin
          env.apb[0].read(REG_LINK_STATUS, status);
          if (env.cycle - start > 5000)
            $fatal(
                1,
                "%s: link %0d not UP after link-up returned (LINK_STATUS %08x)",
                name,
                down,
                status
            );
        end while (status[8+down] !== 1'b1 || status[down] !== 1'b1);
      end
      env.apb[0].read(REG_INT_STATUS, status);
      if (!status[IntLink])
        $fatal(1, "%s: INT_STATUS %02x, LINK not set after link %0d came UP", name, status, down);
      wait_park_status(0, 'hFFF_0000, (2 << 24) | ((all & ~'b011) << 16),
                       "links 0 and 1 kept once link 0 is back");

      // Parking off again, every link usable for the traffic at the end
      env.apb[0].write(REG_PARK_CTRL, 0);
      wait_park_status(0, 'hFFF_FF00, (NUM_LINKS << 24) | (all << 8), "every link usable");
      random_traffic(40, 1, 2000);
    end

    default: run_csr();
  endcase
endtask
