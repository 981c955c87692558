// Link tests on every link at once, included in lfa_test

localparam int FullCellWords = 2 + 2 * CELL_GRANULES;
localparam int DroppedLink = NUM_LINKS - 1;

// Link monitor records, per port
int link_syncs[PORTS][NUM_LINKS];
int link_data[PORTS][NUM_LINKS];
longint link_last_word[PORTS][NUM_LINKS];
longint link_data_start[PORTS][NUM_LINKS][$];
longint link_park_cell[PORTS][NUM_LINKS][$];
longint packed_start[PORTS][$];
int packed_link[PORTS][$];
longint packed_idle[PORTS][$];

// Frame the cells an adapter sends, hunting for a header that checks as the switch does
task automatic watch_links(int port);
  longint unsigned first_word[NUM_LINKS];
  bit have_first[NUM_LINKS];
  int left[NUM_LINKS];
  longint first_cycle[NUM_LINKS];
  for (int link = 0; link < NUM_LINKS; link++) begin
    have_first[link] = 1'b0;
    left[link] = 0;
    link_last_word[port][link] = -1;
  end
  forever begin
    @(negedge env.apb_vif[0].clk);
    #4;
    for (int link = 0; link < NUM_LINKS; link++) begin
      logic [HDR_W-1:0] header;
      longint unsigned word;
      int ctype;
      longint previous;
      if (env.fabric.vif[port].tx_valid[link] !== 1'b1 ||
            env.fabric.vif[port].tx_ready[link] !== 1'b1)
        continue;
      word = env.fabric.vif[port].tx_data[link];
      previous = link_last_word[port][link];
      link_last_word[port][link] = env.cycle;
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

        // A data cell that follows the last cell of its link with no gap was placed while
        // that link still had a backlog
        if (previous == first_cycle[link] - 1) begin
          packed_start[port].push_back(first_cycle[link]);
          packed_link[port].push_back(link);
          for (int other = 0; other < NUM_LINKS; other++)
          packed_idle[port].push_back(link_last_word[port][other]);
        end
      end
    end
  end
endtask

// Data cells placed behind a backlog while another link stood idle and usable. A link
// counts as usable when it carries data earlier and later, with no park cell in between.
function int crowded_cells(int port, int idle_cycles);
  int count = 0;
  for (int index = 0; index < packed_start[port].size(); index++) begin
    longint start = packed_start[port][index];
    for (int other = 0; other < NUM_LINKS; other++) begin
      longint earlier = -1;
      longint later = -1;
      bit parked = 1'b0;
      if (other == packed_link[port][index]) continue;
      if (packed_idle[port][NUM_LINKS*index+other] > start - idle_cycles) continue;
      foreach (link_data_start[port][other][entry]) begin
        if (link_data_start[port][other][entry] < start)
          earlier = link_data_start[port][other][entry];
        else if (later < 0) later = link_data_start[port][other][entry];
      end
      foreach (link_park_cell[port][other][entry])
      if (link_park_cell[port][other][entry] > earlier && link_park_cell[port][other][entry] < later)
        parked = 1'b1;
      if (earlier >= 0 && later >= 0 && !parked) begin
        count++;
        break;
      end
    end
  end
  return count;
endfunction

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
        int crowded;
        int expected;
        for (int link = 0; link < NUM_LINKS; link++) begin
          syncs += link_syncs[port][link];
          cells += link_data[port][link];
        end
        crowded = crowded_cells(port, 2 * FullCellWords);
        $display("%s: node %0d sent %0d data cells, %0d LINK_SYNC, %0d placed behind a backlog",
                 name, env.node[port], cells, syncs, crowded);
        for (int link = 0; link < NUM_LINKS; link++)
        $display(
            "%s: node %0d link %0d carried %0d data cells",
            name,
            env.node[port],
            link,
            link_data[port][link]
        );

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
        if (crowded != 0)
          $fatal(
              1,
              "%s: node %0d placed %0d data cells behind a backlog next to an idle link",
              name,
              env.node[port],
              crowded
          );
      end
    end

    "link_drop": begin
      longint restored;
      int after_restore = 0;
      env.strict = 1'b0;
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
    end

    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
