// Unit testbench of link parking: lfa_ltx and lfa_lrx against far-end switch models

module tb_lfa_link;
  import lfa_pkg::*;

  localparam int ADAPTER_NODE = 1;
  localparam int FAR_NODE = 2;
  // A second peer behind the same far ends, cleared alone in the peer phase
  localparam int OTHER_NODE = 3;
  localparam int DISABLE_WAIT = 200;
  localparam int ALLOC = 32;
  localparam int INIT_TIMEOUT = 64;
  localparam int SYNC_PERIOD = 100;
  localparam int FAR_INIT_TIMEOUT = 90;
  localparam int UNPARK_PROMPT = 40;
  localparam int PHASE_TIMEOUT = 20000;
  localparam int FILL_WORDS = 34;
  localparam longint unsigned FILL_WORD = 64'hFFFF_FFFF_FFFF_FFFF;
  // Class 3 cell from its last link word to its first beat towards rob: five
  // cycles through lrx, two waiting for a stream, and a few more for class 3
  // cells of other links picked first
  localparam int C3_RX_BOUND = 12;
  localparam int FULL_COST = 17;

  // Clock, reset, ports
  logic clk;
  logic rst_n;
  cfg_t cfg;

  logic [NUM_LINKS-1:0] link_up;
  logic [NUM_LINKS-1:0] tx_valid;
  logic [NUM_LINKS-1:0] tx_ready;
  logic [NUM_LINKS-1:0][LINK_W-1:0] tx_data;
  logic [NUM_LINKS-1:0] rx_valid;
  logic [NUM_LINKS-1:0] rx_ready;
  logic [NUM_LINKS-1:0][LINK_W-1:0] rx_data;

  logic [NUM_CLASSES-1:0] class_ok;
  logic cell_valid;
  logic cell_ready;
  tx_cell_t offer_cell;
  logic lower_valid;
  logic lower_ready;
  tx_cell_t lower_cell;
  logic c3_valid;
  logic c3_ready;
  logic vs_offer_valid;
  logic vs_offer_ready;
  vs_msg_t vs_offer;
  // A second lower offer, next to a class 3 offer of the stand-in
  logic extra_valid;
  tx_cell_t extra_cell;
  bit extra_taken;

  logic [RD_STREAMS-1:0] rd_valid;
  logic [RD_STREAMS-1:0] rd_ready;
  islot_t [RD_STREAMS-1:0] rd_slot;
  logic [RD_STREAMS-1:0][BEAT_IDX_W-1:0] rd_beat;
  logic [RD_STREAMS-1:0] rd_last;
  class_t [RD_STREAMS-1:0] rd_class;
  logic [RD_STREAMS-1:0] rd_data_valid;
  logic [RD_STREAMS-1:0][HOST_W-1:0] rd_data;

  logic [NUM_LINKS-1:0] link_msg_valid;
  link_msg_t [NUM_LINKS-1:0] link_msg;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0][LCNT_W-1:0] rx_limit;
  logic [NUM_LINKS-1:0] link_clear;
  logic [NUM_LINKS-1:0] link_ready;
  logic [NUM_LINKS-1:0] park_req;
  logic [NUM_LINKS-1:0] link_parked;
  logic [NUM_LINKS-1:0] link_usable;
  ltx_evt_t ltx_evt;

  logic [WR_STREAMS-1:0] rxs_valid;
  logic [WR_STREAMS-1:0] rxs_sop;
  logic [WR_STREAMS-1:0] rxs_eop;
  rx_cell_t [WR_STREAMS-1:0] rxs_hdr;
  logic [WR_STREAMS-1:0][HOST_W-1:0] rxs_data;
  logic grant_valid;
  grant_msg_t grant_rx;
  logic vs_valid;
  vs_msg_t vs_rx;
  lrx_evt_t lrx_evt;

  // Devices under test, wired as in lfa_top
  lfa_ltx u_ltx (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .link_up_i       (link_up),
      .tx_valid_o      (tx_valid),
      .tx_ready_i      (tx_ready),
      .tx_data_o       (tx_data),
      .class_ok_o      (class_ok),
      .cell_valid_i    (lower_valid),
      .cell_ready_o    (lower_ready),
      .cell_i          (lower_cell),
      .c3_valid_i      (c3_valid),
      .c3_ready_o      (c3_ready),
      .c3_i            (offer_cell),
      .vs_valid_i      (vs_offer_valid),
      .vs_ready_o      (vs_offer_ready),
      .vs_i            (vs_offer),
      .grant_valid_i   (1'b0),
      .grant_ready_o   (),
      .grant_i         ('0),
      .rd_valid_o      (rd_valid),
      .rd_ready_i      (rd_ready),
      .rd_slot_o       (rd_slot),
      .rd_beat_o       (rd_beat),
      .rd_last_o       (rd_last),
      .rd_class_o      (rd_class),
      .rd_data_valid_i (rd_data_valid),
      .rd_data_i       (rd_data),
      .link_msg_valid_i(link_msg_valid),
      .link_msg_i      (link_msg),
      .rx_limit_i      (rx_limit),
      .link_clear_o    (link_clear),
      .link_ready_o    (link_ready),
      .park_req_i      (park_req),
      .link_parked_o   (link_parked),
      .link_usable_o   (link_usable),
      .evt_o           (ltx_evt)
  );

  lfa_lrx u_lrx (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .link_up_i       (link_up),
      .rx_valid_i      (rx_valid),
      .rx_ready_o      (rx_ready),
      .rx_data_i       (rx_data),
      .link_clear_i    (link_clear),
      .link_ready_i    (link_ready),
      .link_msg_valid_o(link_msg_valid),
      .link_msg_o      (link_msg),
      .rx_limit_o      (rx_limit),
      .rxs_valid_o     (rxs_valid),
      .rxs_ready_i     ('1),
      .rxs_sop_o       (rxs_sop),
      .rxs_eop_o       (rxs_eop),
      .rxs_hdr_o       (rxs_hdr),
      .rxs_data_o      (rxs_data),
      .grant_valid_o   (grant_valid),
      .grant_ready_i   (1'b1),
      .grant_o         (grant_rx),
      .vs_valid_o      (vs_valid),
      .vs_ready_i      (1'b1),
      .vs_o            (vs_rx),
      .evt_o           (lrx_evt)
  );

  always @(posedge clk) begin
    if (extra_valid && lower_ready) begin
      extra_taken = 1'b1;
    end
  end

  // One offer at a time, on the port of its class, unless the extra lower offer is up
  assign c3_valid = cell_valid && offer_cell.cls == 2'd3;
  assign lower_valid = (cell_valid && offer_cell.cls != 2'd3) || extra_valid;
  assign lower_cell = extra_valid ? extra_cell : offer_cell;
  assign cell_ready = (offer_cell.cls == 2'd3) ? c3_ready : lower_ready && !extra_valid;

  // Cells committed to a link and not yet started
  logic [NUM_LINKS-1:0] link_queued;

  // Granules the adapter counts as sent on each link
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0][LCNT_W-1:0] link_sent;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_probe
    assign link_queued[link] = u_ltx.g_link[link].u_link.head_valid;
    assign link_sent[link]   = u_ltx.g_link[link].u_link.u_state.sent_q;
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Checks and counters
  int errors;
  longint cycle;
  int rx_hdr_fails;
  int rx_hunt_words;
  int rx_crc_fails;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  // Link counters are 16 bits and wrap
  function automatic int m16(int value);
    return value & 32'hFFFF;
  endfunction

  // Cell bytes and checks, written from the cell format of the specification
  function automatic logic [31:0] crc32_bytes(byte unsigned bytes[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[k]) begin
      crc = crc ^ 32'(bytes[k]);
      for (int bit_idx = 0; bit_idx < 8; bit_idx++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic byte unsigned crc8_header(byte unsigned bytes[$]);
    byte unsigned crc;
    crc = 8'hFF;
    for (int k = 0; k < 11; k++) begin
      crc = crc ^ bytes[k];
      for (int bit_idx = 0; bit_idx < 8; bit_idx++) begin
        crc = crc[7] ? ((crc << 1) ^ 8'h07) : (crc << 1);
      end
    end
    return crc;
  endfunction

  function automatic byte unsigned pattern(int slot, int index);
    return byte'((slot * 7 + index * 13 + 5) & 8'hFF);
  endfunction

  // Whole cell as words: header bytes, payload padded to granules, CRC
  function automatic void seal_words(ref byte unsigned bytes[$], ref longint unsigned words[$]);
    logic [31:0] crc;
    bytes[11] = crc8_header(bytes);
    crc = crc32_bytes(bytes);
    for (int k = 0; k < 4; k++) begin
      bytes.push_back(crc[8*k+:8]);
    end
    words.delete();
    for (int w = 0; w < bytes.size() / 8; w++) begin
      longint unsigned word = 0;
      for (int k = 0; k < 8; k++) begin
        word[8*k+:8] = bytes[8*w+k];
      end
      words.push_back(word);
    end
  endfunction

  function automatic void link_cell_words(int ctype, int link, int count[NUM_CLASSES],
                                          ref longint unsigned words[$]);
    byte unsigned bytes[$];
    logic [HDR_W-1:0] raw;
    hdr_link_t hdr;
    hdr = '0;
    hdr.ctype = ctype_e'(ctype);
    hdr.link = 8'(link);
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      hdr.count[cls] = 16'(count[cls]);
    end
    raw = hdr;
    for (int k = 0; k < 12; k++) begin
      bytes.push_back(raw[8*k+:8]);
    end
    seal_words(bytes, words);
  endfunction

  // Adapter cells offered by the icred stand-in
  typedef struct {
    int slot;
    int len;
    bit received;
    int link;
    int dst;
    bit taken;
  } offered_t;

  offered_t offered[NUM_CLASSES][int];
  // VOQ_STATEs offered by the stand-in, by the number carried in their sent field
  offered_t vs_offered[int];
  int vs_next;
  bit vs_on;
  int next_seq[NUM_CLASSES];
  int offered_count;
  int received_count;
  int next_slot;
  bit traffic_on;
  int class_mix;
  bit two_peers;
  bit tx_hold;
  // First words of data cells that moved, as the far ends frame them, and
  // the cell events of ltx, per class
  int first_moved[NUM_CLASSES];
  int last_moved[NUM_CLASSES];
  int cell_events[NUM_CLASSES];
  int pkt_events[NUM_CLASSES];
  int drop_events;

  // Far-end cells towards the adapter
  int far_next_seq;
  int far_sent_count;
  bit far_cell_seen[int];
  int far_received_count;
  int far_may_lose;
  bit far_lower;
  longint far_c3_done[int];
  int far_c3_count;
  int far_c3_worst;

  // Far end of one link: a switch port written from the link-layer rules
  class far_end_c;
    int link;
    bit up;
    int init_next;
    int init_last;
    bit init_sent;
    longint init_timer;
    longint sync_timer;
    int sent[NUM_CLASSES];
    int limit[NUM_CLASSES];
    int rcvd[NUM_CLASSES];
    int ret[NUM_CLASSES];
    int advertised[NUM_CLASSES];
    bit credit_owed;
    bit first_credit_pending;
    bit parked;
    int local_queue[$];
    int ack_echo[$];
    longint unsigned sending[$];
    bit sending_data;
    int sending_seq;
    int sending_cls;
    bit sending_credit;
    int sending_counts[NUM_CLASSES];
    int credit_done_value[NUM_CLASSES];
    longint credit_done_cycle;
    longint rx_start_cycle;
    longint unsigned rx_words[$];
    int rx_expect;
    int fill_seen;
    int hunt_words;
    int crc_fails;
    int cuts_allowed;
    int inits_seen;
    longint first_init_cycle;
    int syncs_seen;
    bit deaf;
    bit fill_owed;
    int fills_sent;
    int last_seq[NUM_CLASSES];
    bit sends_data;

    // fault knobs and observations
    int drop_park;
    int drop_park_ack;
    int dup_park_ack;
    int drop_unpark_ack;
    int park_seen;
    int unpark_seen;
    longint unpark_cycle;
    int first_credit_errors;

    function new(int link);
      this.link = link;
      init_next = 100 + link;
      init_last = 0;
      credit_owed = 1'b0;
      sending_data = 1'b0;
      sending_seq = 0;
      sending_credit = 1'b0;
      credit_done_cycle = 0;
      rx_start_cycle = 0;
      sends_data = 1'b1;
      drop_park = 0;
      drop_park_ack = 0;
      dup_park_ack = 0;
      drop_unpark_ack = 0;
      park_seen = 0;
      unpark_seen = 0;
      unpark_cycle = 0;
      first_credit_errors = 0;
      hunt_words = 0;
      crc_fails = 0;
      cuts_allowed = 0;
      inits_seen = 0;
      first_init_cycle = -1;
      syncs_seen = 0;
      deaf = 1'b0;
      fills_sent = 0;
      lose_link();
    endfunction

    function void clear();
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        sent[cls] = 0;
        limit[cls] = 0;
        rcvd[cls] = 0;
        ret[cls] = 0;
        advertised[cls] = -1;
        credit_done_value[cls] = -1;
        last_seq[cls] = -1;
      end
      parked = 1'b0;
      first_credit_pending = 1'b1;
    endfunction

    function void lose_link();
      up = 1'b0;
      init_sent = 1'b0;
      init_timer = 0;
      sync_timer = 0;
      local_queue.delete();
      ack_echo.delete();
      sending.delete();
      rx_words.delete();
      rx_expect = 0;
      fill_seen = 0;
      fill_owed = 1'b1;
      clear();
    endfunction

    // The adapter resets while this end runs on. A cell it was sending may
    // be cut, and its fill then ends that cell with a bad CRC-32.
    function void adapter_reset();
      fill_seen = 0;
      hunt_words = 0;
      crc_fails = 0;
      cuts_allowed = rx_words.size() != 0 ? 1 : 0;
      inits_seen = 0;
      first_init_cycle = -1;
    endfunction

    // The far end resets alone: link-up stays high and it starts LINK_INIT again
    function void restart_link();
      up = 1'b0;
      init_sent = 1'b0;
      init_timer = 0;
      fill_owed = 1'b1;
      local_queue.delete();
      ack_echo.delete();
      clear();
    endfunction

    function int balance(int cls);
      return m16(limit[cls] - sent[cls]);
    endfunction

    // Adapter to far end. After reset and link-up the adapter must send the
    // fill first. Framing hunts past every header that fails its check, and
    // a failed header that starts with a fill word is dropped uncounted.
    function void take_word(longint unsigned word);
      if (fill_seen < FILL_WORDS) begin
        if (word != FILL_WORD) begin
          fail($sformatf(
               "link %0d: word %0d after reset or link-up is %016x, not fill", link, fill_seen, word
               ));
        end
        fill_seen++;
      end
      if (rx_words.size() == 0) begin
        rx_start_cycle = cycle;
      end
      rx_words.push_back(word);
      if (rx_words.size() == 2) begin
        logic [HDR_W-1:0] raw;
        byte unsigned bytes[$];
        hdr_data_t hdr;
        raw = {rx_words[1][31:0], rx_words[0]};
        hdr = raw;
        for (int k = 0; k < 12; k++) begin
          bytes.push_back(raw[8*k+:8]);
        end
        if (crc8_header(bytes) != bytes[11] || hdr.ctype > CT_LINK_INIT_ACK) begin
          if (rx_words[0] != FILL_WORD) begin
            hunt_words++;
          end
          void'(rx_words.pop_front());
          rx_start_cycle = cycle;
          return;
        end
        rx_expect = hdr.ctype == CT_DATA ? 2 + 2 * (int'(hdr.len_m1[7:4]) + 1) : 2;
      end
      if (rx_words.size() >= 2 && rx_words.size() == rx_expect) begin
        take_cell();
        rx_words.delete();
        rx_expect = 0;
      end
    endfunction

    function void take_cell();
      byte unsigned bytes[$];
      byte unsigned body[$];
      logic [HDR_W-1:0] raw;
      hdr_data_t hdr;
      hdr_link_t lhdr;
      logic [31:0] crc;
      foreach (rx_words[w]) begin
        for (int k = 0; k < 8; k++) begin
          bytes.push_back(rx_words[w][8*k+:8]);
        end
      end
      for (int k = 0; k < bytes.size() - 4; k++) begin
        body.push_back(bytes[k]);
      end
      crc = {
        bytes[bytes.size()-1], bytes[bytes.size()-2], bytes[bytes.size()-3], bytes[bytes.size()-4]
      };
      if (crc32_bytes(body) != crc) begin
        crc_fails++;
        if (crc_fails > cuts_allowed) begin
          fail($sformatf("link %0d: cell with a bad CRC-32", link));
        end
        return;
      end
      if (crc8_header(bytes) != bytes[11]) begin
        fail($sformatf("link %0d: cell with a bad header check", link));
        return;
      end
      for (int k = 0; k < 12; k++) begin
        raw[8*k+:8] = bytes[k];
      end
      hdr  = raw;
      lhdr = raw;

      // In INIT only the initialisation cells count
      if (!up && hdr.ctype != CT_LINK_INIT && hdr.ctype != CT_LINK_INIT_ACK) begin
        return;
      end

      case (hdr.ctype)
        CT_DATA: take_data(hdr, bytes);
        CT_LINK_INIT: begin
          inits_seen++;
          if (first_init_cycle < 0) begin
            first_init_cycle = cycle;
          end
          if (deaf) begin
            return;
          end
          clear();
          ack_echo.push_back(int'(lhdr.count[0]));
          local_queue.push_back(CT_LINK_INIT_ACK);
          if (up) begin
            credit_owed = 1'b1;
          end
        end
        CT_LINK_INIT_ACK: begin
          if (!up && init_sent && int'(lhdr.count[0]) == (init_last & 16'hFFFF)) begin
            clear();
            up = 1'b1;
            credit_owed = 1'b1;
          end
        end
        CT_LINK_CREDIT: begin
          if (parked) begin
            fail($sformatf("link %0d: LINK_CREDIT on a parked link", link));
          end
          if (first_credit_pending) begin
            first_credit_pending = 1'b0;
            for (int cls = 0; cls < NUM_CLASSES; cls++) begin
              if (int'(lhdr.count[cls]) != ALLOC) begin
                first_credit_errors++;
                fail($sformatf(
                     "link %0d: first LINK_CREDIT after a clear gives %0d, not %0d",
                     link,
                     lhdr.count[cls],
                     ALLOC
                     ));
              end
            end
          end
          for (int cls = 0; cls < NUM_CLASSES; cls++) begin
            limit[cls] = int'(lhdr.count[cls]);
          end
        end
        CT_LINK_SYNC: begin
          syncs_seen++;
          if (parked) begin
            fail($sformatf("link %0d: LINK_SYNC on a parked link", link));
          end
          for (int cls = 0; cls < NUM_CLASSES; cls++) begin
            int shortfall = m16(int'(lhdr.count[cls]) - rcvd[cls]);
            if (shortfall != 0 && shortfall < 32768) begin
              rcvd[cls] = m16(rcvd[cls] + shortfall);
              ret[cls]  = m16(ret[cls] + shortfall);
            end
          end
        end
        CT_PARK: begin
          if (drop_park > 0) begin
            drop_park--;
          end else begin
            // The adapter parks only with its whole credit back, so a
            // LINK_CREDIT with every granule we returned must have reached it
            // before it started PARK. Its receive and transmit paths take at
            // least three cycles between the two.
            if (!parked) begin
              for (int cls = 0; cls < NUM_CLASSES; cls++) begin
                if (credit_done_value[cls] != m16(
                        ALLOC + ret[cls]
                    ) || credit_done_cycle + 3 > rx_start_cycle) begin
                  fail($sformatf("link %0d: PARK before its credit came back", link));
                end
              end
            end
            park_seen++;
            parked = 1'b1;
            if (drop_park_ack > 0) begin
              drop_park_ack--;
            end else begin
              local_queue.push_back(CT_PARK_ACK);
              if (dup_park_ack > 0) begin
                dup_park_ack--;
                local_queue.push_back(CT_PARK_ACK);
              end
            end
          end
        end
        CT_UNPARK: begin
          unpark_seen++;
          unpark_cycle = cycle;
          parked = 1'b0;
          if (drop_unpark_ack > 0) begin
            drop_unpark_ack--;
          end else begin
            local_queue.push_back(CT_UNPARK_ACK);
          end
        end
        CT_VOQ_STATE: begin
          hdr_vs_t vhdr;
          int id;
          vhdr = raw;
          id   = int'(vhdr.sent);
          if (parked) begin
            fail($sformatf("link %0d: VOQ_STATE after PARK", link));
          end
          if (!vs_offered.exists(
                  id
              ) || vs_offered[id].received || vs_offered[id].dst != int'(vhdr.dst)) begin
            fail($sformatf(
                 "link %0d: VOQ_STATE %0d to node %0d not offered once", link, id, vhdr.dst));
          end else begin
            vs_offered[id].received = 1'b1;
            vs_offered[id].link = link;
          end
          rcvd[3] = m16(rcvd[3] + 1);
          ret[3]  = m16(ret[3] + 1);
        end
        default: fail($sformatf("link %0d: unexpected cell type %0d", link, hdr.ctype));
      endcase
    endfunction

    function void take_data(hdr_data_t hdr, byte unsigned bytes[$]);
      int cls = int'(hdr.cls);
      int seq = int'(hdr.seq);
      int len = int'(hdr.len_m1) + 1;
      int cost = 1 + int'(hdr.len_m1[7:4]) + 1;
      if (parked) begin
        fail($sformatf("link %0d: data cell after PARK", link));
      end
      if (!(int'(hdr.dst) inside {FAR_NODE, OTHER_NODE}) || int'(hdr.src) != ADAPTER_NODE) begin
        fail($sformatf("link %0d: data cell with dst %0d src %0d", link, hdr.dst, hdr.src));
      end
      if (!offered[cls].exists(seq)) begin
        fail($sformatf("link %0d: class %0d cell %0d was never offered", link, cls, seq));
        return;
      end
      if (offered[cls][seq].received) begin
        fail($sformatf("link %0d: class %0d cell %0d arrived twice", link, cls, seq));
      end
      if (seq <= last_seq[cls]) begin
        fail($sformatf("link %0d: class %0d cell %0d after cell %0d", link, cls, seq, last_seq[cls]
             ));
      end
      last_seq[cls] = seq;
      if (offered[cls][seq].len != len) begin
        fail($sformatf(
             "link %0d: class %0d cell %0d length %0d, offered %0d",
             link,
             cls,
             seq,
             len,
             offered[cls][seq].len
             ));
      end
      for (int k = 0; k < 16 * (int'(hdr.len_m1[7:4]) + 1); k++) begin
        byte unsigned expect_byte = k < len ? pattern(offered[cls][seq].slot, k) : 8'h00;
        if (bytes[12+k] != expect_byte) begin
          fail($sformatf("link %0d: class %0d cell %0d payload byte %0d", link, cls, seq, k));
          break;
        end
      end
      if (offered[cls][seq].dst != int'(hdr.dst)) begin
        fail($sformatf(
             "link %0d: class %0d cell %0d to node %0d, offered to %0d",
             link,
             cls,
             seq,
             hdr.dst,
             offered[cls][seq].dst
             ));
      end
      offered[cls][seq].received = 1'b1;
      offered[cls][seq].link = link;
      received_count++;
      rcvd[cls] = m16(rcvd[cls] + cost);
      ret[cls]  = m16(ret[cls] + cost);
    endfunction

    // Far end to adapter, one call per cycle. Returns 1 with a word to offer.
    function bit next_word(output longint unsigned word);
      int count[NUM_CLASSES];
      bit changed;
      if (up && !parked) begin
        changed = 1'b0;
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          changed |= advertised[cls] != m16(ALLOC + ret[cls]);
        end
        if (sync_timer <= cycle) begin
          local_queue.push_back(CT_LINK_SYNC);
          credit_owed = 1'b1;
          sync_timer  = cycle + SYNC_PERIOD;
        end
        if ((changed || credit_owed) && !(CT_LINK_CREDIT inside {local_queue})) begin
          local_queue.push_back(CT_LINK_CREDIT);
          credit_owed = 1'b0;
        end
      end
      if (!up && init_timer <= cycle && !(CT_LINK_INIT inside {local_queue})) begin
        local_queue.push_back(CT_LINK_INIT);
        init_timer = cycle + FAR_INIT_TIMEOUT;
      end

      // Next cell at a cell boundary, the fill and link-local cells first
      if (sending.size() == 0) begin
        sending_data   = 1'b0;
        sending_credit = 1'b0;
        if (fill_owed) begin
          repeat (FILL_WORDS) sending.push_back(FILL_WORD);
          fill_owed = 1'b0;
          fills_sent++;
        end else if (local_queue.size() != 0) begin
          int ctype = local_queue.pop_front();
          for (int cls = 0; cls < NUM_CLASSES; cls++) begin
            count[cls] = 0;
          end
          case (ctype)
            CT_LINK_INIT: begin
              init_last = init_next;
              init_next++;
              init_sent = 1'b1;
              count[0]  = init_last & 16'hFFFF;
            end
            CT_LINK_INIT_ACK: count[0] = ack_echo.pop_front();
            CT_LINK_CREDIT: begin
              for (int cls = 0; cls < NUM_CLASSES; cls++) begin
                count[cls] = m16(ALLOC + ret[cls]);
                advertised[cls] = count[cls];
                sending_counts[cls] = count[cls];
              end
              sending_credit = 1'b1;
            end
            CT_LINK_SYNC: begin
              for (int cls = 0; cls < NUM_CLASSES; cls++) begin
                count[cls] = sent[cls];
              end
            end
            default: ;
          endcase
          if (up || ctype == CT_LINK_INIT || ctype == CT_LINK_INIT_ACK) begin
            link_cell_words(ctype, link, count, sending);
          end
        end else if (up && !parked && sends_data && traffic_on && far_lower) begin
          // Full class 0 cells whenever credit allows, now and then a class 3 one
          if (balance(3) >= 2 && balance(3) < 32768 && $urandom_range(99) < 4) begin
            build_data(3, $urandom_range(1, 16));
          end else if (balance(0) >= FULL_COST && balance(0) < 32768) begin
            build_data(0, 256);
          end
        end else if (up && !parked && sends_data && traffic_on && balance(
                3
            ) >= 2 && balance(
                3
            ) < 32768 && $urandom_range(
                99
            ) < 20) begin
          build_data(3, $urandom_range(1, 16));
        end
      end
      if (sending.size() != 0) begin
        word = sending[0];
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // A data cell towards the adapter
    function void build_data(int cls, int len);
      byte unsigned bytes[$];
      logic [HDR_W-1:0] raw;
      hdr_data_t hdr;
      int granules = (len + 15) / 16;
      hdr = '0;
      hdr.ctype = CT_DATA;
      hdr.dst = 8'(ADAPTER_NODE);
      hdr.src = 8'(FAR_NODE);
      hdr.cls = 2'(cls);
      hdr.seq = 16'(far_next_seq);
      hdr.first = 1'b1;
      hdr.last = 1'b1;
      hdr.len_m1 = 8'(len - 1);
      raw = hdr;
      for (int k = 0; k < 12; k++) begin
        bytes.push_back(raw[8*k+:8]);
      end
      for (int k = 0; k < 16 * granules; k++) begin
        bytes.push_back(k < len ? pattern(far_next_seq, k) : 8'h00);
      end
      seal_words(bytes, sending);
      sending_data = 1'b1;
      sending_seq  = far_next_seq;
      sending_cls  = cls;
      far_next_seq++;
      far_sent_count++;
      sent[cls] = m16(sent[cls] + 1 + granules);
    endfunction

    function void word_taken();
      void'(sending.pop_front());
      if (sending.size() == 0 && sending_data && sending_cls == 3) begin
        far_c3_done[sending_seq] = cycle;
      end
      // A periodic repeat of the same limits does not move the time the
      // adapter could first have seen them
      if (sending.size() == 0 && sending_credit) begin
        if (credit_done_value != sending_counts) begin
          credit_done_cycle = cycle;
        end
        credit_done_value = sending_counts;
        sending_credit = 1'b0;
      end
    endfunction
  endclass

  far_end_c far[NUM_LINKS];

  // ibuf read streams: grant at random, data two cycles after the grant
  logic [RD_STREAMS-1:0] rd_grant_q;
  islot_t [RD_STREAMS-1:0] rd_slot_q;
  logic [RD_STREAMS-1:0][BEAT_IDX_W-1:0] rd_beat_q;
  int rd_ready_pct;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ready <= '0;
      rd_grant_q <= '0;
      rd_data_valid <= '0;
    end else begin
      for (int stream = 0; stream < RD_STREAMS; stream++) begin
        rd_grant_q[stream] <= rd_valid[stream] && rd_ready[stream];
        rd_slot_q[stream] <= rd_slot[stream];
        rd_beat_q[stream] <= rd_beat[stream];
        rd_data_valid[stream] <= rd_grant_q[stream];
        if (rd_grant_q[stream]) begin
          for (int k = 0; k < BEAT_BYTES; k++) begin
            rd_data[stream][8*k+:8] <=
                pattern(int'(rd_slot_q[stream]), int'(rd_beat_q[stream]) * BEAT_BYTES + k);
          end
        end
        rd_ready[stream] <= $urandom_range(99) < rd_ready_pct;
      end
    end
  end

  // icred stand-in: cells of classes 0 and 3 towards the far node
  always @(posedge clk) begin
    if (!rst_n) begin
      cell_valid <= 1'b0;
      offer_cell <= '0;
    end else begin
      bit pick;
      pick = !cell_valid || cell_ready;
      if (cell_valid && cell_ready) begin
        offered_count++;
        offered[offer_cell.cls][int'(offer_cell.seq)].taken = 1'b1;
      end
      if (pick) begin
        int cls;
        cls = ($urandom_range(99) < class_mix) ? 3 : 0;
        if (traffic_on && class_ok[cls] && $urandom_range(99) < 60) begin
          tx_cell_t next;
          int len;
          len = ($urandom_range(3) == 0) ? 256 : $urandom_range(1, 200);
          next = '0;
          next.slot = islot_t'(next_slot);
          next.dst = node_t'((two_peers && $urandom_range(1)) ? OTHER_NODE : FAR_NODE);
          next.cls = class_t'(cls);
          next.seq = seq_t'(next_seq[cls]);
          next.len_m1 = 8'(len - 1);
          next.first = 1'b1;
          next.last = 1'b1;
          offered[cls][next_seq[cls]] = '{
              slot: next_slot,
              len: len,
              received: 1'b0,
              link: -1,
              dst: int'(next.dst),
              taken: 1'b0
          };
          next_seq[cls]++;
          next_slot = (next_slot + 1) % IBUF_SLOTS;
          cell_valid <= 1'b1;
          offer_cell <= next;
        end else begin
          cell_valid <= 1'b0;
        end
      end
    end
  end

  // Fabric side: far ends, gaskets and checks of the link ports
  int tx_ready_pct;
  int park_done_count[NUM_LINKS];
  int unpark_done_count[NUM_LINKS];
  int park_retry_count[NUM_LINKS];
  longint far_last_word_cycle[NUM_LINKS];

  logic [NUM_LINKS-1:0] park_req_q;
  logic [NUM_LINKS-1:0] link_up_q;

  always @(posedge clk) begin
    park_req_q <= park_req;
    link_up_q  <= link_up;
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      tx_ready <= '0;
      rx_valid <= '0;
      rx_data  <= '0;
    end else begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        longint unsigned word;

        park_done_count[link] += int'(ltx_evt.park_done[link]);
        rx_hdr_fails += int'(lrx_evt.hdr_fail[link]);
        rx_hunt_words += int'(lrx_evt.hunt_word[link]);
        rx_crc_fails += int'(lrx_evt.crc_fail[link]);
        unpark_done_count[link] += int'(ltx_evt.unpark_done[link]);
        park_retry_count[link] += int'(ltx_evt.park_retry[link]);
        if (link_parked[link] && (tx_valid[link] || link_usable[link])) begin
          fail($sformatf("link %0d: parked but sending or usable", link));
        end
        if (park_req[link] && link_usable[link] && park_req_q[link]) begin
          fail($sformatf("link %0d: usable while parking", link));
        end

        if (!link_up[link]) begin
          tx_ready[link] <= 1'b0;
          rx_valid[link] <= 1'b0;
          if (tx_valid[link] && !link_up_q[link]) begin
            fail($sformatf("link %0d: tx_valid while link-up is low", link));
          end
          continue;
        end

        // Adapter to far end
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          cell_events[cls] += int'(ltx_evt.cell_out[link] && ltx_evt.cell_cls[link] == 2'(cls));
          pkt_events[cls] += int'(ltx_evt.pkt_out[link] && ltx_evt.cell_cls[link] == 2'(cls));
        end
        drop_events += int'(ltx_evt.restart_drop[link]);
        if (tx_valid[link] && tx_ready[link]) begin
          if (far[link].rx_words.size() == 0 && far[link].fill_seen >= FILL_WORDS &&
              tx_data[link][3:0] == 4'(CT_DATA)) begin
            first_moved[int'(tx_data[link][5:4])]++;
            last_moved[int'(tx_data[link][5:4])] += int'(tx_data[link][49]);
          end
          far[link].take_word(tx_data[link]);
        end
        tx_ready[link] <= !tx_hold && $urandom_range(99) < tx_ready_pct;

        // Far end to adapter
        if (rx_valid[link] && rx_ready[link]) begin
          far[link].word_taken();
          if (far[link].sending.size() == 0) begin
            far_last_word_cycle[link] = cycle;
          end
        end
        if (far[link].next_word(word) && $urandom_range(99) < 90) begin
          rx_valid[link] <= 1'b1;
          rx_data[link]  <= word;
        end else begin
          rx_valid[link] <= 1'b0;
        end
      end
    end
  end

  // Far-end cells leaving lrx towards rob
  always @(posedge clk) begin
    if (rst_n) begin
      for (int stream = 0; stream < WR_STREAMS; stream++) begin
        if (rxs_valid[stream] && rxs_sop[stream]) begin
          automatic int seq = int'(rxs_hdr[stream].seq);
          if (far_cell_seen.exists(seq)) begin
            fail($sformatf("far-end cell %0d delivered twice", seq));
          end
          far_cell_seen[seq] = 1'b1;
          far_received_count++;
          if (int'(rxs_hdr[stream].src) != FAR_NODE ||
              !(rxs_hdr[stream].cls inside {2'd0, 2'd3})) begin
            fail("far-end cell with a wrong header at the rob port");
          end
          if (rxs_hdr[stream].cls == 2'd3 && far_c3_done.exists(seq)) begin
            automatic int waited = int'(cycle - far_c3_done[seq]);
            far_c3_count++;
            if (waited > far_c3_worst) begin
              far_c3_worst = waited;
            end
          end
        end
      end
      if (grant_valid || vs_valid) begin
        fail("end-to-end control cell out of lrx, none was sent");
      end
    end
  end

  // VOQ_STATE stand-in: short bursts towards the peers of the data cells
  always @(posedge clk) begin
    if (!rst_n) begin
      vs_offer_valid <= 1'b0;
      vs_offer <= '0;
    end else begin
      if (vs_offer_valid && vs_offer_ready) begin
        vs_offered[int'(vs_offer.sent)].taken = 1'b1;
      end
      if (!vs_offer_valid || vs_offer_ready) begin
        if (vs_on && traffic_on && $urandom_range(99) < 30) begin
          vs_msg_t next;
          next = '0;
          next.peer = node_t'((two_peers && $urandom_range(1)) ? OTHER_NODE : FAR_NODE);
          next.cls = 2'($urandom_range(3));
          next.sent = seq_t'(vs_next);
          vs_offered[vs_next] = '{
              slot: 0,
              len: 0,
              received: 1'b0,
              link: -1,
              dst: int'(next.peer),
              taken: 1'b0
          };
          vs_next++;
          vs_offer_valid <= 1'b1;
          vs_offer <= next;
        end else begin
          vs_offer_valid <= 1'b0;
        end
      end
    end
  end

  // Helpers for the phases
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_until_parked(int link, bit want, string what);
    int waited = 0;
    while (link_parked[link] != want && waited < PHASE_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (link_parked[link] != want) begin
      fail($sformatf("%s: link %0d never became %s", what, link, want ? "parked" : "unparked"));
    end
  endtask

  task automatic wait_until_usable(int link, string what);
    int waited = 0;
    while (!link_usable[link] && waited < PHASE_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (!link_usable[link]) begin
      fail($sformatf("%s: link %0d never became usable", what, link));
    end
  endtask

  // Stop offering, let everything drain and check that every offered cell arrived
  task automatic drain_and_check(string what, int may_lose);
    int waited = 0;
    int missing = 0;
    traffic_on = 1'b0;
    wait_cycles(20);
    while (received_count < offered_count && waited < PHASE_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(200);
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      foreach (offered[cls][seq]) begin
        if (!offered[cls][seq].received) begin
          missing++;
        end
      end
    end
    if (missing > may_lose) begin
      fail($sformatf("%s: %0d of %0d adapter cells missing", what, missing, offered_count));
    end
    if (far_received_count + far_may_lose < far_sent_count) begin
      fail($sformatf(
           "%s: %0d of %0d far-end cells delivered", what, far_received_count, far_sent_count));
    end
    $display("%s: %0d adapter cells, %0d missing, %0d far-end cells, %0d delivered", what,
             offered_count, missing, far_sent_count, far_received_count);
    traffic_on = 1'b1;
  endtask

  // A lower cell that class 3 passed over is still offered when CTRL.enable is
  // cleared, and icred withdraws it after two cycles with the enable clear. The
  // dispatcher must not wait for it once the block is enabled again.
  task automatic withdraw_passed(string what);
    int seq;
    bit hit;
    hit = 1'b0;
    // Between edges, so that the stand-in offers only class 3 from here on
    @(negedge clk);
    class_mix = 100;
    @(negedge clk);
    while (cell_valid && offer_cell.cls != 2'd3) begin
      @(negedge clk);
    end
    for (int tries = 0; (tries < 200) && !hit; tries++) begin
      seq = next_seq[0];
      extra_cell = '0;
      extra_cell.slot = islot_t'(next_slot);
      extra_cell.dst = node_t'(FAR_NODE);
      extra_cell.seq = seq_t'(seq);
      extra_cell.len_m1 = 8'd99;
      extra_cell.first = 1'b1;
      extra_cell.last = 1'b1;
      offered[0][seq] = '{
          slot: next_slot,
          len: 100,
          received: 1'b0,
          link: -1,
          dst: FAR_NODE,
          taken: 1'b0
      };
      next_seq[0]++;
      next_slot = (next_slot + 1) % IBUF_SLOTS;
      @(negedge clk);
      extra_taken = 1'b0;
      extra_valid = 1'b1;
      forever begin
        @(negedge clk);
        if (extra_taken) begin
          offered_count++;
          offered[0][seq].taken = 1'b1;
          extra_valid = 1'b0;
          break;
        end
        if (u_ltx.u_dispatch.passed_q) begin
          hit = 1'b1;
          break;
        end
      end
    end
    if (!hit) begin
      fail($sformatf("%s: class 3 never passed the lower offer", what));
      extra_valid = 1'b0;
      class_mix   = 50;
      return;
    end

    // Disabled from this cycle, withdrawn after two edges, enabled again later.
    // Cells already taken and not started are discarded.
    cfg.enable = 1'b0;
    disable_snapshot(-1);
    @(negedge clk);
    extra_valid = 1'b0;
    offered[0].delete(seq);
    repeat (20) @(negedge clk);
    cfg.enable = 1'b1;
    class_mix  = 50;
    wait_cycles(300);
    disable_settle(what);
    drain_and_check(what, 0);
  endtask

  // The PCS holds ready low on every link while the block is disabled, or one
  // peer cleared, and for a few cycles after. Only a cell that had started, its
  // first word on offer when the write took effect or in the cycle after, may
  // still leave, one per link at most. Every other cell taken for that peer is
  // discarded, counted and gives its link credit back.
  // Cells taken for a peer when the block is disabled or the peer cleared,
  // and the links that had a cell started in the cycle of the write or the
  // one after. Called at the edge where the write takes effect, it returns
  // one cycle later.
  bit snap_old[NUM_CLASSES][int];
  bit snap_vs[int];
  bit snap_started[NUM_LINKS];
  int snap_drops;

  task automatic disable_snapshot(int off_node);
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      snap_old[cls].delete();
      foreach (offered[cls][seq]) begin
        if (offered[cls][seq].taken && !offered[cls][seq].received &&
            (off_node < 0 || offered[cls][seq].dst == off_node)) begin
          snap_old[cls][seq] = 1'b1;
        end
      end
    end
    snap_vs.delete();
    foreach (vs_offered[id]) begin
      if (vs_offered[id].taken && !vs_offered[id].received &&
          (off_node < 0 || vs_offered[id].dst == off_node)) begin
        snap_vs[id] = 1'b1;
      end
    end
    for (int link = 0; link < NUM_LINKS; link++) begin
      snap_started[link] = far[link].rx_words.size() != 0 || tx_valid[link];
    end
    snap_drops = drop_events;
    @(negedge clk);
    for (int link = 0; link < NUM_LINKS; link++) begin
      snap_started[link] |= tx_valid[link];
    end
  endtask

  // After the enable: only a started cell per link may have left, and every
  // other cell of the snapshot was discarded and counted
  task automatic disable_settle(string what);
    int late[NUM_LINKS];
    int discarded;
    int late_total;
    discarded  = 0;
    late_total = 0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      late[link] = 0;
    end
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      foreach (snap_old[cls][seq]) begin
        if (!offered[cls].exists(seq)) begin
          continue;
        end
        if (offered[cls][seq].received) begin
          late[offered[cls][seq].link]++;
          late_total++;
        end else begin
          discarded++;
          offered[cls][seq].received = 1'b1;
          received_count++;
        end
      end
    end
    foreach (snap_vs[id]) begin
      if (vs_offered[id].received) begin
        late[vs_offered[id].link]++;
        late_total++;
      end
    end
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (late[link] > int'(snap_started[link])) begin
        fail($sformatf(
             "%s: link %0d sent %0d cells taken before the write, %0d had started",
             what,
             link,
             late[link],
             int'(snap_started[link])
             ));
      end
    end
    if (drop_events - snap_drops != discarded) begin
      fail($sformatf(
           "%s: %0d cells discarded, %0d counted", what, discarded, drop_events - snap_drops));
    end
    $display("%s: %0d cells discarded, %0d started cells left after the write", what, discarded,
             late_total);
  endtask

  // The PCS holds ready low on every link while the block is disabled, or one
  // peer cleared, and for a few cycles after
  task automatic disable_ready_low(string what, bit peer_only);
    int cells_before [NUM_CLASSES];
    int events_before[NUM_CLASSES];
    int waited;

    // Cells queued on some links and words on offer
    waited = 0;
    while (!($countones(
        link_queued & tx_valid
    ) >= 2) && waited < PHASE_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= PHASE_TIMEOUT) begin
      fail($sformatf("%s: never two links with cells queued", what));
    end

    // Ready falls at the next edge, and the write takes effect there too
    @(negedge clk);
    tx_hold = 1'b1;
    traffic_on = 1'b0;
    if (peer_only) begin
      cfg.peer_mask[OTHER_NODE] = 1'b0;
    end else begin
      cfg.enable = 1'b0;
    end
    disable_snapshot(peer_only ? OTHER_NODE : -1);

    // No word moves from here on, and the cell event of the last one is in
    @(negedge clk);
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      cells_before[cls]  = first_moved[cls];
      events_before[cls] = cell_events[cls];
    end
    wait_cycles(DISABLE_WAIT);

    // Enabled again, ready back a few cycles later
    @(negedge clk);
    if (peer_only) begin
      cfg.peer_mask[OTHER_NODE] = 1'b1;
    end else begin
      cfg.enable = 1'b1;
    end
    wait_cycles($urandom_range(2, 20));
    @(negedge clk);
    tx_hold = 1'b0;
    wait_cycles(400);
    disable_settle(what);
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (cell_events[cls] - events_before[cls] != first_moved[cls] - cells_before[cls]) begin
        fail($sformatf(
             "%s: %0d class %0d cells moved, %0d counted",
             what,
             first_moved[cls] - cells_before[cls],
             cls,
             cell_events[cls] - events_before[cls]
             ));
      end
    end
    drain_and_check(what, 0);

    // Idle links: every granule the adapter counts as sent arrived at the far
    // end, so the credit of the discarded cells came back
    traffic_on = 1'b0;
    wait_cycles(2 * SYNC_PERIOD);
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (int'(link_sent[link][cls]) != far[link].rcvd[cls]) begin
          fail($sformatf(
               "%s: link %0d class %0d: adapter sent %0d granules, far end took %0d",
               what,
               link,
               cls,
               link_sent[link][cls],
               far[link].rcvd[cls]
               ));
        end
      end
    end
    traffic_on = 1'b1;
  endtask

  task automatic link_bounce(int link, int low_cycles);
    // Far-end cells whose words were not all taken may be lost with the link
    if (far[link].sending_data || cycle - far_last_word_cycle[link] < 8) begin
      far_may_lose++;
    end
    link_up[link] <= 1'b0;
    @(posedge clk);
    far[link].lose_link();
    wait_cycles(low_cycles);
    link_up[link] <= 1'b1;
  endtask

  // Phases
  initial begin
    int seed;
    int may_lose;
    int parks_before;
    longint unpark_asked;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    traffic_on = 1'b0;
    offered_count = 0;
    received_count = 0;
    far_next_seq = 0;
    far_sent_count = 0;
    far_received_count = 0;
    far_may_lose = 0;
    far_lower = 1'b0;
    far_c3_count = 0;
    far_c3_worst = 0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      next_seq[cls] = 0;
    end
    for (int link = 0; link < NUM_LINKS; link++) begin
      park_done_count[link] = 0;
      unpark_done_count[link] = 0;
      park_retry_count[link] = 0;
      far_last_word_cycle[link] = 0;
    end
    class_mix = 50;
    two_peers = 1'b0;
    vs_on = 1'b0;
    vs_next = 0;
    tx_hold = 1'b0;
    drop_events = 0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      first_moved[cls] = 0;
      last_moved[cls]  = 0;
      cell_events[cls] = 0;
      pkt_events[cls]  = 0;
    end
    rd_ready_pct = 80;
    tx_ready_pct = 90;
    next_slot = 0;
    may_lose = 0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      far[link] = new(link);
    end

    cfg = '0;
    cfg.enable = 1'b1;
    cfg.node_id = node_t'(ADAPTER_NODE);
    cfg.peer_mask[FAR_NODE] = 1'b1;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      cfg.link_alloc[cls] = 8'(ALLOC);
    end
    cfg.link_sync_period = timer_t'(SYNC_PERIOD);
    cfg.link_init_timeout = timer_t'(INIT_TIMEOUT);
    park_req = '0;
    link_up = '0;
    extra_valid = 1'b0;
    extra_cell = '0;
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(3);
    link_up <= '1;
    for (int link = 0; link < NUM_LINKS; link++) begin
      wait_until_usable(link, "bring-up");
    end
    traffic_on = 1'b1;
    wait_cycles(300);
    withdraw_passed("passed lower cell withdrawn at a disable");
    vs_on = 1'b1;
    disable_ready_low("disable with ready low", 1'b0);
    cfg.peer_mask[OTHER_NODE] = 1'b1;
    two_peers = 1'b1;
    wait_cycles(300);
    disable_ready_low("peer cleared with ready low", 1'b1);
    two_peers = 1'b0;
    vs_on = 1'b0;

    // Park link 1 with class 3 cells in flight on it
    class_mix = 90;
    while (!(tx_valid[1] && link_queued[1])) begin
      @(posedge clk);
    end
    park_req[1] <= 1'b1;
    wait_until_parked(1, 1'b1, "park with cells in flight");
    if (far[1].park_seen != 1 || park_done_count[1] != 1 || park_retry_count[1] != 0) begin
      fail($sformatf(
           "park with cells in flight: %0d PARK, %0d done, %0d retries",
           far[1].park_seen,
           park_done_count[1],
           park_retry_count[1]
           ));
    end
    wait_cycles(300);
    drain_and_check("park with cells in flight", 0);

    // Far ends keep every link buffer full of class 0 cells, and class 3 cells
    // must still leave lrx as soon as they are committed
    far_c3_count = 0;
    far_c3_worst = 0;
    far_lower = 1'b1;
    wait_cycles(8000);
    far_lower = 1'b0;
    drain_and_check("class 3 behind class 0", 0);
    $display(
        "class 3 behind class 0: %0d class 3 cells, at most %0d cycles from the last link word to rob, bound %0d",
        far_c3_count, far_c3_worst, C3_RX_BOUND);
    if (far_c3_count < 20) begin
      fail($sformatf("class 3 behind class 0: only %0d class 3 cells", far_c3_count));
    end
    if (far_c3_worst > C3_RX_BOUND) begin
      fail($sformatf(
           "class 3 behind class 0: a class 3 cell took %0d cycles from its last link word to rob, bound %0d",
           far_c3_worst,
           C3_RX_BOUND
           ));
    end

    // Lost PARK on link 2
    class_mix = 50;
    far[2].drop_park = 1;
    park_req[2] <= 1'b1;
    wait_until_parked(2, 1'b1, "lost PARK");
    if (park_retry_count[2] < 1 || far[2].park_seen != 1) begin
      fail($sformatf("lost PARK: %0d retries, %0d PARK seen", park_retry_count[2], far[2].park_seen
           ));
    end

    // Lost PARK_ACK, then a duplicated one, on link 3 (link 0 in the two-link build)
    begin
      int link = NUM_LINKS > 3 ? 3 : 0;
      far[link].drop_park_ack = 1;
      far[link].dup_park_ack  = 1;
      park_req[link] <= 1'b1;
      wait_until_parked(link, 1'b1, "lost PARK_ACK");
      if (park_retry_count[link] < 1 || far[link].park_seen < 2) begin
        fail(
            $sformatf(
            "lost PARK_ACK: %0d retries, %0d PARK seen", park_retry_count[link], far[link].park_seen
            ));
      end
      wait_cycles(3 * INIT_TIMEOUT);
      if (!link_parked[link]) begin
        fail("duplicated PARK_ACK: link left PARKED");
      end

      // Unpark with a lost UNPARK_ACK
      far[link].drop_unpark_ack = 1;
      park_req[link] <= 1'b0;
      wait_until_usable(link, "lost UNPARK_ACK");
      if (far[link].unpark_seen < 2 || unpark_done_count[link] != 1) begin
        fail($sformatf(
             "lost UNPARK_ACK: %0d UNPARK seen, %0d done",
             far[link].unpark_seen,
             unpark_done_count[link]
             ));
      end
    end
    drain_and_check("lost park cells", 0);

    // Unpark on demand: UNPARK must leave at once, not at the retry
    unpark_asked = cycle;
    park_req[1] <= 1'b0;
    wait_until_usable(1, "unpark on demand");
    if (far[1].unpark_seen != 1 || far[1].unpark_cycle - unpark_asked > UNPARK_PROMPT) begin
      fail($sformatf(
           "unpark on demand: UNPARK %0d cycles after the request",
           far[1].unpark_cycle - unpark_asked
           ));
    end

    // Change of mind after PARK has left
    begin
      int link = NUM_LINKS > 3 ? 3 : 0;
      automatic int seen = far[link].park_seen;
      automatic int unparks = far[link].unpark_seen;
      park_req[link] <= 1'b1;
      while (far[link].park_seen == seen) begin
        @(posedge clk);
      end
      park_req[link] <= 1'b0;
      wait_cycles(5);
      wait_until_usable(link, "change of mind after PARK");
      if (far[link].unpark_seen != unparks + 1 || far[link].parked) begin
        fail("change of mind after PARK: far end not unparked");
      end

      // Change of mind while draining: no PARK at all
      seen = far[link].park_seen;
      while (!link_queued[link]) begin
        @(posedge clk);
      end
      park_req[link] <= 1'b1;
      wait_cycles(2);
      park_req[link] <= 1'b0;
      wait_until_usable(link, "change of mind while draining");
      wait_cycles(50);
      if (far[link].park_seen != seen) begin
        fail("change of mind while draining: PARK was sent");
      end
    end
    drain_and_check("change of mind", 0);

    // The park model's case: a repeated PARK is answered, the request is
    // withdrawn and comes back while UNPARK waits for its answer
    begin
      int link = NUM_LINKS > 3 ? 3 : 0;
      automatic int retries = park_retry_count[link];
      automatic int unparks = far[link].unpark_seen;
      far[link].drop_park = 1;
      far[link].drop_unpark_ack = 1;
      park_req[link] <= 1'b1;
      while (park_retry_count[link] == retries) begin
        @(posedge clk);
      end
      wait_until_parked(link, 1'b1, "repeated PARK answered");
      park_req[link] <= 1'b0;
      while (far[link].unpark_seen == unparks) begin
        @(posedge clk);
      end
      park_req[link] <= 1'b1;
      wait_cycles(4 * INIT_TIMEOUT);
      wait_until_parked(link, 1'b1, "park request back during UNPARK");
      wait_cycles(2 * INIT_TIMEOUT);
      if (!far[link].parked || !link_parked[link]) begin
        fail("park request back during UNPARK: the two ends disagree");
      end
      park_req[link] <= 1'b0;
      wait_until_usable(link, "unpark after the park model's case");
    end
    drain_and_check("park request back during UNPARK", 0);

    // Far end re-initialises a parked link with link-up high
    parks_before = far[2].park_seen;
    far[2].restart_link();
    wait_cycles(10);
    wait_until_parked(2, 1'b0, "far-end LINK_INIT while parked");
    wait_until_parked(2, 1'b1, "park again after initialisation");
    if (far[2].first_credit_errors != 0 || far[2].park_seen != parks_before + 1) begin
      fail("far-end LINK_INIT while parked: wrong credit or no new PARK");
    end

    // Link-up loss while parked: the link starts unparked and parks again
    parks_before = far[2].park_seen;
    link_bounce(2, 5);
    may_lose += 4;
    wait_until_parked(2, 1'b1, "link-up loss while parked");
    if (far[2].park_seen != parks_before + 1) begin
      fail("link-up loss while parked: no new PARK after initialisation");
    end

    // Link-up loss while waiting for PARK_ACK
    begin
      int link = NUM_LINKS > 3 ? 3 : 0;
      automatic int seen = far[link].park_seen;
      far[link].drop_park_ack = 1000;
      park_req[link] <= 1'b1;
      while (far[link].park_seen == seen) begin
        @(posedge clk);
      end
      wait_cycles(INIT_TIMEOUT);
      link_bounce(link, 3);
      may_lose += 4;
      far[link].drop_park_ack = 0;
      wait_until_parked(link, 1'b1, "link-up loss while parking");
      park_req[link] <= 1'b0;
      wait_until_usable(link, "unpark after link-up loss");
    end

    // Link-up loss while draining with cells queued
    while (!link_queued[0]) begin
      @(posedge clk);
    end
    park_req[0] <= 1'b1;
    wait_cycles(1);
    link_bounce(0, 4);
    may_lose += 4;
    wait_until_parked(0, 1'b1, "link-up loss while draining");
    park_req[0] <= 1'b0;
    wait_until_usable(0, "unpark after draining");

    // Everything back
    park_req <= '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      wait_until_usable(link, "final unpark");
    end
    drain_and_check("final", may_lose);

    // Timer values of 0 run as 1: LINK_SYNC back to back on an idle link, and
    // LINK_INIT repeats back to back towards a far end that does not answer
    begin
      int syncs_before;
      syncs_before = far[0].syncs_seen;
      traffic_on = 1'b0;
      cfg.link_sync_period = '0;
      wait_cycles(400);
      if (far[0].syncs_seen - syncs_before < 20) begin
        fail($sformatf(
             "LINK_SYNC_PERIOD 0: %0d LINK_SYNC in 400 cycles", far[0].syncs_seen - syncs_before));
      end
      cfg.link_sync_period = timer_t'(SYNC_PERIOD);
      cfg.link_init_timeout = '0;
      far[0].deaf = 1'b1;
      far[0].inits_seen = 0;
      link_bounce(0, 4);
      wait_cycles(400);
      if (far[0].inits_seen < 20) begin
        fail($sformatf("LINK_INIT_TIMEOUT 0: %0d LINK_INIT in 400 cycles", far[0].inits_seen));
      end
      $display("timers of 0: %0d LINK_SYNC, then %0d LINK_INIT in 400 cycles each",
               far[0].syncs_seen - syncs_before, far[0].inits_seen);
      far[0].deaf = 1'b0;
      cfg.link_init_timeout = timer_t'(INIT_TIMEOUT);
      wait_until_usable(0, "timers of 0");
      traffic_on = 1'b1;
      wait_cycles(300);
      drain_and_check("timers of 0", may_lose);
    end

    // Every far-end fill so far met the adapter between cells, so none counts
    begin
      int fills = 0;
      for (int link = 0; link < NUM_LINKS; link++) begin
        fills += far[link].fills_sent;
      end
      if (fills <= NUM_LINKS || rx_hdr_fails != 0 || rx_hunt_words != 0 || rx_crc_fails != 0) begin
        fail($sformatf(
             "far-end fill: %0d fills, adapter counted HDR_FAIL %0d, HUNT_WORD %0d, CRC_FAIL %0d",
             fills,
             rx_hdr_fails,
             rx_hunt_words,
             rx_crc_fails
             ));
      end
      $display("far-end fill: %0d fills taken without a count", fills);
    end

    // Adapter reset in the middle of a full data cell with link-up held high.
    // The far end stays UP inside the cut cell until the fill ends it.
    begin
      int cut = -1;
      int left;
      longint reset_cycle;
      for (int link = 0; link < NUM_LINKS; link++) begin
        far[link].sends_data = 1'b0;
      end
      wait_cycles(200);
      while (cut < 0) begin
        @(posedge clk);
        for (int link = 0; link < NUM_LINKS; link++) begin
          if (cut < 0 && far[link].rx_expect == FILL_WORDS &&
              far[link].rx_words.size() inside {[4 : 20]}) begin
            cut = link;
          end
        end
      end
      rst_n <= 1'b0;
      traffic_on = 1'b0;
      wait_cycles(1);
      for (int link = 0; link < NUM_LINKS; link++) begin
        far[link].adapter_reset();
      end
      left = FILL_WORDS - far[cut].rx_words.size();
      wait_cycles(3);
      rst_n <= 1'b1;
      reset_cycle = cycle;

      // Cells offered before the reset are lost with it
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        foreach (offered[cls][seq]) begin
          offered[cls][seq].received = 1'b1;
        end
      end
      received_count = offered_count;

      for (int link = 0; link < NUM_LINKS; link++) begin
        wait_until_usable(link, "adapter reset in a cell");
        if (far[link].first_init_cycle < 0 ||
            far[link].first_init_cycle - reset_cycle > 2 * INIT_TIMEOUT) begin
          fail($sformatf(
               "adapter reset in a cell: link %0d framed LINK_INIT %0d cycles after reset",
               link,
               far[link].first_init_cycle - reset_cycle
               ));
        end
      end
      if (cycle - reset_cycle > 3 * INIT_TIMEOUT) begin
        fail($sformatf(
             "adapter reset in a cell: links usable %0d cycles after reset", cycle - reset_cycle));
      end
      if (far[cut].crc_fails != 1 || far[cut].hunt_words != 0) begin
        fail($sformatf(
             "adapter reset in a cell: link %0d had %0d CRC failures, %0d hunted words",
             cut,
             far[cut].crc_fails,
             far[cut].hunt_words
             ));
      end
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (far[link].hunt_words + far[link].crc_fails > far[link].cuts_allowed) begin
          fail($sformatf(
               "adapter reset in a cell: link %0d had %0d CRC failures, %0d hunted words, %0d cut cells",
               link,
               far[link].crc_fails,
               far[link].hunt_words,
               far[link].cuts_allowed
               ));
        end
      end
      $display("adapter reset in a cell: link %0d cut with %0d words left, usable after %0d cycles",
               cut, left, cycle - reset_cycle);
      for (int link = 0; link < NUM_LINKS; link++) begin
        far[link].sends_data = 1'b1;
      end
      traffic_on = 1'b1;
      wait_cycles(300);
      drain_and_check("after adapter reset", 0);
    end

    for (int link = 0; link < NUM_LINKS; link++) begin
      if (far[link].fill_seen != FILL_WORDS) begin
        fail($sformatf(
             "link %0d: %0d fill words after the last reset or link-up", link, far[link].fill_seen
             ));
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    #50ms;
    $display("ERROR: time-out");
    $display("TEST FAILED");
    $finish;
  end

endmodule
