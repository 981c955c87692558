// Switch-element model with PCS gaskets: one shared-memory switch for both adapters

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
  bit dropped;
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

  // Per link state
  bit link_is_up[PORTS][NUM_LINKS];
  bit parked[PORTS][NUM_LINKS];
  int generation[PORTS][NUM_LINKS];
  longint init_timer[PORTS][NUM_LINKS];
  longint sync_timer[PORTS][NUM_LINKS];
  bit [15:0] init_number[PORTS][NUM_LINKS];
  bit [15:0] init_echo[PORTS][NUM_LINKS];
  int first_type_after_reset[PORTS][NUM_LINKS];
  int inits_after_reset[PORTS][NUM_LINKS];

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

  // Transmit side, switch to adapter
  bit [15:0] sent[PORTS][NUM_LINKS][NUM_CLASSES];
  bit [15:0] limit[PORTS][NUM_LINKS][NUM_CLASSES];
  lfa_sw_cell sending[PORTS][NUM_LINKS];
  int send_index[PORTS][NUM_LINKS];
  int local_queue[PORTS][NUM_LINKS][$];
  lfa_sw_cell queue[PORTS][NUM_CLASSES][$];

  function new(virtual lfa_link_if vif0, virtual lfa_link_if vif1, lfa_tb_knobs knobs);
    vif[0] = vif0;
    vif[1] = vif1;
    this.knobs = knobs;
    trace = $test$plusargs("trace_links");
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
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      sent[port][link][cls] = '0;
      limit[port][link][cls] = '0;
      received[port][link][cls] = '0;
      returned[port][link][cls] = '0;
    end
    credit_sent[port][link] = 1'b0;
    local_queue[port][link].delete();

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
    if (assembling[port][link] != null) assembling[port][link].dropped = 1'b1;
    assembling[port][link] = null;
    words_in[port][link] = 0;
    discarding[port][link] = 1'b0;
    link_is_up[port][link] = 1'b0;
    tx_held[port][link] = 1'b0;
    clear_link(port, link);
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
    entry.total = 2;
    entry.ctype = ctype;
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
      CT_LINK_CREDIT: begin
        if (link_is_up[port][link])
          for (int cls = 0; cls < NUM_CLASSES; cls++)
          limit[port][link][cls] = header[24+16*cls+:16];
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
      CT_PARK: begin
        parked[port][link] = 1'b1;
        local_queue[port][link].push_back(CT_PARK_ACK);
      end
      CT_UNPARK: begin
        parked[port][link] = 1'b0;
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
      link_cell(port, link, header);
      return;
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
    entry.cost = ctype == CT_DATA ? 1 + int'(cell_granules(header[47:40])) : 1;
    entry.source_port = port;
    entry.source_link = link;
    entry.source_generation = generation[port][link];
    entry.first_cycle = first_word_cycle[port][link];
    received[port][link][cls] += 16'(entry.cost);
    queue[node_port[int'(header[15:8])]][cls].push_back(entry);
    if (words > 2) assembling[port][link] = entry;
  endfunction

  function bit queued(int port, int link, int ctype);
    foreach (local_queue[port][link][index])
    if (local_queue[port][link][index] == ctype) return 1'b1;
    return 1'b0;
  endfunction

  function bit has_credit(int port, int link, lfa_sw_cell entry);
    bit [15:0] after = sent[port][link][entry.cls] + 16'(entry.cost);
    bit [15:0] room = limit[port][link][entry.cls] - after;
    return !room[15];
  endfunction

  // Highest class first, at cell boundaries, once the fixed latency has run
  function lfa_sw_cell pick_cell(int port, int link, longint cycle);
    for (int cls = NUM_CLASSES - 1; cls >= 0; cls--) begin
      while (queue[port][cls].size() != 0 && queue[port][cls][0].dropped) begin
        return_credit(queue[port][cls][0]);
        void'(queue[port][cls].pop_front());
      end
      if (queue[port][cls].size() != 0) begin
        lfa_sw_cell entry = queue[port][cls][0];
        if (cycle >= entry.first_cycle + knobs.switch_latency && has_credit(
                port, link, entry
            )) begin
          void'(queue[port][cls].pop_front());
          sent[port][link][cls] += 16'(entry.cost);
          return entry;
        end
      end
    end
    return null;
  endfunction

  function void drive(longint cycle);
    for (int port = 0; port < PORTS; port++) begin
      int start = $urandom_range(NUM_LINKS - 1);
      for (int step = 0; step < NUM_LINKS; step++) begin
        int link = (start + step) % NUM_LINKS;
        bit up = link_enable[port][link];
        lfa_sw_cell entry;
        vif[port].link_up[link] = up;
        if (link_was_enabled[port][link] && !up) link_lost(port, link);
        if (!link_was_enabled[port][link] && up) init_timer[port][link] = cycle;
        link_was_enabled[port][link] = up;
        vif[port].tx_ready[link] = up && $urandom_range(99) < knobs.link_ready_pct;
        if (!up) begin
          vif[port].rx_valid[link] = 1'b0;
          continue;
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

        // Next cell at a cell boundary
        if (sending[port][link] == null) begin
          if (local_queue[port][link].size() != 0) begin
            sending[port][link] = local_cell(port, link, local_queue[port][link].pop_front());
          end else if (link_is_up[port][link] && !parked[port][link]) begin
            sending[port][link] = pick_cell(port, link, cycle);
          end
          send_index[port][link] = 0;
        end

        // PCS gasket valid stalls; cut-through may also run dry
        entry = sending[port][link];
        if (entry != null && send_index[port][link] < entry.words.size() && !entry.dropped &&
            $urandom_range(
                99
            ) < knobs.link_valid_pct) begin
          vif[port].rx_valid[link] = 1'b1;
          vif[port].rx_data[link]  = entry.words[send_index[port][link]];
        end else begin
          vif[port].rx_valid[link] = 1'b0;
        end
        if (entry != null && entry.dropped) begin
          sending[port][link] = null;
        end
      end
    end
  endfunction

  function void sample (longint cycle);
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
        if (tx_held[port][link] && (!vif[port].tx_valid[link] || vif[port].tx_data[link] !== tx_held_word[port][link]))
          $fatal(1, "link %0d.%0d: transmit word dropped or changed while stalled", port, link);
        tx_held[port][link] = vif[port].tx_valid[link] && !vif[port].tx_ready[link];
        tx_held_word[port][link] = vif[port].tx_data[link];
        if (vif[port].tx_valid[link] && vif[port].tx_ready[link]) begin
          longint unsigned word = vif[port].tx_data[link];
          if ($isunknown(vif[port].tx_data[link]))
            $fatal(1, "link %0d.%0d: unknown transmit word", port, link);
          if (trace) $display("%0d link %0d.%0d tx %016x", cycle, port, link, word);
          model_check(m_link_word(port, link, 0, longint'(word)));
          take_word(port, link, word, cycle);
        end

        // Adapter receive
        if (vif[port].rx_valid[link] && vif[port].rx_ready[link]) begin
          lfa_sw_cell entry = sending[port][link];
          if (trace)
            $display("%0d link %0d.%0d rx %016x", cycle, port, link, vif[port].rx_data[link]);
          model_check(m_link_word(port, link, 1, longint'(vif[port].rx_data[link])));
          if (entry.cost != 0) e2e_words++;
          if (++send_index[port][link] == entry.total) begin
            return_credit(entry);
            sending[port][link] = null;
          end
        end
      end
    end
  endfunction
endclass
