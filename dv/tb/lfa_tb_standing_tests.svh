// Class 3 credit return, STANDING in restart_ack and the spare rule for restarts, in lfa_test

localparam int SpareChunks = 12;

function automatic bit class3_return(logic [HDR_W-1:0] header, int peer);
  return message_to(header, CT_VOQ_STATE, peer) && header[5:4] == 2'd3 && !header[72] &&
      header[71:56] != header[39:24];
endfunction

// Class 3 credit returns of one adapter to a peer at or after a cycle
function automatic int class3_returns(int port, int peer, longint from);
  int count = 0;
  foreach (env.fabric.message_header[port][index])
  if (env.fabric.message_cycle[port][index] >= from && class3_return(
          env.fabric.message_header[port][index], peer
      ))
    count++;
  return count;
endfunction

// VOQ_STATEs with a returned range of one adapter, every class and destination
function automatic int all_returns(int port);
  int count = 0;
  foreach (env.fabric.message_header[port][index]) begin
    logic [HDR_W-1:0] header = env.fabric.message_header[port][index];
    if (int'(header[3:0]) == CT_VOQ_STATE && !header[72] && header[71:56] != header[39:24]) count++;
  end
  return count;
endfunction

// First class 3 data cell of one adapter to a peer at or after a cycle, or -1
function automatic int class3_cell(int port, int peer, longint from);
  foreach (env.fabric.message_header[port][index]) begin
    logic [HDR_W-1:0] header = env.fabric.message_header[port][index];
    if (env.fabric.message_cycle[port][index] >= from && message_to(
            header, CT_DATA, peer
        ) && header[5:4] == 2'd3)
      return index;
  end
  return -1;
endfunction

// First class 3 GRANT of a destination to a source, not a restart message, whose sent_edge is
// the edge given, or -1
function automatic int class3_confirm(int dest, int source, int boundary, longint from);
  foreach (env.fabric.message_header[dest][index]) begin
    logic [HDR_W-1:0] header = env.fabric.message_header[dest][index];
    if (env.fabric.message_cycle[dest][index] >= from && message_to(
            header, CT_GRANT, source
        ) && header[5:4] == 2'd3 && header[39:38] == 2'b00 && header[55:40] == 16'(boundary))
      return index;
  end
  return -1;
endfunction

// Every restart_ack sent since a cycle names STANDING in sent_edge and grants at most STANDING,
// and the class 3 edge of each flow then stands at STANDING before any traffic
task automatic check_answers(longint from, int standing);
  for (int dest = 0; dest < PORTS; dest++)
    for (int source = 0; source < PORTS; source++) begin
      int answers = 0;
      longint start = env.cycle;
      if (source == dest) continue;
      foreach (env.fabric.message_header[dest][index]) begin
        logic [HDR_W-1:0] header = env.fabric.message_header[dest][index];
        if (env.fabric.message_cycle[dest][index] < from || !message_to(
                header, CT_GRANT, source
            ) || !header[39])
          continue;
        answers++;
        if (header[55:40] != 16'(standing) || int'(header[37:24]) > standing)
          $fatal(
              1,
              "%s: node %0d sent %s to node %0d, expected sent_edge %0d (STANDING) and a grant edge of at most %0d",
              name,
              env.node[dest],
              describe(
                  header
              ),
              env.node[source],
              standing,
              standing
          );
      end
      if (answers == 0)
        $fatal(
            1,
            "%s: node %0d sent no restart_ack to node %0d since cycle %0d",
            name,
            env.node[dest],
            env.node[source],
            from
        );
      while (m_flow_grant(
          source, dest, 3
      ) != standing) begin
        @(negedge env.apb_vif[0].clk);
        if (env.cycle - start > 2000)
          $fatal(
              1,
              "%s: class 3 edge of node %0d to node %0d is %0d, expected STANDING %0d",
              name,
              env.node[source],
              env.node[dest],
              m_flow_grant(
                  source, dest, 3
              ),
              standing
          );
      end
      $display("%s: node %0d answered node %0d %0d times with sent_edge %0d", name, env.node[dest],
               env.node[source], answers, standing);
    end
endtask

// Class 3 both ways, each flow ending inside a chunk. The flows return the rest of the chunk
// only at STANDING 0.
task automatic standing_traffic(int standing);
  int ends[PORTS];
  longint from;
  lfa_packet packets[$];
  for (int count = 0; count < 6; count++)
    for (int port = 0; port < PORTS; port++) begin
      lfa_packet packet = env.packet_to(port, 3, pick_length(1, 6 * CELL_BYTES));
      packets.push_back(packet);
      env.ingress[port].push(packet);
    end
  wait_whole(packets, env.cycle, 30_000, $sformatf("of class 3 at STANDING %0d", standing));
  for (int port = 0; port < PORTS; port++)
    if (m_flow_next_seq(port, env.other(port), 3) % 4 == 0) begin
      lfa_packet packet = env.packet_to(port, 3, pick_length(1, CELL_BYTES));
      packets.push_back(packet);
      env.ingress[port].push(packet);
    end
  wait_whole(packets, env.cycle, 10_000, $sformatf("of class 3 at STANDING %0d", standing));
  for (int port = 0; port < PORTS; port++) ends[port] = m_flow_next_seq(port, env.other(port), 3);
  from = env.cycle;
  wait_cycles(2 * env.idle_time + 2 * lap_cycles());

  for (int port = 0; port < PORTS; port++) begin
    int peer = env.other(port);
    int returns = class3_returns(port, peer, from);
    $display("%s: STANDING %0d, node %0d stopped at class 3 seq %04x and sent %0d returns", name,
             standing, env.node[port], ends[port], returns);
    if (standing != 0 && returns != 0)
      $fatal(
          1,
          "%s: node %0d returned class 3 credit to node %0d, whose restart_ack gave STANDING %0d",
          name,
          env.node[port],
          env.node[peer],
          standing
      );
    if (standing == 0 && (returns == 0 || returns > 2))
      $fatal(
          1,
          "%s: node %0d sent %0d class 3 credit returns to node %0d after stopping at seq %04x, expected 1 or 2",
          name,
          env.node[port],
          returns,
          env.node[peer],
          ends[port]
      );
    if (standing == 0) begin
      int index = 0;
      while (env.fabric.message_cycle[port][index] < from || !class3_return(
          env.fabric.message_header[port][index], peer
      ))
      index++;
      if (int'(env.fabric.message_header[port][index][71:56]) != ends[port])
        $fatal(
            1,
            "%s: node %0d sent %s, expected skip %04x",
            name,
            env.node[port],
            describe(
                env.fabric.message_header[port][index]
            ),
            ends[port]
        );
    end
  end
endtask

task automatic run_standing();
  case (name)
    "restart_ack_standing": begin
      // STANDING 0, 3 and 1 in turn, each written while both adapters are disabled. Every
      // restart_ack carries its sender's STANDING in sent_edge, the class 3 edge starts there,
      // and the class 3 traffic that follows is delivered.
      int values[3] = '{0, 3, 1};
      env.strict = 1'b0;
      env.extra_addr = '{REG_STANDING};
      env.extra_data = '{values[0]};
      env.fabric.log_messages = 1'b1;
      env.start();
      for (int step = 0; step < 3; step++) begin
        longint from = step == 0 ? 0 : env.cycle;
        if (step != 0) begin
          longint disabled;
          for (int port = 0; port < PORTS; port++) set_enable(port, 1'b0);
          disabled = env.cycle;
          for (int port = 0; port < PORTS; port++) begin
            env.apb[port].write(REG_STANDING, values[step]);
            m_set_standing(port, values[step]);
          end
          from = env.cycle;
          while (env.cycle - disabled < env.guard_time + 50) @(negedge env.apb_vif[0].clk);
          for (int port = 0; port < PORTS; port++) set_enable(port, 1'b1);
          env.wait_synced();
        end
        check_answers(from, values[step]);
        standing_traffic(values[step]);
      end
    end

    "c3_return_standing_zero", "c3_return_lost": begin
      // STANDING 0 and CLASS_POOL[3] 2 at node 0. Two sources end class 3 packets inside a chunk
      // and go idle, so without a credit return they would hold the whole pool. A third source
      // then sends class 3 packets. In c3_return_lost the first return of one source is lost and
      // its resync repeats must bring it.
      bit lost = name == "c3_return_lost";
      int dest = 0;
      int late = 3;
      int cells[PORTS];
      int ends[PORTS];
      int boundary[PORTS];
      int pick_index = -1;
      longint last_cell[PORTS];
      longint idle_from;
      lfa_packet packets[$];
      env.extra_addr = '{REG_STANDING, REG_CLASS_POOL0 + 12};
      env.extra_data = '{0, 2};
      env.fabric.log_messages = 1'b1;
      env.start();

      for (int port = 1; port <= 2; port++) begin
        lfa_packet packet;
        int base = m_flow_next_seq(port, dest, 3);
        if (base % 4 != 0)
          $fatal(1, "%s: node %0d class 3 starts at seq %0d", name, env.node[port], base);
        cells[port] = 5 + $urandom_range(2);
        ends[port] = base + cells[port];
        boundary[port] = (ends[port] + 3) & ~3;
        if (lost && port == 1) begin
          pick_index = env.fabric.pick_type.size();
          env.fabric.pick(CT_VOQ_STATE, port, 3, boundary[port]);
        end
        packet =
            new(env.node[dest], 3, (cells[port] - 1) * CELL_BYTES + pick_length(1, CELL_BYTES));
        packets.push_back(packet);
        env.ingress[port].push(packet);
      end
      wait_whole(packets, env.cycle, 20_000, "from the sources that go idle");
      for (int port = 1; port <= 2; port++) begin
        int index = class3_cell(port, dest, 0);
        if (m_flow_next_seq(port, dest, 3) != ends[port])
          $fatal(
              1,
              "%s: node %0d class 3 stopped at seq %0d, expected %0d",
              name,
              env.node[port],
              m_flow_next_seq(
                  port, dest, 3
              ),
              ends[port]
          );
        last_cell[port] = 0;
        foreach (env.fabric.message_header[port][scan])
        if (message_to(
                env.fabric.message_header[port][scan], CT_DATA, dest
            ) && int'(env.fabric.message_header[port][scan][39:24]) == ends[port] - 1)
          last_cell[port] = env.fabric.message_cycle[port][scan];
        if (index < 0 || last_cell[port] == 0)
          $fatal(1, "%s: class 3 cells of node %0d are missing from the log", name, env.node[port]);
      end

      // The third source's packets need the pool chunks that the idle sources return
      idle_from = env.cycle;
      wait_cycles(env.idle_time + 200);
      for (int count = 0; count < 3; count++) begin
        lfa_packet packet = new(env.node[dest], 3, pick_length(CELL_BYTES + 1, 6 * CELL_BYTES));
        packets.push_back(packet);
        env.ingress[late].push(packet);
      end

      // Each idle source returns its chunk once, and a lost return is repeated until a GRANT
      // echoes its sent edge. Only then does the source send again, one whole chunk.
      for (int port = 1; port <= 2; port++) begin
        longint bound = last_cell[port] + env.idle_time + (lost ? 4 : 1) * lap_cycles() + 512;
        while (class3_confirm(
            dest, port, boundary[port], 0
        ) < 0) begin
          @(negedge env.apb_vif[0].clk);
          if (env.cycle > bound)
            $fatal(
                1,
                "%s: no GRANT from node %0d confirmed a class 3 return of node %0d (skip %04x, sent %04x) within %0d cycles of its last cell, %0d returns seen",
                name,
                env.node[dest],
                env.node[port],
                ends[port],
                boundary[port],
                bound - last_cell[port],
                class3_returns(
                    port, dest, 0
                )
            );
        end
        begin
          lfa_packet packet = new(env.node[dest], 3, 3 * CELL_BYTES + pick_length(1, CELL_BYTES));
          packets.push_back(packet);
          env.ingress[port].push(packet);
        end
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
      wait_cycles(env.idle_time + 2 * lap_cycles());

      for (int port = 1; port <= 2; port++) begin
        int returns = 0;
        int first = -1;
        int confirm = class3_confirm(dest, port, boundary[port], 0);
        int next;
        longint confirmed = env.fabric.message_cycle[dest][confirm];
        int value;
        foreach (env.fabric.message_header[port][index]) begin
          logic [HDR_W-1:0] header = env.fabric.message_header[port][index];
          longint at = env.fabric.message_cycle[port][index];
          if (!class3_return(header, dest)) continue;
          if (int'(header[71:56]) != ends[port] || int'(header[39:24]) != boundary[port])
            $fatal(
                1,
                "%s: node %0d sent %s, expected skip %04x and sent %04x",
                name,
                env.node[port],
                describe(
                    header
                ),
                ends[port],
                boundary[port]
            );
          if (at - last_cell[port] < env.idle_time - 64)
            $fatal(
                1,
                "%s: node %0d returned class 3 credit %0d cycles after its last cell, IDLE_TIME %0d",
                name,
                env.node[port],
                at - last_cell[port],
                env.idle_time
            );
          if (at > confirmed + 200)
            $fatal(
                1,
                "%s: node %0d repeated its class 3 return at cycle %0d, after the GRANT of cycle %0d confirmed it",
                name,
                env.node[port],
                at,
                confirmed
            );
          if (first < 0) first = index;
          returns++;
        end
        $display(
            "%s: node %0d stopped at seq %04x, returned to %04x %0d times from cycle %0d, confirmed at cycle %0d",
            name, env.node[port], ends[port], boundary[port], returns,
            first < 0 ? 0 : env.fabric.message_cycle[port][first], confirmed);
        if (first < 0)
          $fatal(1, "%s: node %0d sent no class 3 credit return", name, env.node[port]);
        if (env.fabric.message_cycle[port][first] - last_cell[port] >
            env.idle_time + lap_cycles() + 256)
          $fatal(
              1,
              "%s: node %0d returned class 3 credit %0d cycles after its last cell, IDLE_TIME %0d",
              name,
              env.node[port],
              env.fabric.message_cycle[port][first] - last_cell[port],
              env.idle_time
          );
        if (lost && port == 1) begin
          if (env.fabric.pick_cycle[pick_index] != env.fabric.message_cycle[port][first])
            $fatal(
                1,
                "%s: the first class 3 return of node %0d was not the one lost",
                name,
                env.node[port]
            );
          if (returns < 2)
            $fatal(1, "%s: node %0d never repeated its lost class 3 return", name, env.node[port]);
        end else if (returns > 2)
          $fatal(
              1,
              "%s: node %0d sent its class 3 return %0d times with none lost",
              name,
              env.node[port],
              returns
          );
        next = class3_cell(port, dest, env.fabric.message_cycle[port][first]);
        if (next < 0 || int'(env.fabric.message_header[port][next][39:24]) != boundary[port] ||
            !env.fabric.message_header[port][next][48])
          $fatal(
              1,
              "%s: node %0d sent %s after its class 3 return, expected seq %04x first",
              name,
              env.node[port],
              next < 0 ? "no class 3 cell" : describe(
                  env.fabric.message_header[port][next]
              ),
              boundary[port]
          );
        read_counter(port, CNT_CREDIT_RETURN, value);
        if (value != all_returns(port))
          $fatal(
              1,
              "%s: node %0d CREDIT_RETURN is %0d, %0d VOQ_STATEs with a returned range left it",
              name,
              env.node[port],
              value,
              all_returns(
                  port
              )
          );
      end
      expect_no_cut(dest);
    end

    "c3_no_return_standing": begin
      // STANDING 1. A one-cell command flow idles inside its standing chunk for three IDLE_TIME
      // at a time. It never returns the chunk, each command carries the next sequence number, and
      // each goes as fast as the first, with no grant round trip.
      int base;
      longint first_latency = 0;
      env.fabric.log_messages = 1'b1;
      env.start();
      base = m_flow_next_seq(0, 1, 3);
      for (int round = 0; round < 6; round++) begin
        lfa_packet command = env.packet_to(0, 3, pick_length(100, 200));
        lfa_packet commands[$];
        longint from = env.cycle;
        longint latency;
        int index;
        commands.push_back(command);
        env.ingress[0].push(command);
        wait_whole(commands, from, 5000, "of the class 3 command");
        latency = env.latencies[1][3][env.latencies[1][3].size()-1];
        index   = class3_cell(0, 1, from);
        if (index < 0 || int'(env.fabric.message_header[0][index][39:24]) != ((base + round) & 'hFFFF))
          $fatal(
              1,
              "%s: command %0d went as %s, expected seq %04x",
              name,
              round,
              index < 0 ? "no cell" : describe(
                  env.fabric.message_header[0][index]
              ),
              base + round
          );
        $display("%s: command %0d, seq %04x, %0d cycles from its last ingress beat to egress",
                 name, round, base + round, latency);
        if (round == 0) first_latency = latency;
        else if (latency > first_latency + 16)
          $fatal(
              1,
              "%s: command %0d after %0d idle cycles took %0d cycles, the first %0d",
              name,
              round,
              3 * env.idle_time,
              latency,
              first_latency
          );
        wait_cycles(3 * env.idle_time);
      end
      if (class3_returns(0, 1, 0) != 0)
        $fatal(
            1,
            "%s: node %0d returned class 3 credit to node %0d, which keeps STANDING 1",
            name,
            env.node[0],
            env.node[1]
        );
      expect_counter(0, CNT_CREDIT_RETURN, all_returns(0), "CREDIT_RETURN");
    end

    "spare_restart_standing": begin
      // Design review row R53. STANDING 7 at node 0 (6 in the small build, the most that the
      // software rule on standing credit allows with three peers), and pools that bring the pools
      // and standing credit to the whole reorder buffer with three peers, and above
      // ROB_CHUNKS - 8 with two.
      // The owner of class 0 streams one long packet, another source fills the class 0 pool and
      // owns classes 1 and 2. A third peer is then enabled, and its restart may take standing
      // chunks only while more than SPARE_CHUNKS stay free. The host then holds tready low in a
      // cell of the owner for three OWNER_IDLE times, and the packet must end whole.
      int dest = 0;
      int owner = 1;
      int filler = 2;
      int late = 3;
      int standing = NUM_LINKS == 4 ? 6 : 7;
      int rob = NUM_LINKS == 4 ? 32 : 128;
      int pool0 = rob - 3 * standing - 6;
      int owner_cells = NUM_LINKS == 4 ? 64 : 128;
      int owner_idle = 1000;
      int stall = 3 * owner_idle;
      int fill_bytes = pool0 * 4 * CELL_BYTES;
      int held;
      int min_held;
      int bound;
      int answer;
      int target;
      int value;
      bit watching;
      longint disabled;
      longint enabled;
      longint answered;
      longint start;
      lfa_packet owner_packet;
      lfa_packet packets[$];
      env.strict = 1'b0;
      // Written in an order that keeps the software rules on the pools at every step
      env.port_addr[dest] = '{
          REG_OWNER_RESERVE,
          REG_CLASS_POOL0 + 4,
          REG_CLASS_POOL0 + 8,
          REG_CLASS_POOL0 + 12,
          REG_CLASS_POOL0,
          REG_STANDING
      };
      env.port_data[dest] = '{0, 2, 2, 2, pool0, standing};
      env.fabric.log_messages = 1'b1;
      all_links();
      env.start();
      set_peer(dest, late, 1'b0);
      set_peer(late, dest, 1'b0);
      disabled = env.cycle;

      // The owner's host pauses after 20 cells until the third peer's restart is answered.
      // OWNER_IDLE keeps its reset value meanwhile.
      env.ingress[owner].pause_at[0] = 20 * BEATS_PER_CELL + 1;
      owner_packet = new(env.node[dest], 0, owner_cells * CELL_BYTES);
      env.ingress[owner].push(owner_packet);
      start = env.cycle;
      while (env.egress[dest].open_source[0] != env.node[owner] ||
             env.egress[dest].open_beats[0] == 0) begin
        @(negedge env.apb_vif[0].clk);
        if (env.cycle - start > 20_000)
          $fatal(1, "%s: node %0d's packet never started at egress", name, env.node[owner]);
      end
      while (fill_bytes > 0) begin
        lfa_packet packet = new(env.node[dest], 0, fill_bytes > 16384 ? 16384 : fill_bytes);
        fill_bytes -= packet.length;
        packets.push_back(packet);
        env.ingress[filler].push(packet);
      end
      for (int cls = 1; cls <= 2; cls++) begin
        lfa_packet packet = new(env.node[dest], cls, owner_cells / 2 * CELL_BYTES);
        packets.push_back(packet);
        env.ingress[filler].push(packet);
      end
      start = env.cycle;
      while (!env.ingress[owner].class_paused[0]) begin
        @(negedge env.apb_vif[0].clk);
        if (env.cycle - start > 20_000)
          $fatal(1, "%s: node %0d never sent 20 cells", name, env.node[owner]);
      end
      // The other source's grants stop once the spare rule holds them back
      held  = m_held_chunks(dest);
      start = env.cycle;
      while (env.cycle - start < 2000 || env.cycle - disabled < env.guard_time + 100) begin
        @(negedge env.apb_vif[0].clk);
        if (m_held_chunks(dest) > held) begin
          held  = m_held_chunks(dest);
          start = env.cycle;
        end
      end
      held = m_held_chunks(dest);
      $display("%s: node %0d holds %0d of %0d chunks before the restart, owner at beat %0d", name,
               env.node[dest], held, rob, env.egress[dest].open_beats[0]);
      if (rob - held + 1 - SpareChunks >= standing)
        $fatal(
            1,
            "%s: node %0d holds only %0d chunks, so a restart could take its whole standing credit",
            name,
            env.node[dest],
            held
        );

      // The third peer's restart, with the fewest held chunks seen until its answer
      min_held = held;
      watching = 1'b1;
      fork
        while (watching) begin
          @(negedge env.apb_vif[0].clk);
          if (m_held_chunks(dest) < min_held) min_held = m_held_chunks(dest);
        end
      join_none
      enabled = env.cycle;
      set_peer(dest, late, 1'b1);
      set_peer(late, dest, 1'b1);
      wait_message(dest, late, CT_GRANT, enabled, 1'b1, 20_000, "GRANT restart_ack", answered);
      watching = 1'b0;
      answer = find_message(dest, late, CT_GRANT, enabled, 1'b1);
      bound = rob - min_held + 1 - SpareChunks;
      if (bound < 0) bound = 0;
      $display("%s: node %0d answered node %0d with %s, at most %0d chunks free", name,
               env.node[dest], env.node[late], describe(env.fabric.message_header[dest][answer]),
               rob - min_held);
      if (int'(env.fabric.message_header[dest][answer][37:24]) > bound)
        $fatal(
            1,
            "%s: node %0d granted %0d standing chunks with the restart of node %0d while at most %0d chunks were free, leaving fewer than SPARE_CHUNKS",
            name,
            env.node[dest],
            env.fabric.message_header[dest][answer][37:24],
            env.node[late],
            rob - min_held
        );

      // The owner goes on, and the host stalls in the last cell of one of its later chunks
      env.ingress[owner].class_paused[0] = 1'b0;
      start = env.cycle;
      value = env.egress[dest].open_beats[0];
      while (env.egress[dest].open_beats[0] < value + 2 * BEATS_PER_CELL) begin
        @(negedge env.apb_vif[0].clk);
        if (env.cycle - start > 20_000)
          $fatal(1, "%s: node %0d's packet did not go on", name, env.node[owner]);
      end
      env.apb[dest].write(REG_OWNER_IDLE, owner_idle);
      target = (env.egress[dest].open_beats[0] / BEATS_PER_CELL + 4) / 4 * 4 + 3;
      if (target >= owner_cells)
        $fatal(1, "%s: node %0d's packet is too far on for the stall", name, env.node[owner]);
      env.egress[dest].hold_source = env.node[owner];
      env.egress[dest].hold_class = 0;
      env.egress[dest].hold_beat = target * BEATS_PER_CELL + BEATS_PER_CELL / 2;
      env.egress[dest].hold_cycles = stall;
      start = env.cycle;
      while (env.egress[dest].hold_source >= 0) begin
        @(negedge env.apb_vif[0].clk);
        if (env.cycle - start > 40_000)
          $fatal(1, "%s: node %0d's packet never reached cell %0d", name, env.node[owner], target);
      end
      $display(
          "%s: egress of node %0d stalled in cell %0d of node %0d at cycle %0d for %0d cycles, OWNER_IDLE %0d, %0d chunks held",
          name, env.node[dest], target, env.node[owner], env.cycle, stall, owner_idle,
          m_held_chunks(dest));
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
      wait_all_delivered(60_000, "class 0 to 2 packets after the egress stall did not drain");
      if (!owner_packet.delivered)
        $fatal(
            1,
            "%s: node %0d's packet of %0d bytes did not arrive whole",
            name,
            env.node[owner],
            owner_packet.length
        );
      expect_no_cut(dest);

      // The rest of the third peer's standing credit follows, and its commands go through
      start = env.cycle;
      while (m_flow_grant(
          late, dest, 3
      ) != standing) begin
        @(negedge env.apb_vif[0].clk);
        if (env.cycle - start > 20_000)
          $fatal(
              1,
              "%s: class 3 edge of node %0d to node %0d is %0d, expected STANDING %0d",
              name,
              env.node[late],
              env.node[dest],
              m_flow_grant(
                  late, dest, 3
              ),
              standing
          );
      end
      packets.delete();
      for (int count = 0; count < 4; count++) begin
        lfa_packet packet = new(env.node[dest], 3, pick_length(1, 3 * CELL_BYTES));
        packets.push_back(packet);
        env.ingress[late].push(packet);
      end
      wait_whole(packets, env.cycle, 20_000, "of class 3 from the third peer");
    end

    default: run_sync();
  endcase
endtask
