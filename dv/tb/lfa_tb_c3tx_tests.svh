// Class 3 against lower classes on the transmit side, included in lfa_test

// Links 0 and 1 alone are up on every adapter
function automatic void two_links();
  for (int port = 0; port < PORTS; port++) begin
    env.fabric.link_enable[port][0] = 1'b1;
    env.fabric.link_enable[port][1] = 1'b1;
  end
endfunction

function automatic void hold_tx(int port, int mask, bit on);
  for (int link = 0; link < NUM_LINKS; link++) if (mask[link]) env.fabric.tx_hold[port][link] = on;
endfunction

// First logged cell of a type and class from one adapter at or after a cycle, -1 if none
function automatic int first_cell(int port, int ctype, int cls, longint from, int link = -1);
  foreach (env.fabric.cell_log_cycle[port][index])
  if (env.fabric.cell_log_cycle[port][index] >= from && env.fabric.cell_log_type[port][index] == ctype &&
      (cls < 0 || env.fabric.cell_log_class[port][index] == cls) &&
      (link < 0 || env.fabric.cell_log_link[port][index] == link))
    return index;
  return -1;
endfunction

// Lower-class data cells that started on a link in a window of cycles
function automatic int lower_cells(int port, int link, longint start_cycle, longint end_cycle);
  int count = 0;
  foreach (env.fabric.cell_log_cycle[port][index])
  if (env.fabric.cell_log_cycle[port][index] >= start_cycle &&
      env.fabric.cell_log_cycle[port][index] < end_cycle &&
      env.fabric.cell_log_type[port][index] == CT_DATA &&
      env.fabric.cell_log_class[port][index] != 3 && env.fabric.cell_log_link[port][index] == link)
    count++;
  return count;
endfunction

// Every link carries each flow in sequence order, and no data cell leaves twice
function automatic void check_link_order(int port);
  int last_seq[int];
  bit seen[int];
  foreach (env.fabric.cell_log_cycle[port][index]) begin
    int key;
    int flow;
    int seq = env.fabric.cell_log_seq[port][index];
    if (env.fabric.cell_log_type[port][index] != CT_DATA) continue;
    flow = env.fabric.cell_log_dest[port][index] * NUM_CLASSES + env.fabric.cell_log_class[port][index];
    key = flow * NUM_LINKS + env.fabric.cell_log_link[port][index];
    if (last_seq.exists(key) && !(16'(seq - last_seq[key]) inside {[1 : 16'h7FFF]}))
      $fatal(
          1,
          "%s: node %0d link %0d sent class %0d seq %0d after seq %0d",
          name,
          env.node[port],
          env.fabric.cell_log_link[port][index],
          env.fabric.cell_log_class[port][index],
          seq,
          last_seq[key]
      );
    last_seq[key] = seq;
    if (seen.exists(flow * 65536 + seq))
      $fatal(
          1,
          "%s: node %0d sent class %0d seq %0d twice",
          name,
          env.node[port],
          env.fabric.cell_log_class[port][index],
          seq
      );
    seen[flow*65536+seq] = 1'b1;
  end
endfunction

// Wait until the cell arriving from an adapter on a link is a lower-class data cell with a number
// of words still to come
task automatic wait_cell_words(int port, int link, int low, int high, int limit = 20_000);
  longint start = env.cycle;
  forever begin
    lfa_sw_cell entry = env.fabric.assembling[port][link];
    if (entry != null && entry.ctype == CT_DATA && entry.cls != 3 &&
        entry.total - entry.words.size() inside {[low : high]})
      break;
    if (env.cycle - start > limit)
      $fatal(1, "%s: no lower-class cell on link %0d.%0d", name, port, link);
    @(negedge env.apb_vif[0].clk);
  end
endtask

