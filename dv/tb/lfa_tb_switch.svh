// Switch-element model with PCS gaskets: one shared-memory switch for every adapter

class lfa_sw_cell;
  longint unsigned words[$];
  int total;
  int ctype;
  int cls;
  int cost;
  int source_port;
  int source_link;
  int source_generation;
  longint first_cycle;
  longint release_cycle;
  int dest_port;
  bit dropped;
  logic [HDR_W-1:0] header;
endclass

class lfa_switch;
  virtual lfa_link_if vif[PORTS];
  lfa_tb_knobs knobs;
  int node_port[int];
  bit link_enable[PORTS][NUM_LINKS];
  bit link_was_enabled[PORTS][NUM_LINKS];
  bit in_reset[PORTS];
  bit trace;
  longint e2e_words;
  int adapter_alloc = 32;

  // Per link state
  bit link_is_up[PORTS][NUM_LINKS];
  bit parked[PORTS][NUM_LINKS];
  bit park_answer[PORTS][NUM_LINKS];
  int generation[PORTS][NUM_LINKS];
  longint init_timer[PORTS][NUM_LINKS];
  longint sync_timer[PORTS][NUM_LINKS];
  bit [15:0] init_number[PORTS][NUM_LINKS];
  bit [15:0] init_echo[PORTS][NUM_LINKS];
  int first_type_after_reset[PORTS][NUM_LINKS];
  int inits_after_reset[PORTS][NUM_LINKS];
  int valid_pct[PORTS][NUM_LINKS];
  longint stall_until[PORTS][NUM_LINKS];

  // Receive side, adapter to switch
  longint unsigned header_word[PORTS][NUM_LINKS];
  int words_in[PORTS][NUM_LINKS];
  longint first_word_cycle[PORTS][NUM_LINKS];
  lfa_sw_cell assembling[PORTS][NUM_LINKS];
  bit discarding[PORTS][NUM_LINKS];
  int discard_left[PORTS][NUM_LINKS];
  bit [15:0] received[PORTS][NUM_LINKS][NUM_CLASSES];
  bit [15:0] returned[PORTS][NUM_LINKS][NUM_CLASSES];
  bit [15:0] advertised[PORTS][NUM_LINKS][NUM_CLASSES];
  bit credit_sent[PORTS][NUM_LINKS];
  bit tx_held[PORTS][NUM_LINKS];
  longint unsigned tx_held_word[PORTS][NUM_LINKS];
  // Cycle in which the transmit word on offer was first offered
  longint tx_offer_cycle[PORTS][NUM_LINKS];
  longint tx_words[PORTS][NUM_LINKS];

  // Data cells as they leave each adapter, for the throughput reports
  bit log_data;
  longint departure_cycle[PORTS][$];
  int departure_dest[PORTS][$];
  int departure_class[PORTS][$];

  // Every end-to-end cell as it leaves each adapter, for the class-3 order checks
  bit log_cells;
  longint cell_log_cycle[PORTS][$];
  int cell_log_type[PORTS][$];
  int cell_log_class[PORTS][$];
  int cell_log_seq[PORTS][$];
  int cell_log_link[PORTS][$];
  int cell_log_dest[PORTS][$];

  // End-to-end cells as their header leaves each adapter, for the restart field checks
  bit log_messages;
  longint message_cycle[PORTS][$];
  logic [HDR_W-1:0] message_header[PORTS][$];

  // Data cells as their last word reaches each adapter
  longint arrival_cycle[PORTS][$];
  int arrival_source[PORTS][$];
  int arrival_class[PORTS][$];
  int arrival_seq[PORTS][$];

  // Gasket transmit ready held low on one link, the receive side running
  bit tx_hold[PORTS][NUM_LINKS];

  // Link-local cells as they leave each adapter, by link
  bit log_link;
  longint link_log_cycle[PORTS][NUM_LINKS][$];
  int link_log_type[PORTS][NUM_LINKS][$];

  // A switch end that sends nothing and answers nothing on its link
  bit silent[PORTS][NUM_LINKS];

  // Adapters joined link by link without the switch, each word arriving a fixed number of cycles
  // after it leaves. The gaskets never back-pressure, and words wait on the wire while the far
  // receiver is not ready.
  bit direct;
  int direct_latency = 16;
  longint unsigned wire_word[PORTS][NUM_LINKS][$];
  longint wire_due[PORTS][NUM_LINKS][$];
  bit wire_cost[PORTS][NUM_LINKS][$];

  // Cell in transmission from each adapter in direct mode: type, words so far and length
  longint unsigned tx_first_word[PORTS][NUM_LINKS];
  int tx_type[PORTS][NUM_LINKS];
  int tx_position[PORTS][NUM_LINKS];
  int tx_length[PORTS][NUM_LINKS];

  // Transmit side, switch to adapter
  bit [15:0] sent[PORTS][NUM_LINKS][NUM_CLASSES];
  bit [15:0] committed[PORTS][NUM_LINKS][NUM_CLASSES];
  bit [15:0] limit[PORTS][NUM_LINKS][NUM_CLASSES];
  lfa_sw_cell sending[PORTS][NUM_LINKS];
  int send_index[PORTS][NUM_LINKS];
  int error_index[PORTS][NUM_LINKS];
  longint unsigned error_mask[PORTS][NUM_LINKS];
  int local_queue[PORTS][NUM_LINKS][$];
  lfa_sw_cell queue[PORTS][NUM_CLASSES][$];
  lfa_sw_cell link_fifo[PORTS][NUM_LINKS][$];
  int backlog[PORTS][NUM_LINKS];
  longint rx_words[PORTS][NUM_LINKS];

  // Cells the tests pick out for a directed fault
  int hold_type = -1;
  int hold_source = -1;
  int hold_class = -1;
  int hold_seq = -1;
  int hold_count;
  int hold_cycles;
  int drop_type = -1;
  int drop_source = -1;
  int drop_class = -1;
  int drop_count;
  lfa_sw_cell held_cells[$];
  longint held_cycle;
  longint cells_dropped;
  longint cells_corrupted;
  // Last cycle a fault was injected, and last cycle a word of a cell that costs credit reached an
  // adapter
  longint last_fault_cycle;
  longint last_cost_cycle;
  // A link whose switch-side logic restarts at its next cell boundary in both directions
  bit restart_pending[PORTS][NUM_LINKS];
  int link_restarts;
  // Words still to come of the adapter's cell when the restart goes, so that the adapter takes
  // the LINK_INIT within the last words of that cell
  localparam int RestartWindowLow = 2;
  localparam int RestartWindowHigh = 9;
  longint reorders;
  longint grants_seen[PORTS];

  // Exact drops: each pick names one cell by type, source port, class and the 16-bit field at
  // header bits 39:24 (seq of a data cell, sent edge of a VOQ_STATE), and drops the first match
  // only. A VOQ_STATE with restart never matches.
  int pick_type[$];
  int pick_source[$];
  int pick_class[$];
  int pick_field[$];
  longint pick_cycle[$];

  function new(lfa_tb_knobs knobs);
    this.knobs = knobs;
    trace = $test$plusargs("trace_links");
    foreach (error_index[port, link]) error_index[port][link] = -1;
  endfunction

  // Per-link gasket stall rates, drawn once so that the links run at different speeds
  function void spread_links();
    foreach (valid_pct[port, link])
    valid_pct[port][link] = knobs.link_valid_pct - int'($urandom_range(knobs.link_valid_spread));
  endfunction

  // A switch that was not reset with the adapters numbers its LINK_INIT cells from anywhere
  function void set_init_start(int start);
    for (int port = 0; port < PORTS; port++)
    for (int link = 0; link < NUM_LINKS; link++)
    init_number[port][link] = start == 0 ? 16'd0 : 16'(start + 16 * port + link);
  endfunction

  function void clear_link(int port, int link);
    generation[port][link]++;
    parked[port][link] = 1'b0;
    park_answer[port][link] = 1'b0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      sent[port][link][cls] = '0;
      committed[port][link][cls] = '0;
      limit[port][link][cls] = '0;
      received[port][link][cls] = '0;
      returned[port][link][cls] = '0;
    end
    credit_sent[port][link] = 1'b0;
    local_queue[port][link].delete();

    // Cells committed to this link go back to the shared queues in their order
    for (int index = link_fifo[port][link].size() - 1; index >= 0; index--)
    queue[port][link_fifo[port][link][index].cls].push_front(link_fifo[port][link][index]);
    link_fifo[port][link].delete();
    backlog[port][link] = sending[port][link] == null || sending[port][link].cost == 0 ? 0 :
        sending[port][link].total - send_index[port][link];

    // Cells of this link that have not started onwards are discarded
    for (int out_port = 0; out_port < PORTS; out_port++)
    for (int cls = 0; cls < NUM_CLASSES; cls++)
    foreach (queue[out_port][cls][index]) begin
      lfa_sw_cell entry = queue[out_port][cls][index];
      if (entry.source_port == port && entry.source_link == link) entry.dropped = 1'b1;
    end
  endfunction

  function void link_lost(int port, int link);
    if (sending[port][link] != null) begin
      return_credit(sending[port][link]);
      sending[port][link] = null;
    end
    error_index[port][link] = -1;
    if (assembling[port][link] != null) assembling[port][link].dropped = 1'b1;
    assembling[port][link] = null;
    words_in[port][link] = 0;
    discarding[port][link] = 1'b0;
    link_is_up[port][link] = 1'b0;
    tx_held[port][link] = 1'b0;
    clear_link(port, link);
    backlog[port][link] = 0;
    m_link_down(port, link);
  endfunction

  // The adapter's transmit restarts at a cell boundary, so a cell in progress from it is lost
  function void adapter_reset(int port);
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (assembling[port][link] != null) assembling[port][link].dropped = 1'b1;
      assembling[port][link] = null;
      words_in[port][link] = 0;
      discarding[port][link] = 1'b0;
      tx_held[port][link] = 1'b0;
      first_type_after_reset[port][link] = -1;
      inits_after_reset[port][link] = 0;
      tx_position[port][link] = 0;
    end
  endfunction

  function void return_credit(lfa_sw_cell entry);
    if (entry.cost == 0 || entry.source_generation != generation[entry.source_port][entry.source_link])
      return;
    returned[entry.source_port][entry.source_link][entry.cls] += 16'(entry.cost);
  endfunction

  function bit [15:0] rx_limit(int port, int link, int cls);
    return 16'(knobs.switch_alloc) + returned[port][link][cls];
  endfunction

  function lfa_sw_cell local_cell(int port, int link, int ctype);
    lfa_sw_cell entry = new;
    logic [HDR_W-1:0] header = '0;
    longint unsigned word0;
    longint unsigned word1;
    int crc;
    header[3:0]  = 4'(ctype);
    header[15:8] = 8'(link);
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (ctype == CT_LINK_CREDIT) header[24+16*cls+:16] = rx_limit(port, link, cls);
      if (ctype == CT_LINK_SYNC) header[24+16*cls+:16] = sent[port][link][cls];
    end
    if (ctype == CT_LINK_INIT) begin
      header[39:24] = init_number[port][link];
      init_number[port][link]++;
    end
    if (ctype == CT_LINK_INIT_ACK) header[39:24] = init_echo[port][link];
    header = hdr_seal(header);
    word0 = header[63:0];
    word1 = {32'd0, header[95:64]};
    crc = m_cell_crc(longint'(word0), longint'(word1), 12);
    word1[63:32] = crc;
    entry.words.push_back(word0);
    entry.words.push_back(word1);
    entry.total  = 2;
    entry.ctype  = ctype;
    entry.header = header;
    if (ctype == CT_LINK_CREDIT) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++)
      advertised[port][link][cls] = rx_limit(port, link, cls);
      credit_sent[port][link] = 1'b1;
    end
    return entry;
  endfunction

  // Link-local cells arriving from an adapter
  function void link_cell(int port, int link, logic [HDR_W-1:0] header);
    int ctype = int'(header[3:0]);
    case (ctype)
      CT_LINK_INIT: begin
        clear_link(port, link);
        init_echo[port][link] = header[39:24];
        local_queue[port][link].push_back(CT_LINK_INIT_ACK);
        if (link_is_up[port][link]) local_queue[port][link].push_back(CT_LINK_CREDIT);
      end
      CT_LINK_INIT_ACK: begin
        if (!link_is_up[port][link] && header[39:24] == init_number[port][link] - 16'd1) begin
          clear_link(port, link);
          link_is_up[port][link] = 1'b1;
          local_queue[port][link].push_back(CT_LINK_CREDIT);
        end
      end
      // The adapter never offers more than its allocation beyond what it has been sent
      CT_LINK_CREDIT: begin
        if (link_is_up[port][link])
          for (int cls = 0; cls < NUM_CLASSES; cls++) begin
            bit [15:0] room = header[24+16*cls+:16] - sent[port][link][cls];
            if (!room[15] && room > 16'(adapter_alloc))
              $fatal(
                  1,
                  "link %0d.%0d class %0d: LINK_CREDIT offers %0d granules, allocation %0d",
                  port,
                  link,
                  cls,
                  room,
                  adapter_alloc
              );
            limit[port][link][cls] = header[24+16*cls+:16];
          end
      end
      CT_LINK_SYNC: begin
        if (link_is_up[port][link])
          for (int cls = 0; cls < NUM_CLASSES; cls++) begin
            bit [15:0] shortfall = header[24+16*cls+:16] - received[port][link][cls];
            if (shortfall != 0 && !shortfall[15]) begin
              received[port][link][cls] += shortfall;
              returned[port][link][cls] += shortfall;
            end
          end
      end

      // PARK_ACK goes after the last cell committed to the link, and a repeat is answered again
      CT_PARK: begin
        parked[port][link] = 1'b1;
        park_answer[port][link] = 1'b1;
      end
      CT_UNPARK: begin
        parked[port][link] = 1'b0;
        park_answer[port][link] = 1'b0;
        local_queue[port][link].push_back(CT_UNPARK_ACK);
      end
      default: ;
    endcase
  endfunction

  // Words from an adapter: frame, then cut through to the destination queue
  function void take_word(int port, int link, longint unsigned word, longint cycle);
    logic [HDR_W-1:0] header;
    int ctype;
    int words;
    int cls;
    lfa_sw_cell entry;

    if (discarding[port][link]) begin
      if (--discard_left[port][link] == 0) discarding[port][link] = 1'b0;
      return;
    end
    if (assembling[port][link] != null) begin
      entry = assembling[port][link];
      entry.words.push_back(word);
      if (entry.words.size() == entry.total) assembling[port][link] = null;
      return;
    end
    if (words_in[port][link] == 0) begin
      header_word[port][link] = word;
      words_in[port][link] = 1;
      first_word_cycle[port][link] = cycle;
      return;
    end

    // Header complete; a bad header makes the framer hunt one word on
    header = {word[31:0], header_word[port][link]};
    if (!hdr_ok(header)) begin
      header_word[port][link] = word;
      first_word_cycle[port][link] = cycle;
      return;
    end
    words_in[port][link] = 0;
    ctype = int'(header[3:0]);
    if (first_type_after_reset[port][link] < 0) first_type_after_reset[port][link] = ctype;
    if (ctype == CT_LINK_INIT) inits_after_reset[port][link]++;
    words = ctype == CT_DATA ? 2 + 2 * int'(cell_granules(header[47:40])) : 2;
    if (ctype != CT_DATA && ctype != CT_VOQ_STATE && ctype != CT_GRANT) begin
      if (log_link) begin
        link_log_cycle[port][link].push_back(first_word_cycle[port][link]);
        link_log_type[port][link].push_back(ctype);
      end
      if (!silent[port][link]) link_cell(port, link, header);
      return;
    end
    if (log_messages) begin
      message_cycle[port].push_back(cycle);
      message_header[port].push_back(header);
    end

    // End-to-end cells need an initialised link and a known destination
    if (!link_is_up[port][link] || !node_port.exists(int'(header[15:8]))) begin
      if (words > 2) begin
        discarding[port][link]   = 1'b1;
        discard_left[port][link] = words - 2;
      end
      return;
    end
    cls   = ctype == CT_DATA ? int'(header[5:4]) : 3;
    entry = new;
    entry.words.push_back(header_word[port][link]);
    entry.words.push_back(word);
    entry.total = words;
    entry.ctype = ctype;
    entry.cls = cls;
    entry.header = header;
    entry.cost = ctype == CT_DATA ? 1 + int'(cell_granules(header[47:40])) : 1;
    entry.source_port = port;
    entry.source_link = link;
    entry.source_generation = generation[port][link];
    entry.first_cycle = first_word_cycle[port][link];
    received[port][link][cls] += 16'(entry.cost);
    if (ctype == CT_GRANT) grants_seen[port]++;
    if (words > 2) assembling[port][link] = entry;

    // Directed faults: one chosen cell is dropped, or held back for a set time
    entry.dest_port = node_port[int'(header[15:8])];
    if (log_data && ctype == CT_DATA) begin
      departure_cycle[port].push_back(entry.first_cycle);
      departure_dest[port].push_back(entry.dest_port);
      departure_class[port].push_back(cls);
    end
    if (log_cells) begin
      cell_log_cycle[port].push_back(entry.first_cycle);
      cell_log_type[port].push_back(ctype);
      cell_log_class[port].push_back(int'(header[5:4]));
      cell_log_seq[port].push_back(int'(header[39:24]));
      cell_log_link[port].push_back(link);
      cell_log_dest[port].push_back(entry.dest_port);
    end
    if (pick_match(port, header, cycle)) entry.dropped = 1'b1;
    if (ctype == drop_type && (drop_source < 0 || drop_source == port) && drop_count > 0 &&
        (drop_class < 0 || drop_class == int'(header[5:4])) &&
        (ctype != CT_GRANT || (header[39:38] == 2'b00 && header[37:24] != 0))) begin
      drop_count--;
      cells_dropped++;
      last_fault_cycle = cycle;
      entry.dropped = 1'b1;
      $display("%0d switch: dropped type %0d cell from port %0d, header %024x", cycle, ctype, port,
               header);
    end
    if (ctype == hold_type && (hold_source < 0 || hold_source == port) && hold_count > 0 &&
        (hold_class < 0 || hold_class == int'(header[5:4])) &&
        (hold_seq < 0 || hold_seq == int'(header[39:24]))) begin
      hold_count--;
      entry.first_cycle += hold_cycles;
      held_cycle = cycle;
      held_cells.push_back(entry);
      $display("%0d switch: held type %0d cell from port %0d seq %0d for %0d cycles", cycle, ctype,
               port, header[39:24], hold_cycles);
      return;
    end
    queue[entry.dest_port][cls].push_back(entry);
  endfunction

  function void pick(int ctype, int source_port, int cls, int field);
    pick_type.push_back(ctype);
    pick_source.push_back(source_port);
    pick_class.push_back(cls);
    pick_field.push_back(field & 'hFFFF);
    pick_cycle.push_back(0);
  endfunction

  function bit picks_done();
    foreach (pick_cycle[index]) if (pick_cycle[index] == 0) return 1'b0;
    return 1'b1;
  endfunction

  function longint last_pick_cycle();
    longint last = 0;
    foreach (pick_cycle[index]) if (pick_cycle[index] > last) last = pick_cycle[index];
    return last;
  endfunction

  function bit pick_match(int port, logic [HDR_W-1:0] header, longint cycle);
    foreach (pick_type[index]) begin
      if (pick_cycle[index] != 0 || pick_type[index] != int'(header[3:0]) ||
          pick_source[index] != port || pick_class[index] != int'(header[5:4]) ||
          pick_field[index] != int'(header[39:24]))
        continue;
      if (pick_type[index] == CT_VOQ_STATE && header[72]) continue;
      pick_cycle[index] = cycle;
      cells_dropped++;
      last_fault_cycle = cycle;
      $display("%0d switch: picked type %0d cell from port %0d class %0d field %0d, dropped",
               cycle, header[3:0], port, header[5:4], header[39:24]);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit queued(int port, int link, int ctype);
    foreach (local_queue[port][link][index])
    if (local_queue[port][link][index] == ctype) return 1'b1;
    return 1'b0;
  endfunction

  function bit has_credit(int port, int link, lfa_sw_cell entry);
    bit [15:0] after = sent[port][link][entry.cls] + committed[port][link][entry.cls] +
        16'(entry.cost);
    bit [15:0] room = limit[port][link][entry.cls] - after;
    if (entry.cls == 0) room += 16'(knobs.credit_overdraw);
    return !room[15];
  endfunction

  function bit usable(int port, int link);
    return link_enable[port][link] && link_is_up[port][link] && !parked[port][link];
  endfunction

  // Spray: the head cell of the highest class that can go is committed to the usable link with the
  // least backlog that has credit for it, once fewer than switch_commit_words words wait on that
  // link. Each committed cell gets its own extra latency, and a link sends its cells in order, so
  // cells of one flow overtake each other across links.
  function void dispatch(int port, longint cycle);
    // A held cell rejoins the front of its queue when its hold ends, behind nothing
    for (int index = held_cells.size() - 1; index >= 0; index--)
    if (held_cells[index].dest_port == port && cycle >= held_cells[index].first_cycle) begin
      queue[port][held_cells[index].cls].push_front(held_cells[index]);
      held_cells.delete(index);
    end
    for (int cls = NUM_CLASSES - 1; cls >= 0; cls--) begin
      forever begin
        lfa_sw_cell entry;
        int best = -1;
        int offset = $urandom_range(NUM_LINKS - 1);
        while (queue[port][cls].size() != 0 && queue[port][cls][0].dropped) begin
          return_credit(queue[port][cls][0]);
          void'(queue[port][cls].pop_front());
        end
        if (queue[port][cls].size() == 0) break;
        entry = queue[port][cls][0];
        if (cycle < entry.first_cycle + knobs.switch_latency) break;
        for (int step = 0; step < NUM_LINKS; step++) begin
          int link = (offset + step) % NUM_LINKS;
          if (!usable(port, link) || backlog[port][link] >= knobs.switch_commit_words) continue;
          if (!has_credit(port, link, entry)) continue;
          if (best < 0 || backlog[port][link] < backlog[port][best]) best = link;
        end
        if (best < 0) break;
        void'(queue[port][cls].pop_front());
        entry.release_cycle = cycle +
            (knobs.switch_jitter == 0 ? 0 : $urandom_range(knobs.switch_jitter));
        committed[port][best][cls] += 16'(entry.cost);
        backlog[port][best] += entry.total;
        link_fifo[port][best].push_back(entry);
      end
    end
  endfunction

  // Next cell on a link at a cell boundary: link-local cells first, then the committed cells in order
  function void start_cell(int port, int link, longint cycle);
    lfa_sw_cell entry;
    send_index[port][link]  = 0;
    error_index[port][link] = -1;
    if (local_queue[port][link].size() != 0) begin
      entry = local_cell(port, link, local_queue[port][link].pop_front());
    end else begin
      while (link_fifo[port][link].size() != 0 && link_fifo[port][link][0].dropped) begin
        lfa_sw_cell stale = link_fifo[port][link].pop_front();
        committed[port][link][stale.cls] -= 16'(stale.cost);
        backlog[port][link] -= stale.total;
        return_credit(stale);
      end
      if (link_fifo[port][link].size() == 0 || link_fifo[port][link][0].release_cycle > cycle) begin
        if (link_fifo[port][link].size() == 0 && park_answer[port][link]) begin
          park_answer[port][link] = 1'b0;
          local_queue[port][link].push_back(CT_PARK_ACK);
        end
        return;
      end
      entry = link_fifo[port][link].pop_front();
      committed[port][link][entry.cls] -= 16'(entry.cost);
      sent[port][link][entry.cls] += 16'(entry.cost);
    end

    // Loss on the wire: the cell counts as sent, so LINK_SYNC settles its credit
    if (knobs.drop_one_in != 0 && $urandom_range(
            knobs.drop_one_in - 1
        ) == 0 && entry.ctype != CT_LINK_INIT && entry.ctype != CT_LINK_INIT_ACK) begin
      cells_dropped++;
      last_fault_cycle = cycle;
      if (entry.cost != 0) begin
        return_credit(entry);
        backlog[port][link] -= entry.total;
      end
      if (trace)
        $display(
            "%0d switch: lost type %0d cell to port %0d link %0d", cycle, entry.ctype, port, link
        );
      return;
    end
    if (knobs.error_one_in != 0 && $urandom_range(knobs.error_one_in - 1) == 0) begin
      cells_corrupted++;
      last_fault_cycle = cycle;
      error_index[port][link] = knobs.error_header_only ? $urandom_range(1) :
          $urandom_range(entry.total - 1);
      error_mask[port][link] = longint'(1) << (error_index[port][link] == 1 &&
          knobs.error_header_only ? $urandom_range(31) : $urandom_range(63));
    end
    // A cell sent while credit is overdrawn may be discarded as an overrun, which is a loss
    if (entry.cls == 0 && knobs.credit_overdraw != 0) last_fault_cycle = cycle;
    sending[port][link] = entry;
  endfunction

  function void drive(longint cycle);
    if (direct) begin
      drive_direct(cycle);
      return;
    end
    for (int port = 0; port < PORTS; port++) dispatch(port, cycle);
    for (int port = 0; port < PORTS; port++) begin
      int start = $urandom_range(NUM_LINKS - 1);
      for (int step = 0; step < NUM_LINKS; step++) begin
        int link = (start + step) % NUM_LINKS;
        bit up = link_enable[port][link];
        bit stalled;
        lfa_sw_cell entry;
        vif[port].link_up[link] = up;
        if (link_was_enabled[port][link] && !up) begin
          link_lost(port, link);
          last_fault_cycle = cycle;
        end
        if (!link_was_enabled[port][link] && up) init_timer[port][link] = cycle;
        link_was_enabled[port][link] = up;

        // Gasket stalls: a per-link valid rate and occasional stalls of both directions
        if (cycle >= stall_until[port][link] && knobs.link_stall_permille != 0 && $urandom_range(
                999
            ) < knobs.link_stall_permille)
          stall_until[port][link] = cycle + 1 + $urandom_range(knobs.link_stall_max);
        stalled = cycle < stall_until[port][link];
        vif[port].tx_ready[link] = up && !stalled && !tx_hold[port][link] &&
            $urandom_range(99) < knobs.link_ready_pct;
        if (!up || silent[port][link]) begin
          vif[port].rx_valid[link] = 1'b0;
          continue;
        end

        // The switch's own link logic restarts while link-up stays high. Once a restart is asked
        // for, the link starts no new cell towards the adapter, and the restart waits until the
        // cell arriving from the adapter is near its end, when the adapter has committed its next
        // cell to the link. It abandons that arriving cell and skips the rest of it, clears the
        // link, which discards the cells from it that have not started onwards, and initialises
        // the link again.
        if (restart_pending[port][link] && sending[port][link] == null &&
            words_in[port][link] == 0 && assembling[port][link] != null &&
            assembling[port][link].total - assembling[port][link].words.size() inside
            {[RestartWindowLow : RestartWindowHigh]}) begin
          assembling[port][link].dropped = 1'b1;
          discarding[port][link] = 1'b1;
          discard_left[port][link] = assembling[port][link].total -
              assembling[port][link].words.size();
          assembling[port][link] = null;
          restart_pending[port][link] = 1'b0;
          link_is_up[port][link] = 1'b0;
          clear_link(port, link);
          init_timer[port][link] = cycle;
          last_fault_cycle = cycle;
          link_restarts++;
          m_link_restart(port, link);
        end

        // Link initialisation and periodic credit cells
        if (!link_is_up[port][link]) begin
          if (init_timer[port][link] <= cycle && !queued(port, link, CT_LINK_INIT)) begin
            local_queue[port][link].push_back(CT_LINK_INIT);
            init_timer[port][link] = cycle + knobs.switch_init_timeout;
          end
        end else if (!parked[port][link]) begin
          bit changed = 1'b0;
          for (int cls = 0; cls < NUM_CLASSES; cls++)
          changed |= advertised[port][link][cls] != rx_limit(port, link, cls);
          if (sync_timer[port][link] <= cycle) begin
            local_queue[port][link].push_back(CT_LINK_SYNC);
            local_queue[port][link].push_back(CT_LINK_CREDIT);
            sync_timer[port][link] = cycle + knobs.switch_sync_period;
          end else if ((changed || !credit_sent[port][link]) && !queued(
                  port, link, CT_LINK_CREDIT
              )) begin
            local_queue[port][link].push_back(CT_LINK_CREDIT);
          end
        end

        if (sending[port][link] == null && !restart_pending[port][link])
          start_cell(port, link, cycle);

        // Cut-through may run dry while the cell is still arriving
        entry = sending[port][link];
        if (entry != null && send_index[port][link] < entry.words.size() && !entry.dropped &&
            !stalled && $urandom_range(
                99
            ) < valid_pct[port][link]) begin
          longint unsigned word = entry.words[send_index[port][link]];
          if (send_index[port][link] == error_index[port][link]) word ^= error_mask[port][link];
          vif[port].rx_valid[link] = 1'b1;
          vif[port].rx_data[link]  = word;
        end else begin
          vif[port].rx_valid[link] = 1'b0;
        end
        if (entry != null && entry.dropped) begin
          if (entry.cost != 0) backlog[port][link] -= entry.total - send_index[port][link];
          sending[port][link] = null;
        end
      end
    end
  endfunction

  function void sample (longint cycle);
    if (direct) begin
      sample_direct(cycle);
      return;
    end
    for (int port = 0; port < PORTS; port++) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (!link_enable[port][link]) continue;
        if (in_reset[port]) begin
          if (vif[port].tx_valid[link] !== 1'b0)
            $fatal(1, "link %0d.%0d: tx_valid high in reset", port, link);
          if (vif[port].rx_ready[link] !== 1'b0)
            $fatal(1, "link %0d.%0d: rx_ready high in reset", port, link);
          tx_held[port][link] = 1'b0;
          continue;
        end
        if ($isunknown({vif[port].tx_valid[link], vif[port].rx_ready[link]}))
          $fatal(1, "link %0d.%0d: unknown valid or ready", port, link);

        // Adapter transmit, valid held and data stable until taken
        if (vif[port].tx_valid[link] && !tx_held[port][link]) tx_offer_cycle[port][link] = cycle;
        if (tx_held[port][link] && (!vif[port].tx_valid[link] || vif[port].tx_data[link] !== tx_held_word[port][link]))
          $fatal(1, "link %0d.%0d: transmit word dropped or changed while stalled", port, link);
        tx_held[port][link] = vif[port].tx_valid[link] && !vif[port].tx_ready[link];
        tx_held_word[port][link] = vif[port].tx_data[link];
        if (vif[port].tx_valid[link] && vif[port].tx_ready[link]) begin
          longint unsigned word = vif[port].tx_data[link];
          if ($isunknown(vif[port].tx_data[link]))
            $fatal(1, "link %0d.%0d: unknown transmit word", port, link);
          if (trace) $display("%0d link %0d.%0d tx %016x", cycle, port, link, word);
          tx_words[port][link]++;
          m_tx_offer(tx_offer_cycle[port][link]);
          model_check(m_link_word(port, link, 0, longint'(word)));
          take_word(port, link, word, cycle);
        end

        // Adapter receive
        if (vif[port].rx_valid[link] && vif[port].rx_ready[link]) begin
          lfa_sw_cell entry = sending[port][link];
          if (trace)
            $display("%0d link %0d.%0d rx %016x", cycle, port, link, vif[port].rx_data[link]);
          rx_words[port][link]++;
          model_check(m_link_word(port, link, 1, longint'(vif[port].rx_data[link])));
          if (entry.cost != 0) begin
            e2e_words++;
            last_cost_cycle = cycle;
            backlog[port][link]--;
          end
          if (++send_index[port][link] == entry.total) begin
            if (log_cells && entry.ctype == CT_DATA) begin
              arrival_cycle[port].push_back(cycle);
              arrival_source[port].push_back(entry.source_port);
              arrival_class[port].push_back(entry.cls);
              arrival_seq[port].push_back(int'(entry.header[39:24]));
            end
            return_credit(entry);
            sending[port][link] = null;
          end
        end
      end
    end
  endfunction

  // Direct mode: the word at the head of each wire goes out once it is due
  function void drive_direct(longint cycle);
    for (int port = 0; port < PORTS; port++)
    for (int link = 0; link < NUM_LINKS; link++) begin
      bit up = link_enable[port][link];
      vif[port].link_up[link]  = up;
      vif[port].tx_ready[link] = up;
      if (link_was_enabled[port][link] && !up) begin
        wire_word[port][link].delete();
        wire_due[port][link].delete();
        wire_cost[port][link].delete();
        tx_position[port][link] = 0;
        m_link_down(port, link);
        last_fault_cycle = cycle;
      end
      link_was_enabled[port][link] = up;
      vif[port].rx_valid[link] = up && wire_due[port][link].size() != 0 &&
          wire_due[port][link][0] <= cycle;
      vif[port].rx_data[link] = vif[port].rx_valid[link] ? wire_word[port][link][0] : '0;
    end
  endfunction

  // Frame the words an adapter sends, so that tests see which cell it is in and how far
  function bit frame_tx(int port, int link, longint unsigned word);
    logic [HDR_W-1:0] header;
    int ctype;
    if (tx_position[port][link] == 0) begin
      tx_first_word[port][link] = word;
      tx_position[port][link]   = 1;
      tx_type[port][link]       = -1;
      return 1'b0;
    end
    if (tx_position[port][link] == 1) begin
      header = {word[31:0], tx_first_word[port][link]};
      if (!hdr_ok(header)) begin
        tx_first_word[port][link] = word;
        return 1'b0;
      end
      ctype = int'(header[3:0]);
      tx_type[port][link] = ctype;
      tx_length[port][link] = ctype == CT_DATA ? 2 + 2 * int'(cell_granules(header[47:40])) : 2;
    end
    if (++tx_position[port][link] == tx_length[port][link]) tx_position[port][link] = 0;
    return tx_type[port][link] inside {CT_DATA, CT_VOQ_STATE, CT_GRANT};
  endfunction

  function void sample_direct(longint cycle);
    for (int port = 0; port < PORTS; port++)
    for (int link = 0; link < NUM_LINKS; link++) begin
      int far = (port + 1) % PORTS;
      if (!link_enable[port][link]) continue;
      if (in_reset[port]) begin
        if (vif[port].tx_valid[link] !== 1'b0)
          $fatal(1, "link %0d.%0d: tx_valid high in reset", port, link);
        if (vif[port].rx_ready[link] !== 1'b0)
          $fatal(1, "link %0d.%0d: rx_ready high in reset", port, link);
        continue;
      end
      if ($isunknown({vif[port].tx_valid[link], vif[port].rx_ready[link]}))
        $fatal(1, "link %0d.%0d: unknown valid or ready", port, link);

      if (vif[port].tx_valid[link]) begin
        longint unsigned word = vif[port].tx_data[link];
        bit cost;
        if ($isunknown(vif[port].tx_data[link]))
          $fatal(1, "link %0d.%0d: unknown transmit word", port, link);
        if (trace) $display("%0d link %0d.%0d tx %016x", cycle, port, link, word);
        tx_words[port][link]++;
        m_tx_offer(cycle);
        model_check(m_link_word(port, link, 0, longint'(word)));
        cost = frame_tx(port, link, word);
        if (link_enable[far][link]) begin
          wire_word[far][link].push_back(word);
          wire_due[far][link].push_back(cycle + direct_latency);
          wire_cost[far][link].push_back(cost);
        end
      end

      if (vif[port].rx_valid[link] && vif[port].rx_ready[link]) begin
        longint unsigned word = wire_word[port][link].pop_front();
        void'(wire_due[port][link].pop_front());
        if (trace) $display("%0d link %0d.%0d rx %016x", cycle, port, link, word);
        rx_words[port][link]++;
        model_check(m_link_word(port, link, 1, longint'(word)));
        if (wire_cost[port][link].pop_front()) begin
          e2e_words++;
          last_cost_cycle = cycle;
        end
      end
    end
  endfunction

  // Idle link credit: the adapter's last LINK_CREDIT covers everything the switch sent
  function int check_idle_credit(int port, int link, int alloc);
    for (int cls = 0; cls < NUM_CLASSES; cls++)
    if (limit[port][link][cls] != sent[port][link][cls] + 16'(alloc)) begin
      $display("link %0d.%0d class %0d: adapter limit %0d, switch sent %0d plus allocation %0d",
               port, link, cls, limit[port][link][cls], sent[port][link][cls], alloc);
      return 1;
    end
    return 0;
  endfunction
endclass
