// Link tests on every link at once, included in lfa_test

localparam int FullCellWords = 2 + 2 * CELL_GRANULES;
localparam int DroppedLink = NUM_LINKS - 1;
localparam int RestartedLink = NUM_LINKS - 2;
localparam int LinkRestarts = 4;

// Link monitor records, per port
int link_syncs[PORTS][NUM_LINKS];
int link_data[PORTS][NUM_LINKS];
longint link_data_start[PORTS][NUM_LINKS][$];
longint link_park_cell[PORTS][NUM_LINKS][$];

// Frame the cells an adapter sends, hunting for a header that checks as the switch does
task automatic watch_links(int port);
  longint unsigned first_word[NUM_LINKS];
  bit have_first[NUM_LINKS];
  int left[NUM_LINKS];
  longint first_cycle[NUM_LINKS];
  for (int link = 0; link < NUM_LINKS; link++) begin
    have_first[link] = 1'b0;
    left[link] = 0;
  end
  forever begin
    @(negedge env.apb_vif[0].clk);
    #4;
    for (int link = 0; link < NUM_LINKS; link++) begin
      logic [HDR_W-1:0] header;
      longint unsigned word;
      int ctype;
      if (env.fabric.vif[port].tx_valid[link] !== 1'b1 ||
            env.fabric.vif[port].tx_ready[link] !== 1'b1)
        continue;
      word = env.fabric.vif[port].tx_data[link];
      if (left[link] > 0) begin
        left[link]--;
        continue;
      end
      if (!have_first[link]) begin
        first_word[link]  = word;
        first_cycle[link] = env.cycle;
        have_first[link]  = 1'b1;
        continue;
      end
      header = {word[31:0], first_word[link]};
      if (!hdr_ok(header)) begin
        first_word[link]  = word;
        first_cycle[link] = env.cycle;
        continue;
      end
      have_first[link] = 1'b0;
      ctype = int'(header[3:0]);
      if (ctype == CT_LINK_SYNC) link_syncs[port][link]++;
      if (ctype >= CT_PARK && ctype <= CT_UNPARK_ACK)
        link_park_cell[port][link].push_back(env.cycle);
      if (ctype == CT_DATA) begin
        left[link] = 2 * int'(cell_granules(header[47:40]));
        link_data[port][link]++;
        link_data_start[port][link].push_back(first_cycle[link]);
      end
    end
  end
endtask

task automatic run_extra();
  case (name)
    "link_spread": begin
      longint first_cycle;
      all_links();
      for (int port = 0; port < PORTS; port++) begin
        automatic int watched = port;
        fork
          watch_links(watched);
        join_none
      end
      env.start();
      first_cycle = env.cycle;
      random_traffic(300, 1, 1500);
      env.wait_drained();
      repeat (4 * env.link_sync_period) @(negedge env.apb_vif[0].clk);

      for (int port = 0; port < PORTS; port++) begin
        int syncs = 0;
        int cells = 0;
        int links = 0;
        int expected;
        for (int link = 0; link < NUM_LINKS; link++) begin
          syncs += link_syncs[port][link];
          if (link_park_cell[port][link].size() == 0) begin
            cells += link_data[port][link];
            links++;
          end
          $display("%s: node %0d link %0d carried %0d data cells", name, env.node[port], link,
                   link_data[port][link]);
        end

        // At least two links are never parked, and each sends LINK_SYNC once a period
        expected = int'((env.cycle - first_cycle) / env.link_sync_period);
        if (syncs < expected)
          $fatal(
              1,
              "%s: node %0d sent %0d LINK_SYNC in %0d cycles, expected at least %0d",
              name,
              env.node[port],
              syncs,
              env.cycle - first_cycle,
              expected
          );

        // Spraying by least backlog spreads a uniform load over the links that were never
        // parked. A fixed link order would leave the high links with a small share.
        for (int link = 0; link < NUM_LINKS; link++)
        if (link_park_cell[port][link].size() == 0 && 2 * links * link_data[port][link] < cells)
          $fatal(
              1,
              "%s: node %0d link %0d carried %0d of %0d data cells on %0d links",
              name,
              env.node[port],
              link,
              link_data[port][link],
              cells,
              links
          );
      end
    end

    "link_drop": begin
      longint restored;
      longint start;
      int status;
      int after_restore = 0;
      env.strict = 1'b0;
      // Cells killed in the commit queue by a clear are lost like fabric drops
      env.loss_stale_cycles = 20_000;
      all_links();
      for (int port = 0; port < PORTS; port++) begin
        automatic int watched = port;
        fork
          watch_links(watched);
        join_none
      end
      env.start();
      random_traffic(200, 1, 1500);
      wait_cycles(3000);

      // Link-up falls under traffic and comes back
      env.fabric.link_enable[0][DroppedLink] = 1'b0;
      wait_cycles(400);
      env.fabric.link_enable[0][DroppedLink] = 1'b1;
      restored = env.cycle;
      wait_cycles(2000);
      random_traffic(200, 1, 1500);
      env.wait_drained();

      foreach (link_data_start[0][DroppedLink][entry])
      if (link_data_start[0][DroppedLink][entry] > restored) after_restore++;
      $display("%s: node %0d link %0d carried %0d data cells after link-up returned", name,
               env.node[0], DroppedLink, after_restore);
      if (after_restore == 0)
        $fatal(
            1,
            "%s: node %0d sent no data on link %0d after link-up returned",
            name,
            env.node[0],
            DroppedLink
        );

      // The switch restarts the logic of another link alone near the end of a data cell from the
      // adapter, so the adapter clears an UP link while its next cell waits in the commit queue.
      // Every other link of the adapter is parked, so that the link runs full and always has its
      // next cell committed. The model checks every cell the adapter sends after its
      // LINK_INIT_ACK against the new LINK_CREDIT, and the end of the run checks the credit of
      // every link once they are all unparked again.
      env.apb[0].write(RegParkMask, ((1 << NUM_LINKS) - 1) & ~(1 << RestartedLink));
      start = env.cycle;
      do begin
        env.apb[0].read(RegParkStatus, status);
        if (env.cycle - start > 20_000) $fatal(1, "%s: the other links never parked", name);
      end while ((status & ((1 << NUM_LINKS) - 1)) !=
                 (((1 << NUM_LINKS) - 1) & ~(1 << RestartedLink)));
      random_traffic(600, 1, 1500);
      for (int restart = 0; restart < LinkRestarts; restart++) begin
        wait_cycles(1000);
        env.fabric.restart_pending[0][RestartedLink] = 1'b1;
        start = env.cycle;
        while (env.fabric.restart_pending[0][RestartedLink]) begin
          @(negedge env.apb_vif[0].clk);
          if (env.cycle - start > 20_000)
            $fatal(1, "%s: link %0d.%0d found no cell end to restart at", name, 0, RestartedLink);
        end
      end
      env.apb[0].write(RegParkMask, 0);
      env.wait_drained();

      // A link parks only once every class credit of it is back at the allocation that the first
      // LINK_CREDIT after its last clear gave, so the restarted link must park and come back
      env.apb[0].write(RegParkMask, 1 << RestartedLink);
      start = env.cycle;
      do begin
        env.apb[0].read(RegParkStatus, status);
        if (env.cycle - start > 20_000)
          $fatal(1, "%s: link %0d.%0d never parked after its restarts", name, 0, RestartedLink);
      end while (status[RestartedLink] !== 1'b1);
      env.apb[0].write(RegParkMask, 0);
      start = env.cycle;
      do begin
        env.apb[0].read(RegParkStatus, status);
        if (env.cycle - start > 20_000)
          $fatal(1, "%s: link %0d.%0d not usable again after its park", name, 0, RestartedLink);
      end while (status[8+RestartedLink] !== 1'b1);
      if (env.fabric.link_restarts != LinkRestarts)
        $fatal(
            1,
            "%s: the switch restarted link %0d.%0d %0d times of %0d",
            name,
            0,
            RestartedLink,
            env.fabric.link_restarts,
            LinkRestarts
        );
    end

    default: run_loss();
  endcase
endtask