task automatic run_c3tx();
  case (name)
    "c3_overtake_presented": begin
      // Adapter 0 sends class-0 packets over links 0 and 1. Its transmit side is held on both
      // links until the link queues are full and a class-0 cell waits presented in icred, and a
      // 200-byte class-3 command is queued behind all of them. Once the links are let go the
      // command must start after at most the class-0 cell already in transmission on its link,
      // and reach the far host within the zero-load latency of this run plus the waits that the
      // specification allows on the way.
      int command;
      int link;
      int ahead;
      int overtaken = 0;
      longint alone;
      longint queued;
      longint released;
      longint elapsed;
      longint bound;
      two_links();
      env.knobs.class3_first = 1'b1;
      env.fabric.log_cells   = 1'b1;
      env.start();
      env.send(0, 3, 200);
      wait_packets(1, 3, 1, 5000);
      alone = env.latencies[1][3][0];

      for (int count = 0; count < 3; count++) env.send(0, 0, 4114);
      while (env.egress[1].class_bytes[0] == 0) begin
        @(negedge env.apb_vif[0].clk);
        if (env.cycle > 20_000) $fatal(1, "%s: class 0 never reached the far host", name);
      end
      hold_tx(0, 'b11, 1'b1);
      while (env.ingress[0].pending[0].size() != 0) @(negedge env.apb_vif[0].clk);
      wait_cycles(100);
      queued = env.cycle;
      env.send(0, 3, 200);
      wait_cycles(200);
      hold_tx(0, 'b11, 1'b0);
      released = env.cycle;
      wait_packets(1, 3, 2, 5000);
      elapsed = env.egress[1].class_last_cycle[3] - released + 1;
      wait_packets(1, 0, 3, 20_000);

      command = first_cell(0, CT_DATA, 3, queued);
      if (command < 0) $fatal(1, "%s: the class-3 command never left", name);
      link  = env.fabric.cell_log_link[0][command];
      ahead = lower_cells(0, link, released, env.fabric.cell_log_cycle[0][command]);
      for (int index = command + 1; index < env.fabric.cell_log_cycle[0].size(); index++)
      overtaken += env.fabric.cell_log_type[0][index] == CT_DATA &&
          env.fabric.cell_log_class[0][index] == 0;

      // Rest of a cell in transmission, two link-local cells, a GRANT and a VOQ_STATE in the
      // round robin, and one class-0 cell at the far egress
      bound = alone + 33 + 2 * 2 + 2 * 2 + BEATS_PER_CELL;
      $display(
          "%s: command started on link %0d %0d cycles after the release behind %0d class-0 cells, %0d class-0 cells queued before it left after it",
          name, link, env.fabric.cell_log_cycle[0][command] - released, ahead, overtaken);
      $display(
          "%s: command reached the far host %0d cycles after the release, %0d alone, bound %0d",
          name, elapsed, alone, bound);
      if (overtaken < 2)
        $fatal(1, "%s: only %0d queued class-0 cells left after the command", name, overtaken);
      if (ahead > 1)
        $fatal(
            1,
            "%s: %0d class-0 cells started on link %0d after the release and before the command",
            name,
            ahead,
            link
        );
      if (elapsed > bound)
        $fatal(
            1, "%s: the command took %0d cycles after the release, bound %0d", name, elapsed, bound
        );
    end

    "c3_stream_lower": begin
      // A class-0 packet is queued on two links just before 128 KB of class-3 packets at host rate
      // (64 KB in the small build, whose ingress buffer holds only 64 KB), which take far longer
      // than LOSS_TIMEOUT on two links. A lower cell that a link or icred
      // already holds is overtaken at most once, so it must leave early in the stream. Were it
      // held for the whole stream, the sent edge that counts it would make the destination mark
      // it lost, which the run without faults rejects at its end.
      longint stream_end;
      int packets = NUM_LINKS == 4 ? 4 : 2;
      int length = NUM_LINKS == 4 ? 16384 : 65536;
      two_links();
      env.fabric.log_cells = 1'b1;
      env.start();
      env.send(0, 0, 4114);
      while (env.egress[1].class_bytes[0] == 0) begin
        @(negedge env.apb_vif[0].clk);
        if (env.cycle > 20_000) $fatal(1, "%s: class 0 never reached the far host", name);
      end
      for (int count = 0; count < packets; count++) env.send(0, 3, length);
      env.send(0, 0, 4114);
      wait_packets(1, 3, packets, 60_000);
      stream_end = env.egress[1].class_last_cycle[3];
      wait_packets(1, 0, 2, 20_000);
      $display("%s: the class-3 stream ended at cycle %0d, the first class-0 packet at %0d", name,
               stream_end, env.latencies[1][0].size() == 0 ? 0 : env.egress[1].class_last_cycle[0]);
      if (env.latencies[1][0].size() != 2)
        $fatal(1, "%s: %0d of 2 class-0 packets arrived whole", name, env.latencies[1][0].size());
      expect_counter(1, CNT_LOST_CELL, 0, "LOST_CELL");
    end

    "c3_park_queued": begin
      // Adapter 0 sends class-0 packets and a dense stream of class-3 commands over links 0 and 1,
      // and software parks link 1 through PARK_MASK in mid-stream. A parked link sends what was
      // committed to it, class 3 first, before PARK, and nothing is lost. The park is undone and
      // tried again until a command was among the cells that link 1 drained.
      int tries = 0;
      int lower_ahead = -1;
      int commands = 120;
      longint requested;
      longint parked_at;
      longint words_at_park;
      two_links();
      env.fabric.log_cells = 1'b1;
      env.start();
      for (int count = 0; count < 12; count++) env.send(0, 0, 4114);
      fork
        for (int count = 0; count < commands; count++) begin
          env.send(0, 3, 200);
          wait_cycles(30);
        end
      join_none
      while (env.egress[1].class_bytes[0] == 0) begin
        @(negedge env.apb_vif[0].clk);
        if (env.cycle > 20_000) $fatal(1, "%s: class 0 never reached the far host", name);
      end

      while (lower_ahead < 0 && tries < 10) begin
        int last_command = -1;
        wait_cycles($urandom_range(50, 150));
        tries++;
        requested = env.cycle;
        env.apb[0].write(REG_PARK_MASK, 'b10);
        wait_park_status(0, 'b10, 'b10, "link 1 parked");
        parked_at = env.cycle;
        words_at_park = env.fabric.tx_words[0][1];
        foreach (env.fabric.cell_log_cycle[0][index])
        if (env.fabric.cell_log_cycle[0][index] >= requested &&
            env.fabric.cell_log_link[0][index] == 1 &&
            env.fabric.cell_log_type[0][index] == CT_DATA &&
            env.fabric.cell_log_class[0][index] == 3)
          last_command = index;

        // Commands committed to link 1 go before its lower cells, after at most the cell in
        // transmission and a lower head that a command had overtaken
        if (last_command >= 0)
          lower_ahead = lower_cells(0, 1, requested, env.fabric.cell_log_cycle[0][last_command]);
        wait_cycles(200);
        if (env.fabric.tx_words[0][1] != words_at_park)
          $fatal(1, "%s: the adapter sent on link 1 after it parked", name);
        env.apb[0].write(REG_PARK_MASK, 0);
        wait_park_status(0, 'b10, 'b00, "link 1 unparked");
      end
      $display("%s: park %0d drained a command from link 1, behind %0d lower cells", name, tries,
               lower_ahead);
      if (lower_ahead < 0) $fatal(1, "%s: no park in %0d drained a command", name, tries);
      if (lower_ahead > 2)
        $fatal(1, "%s: %0d lower cells went on link 1 ahead of its command", name, lower_ahead);
      wait_packets(1, 3, commands, 20_000);
      env.wait_drained();
      check_link_order(0);
      expect_counter(0, CNT_PARK_DONE, tries, "PARK_DONE");
      if (env.latencies[1][3].size() != commands || env.latencies[1][0].size() != 12)
        $fatal(
            1,
            "%s: %0d of %0d class-3 and %0d of 12 class-0 packets arrived whole",
            name,
            env.latencies[1][3].size(),
            commands,
            env.latencies[1][0].size()
        );
    end

    "c3_down_queued": begin
      // Class 0 and class-3 commands from adapter 0 wait on links 0 and 1, whose transmit sides
      // are held, and link-up of link 1 falls. The cells committed to link 1 are discarded, and the
      // end-to-end loss recovery must count every packet that is then cut short or missing.
      int command;
      int lost;
      int idle;
      int affected;
      longint queued;
      longint released;
      env.strict = 1'b0;
      env.loss_stale_cycles = 20_000;
      two_links();
      env.fabric.log_cells = 1'b1;
      env.start();
      for (int count = 0; count < 3; count++) env.send(0, 0, 4114);
      wait_cell_words(0, 1, 2, 6);
      hold_tx(0, 'b10, 1'b1);
      wait_cell_words(0, 0, 12, 30);
      hold_tx(0, 'b01, 1'b1);
      queued = env.cycle;
      for (int count = 0; count < 3; count++) env.send(0, 3, 200);
      env.send(1, 3, 200);
      wait_cycles(300);
      env.fabric.link_enable[0][1] = 1'b0;
      wait_cycles(400);
      hold_tx(0, 'b11, 1'b0);
      released = env.cycle;
      wait_cycles(400);
      env.fabric.link_enable[0][1] = 1'b1;
      for (int count = 0; count < 4; count++) env.send(0, count % 2 == 0 ? 3 : 0, 600);
      env.wait_drained();
      check_link_order(0);

      // Every packet from adapter 0 that is missing or cut short has a loss of its own counted
      command = first_cell(0, CT_DATA, 3, queued);
      read_counter(1, CNT_LOST_CELL, lost);
      read_counter(1, CNT_OWNER_IDLE, idle);
      affected = 10 - env.latencies[1][0].size() - env.latencies[1][3].size();
      $display(
          "%s: first command after the hold on link %0d at %0d cycles after the release, %0d of 10 packets missing or cut short, LOST_CELL %0d and OWNER_IDLE %0d at node %0d",
          name, command < 0 ? -1 : env.fabric.cell_log_link[0][command],
          command < 0 ? -1 : env.fabric.cell_log_cycle[0][command] - released, affected, lost,
          idle, env.node[1]);
      if (lost + idle < affected)
        $fatal(
            1,
            "%s: %0d packets missing or cut short, %0d losses counted",
            name,
            affected,
            lost + idle
        );
    end

    "c3_control_mix": begin
      // One link per adapter. Adapter 0's transmit side is held while it has GRANTs to send for
      // adapter 1's class-0 packets, VOQ_STATEs for its own, and three class-3 commands. After
      // the release each kind on the class 3 path must wait for at most one cell of each of the
      // other two kinds, counted after the cell already in transmission.
      string kinds[3] = '{"class-3 data", "VOQ_STATE", "GRANT"};
      int path[$];
      longint released;
      int seen[3];
      env.fabric.log_cells = 1'b1;
      env.start();
      env.send(0, 0, 600);
      env.send(1, 0, 600);
      wait_packets(1, 0, 1, 5000);
      wait_packets(0, 0, 1, 5000);

      hold_tx(0, 'b1, 1'b1);
      for (int count = 0; count < 2; count++) begin
        env.send(1, 0, 4114);
        env.send(0, 0, 4114);
      end
      for (int count = 0; count < 3; count++) env.send(0, 3, 200);
      wait_cycles(600);
      hold_tx(0, 'b1, 1'b0);
      released = env.cycle;
      wait_packets(1, 3, 3, 5000);

      // Class 3 path after the release: 0 data, 1 VOQ_STATE, 2 GRANT
      foreach (env.fabric.cell_log_cycle[0][index])
      if (env.fabric.cell_log_cycle[0][index] >= released) begin
        int ctype = env.fabric.cell_log_type[0][index];
        if (ctype == CT_DATA && env.fabric.cell_log_class[0][index] == 3) path.push_back(0);
        else if (ctype == CT_VOQ_STATE) path.push_back(1);
        else if (ctype == CT_GRANT) path.push_back(2);
      end
      if (path.size() < 2)
        $fatal(1, "%s: %0d class-3 path cells after the release", name, path.size());
      $display("%s: class 3 path after the release %p", name, path);
      void'(path.pop_front());
      for (int kind = 0; kind < 3; kind++) begin
        int count[3] = '{0, 0, 0};
        int found = 0;
        foreach (path[index]) begin
          if (path[index] == kind) begin
            found = 1;
            break;
          end
          count[path[index]]++;
        end
        if (!found) $fatal(1, "%s: no %s after the release", name, kinds[kind]);
        for (int other = 0; other < 3; other++)
        if (other != kind && count[other] > 1)
          $fatal(
              1,
              "%s: the first %s waited for %0d cells of %s",
              name,
              kinds[kind],
              count[other],
              kinds[other]
          );
      end

      // Between the commands still waiting, at most one cell of each control kind
      foreach (seen[kind]) seen[kind] = 0;
      begin
        int commands = 0;
        foreach (path[index]) begin
          if (path[index] == 0) begin
            if (++commands == 3) break;
            foreach (seen[kind]) seen[kind] = 0;
          end else if (commands > 0 && ++seen[path[index]] > 1)
            $fatal(
                1,
                "%s: command %0d waited for two cells of %s",
                name,
                commands + 1,
                kinds[path[index]]
            );
        end
      end
    end

    "c3_voq_order": begin
      // Both adapters send short class-3 packets among long class 0 to 2 packets over links 0 and
      // 1, which carry less than the host offers, with gasket stalls that make the two links
      // uneven, so lower cells queue and class 3 keeps overtaking them.
      // Every link must carry each flow in sequence order, and the model checks delivery order.
      // Class-3 packets that left before the last cell of a lower packet that was whole at
      // ingress before them show that overtaking took place.
      int overtakes = 0;
      lfa_packet sent[NUM_CLASSES][$];
      int first_seq[NUM_CLASSES][$];
      longint first_left[NUM_CLASSES][$];
      longint last_left[NUM_CLASSES][$];
      two_links();
      env.knobs.link_stall_permille = 3;
      env.knobs.link_stall_max = 60;
      env.fabric.log_cells = 1'b1;
      env.start();
      for (int count = 0; count < 25; count++) begin
        for (int port = 0; port < PORTS; port++) begin
          lfa_packet packet = env.packet_to(port, count % 3, pick_length(2000, 6000));
          env.ingress[port].push(packet);
          if (port == 0) sent[count%3].push_back(packet);
          packet = env.packet_to(port, 3, pick_length(1, 300));
          env.ingress[port].push(packet);
          if (port == 0) sent[3].push_back(packet);
        end
      end
      env.wait_drained();
      for (int port = 0; port < PORTS; port++) check_link_order(port);

      // Cells of a flow are numbered from 0 after the start, so each packet owns a run of
      // sequence numbers, and we note when its first and last cells left adapter 0
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        int next = 0;
        foreach (sent[cls][index]) begin
          first_seq[cls].push_back(next);
          first_left[cls].push_back(0);
          last_left[cls].push_back(0);
          next += (sent[cls][index].length + CELL_BYTES - 1) / CELL_BYTES;
        end
        first_seq[cls].push_back(next);
      end
      foreach (env.fabric.cell_log_cycle[0][entry])
      if (env.fabric.cell_log_type[0][entry] == CT_DATA) begin
        int cls = env.fabric.cell_log_class[0][entry];
        int seq = env.fabric.cell_log_seq[0][entry];
        longint left = env.fabric.cell_log_cycle[0][entry];
        foreach (sent[cls][index])
        if (seq >= first_seq[cls][index] && seq < first_seq[cls][index+1]) begin
          if (first_left[cls][index] == 0 || left < first_left[cls][index])
            first_left[cls][index] = left;
          if (left > last_left[cls][index]) last_left[cls][index] = left;
        end
      end
      foreach (sent[3][index]) begin
        bit passed = 1'b0;
        for (int cls = 0; cls < 3 && !passed; cls++)
        foreach (sent[cls][other])
        if (sent[cls][other].done_cycle < sent[3][index].first_cycle &&
            last_left[cls][other] > first_left[3][index]) begin
          passed = 1'b1;
          break;
        end
        overtakes += passed;
      end
      $display(
          "%s: %0d of %0d class-3 packets of node %0d left ahead of the last cell of an earlier lower-class packet",
          name, overtakes, sent[3].size(), env.node[0]);
      if (overtakes == 0) $fatal(1, "%s: no class-3 packet overtook a lower one", name);
    end

    "c3_egress_overtake": begin
      // Adapter 0 sends a 64 KB class-0 packet to adapter 1 over every link, faster than the host
      // egress of adapter 1 drains it, so committed class-0 cells wait at that egress. Class-3
      // commands follow one by one while it drains. From the last word of a command cell reaching
      // adapter 1 to the last beat of the command at its host, each may take longer than a
      // command on an idle fabric by at most the rest of one class-0 cell and the four beats of
      // the egress output FIFO.
      int commands = 12;
      longint base;
      longint worst = 0;
      longint bound;
      longint last_command = 0;
      longint egress_done[$];
      lfa_packet sent[$];
      all_links();
      env.knobs.class3_first = 1'b1;
      env.fabric.log_cells   = 1'b1;
      env.start();
      sent.push_back(env.packet_to(0, 3, 200));
      env.ingress[0].push(sent[0]);
      wait_packets(1, 3, 1, 5000);

      env.send(0, 0, 65536);
      while (env.egress[1].class_bytes[0] < 16 * CELL_BYTES) begin
        @(negedge env.apb_vif[0].clk);
        if (env.cycle > 40_000) $fatal(1, "%s: class 0 never reached the far host", name);
      end
      for (int count = 0; count < commands; count++) begin
        lfa_packet packet = env.packet_to(0, 3, 200);
        env.ingress[0].push(packet);
        sent.push_back(packet);
        wait_cycles(120 + $urandom_range(30));
      end
      wait_packets(1, 3, commands + 1, 20_000);
      wait_packets(1, 0, 1, 40_000);
      if (env.latencies[1][3].size() != commands + 1)
        $fatal(
            1,
            "%s: %0d of %0d commands arrived whole",
            name,
            env.latencies[1][3].size(),
            commands + 1
        );

      // Commands are single cells numbered from 0 after the start, delivered in order
      foreach (sent[index]) begin
        longint arrived = 0;
        longint delay;
        egress_done.push_back(sent[index].done_cycle + env.latencies[1][3][index] - 1);
        foreach (env.fabric.arrival_cycle[1][entry])
        if (env.fabric.arrival_source[1][entry] == 0 && env.fabric.arrival_class[1][entry] == 3 &&
            env.fabric.arrival_seq[1][entry] == index)
          arrived = env.fabric.arrival_cycle[1][entry];
        if (arrived == 0) $fatal(1, "%s: command %0d never reached adapter 1", name, index);
        delay = egress_done[index] - arrived;
        if (index == 0) base = delay;
        else if (delay > worst) worst = delay;
        last_command = egress_done[index];
      end
      bound = base + BEATS_PER_CELL - 1 + 4;
      $display(
          "%s: from arrival to the last egress beat a command took %0d cycles alone and at most %0d while class 0 drained, bound %0d",
          name, base, worst, bound);
      if (env.egress[1].class_last_cycle[0] < last_command)
        $fatal(1, "%s: the class-0 packet ended before the last command", name);
      if (worst > bound)
        $fatal(1, "%s: a command waited %0d cycles at egress, bound %0d", name, worst, bound);
    end

    default: run_owner();
  endcase
endtask
