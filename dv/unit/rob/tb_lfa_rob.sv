// Unit testbench of lfa_rob

module tb_lfa_rob;

  import lfa_pkg::*;

  localparam int BB = BEAT_BYTES;
  localparam int MAX_HOLD = (ROB_CHUNKS >= 128) ? 4 : 2;
  localparam int POOL_MAX = 24;
  localparam int SEQ_MOD = 65536;
  localparam int CHUNK_MOD = 16384;
  localparam int TRAFFIC_NODES = (NUM_NODES >= 64) ? 4 : 3;
  localparam int UNSYNC_NODE = 5;
  localparam int FLUSH_NODE = 6;
  localparam int RESYNC_CYCLES = 4096;

  // ---------------------------------------------------------------------------
  // Cells and packets
  // ---------------------------------------------------------------------------

  class tb_cell;
    int ctx;
    int seq;
    int epoch;
    bit first;
    bit last;
    bit aborted;
    int len;
    byte unsigned data[];

    function int beats();
      return (len - 1) / BB + 1;
    endfunction

    function rx_cell_t header();
      rx_cell_t hdr;
      hdr = '0;
      hdr.src = node_t'(ctx >> CLASS_W);
      hdr.cls = class_t'(ctx);
      hdr.epoch = epoch_t'(epoch);
      hdr.seq = seq_t'(seq);
      hdr.len_m1 = 8'(len - 1);
      hdr.first = first;
      hdr.last = last;
      hdr.aborted = aborted;
      return hdr;
    endfunction

    function logic [HOST_W-1:0] beat(int index);
      logic [HOST_W-1:0] word;
      word = '0;
      for (int b = 0; b < BB; b++) begin
        if (index * BB + b < len) begin
          word[8*b+:8] = data[index*BB+b];
        end
      end
      return word;
    endfunction

    function tb_cell copy();
      tb_cell other;
      other = new();
      other.ctx = ctx;
      other.seq = seq;
      other.epoch = epoch;
      other.first = first;
      other.last = last;
      other.aborted = aborted;
      other.len = len;
      other.data = data;
      return other;
    endfunction
  endclass

  class tb_packet;
    int ctx;
    byte unsigned bytes[$];
    bit cut;
    bit null_end;
  endclass

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic [WR_STREAMS-1:0] rxs_valid;
  logic [WR_STREAMS-1:0] rxs_ready;
  logic [WR_STREAMS-1:0] rxs_sop;
  logic [WR_STREAMS-1:0] rxs_eop;
  rx_cell_t [WR_STREAMS-1:0] rxs_hdr;
  logic [WR_STREAMS-1:0][HOST_W-1:0] rxs_data;
  logic alloc_valid;
  chunk_alloc_t alloc;
  logic free_valid;
  chunk_free_t free_msg;
  logic edge_valid;
  rob_edge_t edge_msg;
  logic flush_valid;
  node_t flush_src;
  logic flush_done;
  epoch_t [NUM_NODES-1:0] peer_epoch;
  logic [NUM_NODES-1:0] peer_sync;
  logic [NUM_CLASSES-1:0] owner_valid;
  node_t [NUM_CLASSES-1:0] owner_node;
  logic tvalid;
  logic tready;
  logic [HOST_W-1:0] tdata;
  logic [KEEP_W-1:0] tkeep;
  logic tlast;
  logic [CLASS_W+NODE_W-1:0] tid;
  node_t tdest;
  logic [CLASS_W:0] tuser;
  rob_evt_t evt;

  lfa_rob u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .rxs_valid_i    (rxs_valid),
      .rxs_ready_o    (rxs_ready),
      .rxs_sop_i      (rxs_sop),
      .rxs_eop_i      (rxs_eop),
      .rxs_hdr_i      (rxs_hdr),
      .rxs_data_i     (rxs_data),
      .alloc_valid_i  (alloc_valid),
      .alloc_i        (alloc),
      .pass_valid_o   (),
      .pass_ctx_o     (),
      .free_valid_o   (free_valid),
      .free_o         (free_msg),
      .edge_valid_i   (edge_valid),
      .edge_i         (edge_msg),
      .flush_valid_i  (flush_valid),
      .flush_src_i    (flush_src),
      .flush_done_o   (flush_done),
      .peer_epoch_i   (peer_epoch),
      .peer_sync_i    (peer_sync),
      .owner_valid_o  (owner_valid),
      .owner_node_o   (owner_node),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tkeep_o (tkeep),
      .m_axis_tlast_o (tlast),
      .m_axis_tid_o   (tid),
      .m_axis_tdest_o (tdest),
      .m_axis_tuser_o (tuser),
      .evt_o          (evt)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // Random numbers (xorshift, seeded from +seed)
  // ---------------------------------------------------------------------------

  int unsigned rng_state;
  int errors;
  longint cycle;
  longint lost_cycle;
  longint race_loss_at;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  function automatic bit chance(int per_mille);
    return (rnd() % 1000) < per_mille;
  endfunction

  function automatic void fail(string text);
    errors++;
    $display("ERROR @%0d: %s", cycle, text);
    if (errors > 20) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------

  // sources and egress grant model
  int traffic_ctx[$];
  bit active[NUM_CTX];
  int grant_edge[NUM_CTX];  // chunks allocated so far, modulo CHUNK_MOD
  int held[NUM_CTX];
  int next_seq[NUM_CTX];
  int ctx_epoch[NUM_CTX];
  tb_cell voq[NUM_CTX][$];
  int fast_forward[NUM_CTX];  // returned chunks still to run through
  int free_pool[$];
  bit chunk_used[ROB_CHUNKS];
  int chunk_ctx[ROB_CHUNKS];
  int chunk_no[ROB_CHUNKS];
  int used_bytes[int];
  rob_edge_t edge_queue[$];
  chunk_alloc_t alloc_queue[$];
  tb_cell missing[$];

  // release walk per context
  bit in_packet[NUM_CTX];
  bit dropping[NUM_CTX];
  tb_packet open_packet[NUM_CTX];
  tb_packet expected[NUM_CTX][$];

  // counters: expected and seen
  typedef struct {
    int oow_far;
    int oow;
    int no_chunk;
    int duplicate;
    int epoch_drop;
    int restart_drop;
    int late_drop;
    int stale;  // duplicates and late copies: duplicate, late_drop or out_of_window
    int lost;
    int cut_short;
    int flush_drop;
    int owner_idle;
    int orphan;
    int pkt_out[NUM_CLASSES];
    int cell_out[NUM_CLASSES];
  } counts_t;

  counts_t want;
  counts_t seen;

  // lrx side
  tb_cell pool[$];
  tb_cell forced[WR_STREAMS][$];
  tb_cell stream_cell[WR_STREAMS];
  int stream_beat[WR_STREAMS];
  int stream_gap[WR_STREAMS];
  int stall_per_mille;
  int oldest_per_mille;
  int streams_used;

  // host side
  int ready_per_mille;
  int long_stall;
  int open_tid[NUM_CLASSES];
  byte unsigned mon_bytes[NUM_CLASSES][$];
  bit held_valid;
  logic [HOST_W+KEEP_W+1+CLASS_W+NODE_W+CLASS_W+1-1:0] held_beat;
  int insertions;
  bit record_cells;
  int cell_log[$];
  bit measure_top;
  longint top_arrival[$];
  int top_lower_beats[$];
  int top_idle_delay;
  int top_worst;
  int top_measured;
  int class_beats[NUM_CLASSES];
  int returns_in_packet;
  int packets_seen;
  int beats_seen;
  longint first_beat_cycle;
  longint last_beat_cycle;

  // scenario controls
  bit generate_traffic;
  int send_per_mille;
  int miss_per_mille;
  int dup_per_mille;
  int return_per_mille;
  int junk_per_mille;
  bit pending_flush;
  node_t pending_flush_src;
  int flush_done_seen;

  // hazard probes: how often a case met the design's pipeline at the exact cycle
  int hit_streams_writing;
  int hit_complete_next;
  int hit_next_granted;
  int hit_realloc;
  int hit_edge_release;
  int hit_late_same;
  int last_free_pchunk;
  int last_free_ctx;

  // ---------------------------------------------------------------------------
  // Release walk: what egress must show for each context
  // ---------------------------------------------------------------------------

  function automatic void emit(int ctx, bit cut, bit null_end);
    open_packet[ctx].cut = cut;
    open_packet[ctx].null_end = null_end;
    expected[ctx].push_back(open_packet[ctx]);
    open_packet[ctx] = null;
    in_packet[ctx]   = 1'b0;
  endfunction

  function automatic void walk_cell(tb_cell item);
    int ctx;
    ctx = item.ctx;
    if (!in_packet[ctx] && !item.first) begin
      want.orphan++;
      dropping[ctx] = 1'b1;
      return;
    end
    if (!in_packet[ctx]) begin
      dropping[ctx] = 1'b0;
      open_packet[ctx] = new();
      open_packet[ctx].ctx = ctx;
      in_packet[ctx] = 1'b1;
    end
    foreach (item.data[i]) open_packet[ctx].bytes.push_back(item.data[i]);
    want.cell_out[ctx%NUM_CLASSES]++;
    if (item.last || item.aborted) begin
      want.pkt_out[ctx%NUM_CLASSES]++;
      if (item.aborted) want.cut_short++;
      emit(ctx, item.aborted, 1'b0);
    end
  endfunction

  // A loss, an owner timeout or a flush ends the open packet with a null beat
  function automatic void walk_cut(int ctx, bit then_drop);
    if (in_packet[ctx]) begin
      want.cut_short++;
      want.pkt_out[ctx%NUM_CLASSES]++;
      emit(ctx, 1'b1, 1'b1);
    end
    dropping[ctx] = then_drop;
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  function automatic void make_packet(int ctx);
    int cells;
    int tail_len;
    bit abort;
    cells = chance(100) ? rnd_range(5, 12) : rnd_range(1, 4);
    tail_len = chance(50) ? rnd_range(1, 16) : rnd_range(1, 256);
    abort = chance(30);
    for (int i = 0; i < cells; i++) begin
      tb_cell item;
      item = new();
      item.ctx = ctx;
      item.first = (i == 0);
      item.last = (i == cells - 1);
      item.aborted = item.last && abort;
      item.len = item.last ? tail_len : 256;
      item.data = new[item.len];
      foreach (item.data[b]) item.data[b] = 8'(rnd());
      voq[ctx].push_back(item);
    end
  endfunction

  function automatic bit seq_allocated(int ctx, int seq);
    return seq != (grant_edge[ctx] * 4) % SEQ_MOD;
  endfunction

  function automatic void return_credit(int ctx);
    int skip;
    int boundary;
    rob_edge_t msg;
    skip = next_seq[ctx];
    boundary = ((skip | 3) + 1) % SEQ_MOD;
    if (in_packet[ctx]) returns_in_packet++;
    next_seq[ctx] = boundary;
    msg.ctx = ctx_t'(ctx);
    msg.skip = seq_t'(skip);
    msg.sent = seq_t'(boundary);
    edge_queue.push_back(msg);
  endfunction

  function automatic void send_junk(int ctx);
    tb_cell item;
    int kind;
    item = new();
    item.ctx = ctx;
    item.epoch = ctx_epoch[ctx];
    item.first = 1'b1;
    item.last = 1'b1;
    item.len = rnd_range(1, 64);
    item.data = new[item.len];
    foreach (item.data[b]) item.data[b] = 8'(rnd());
    kind = rnd_range(0, 3);
    case (kind)
      0: begin
        item.epoch = (ctx_epoch[ctx] + rnd_range(1, 3)) % 4;
        item.seq   = next_seq[ctx];
        want.epoch_drop++;
      end
      1: begin
        item.seq = chance(500) ? (next_seq[ctx] + rnd_range(1100, 30000)) %
            SEQ_MOD : (next_seq[ctx] - rnd_range(100, 30000) + SEQ_MOD) % SEQ_MOD;
        want.oow_far++;
      end
      2: begin
        item.seq = ((grant_edge[ctx] + 40 + rnd_range(0, 20)) * 4 + rnd_range(0, 3)) % SEQ_MOD;
        want.no_chunk++;
      end
      default: begin
        item.ctx = int'(voq_of(node_t'(UNSYNC_NODE), class_t'(rnd_range(0, 3))));
        item.seq = rnd_range(0, 1000);
        want.restart_drop++;
      end
    endcase
    pool.push_front(item);
  endfunction

  // One cycle of the sources: cells take sequence numbers as they leave
  function automatic void run_sources();
    foreach (traffic_ctx[i]) begin
      int ctx;
      ctx = traffic_ctx[i];
      if (!active[ctx] || fast_forward[ctx] > 0) continue;
      if (generate_traffic && voq[ctx].size() == 0 && chance(20)) make_packet(ctx);
      if (voq[ctx].size() == 0 || !chance(send_per_mille) || pool.size() >= POOL_MAX) continue;
      if (!seq_allocated(ctx, next_seq[ctx])) continue;
      begin
        tb_cell item;
        item = voq[ctx].pop_front();
        item.seq = next_seq[ctx];
        item.epoch = ctx_epoch[ctx];
        next_seq[ctx] = (next_seq[ctx] + 1) % SEQ_MOD;
        if (chance(miss_per_mille)) begin
          want.lost++;
          walk_cut(ctx, 1'b1);
          missing.push_back(item);
        end else begin
          used_bytes[ctx*CHUNK_MOD+item.seq/4] += item.len;
          walk_cell(item);
          pool.push_back(item);
          if (chance(dup_per_mille)) begin
            pool.push_back(item.copy());
            want.stale++;
          end
        end
        if ((next_seq[ctx] % 4) != 0 && chance(return_per_mille)) return_credit(ctx);
        if (chance(20)) begin
          rob_edge_t msg;
          msg.ctx  = ctx_t'(ctx);
          msg.skip = seq_t'(next_seq[ctx]);
          msg.sent = seq_t'(next_seq[ctx]);
          edge_queue.push_back(msg);
        end
      end
      if (chance(junk_per_mille)) send_junk(ctx);
    end
  endfunction

  // Egress grant model: one allocation per cycle from a shuffled free pool
  // A chunk from the free pool: a random one, or the given one when it is free
  function automatic chunk_alloc_t take_chunk(int ctx, int want_pchunk = -1);
    chunk_alloc_t msg;
    int index;
    int pchunk;
    index = rnd() % free_pool.size();
    foreach (free_pool[i]) if (free_pool[i] == want_pchunk) index = i;
    pchunk = free_pool[index];
    free_pool.delete(index);
    chunk_used[pchunk] = 1'b1;
    chunk_ctx[pchunk] = ctx;
    chunk_no[pchunk] = grant_edge[ctx];
    used_bytes[ctx*CHUNK_MOD+grant_edge[ctx]] = 0;
    msg.ctx = ctx_t'(ctx);
    msg.chunk_no = chunk_no_t'(grant_edge[ctx]);
    msg.pchunk = pchunk_t'(pchunk);
    grant_edge[ctx] = (grant_edge[ctx] + 1) % CHUNK_MOD;
    held[ctx]++;
    return msg;
  endfunction

  function automatic chunk_alloc_t pick_alloc(output bit valid);
    chunk_alloc_t msg;
    int candidates[$];
    int ctx;
    valid = 1'b0;
    msg   = '0;
    if (alloc_queue.size() > 0) begin
      valid = 1'b1;
      return alloc_queue.pop_front();
    end
    if (free_pool.size() == 0) return msg;
    foreach (traffic_ctx[i]) begin
      int ahead;
      ctx   = traffic_ctx[i];
      ahead = ((grant_edge[ctx] * 4) - next_seq[ctx] + SEQ_MOD) % SEQ_MOD;
      if (!active[ctx] || held[ctx] >= MAX_HOLD) continue;
      if (fast_forward[ctx] > 0 || (voq[ctx].size() > 0 && ahead < 8)) candidates.push_back(ctx);
    end
    if (candidates.size() == 0) return msg;
    ctx   = candidates[rnd()%candidates.size()];
    msg   = take_chunk(ctx);
    valid = 1'b1;
    if (fast_forward[ctx] > 0) begin
      rob_edge_t returned;
      fast_forward[ctx]--;
      returned.ctx  = ctx_t'(ctx);
      returned.skip = seq_t'(next_seq[ctx]);
      next_seq[ctx] = (next_seq[ctx] + 4) % SEQ_MOD;
      returned.sent = seq_t'(next_seq[ctx]);
      edge_queue.push_back(returned);
    end
    return msg;
  endfunction

  // ---------------------------------------------------------------------------
  // Sampling: everything that happens at the coming clock edge
  // ---------------------------------------------------------------------------

  function automatic void count_events();
    if (evt.out_of_window) seen.oow++;
    if (evt.no_chunk) seen.no_chunk++;
    if (evt.duplicate) seen.duplicate++;
    if (evt.epoch_drop) seen.epoch_drop++;
    if (evt.restart_drop) seen.restart_drop++;
    if (evt.late_drop) seen.late_drop++;
    if (evt.lost_cell) begin
      seen.lost++;
      lost_cycle = cycle;
    end
    if (evt.cut_short) seen.cut_short++;
    if (evt.flush_drop) seen.flush_drop++;
    if (evt.owner_idle) seen.owner_idle++;
    if (evt.orphan_drop) seen.orphan++;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (evt.pkt_out[c]) seen.pkt_out[c]++;
      if (evt.cell_out[c]) seen.cell_out[c]++;
    end
  endfunction

  function automatic void check_free();
    int pchunk;
    int ctx;
    int key;
    if (!free_valid) return;
    pchunk = int'(free_msg.pchunk);
    ctx = int'(free_msg.ctx);
    if (!chunk_used[pchunk] || chunk_ctx[pchunk] != ctx) begin
      fail($sformatf("free of chunk %0d for context %0d that does not hold it", pchunk, ctx));
      return;
    end
    key = ctx * CHUNK_MOD + chunk_no[pchunk];
    if (int'(free_msg.used_bytes) != used_bytes[key]) begin
      fail($sformatf(
           "chunk %0d of context %0d freed with %0d bytes, expected %0d",
           chunk_no[pchunk],
           ctx,
           free_msg.used_bytes,
           used_bytes[key]
           ));
    end
    used_bytes.delete(key);
    chunk_used[pchunk] = 1'b0;
    held[ctx]--;
    free_pool.push_back(pchunk);
  endfunction

  function automatic void check_packet(int cls, bit cut, bit null_end);
    int ctx;
    tb_packet want_packet;
    ctx = int'(voq_of(node_t'(open_tid[cls]), class_t'(cls)));
    packets_seen++;
    if (expected[ctx].size() == 0) begin
      fail($sformatf(
           "context %0d delivered a packet of %0d bytes that was not expected",
           ctx,
           mon_bytes[cls].size()
           ));
      return;
    end
    want_packet = expected[ctx].pop_front();
    if (want_packet.bytes.size() != mon_bytes[cls].size()) begin
      fail($sformatf(
           "context %0d packet of %0d bytes, expected %0d (cut %0d)",
           ctx,
           mon_bytes[cls].size(),
           want_packet.bytes.size(),
           want_packet.cut
           ));
      return;
    end
    foreach (want_packet.bytes[i]) begin
      if (want_packet.bytes[i] != mon_bytes[cls][i]) begin
        fail($sformatf(
             "context %0d packet byte %0d is %0h, expected %0h",
             ctx,
             i,
             mon_bytes[cls][i],
             want_packet.bytes[i]
             ));
        return;
      end
    end
    if (want_packet.cut != cut || want_packet.null_end != null_end) begin
      fail($sformatf(
           "context %0d packet cut_short %0d null end %0d, expected %0d %0d",
           ctx,
           cut,
           null_end,
           want_packet.cut,
           want_packet.null_end
           ));
    end
  endfunction

  // A class 3 cell is due when it would leave an idle port, top_idle_delay
  // cycles after its last beat arrived. Lower beats after that are counted.
  function automatic void check_top_wait(int cls);
    if (cls != 3) begin
      foreach (top_arrival[i]) begin
        if (top_idle_delay >= 0 && cycle >= top_arrival[i] + longint'(top_idle_delay)) begin
          top_lower_beats[i]++;
        end
      end
      return;
    end
    if (class_beats[3] != 0 || top_arrival.size() == 0) return;
    if (top_idle_delay < 0) begin
      top_idle_delay = int'(cycle - top_arrival[0]);
    end else begin
      top_measured++;
      if (top_lower_beats[0] > top_worst) top_worst = top_lower_beats[0];
      if (top_lower_beats[0] > BEATS_PER_CELL + 3) begin
        fail($sformatf(
             "class 3 wait: %0d lower beats left after the cell was due, at most %0d",
             top_lower_beats[0],
             BEATS_PER_CELL + 3
             ));
      end
    end
    void'(top_arrival.pop_front());
    void'(top_lower_beats.pop_front());
  endfunction

  function automatic void monitor_egress();
    int cls;
    int src;
    int bytes;
    if (tvalid && !tready) begin
      if (held_valid && held_beat != {tdata, tkeep, tlast, tid, tuser}) begin
        fail("egress payload moved while stalled");
      end
      held_valid = 1'b1;
      held_beat  = {tdata, tkeep, tlast, tid, tuser};
    end else begin
      held_valid = 1'b0;
    end
    if (!(tvalid && tready)) return;
    if (beats_seen == 0) first_beat_cycle = cycle;
    beats_seen++;
    last_beat_cycle = cycle;
    cls = int'(tid[CLASS_W+NODE_W-1:NODE_W]);
    src = int'(tid[NODE_W-1:0]);
    if (tdest != cfg.node_id) fail("tdest is not the node id");
    if (int'(tuser[CLASS_W-1:0]) != cls) fail("tuser class differs from tid class");
    bytes = 0;
    for (int b = 0; b < KEEP_W; b++) begin
      if (tkeep[b]) begin
        if (b != bytes) fail("tkeep not contiguous");
        bytes++;
      end
    end
    if (bytes < KEEP_W && !tlast) fail("partial beat without tlast");
    if (tuser[CLASS_W] && !tlast) fail("cut_short before the last beat");
    if (open_tid[cls] < 0) begin
      open_tid[cls] = src;
      if (cls == 3) begin
        for (int c = 0; c < 3; c++) begin
          if (open_tid[c] >= 0) insertions++;
        end
      end
    end else if (open_tid[cls] != src) begin
      fail($sformatf("class %0d packets interleave (source %0d inside %0d)", cls, src, open_tid[cls]
           ));
    end
    if (measure_top) check_top_wait(cls);
    for (int b = 0; b < bytes; b++) mon_bytes[cls].push_back(tdata[8*b+:8]);
    class_beats[cls]++;
    if (record_cells && (tlast || class_beats[cls] % BEATS_PER_CELL == 0)) cell_log.push_back(cls);
    if (tlast) class_beats[cls] = 0;
    if (tlast) begin
      check_packet(cls, tuser[CLASS_W], bytes == 0);
      mon_bytes[cls].delete();
      open_tid[cls] = -1;
    end
  endfunction

  // Coverage of the hazards only; every expected value comes from the model above
  function automatic void probe_hazards();
    if (u_dut.b_step && u_dut.ws_writing == '1 && u_dut.ws_ctx[0] == u_dut.b_ctx
        && u_dut.ws_ctx[1] == u_dut.b_ctx) begin
      hit_streams_writing++;
    end
    for (int w = 0; w < WR_STREAMS; w++) begin
      if (u_dut.b_step && u_dut.b_next_valid && u_dut.ws_complete[w]
          && u_dut.ws_slot[w] == u_dut.b_next_slot) begin
        hit_complete_next++;
      end
    end
    if (u_dut.b_step && u_dut.b_next_fresh) hit_next_granted++;
    if (alloc_valid && last_free_pchunk == int'(alloc.pchunk) && last_free_ctx == int'(alloc.ctx)) begin
      hit_realloc++;
    end
    last_free_pchunk = free_valid ? int'(free_msg.pchunk) : -1;
    last_free_ctx = free_valid ? int'(free_msg.ctx) : -1;
    if (u_dut.b_step && u_dut.e2_ret != '0 && u_dut.e2_ctx == u_dut.b_ctx) hit_edge_release++;
    if (u_dut.h_late && u_dut.sw_mark && u_dut.sw_slot == u_dut.h_slot) hit_late_same++;
  endfunction

  function automatic void sample ();
    probe_hazards();
    count_events();
    check_free();
    if (flush_done) flush_done_seen++;
    monitor_egress();
    for (int w = 0; w < WR_STREAMS; w++) begin
      if (rxs_valid[w] && rxs_ready[w]) begin
        if (measure_top && rxs_eop[w] && voq_class(ctx_t'(stream_cell[w].ctx)) == 2'd3) begin
          top_arrival.push_back(cycle);
          top_lower_beats.push_back(0);
        end
        stream_beat[w]++;
        if (stream_beat[w] == stream_cell[w].beats()) begin
          stream_cell[w] = null;
          if (chance(stall_per_mille)) stream_gap[w] = rnd_range(1, 6);
        end else if (chance(stall_per_mille)) begin
          stream_gap[w] = rnd_range(1, 3);
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Driving the next cycle
  // ---------------------------------------------------------------------------

  function automatic void drive();
    bit alloc_ok;
    chunk_alloc_t alloc_msg;

    // host side
    if (long_stall > 0) begin
      long_stall--;
      tready = 1'b0;
    end else begin
      tready = chance(ready_per_mille);
    end

    // sources, grants and edges
    run_sources();
    alloc_msg = pick_alloc(alloc_ok);
    alloc_valid = alloc_ok;
    alloc = alloc_msg;
    edge_valid = 1'b0;
    if (edge_queue.size() > 0 && chance(700)) begin
      edge_valid = 1'b1;
      edge_msg   = edge_queue.pop_front();
    end
    flush_valid = pending_flush;
    flush_src = pending_flush_src;
    pending_flush = 1'b0;

    // lrx streams
    for (int w = 0; w < WR_STREAMS; w++) begin
      // a gap only follows an accepted beat, so valid may drop
      if (w >= streams_used && stream_cell[w] == null) begin
        rxs_valid[w] = 1'b0;
        continue;
      end
      if (stream_gap[w] > 0) begin
        stream_gap[w]--;
        rxs_valid[w] = 1'b0;
        continue;
      end
      if (stream_cell[w] == null) begin
        if (forced[w].size() > 0) begin
          stream_cell[w] = forced[w].pop_front();
        end else if (pool.size() > 0) begin
          int index;
          index = chance(oldest_per_mille) ? 0 : int'(rnd() % pool.size());
          stream_cell[w] = pool[index];
          pool.delete(index);
        end
        stream_beat[w] = 0;
      end
      rxs_valid[w] = (stream_cell[w] != null);
      if (rxs_valid[w]) begin
        rxs_sop[w]  = (stream_beat[w] == 0);
        rxs_eop[w]  = (stream_beat[w] == stream_cell[w].beats() - 1);
        rxs_hdr[w]  = stream_cell[w].header();
        rxs_data[w] = stream_cell[w].beat(stream_beat[w]);
      end
    end
  endfunction

  // The Verilator model gets a copy of a task at every call, so the cycle work runs in a
  // process of its own and its checks are compiled once, not at each of the many calls.
  bit step_request = 1'b0;

  task automatic step();
    step_request = 1'b1;
    wait (!step_request);
  endtask

  initial begin
    forever begin
      wait (step_request);
      @(negedge clk);
      cycle++;
      sample ();
      @(posedge clk);
      #1;
      drive();
      step_request = 1'b0;
    end
  end

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // ---------------------------------------------------------------------------
  // Scenario set-up and checks
  // ---------------------------------------------------------------------------

  function automatic counts_t zero_counts();
    counts_t counts;
    counts.oow_far = 0;
    counts.oow = 0;
    counts.no_chunk = 0;
    counts.duplicate = 0;
    counts.epoch_drop = 0;
    counts.restart_drop = 0;
    counts.late_drop = 0;
    counts.stale = 0;
    counts.lost = 0;
    counts.cut_short = 0;
    counts.flush_drop = 0;
    counts.owner_idle = 0;
    counts.orphan = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      counts.pkt_out[c]  = 0;
      counts.cell_out[c] = 0;
    end
    return counts;
  endfunction

  function automatic void model_reset();
    want = zero_counts();
    seen = zero_counts();
    traffic_ctx.delete();
    free_pool.delete();
    for (int p = 0; p < ROB_CHUNKS; p++) begin
      free_pool.push_back(p);
      chunk_used[p] = 1'b0;
    end
    used_bytes.delete();
    edge_queue.delete();
    alloc_queue.delete();
    missing.delete();
    pool.delete();
    for (int c = 0; c < NUM_CTX; c++) begin
      active[c] = 1'b0;
      grant_edge[c] = 0;
      held[c] = 0;
      next_seq[c] = 0;
      ctx_epoch[c] = int'(peer_epoch[c>>CLASS_W]);
      voq[c].delete();
      fast_forward[c] = 0;
      in_packet[c] = 1'b0;
      dropping[c] = 1'b0;
      open_packet[c] = null;
      expected[c].delete();
    end
    for (int w = 0; w < WR_STREAMS; w++) begin
      forced[w].delete();
      stream_cell[w] = null;
      stream_beat[w] = 0;
      stream_gap[w]  = 0;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_beats[c] = 0;
      open_tid[c] = -1;
      mon_bytes[c].delete();
    end
    held_valid   = 1'b0;
    insertions   = 0;
    record_cells = 1'b0;
    cell_log.delete();
    measure_top = 1'b0;
    top_arrival.delete();
    top_lower_beats.delete();
    returns_in_packet = 0;
    packets_seen = 0;
    beats_seen = 0;
    first_beat_cycle = 0;
    last_beat_cycle = 0;
    generate_traffic = 1'b0;
    send_per_mille = 300;
    miss_per_mille = 0;
    dup_per_mille = 0;
    return_per_mille = 0;
    junk_per_mille = 0;
    stall_per_mille = 0;
    oldest_per_mille = 600;
    streams_used = WR_STREAMS;
    ready_per_mille = 1000;
    long_stall = 0;
    pending_flush = 1'b0;
    flush_done_seen = 0;
    last_free_pchunk = -1;
    last_free_ctx = -1;
  endfunction

  task automatic dut_reset();
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    rxs_valid = '0;
    rxs_sop = '0;
    rxs_eop = '0;
    rxs_hdr = '0;
    rxs_data = '0;
    alloc_valid = 1'b0;
    alloc = '0;
    edge_valid = 1'b0;
    edge_msg = '0;
    flush_valid = 1'b0;
    flush_src = '0;
    tready = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
  endtask

  function automatic void set_config(int loss_timeout, int idle_timeout);
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.node_id = node_t'(NUM_NODES - 2);
    cfg.loss_timeout = timer_t'(loss_timeout);
    cfg.owner_idle_timeout = timer_t'(idle_timeout);
    for (int c = 0; c < 3; c++) cfg.egress_weight[c] = WEIGHT_W'(c + 1);
    for (int n = 0; n < NUM_NODES; n++) begin
      peer_sync[n]  = (n != UNSYNC_NODE);
      peer_epoch[n] = epoch_t'(n * 7);
    end
  endfunction

  function automatic void add_context(int ctx);
    traffic_ctx.push_back(ctx);
    active[ctx] = 1'b1;
  endfunction

  // What is left when a drain hangs: the model's view and the chunks the design holds
  function automatic void dump_state();
    foreach (traffic_ctx[i]) begin
      int ctx;
      ctx = traffic_ctx[i];
      if (held[ctx] == 0 && expected[ctx].size() == 0) continue;
      $display(
          "  context %0d: next_seq %0d, grant edge %0d, held %0d, packets expected %0d, ready %0d",
          ctx, next_seq[ctx], grant_edge[ctx], held[ctx], expected[ctx].size(), u_dut.ready_q[ctx]);
    end
    for (int p = 0; p < ROB_CHUNKS; p++) begin
      if (!u_dut.ct_valid_q[p]) continue;
      $display("  chunk %0d: context %0d, number %0d, slots %0d %0d %0d %0d, expected %b", p,
               u_dut.ct_ctx_q[p], u_dut.ct_chunk_q[p], u_dut.state_q[4*p], u_dut.state_q[4*p+1],
               u_dut.state_q[4*p+2], u_dut.state_q[4*p+3], u_dut.expect_q[4*p+:4]);
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      $display("  class %0d: owner valid %0d node %0d", c, u_dut.own_valid[c], u_dut.own_node[c]);
    end
  endfunction

  // Give every context evidence past its last sequence number and hand back
  // what is left of its chunks, so every missing cell is lost and every chunk freed
  task automatic drain(int limit);
    int waited;
    generate_traffic = 1'b0;
    waited = 0;
    while (waited < limit) begin
      bit busy;
      busy = (pool.size() > 0) || (edge_queue.size() > 0);
      foreach (traffic_ctx[i]) begin
        if (voq[traffic_ctx[i]].size() > 0 || fast_forward[traffic_ctx[i]] > 0) busy = 1'b1;
      end
      for (int w = 0; w < WR_STREAMS; w++) if (stream_cell[w] != null) busy = 1'b1;
      if (!busy) break;

      // A source reports its sent edge every resync period, so a lost cell at
      // the end of what a source sent is found even while other classes wait
      if (waited % RESYNC_CYCLES == RESYNC_CYCLES - 1) begin
        foreach (traffic_ctx[i]) begin
          rob_edge_t msg;
          msg.ctx  = ctx_t'(traffic_ctx[i]);
          msg.skip = seq_t'(next_seq[traffic_ctx[i]]);
          msg.sent = seq_t'(next_seq[traffic_ctx[i]]);
          edge_queue.push_back(msg);
        end
      end
      step();
      waited++;
    end
    foreach (traffic_ctx[i]) begin
      int ctx;
      ctx = traffic_ctx[i];
      while (next_seq[ctx] != (grant_edge[ctx] * 4) % SEQ_MOD) return_credit(ctx);
      begin
        rob_edge_t msg;
        msg.ctx  = ctx_t'(ctx);
        msg.skip = seq_t'(next_seq[ctx]);
        msg.sent = seq_t'(next_seq[ctx]);
        edge_queue.push_back(msg);
      end
    end
    while (waited < limit) begin
      bit busy;
      busy = (edge_queue.size() > 0) || tvalid;
      foreach (traffic_ctx[i]) begin
        if (held[traffic_ctx[i]] > 0 || expected[traffic_ctx[i]].size() > 0) busy = 1'b1;
      end
      if (!busy) break;
      step();
      waited++;
    end
    if (waited >= limit) begin
      fail("drain did not finish");
      dump_state();
    end
    run(20);
  endtask

  function automatic void check_counts(string name, bit exact_stale);
    int stale_seen;
    $display(
        "%s: packets %0d, lost %0d, orphan %0d, cut %0d, oow %0d, dup %0d, late %0d, epoch %0d, restart %0d, no_chunk %0d, insertions %0d",
        name, packets_seen, seen.lost, seen.orphan, seen.cut_short, seen.oow, seen.duplicate,
        seen.late_drop, seen.epoch_drop, seen.restart_drop, seen.no_chunk, insertions);
    foreach (traffic_ctx[i]) begin
      int ctx;
      ctx = traffic_ctx[i];
      if (expected[ctx].size() != 0) begin
        fail($sformatf("%s: context %0d still expects %0d packets", name, ctx, expected[ctx].size()
             ));
      end
      if (held[ctx] != 0) begin
        fail($sformatf("%s: context %0d still holds %0d chunks", name, ctx, held[ctx]));
      end
    end
    if (free_pool.size() != ROB_CHUNKS)
      fail($sformatf("%s: %0d chunks never freed", name, ROB_CHUNKS - free_pool.size()));
    stale_seen = seen.duplicate + seen.late_drop + seen.oow - want.oow_far;
    if (seen.lost != want.lost)
      fail($sformatf("%s: lost_cell %0d, expected %0d", name, seen.lost, want.lost));
    if (seen.orphan != want.orphan)
      fail($sformatf("%s: orphan_drop %0d, expected %0d", name, seen.orphan, want.orphan));
    if (seen.cut_short != want.cut_short)
      fail($sformatf("%s: cut_short %0d, expected %0d", name, seen.cut_short, want.cut_short));
    if (seen.epoch_drop != want.epoch_drop)
      fail($sformatf("%s: epoch_drop %0d, expected %0d", name, seen.epoch_drop, want.epoch_drop));
    if (seen.restart_drop != want.restart_drop)
      fail($sformatf(
           "%s: restart_drop %0d, expected %0d", name, seen.restart_drop, want.restart_drop));
    if (seen.no_chunk != want.no_chunk)
      fail($sformatf("%s: no_chunk %0d, expected %0d", name, seen.no_chunk, want.no_chunk));
    if (seen.oow < want.oow_far)
      fail($sformatf("%s: out_of_window %0d, expected at least %0d", name, seen.oow, want.oow_far));
    if (stale_seen != want.stale)
      fail($sformatf("%s: stale copies dropped %0d, expected %0d", name, stale_seen, want.stale));
    if (exact_stale && seen.late_drop != want.late_drop)
      fail($sformatf("%s: late_drop %0d, expected %0d", name, seen.late_drop, want.late_drop));
    if (seen.flush_drop != want.flush_drop)
      fail($sformatf("%s: flush_drop %0d, expected %0d", name, seen.flush_drop, want.flush_drop));
    if (seen.owner_idle != want.owner_idle)
      fail($sformatf("%s: owner_idle %0d, expected %0d", name, seen.owner_idle, want.owner_idle));
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (seen.pkt_out[c] != want.pkt_out[c] || seen.cell_out[c] != want.cell_out[c]) begin
        fail($sformatf(
             "%s: class %0d pkt_out %0d cell_out %0d, expected %0d %0d",
             name,
             c,
             seen.pkt_out[c],
             seen.cell_out[c],
             want.pkt_out[c],
             want.cell_out[c]
             ));
      end
    end
  endfunction

  function automatic tb_cell fixed_cell(int ctx, int seq, int len, bit first, bit last);
    tb_cell item;
    item = new();
    item.ctx = ctx;
    item.seq = seq;
    item.epoch = ctx_epoch[ctx];
    item.first = first;
    item.last = last;
    item.len = len;
    item.data = new[len];
    foreach (item.data[b]) item.data[b] = 8'(rnd());
    return item;
  endfunction

  // A cell the source has sent: it will arrive, so it counts in its chunk
  function automatic void sent_cell(tb_cell item, int stream);
    used_bytes[item.ctx*CHUNK_MOD+item.seq/4] += item.len;
    if (stream < 0) begin
      pool.push_back(item);
    end else begin
      forced[stream].push_back(item);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Scenario 1: the loss timeout fires around the arrival of the missing cell
  // ---------------------------------------------------------------------------

  // Cells 0, 2 and 3 of a four-cell packet arrive and cell 1 comes at a chosen
  // cycle. offset < 0 is before the sweep marks the slot, so the packet is
  // whole; from offset 0 (the same cycle) on the cell is dropped and the packet
  // is cut after cell 0.
  task automatic race_run(int offset, output longint loss_at);
    int ctx;
    tb_cell cells[4];
    longint base;
    ctx = int'(voq_of(node_t'(9), 2'd2));
    set_config(300, (1 << TIMER_W) - 1);
    dut_reset();
    base = cycle;
    add_context(ctx);
    // The sweep visits chunks in turn, so every run must use the same chunk
    alloc_queue.push_back(take_chunk(ctx, 3));
    for (int i = 0; i < 4; i++) cells[i] = fixed_cell(ctx, i, (i == 3) ? 100 : 256, i == 0, i == 3);
    next_seq[ctx] = 4;
    run(5);
    sent_cell(cells[0], 0);
    sent_cell(cells[2], 0);
    sent_cell(cells[3], 0);
    walk_cell(cells[0]);
    if (offset == 1000) begin
      lost_cycle = 0;
      while (lost_cycle == 0 && cycle - base < 5000) step();
      loss_at = lost_cycle - base;
      want.lost++;
      walk_cut(ctx, 1'b1);
      walk_cell(cells[2]);
      walk_cell(cells[3]);
      missing.push_back(cells[1]);
    end else begin
      while (cycle - base < race_loss_at - 4 + longint'(offset)) step();
      if (offset < 0) begin
        sent_cell(cells[1], 1);
        walk_cell(cells[1]);
        walk_cell(cells[2]);
        walk_cell(cells[3]);
      end else begin
        forced[1].push_back(cells[1]);
        want.lost++;
        want.stale++;
        want.late_drop += (offset == 0);
        walk_cut(ctx, 1'b1);
        walk_cell(cells[2]);
        walk_cell(cells[3]);
      end
      loss_at = 0;
    end
    drain(20000);
    check_counts($sformatf("race offset %0d", offset), offset <= 0);
  endtask

  task automatic scenario_race();
    longint unused;
    race_run(1000, race_loss_at);
    $display("race: loss marked at cycle %0d", race_loss_at);
    hit_late_same = 0;
    for (int offset = -4; offset <= 4; offset++) race_run(offset, unused);
    if (hit_late_same != 1)
      fail($sformatf(
           "race: loss met its cell in the same cycle %0d times, expected once", hit_late_same));
  endtask

  // ---------------------------------------------------------------------------
  // Scenario 2: random traffic from many contexts over both streams
  // ---------------------------------------------------------------------------

  task automatic scenario_random(int cycles, int wrap_chunks);
    int nodes[$];
    set_config(1000, (1 << TIMER_W) - 1);
    dut_reset();
    nodes = '{1, 3, 7, 12};
    for (int i = 0; i < TRAFFIC_NODES; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++)
      add_context(int'(voq_of(node_t'(nodes[i]), class_t'(c))));
    end

    // Two contexts start just below the sequence wrap
    fast_forward[voq_of(node_t'(3), 2'd0)] = wrap_chunks;
    fast_forward[voq_of(node_t'(7), 2'd3)] = wrap_chunks;
    while (fast_forward[voq_of(
        node_t'(3), 2'd0
    )] > 0 || fast_forward[voq_of(
        node_t'(7), 2'd3
    )] > 0 || edge_queue.size() > 0) begin
      step();
    end
    generate_traffic = 1'b1;
    send_per_mille = 300;
    miss_per_mille = 10;
    dup_per_mille = 10;
    return_per_mille = 40;
    junk_per_mille = 10;
    stall_per_mille = 100;
    ready_per_mille = 850;
    run(cycles / 2);
    long_stall = 3000;
    run(cycles / 2);
    drain(200000);

    // Late copies of every lost cell
    foreach (missing[i]) begin
      pool.push_back(missing[i]);
      want.stale++;
    end
    missing.delete();
    drain(20000);
    if (wrap_chunks > CHUNK_MOD - 100 && next_seq[voq_of(
            node_t'(3), 2'd0
        )] >= 4 * wrap_chunks) begin
      fail("wrap context did not wrap");
    end
    if (insertions == 0) fail("no class 3 packet was inserted into a lower-class packet");
    if (returns_in_packet == 0) fail("no sequence numbers were returned inside a packet");

    // Window edges, now that every context rests at a known expected number
    foreach (traffic_ctx[i]) begin
      int ctx;
      tb_cell probe;
      ctx = traffic_ctx[i];
      for (int k = 0; k < 3; k++) begin
        probe = fixed_cell(ctx, 0, 20, 1'b1, 1'b1);
        probe.seq = (next_seq[ctx] + SEQ_MOD + ((k == 0) ? 1023 : (k == 1) ? 1024 : -1)) % SEQ_MOD;
        pool.push_back(probe);
      end
      want.no_chunk++;
      want.oow_far += 2;
    end
    drain(2000);
    check_counts("random", 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Scenario 3: owner idle timeout and a restart flush in mid-packet
  // ---------------------------------------------------------------------------

  task automatic scenario_flush_idle();
    int idle_ctx;
    int flush_ctx;
    int other_ctx;
    tb_cell cells[$];
    set_config(4000, 400);
    dut_reset();

    // Owner idle: two cells of three, a long pause, then the rest and a new packet
    idle_ctx = int'(voq_of(node_t'(2), 2'd1));
    add_context(idle_ctx);
    voq[idle_ctx].push_back(fixed_cell(idle_ctx, 0, 256, 1'b1, 1'b0));
    voq[idle_ctx].push_back(fixed_cell(idle_ctx, 0, 256, 1'b0, 1'b0));
    run(150);
    want.owner_idle++;
    walk_cut(idle_ctx, 1'b1);
    run(1050);
    if (seen.owner_idle != 1) fail("owner idle timeout did not fire");
    voq[idle_ctx].push_back(fixed_cell(idle_ctx, 0, 40, 1'b0, 1'b1));
    voq[idle_ctx].push_back(fixed_cell(idle_ctx, 0, 300 - 256, 1'b1, 1'b1));
    run(300);

    // Flush: one finished packet in class 0, a class 2 packet open with a gap
    flush_ctx = int'(voq_of(node_t'(FLUSH_NODE), 2'd2));
    other_ctx = int'(voq_of(node_t'(FLUSH_NODE), 2'd0));
    add_context(flush_ctx);
    add_context(other_ctx);
    alloc_queue.push_back(take_chunk(other_ctx));
    alloc_queue.push_back(take_chunk(flush_ctx));
    alloc_queue.push_back(take_chunk(flush_ctx));
    next_seq[other_ctx] = 2;
    next_seq[flush_ctx] = 5;
    run(4);
    cells.push_back(fixed_cell(other_ctx, 0, 256, 1'b1, 1'b0));
    cells.push_back(fixed_cell(other_ctx, 1, 77, 1'b0, 1'b1));
    cells.push_back(fixed_cell(flush_ctx, 0, 256, 1'b1, 1'b0));
    cells.push_back(fixed_cell(flush_ctx, 1, 256, 1'b0, 1'b0));
    cells.push_back(fixed_cell(flush_ctx, 3, 256, 1'b0, 1'b0));
    cells.push_back(fixed_cell(flush_ctx, 4, 256, 1'b0, 1'b0));
    foreach (cells[i]) sent_cell(cells[i], -1);
    for (int i = 0; i < 4; i++) walk_cell(cells[i]);
    run(200);
    peer_sync[FLUSH_NODE] = 1'b0;
    pending_flush = 1'b1;
    pending_flush_src = node_t'(FLUSH_NODE);
    walk_cut(flush_ctx, 1'b0);
    want.flush_drop += 2;
    while (flush_done_seen == 0 && cycle < 1_000_000) step();
    run(2);
    if (flush_done_seen != 1) fail("flush_done not seen once");
    if (held[flush_ctx] != 0 || held[other_ctx] != 0) fail("flush left chunks allocated");

    // Restart with the next epoch: stale cells are dropped, new ones delivered
    peer_epoch[FLUSH_NODE] = peer_epoch[FLUSH_NODE] + 2'd1;
    peer_sync[FLUSH_NODE]  = 1'b1;
    begin
      tb_cell stale;
      stale = fixed_cell(flush_ctx, 0, 30, 1'b1, 1'b1);
      pool.push_back(stale);
      want.epoch_drop++;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int ctx;
      ctx = int'(voq_of(node_t'(FLUSH_NODE), class_t'(c)));
      next_seq[ctx] = 0;
      grant_edge[ctx] = 0;
      ctx_epoch[ctx] = int'(peer_epoch[FLUSH_NODE]);
      dropping[ctx] = 1'b0;
    end
    run(20);
    voq[flush_ctx].push_back(fixed_cell(flush_ctx, 0, 256, 1'b1, 1'b0));
    voq[flush_ctx].push_back(fixed_cell(flush_ctx, 0, 9, 1'b0, 1'b1));
    drain(20000);
    check_counts("flush and idle", 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Scenario 4: class 3 ahead of a full egress queue, weights between 0 to 2
  // ---------------------------------------------------------------------------

  // Egress is held while classes 0 to 2 fill their chunks with full cells, then
  // class 3 arrives. Four lower-class cells are already committed and the first
  // has started into the output FIFO, so only that one goes ahead: cells 1 to 4
  // must be class 3, and the three lower cells committed before them follow.
  // After that the classes take turns of 1, 2 and 3 cells.
  task automatic scenario_priority();
    int lower_cells;
    int remaining[NUM_CLASSES];
    int run_class;
    int run_length;
    int runs;
    set_config(20000, (1 << TIMER_W) - 1);
    dut_reset();
    lower_cells = 4 * MAX_HOLD;
    long_stall  = 1_000_000;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int ctx;
      int cells;
      ctx = int'(voq_of(node_t'((c == 3) ? 10 : 4), class_t'(c)));
      add_context(ctx);
      cells = (c == 3) ? 4 : lower_cells;
      remaining[c] = cells;
      for (int i = 0; i < cells; i++) begin
        voq[ctx].push_back(fixed_cell(ctx, 0, 256, (i % 4) == 0, (i % 4) == 3));
      end
      if (c == 2) begin
        run(800);
        if (u_dut.u_out.low_count_q != 3'd4) begin
          fail("priority: lower egress queue not full before class 3 arrives");
        end
      end else if (c == 3) begin
        run(300);
      end
    end
    record_cells = 1'b1;
    long_stall   = 0;
    drain(20000);
    check_counts("priority", 1'b1);
    if (cell_log.size() != 3 * lower_cells + 4) begin
      fail($sformatf("priority: %0d cells seen, expected %0d", cell_log.size(), 3 * lower_cells + 4
           ));
      return;
    end
    for (int i = 0; i < 8; i++) begin
      if ((i >= 1 && i <= 4) != (cell_log[i] == 3))
        fail($sformatf("priority: cell %0d is class %0d", i, cell_log[i]));
    end
    for (int i = 0; i < 8; i++) remaining[cell_log[i]]--;
    run_class = -1;
    run_length = 0;
    runs = 0;
    for (int i = 8; i <= cell_log.size(); i++) begin
      if (i == cell_log.size() || cell_log[i] != run_class) begin
        if (runs > 1 && remaining[0] > 0 && remaining[1] > 0 && remaining[2] > 0
            && run_length != run_class + 1) begin
          fail($sformatf(
               "priority: class %0d took %0d cells in a turn, weight %0d",
               run_class,
               run_length,
               run_class + 1
               ));
        end
        if (i == cell_log.size()) break;
        run_class  = cell_log[i];
        run_length = 0;
        runs++;
      end
      run_length++;
      remaining[run_class]--;
    end
    if (runs < 4) fail("priority: too few turns between classes");
  endtask

  // ---------------------------------------------------------------------------
  // Scenario 5: one context streaming full cells in order at full rate
  // ---------------------------------------------------------------------------

  // Each cell completes while the one before it is being committed, and the
  // egress port must stay busy. With one stream, the stream alone has to start
  // each cell in the cycle after the last beat of the one before.
  task automatic scenario_stream(string name, int len, int cells, int per_packet, int streams);
    int  ctx;
    int  beats;
    real busy;
    set_config(20000, (1 << TIMER_W) - 1);
    dut_reset();
    ctx = int'(voq_of(node_t'(11), 2'd0));
    add_context(ctx);
    send_per_mille   = 1000;
    oldest_per_mille = 1000;
    streams_used     = streams;
    for (int i = 0; i < cells; i++) begin
      voq[ctx].push_back(fixed_cell(
                         ctx, 0, len, (i % per_packet) == 0, (i % per_packet) == per_packet - 1));
    end
    drain(20000);
    check_counts(name, 1'b1);
    beats = cells * ((len + BEAT_BYTES - 1) / BEAT_BYTES);
    busy  = real'(beats_seen) / real'(last_beat_cycle - first_beat_cycle + 1);
    $display("%s: %0d beats in %0d cycles, egress busy %0.1f%%", name, beats_seen,
             last_beat_cycle - first_beat_cycle + 1, 100.0 * busy);
    if (beats_seen != beats) fail($sformatf("%s: beats missing", name));

    // A write that loses its macro to the egress read costs a lone stream a cycle it
    // cannot make up. Four-beat cells of the small build meet the reader that way
    // now and then, so there only two streams are held to the egress rate.
    if ((streams == WR_STREAMS || BEATS_PER_CELL <= 8) && busy < 0.97) begin
      fail($sformatf("%s: egress busy below 97%%", name));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenario 5b: class 3 commands into a full-rate class 0 stream
  // ---------------------------------------------------------------------------

  // One command on an idle port gives the delay from its last arriving beat
  // to its first egress beat. Each later command may then wait for at most
  // BEATS_PER_CELL + 3 beats of the stream, counted from that delay on.
  task automatic scenario_top_wait();
    int lower_ctx;
    int top_ctx;
    set_config(20000, (1 << TIMER_W) - 1);
    dut_reset();
    lower_ctx = int'(voq_of(node_t'(6), 2'd0));
    top_ctx   = int'(voq_of(node_t'(9), 2'd3));
    add_context(lower_ctx);
    add_context(top_ctx);
    send_per_mille = 1000;
    oldest_per_mille = 1000;
    measure_top = 1'b1;
    top_idle_delay = -1;
    top_worst = 0;
    top_measured = 0;
    top_arrival.delete();
    top_lower_beats.delete();
    voq[top_ctx].push_back(fixed_cell(top_ctx, 0, 200, 1'b1, 1'b1));
    run(200);
    if (top_idle_delay < 0) fail("class 3 wait: the idle command did not leave");
    for (int i = 0; i < 240; i++) begin
      voq[lower_ctx].push_back(fixed_cell(lower_ctx, 0, 256, (i % 4) == 0, (i % 4) == 3));
    end
    run(100);
    for (int i = 0; i < 40; i++) begin
      voq[top_ctx].push_back(fixed_cell(top_ctx, 0, 200, 1'b1, 1'b1));
      run(int'(rnd_range(20, 60)));
    end
    drain(20000);
    measure_top = 1'b0;
    check_counts("class 3 wait", 1'b1);
    $display("class 3 wait: idle delay %0d cycles, %0d commands, at most %0d lower beats after due",
             top_idle_delay, top_measured, top_worst);
    if (top_measured < 30) fail("class 3 wait: too few commands met the stream");
  endtask

  // ---------------------------------------------------------------------------
  // Scenario 6: reset in mid-traffic, then work in the first cycle after it
  // ---------------------------------------------------------------------------

  // The first header comes with the allocation of its own chunk, so it misses
  // the chunk table and is dropped; the same cell sent again is delivered.
  task automatic scenario_reset();
    int ctx;
    tb_cell early;
    set_config(1000, (1 << TIMER_W) - 1);
    dut_reset();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      add_context(int'(voq_of(node_t'(1), class_t'(c))));
      add_context(int'(voq_of(node_t'(3), class_t'(c))));
    end
    generate_traffic = 1'b1;
    stall_per_mille  = 100;
    ready_per_mille  = 700;
    run(3000);
    if (packets_seen == 0) fail("reset: no traffic before the reset");

    dut_reset();
    ctx = int'(voq_of(node_t'(3), 2'd1));
    add_context(ctx);
    early = fixed_cell(ctx, 0, 20, 1'b1, 1'b1);
    alloc_valid = 1'b1;
    alloc = take_chunk(ctx);
    stream_cell[0] = early;
    stream_beat[0] = 0;
    rxs_valid[0] = 1'b1;
    rxs_sop[0] = 1'b1;
    rxs_eop[0] = (early.beats() == 1);
    rxs_hdr[0] = early.header();
    rxs_data[0] = early.beat(0);
    tready = 1'b1;
    want.no_chunk++;
    run(20);
    sent_cell(early.copy(), -1);
    walk_cell(early);
    next_seq[ctx] = 1;
    drain(20000);
    check_counts("reset", 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Scenario 7: pipeline hazards, each swept over a few cycles of skew
  // ---------------------------------------------------------------------------

  // Single-cell packets of one context alternate between the two streams, the
  // second stream skewed by a few cycles, so cells complete while the commit
  // stage releases the context's head cell and moves its expected slot, also
  // across a chunk boundary.
  task automatic hazard_streams(int skew, int beats);
    int ctx;
    set_config(20000, (1 << TIMER_W) - 1);
    dut_reset();
    ctx = int'(voq_of(node_t'(4), 2'd1));
    add_context(ctx);
    for (int k = 0; k < 3; k++) alloc_queue.push_back(take_chunk(ctx));
    next_seq[ctx] = 12;
    run(4);
    for (int i = 0; i < 12; i++) begin
      tb_cell item;
      item = fixed_cell(ctx, i, (beats - 1) * BB + 1 + (i % BB), 1'b1, 1'b1);
      walk_cell(item);
      sent_cell(item, i % 2);
    end
    stream_gap[1] = skew;
    drain(20000);
    check_counts($sformatf("streams skew %0d beats %0d", skew, beats), 1'b1);
  endtask

  // One chunk serves a context: each free is granted back to the same context
  // in the next cycle, so the expected slot comes back on a chunk the sweep and
  // the header check saw freed one cycle before.
  task automatic hazard_realloc(int packets);
    int ctx;
    int spare[$];
    set_config(20000, (1 << TIMER_W) - 1);
    dut_reset();
    ctx = int'(voq_of(node_t'(2), 2'd0));
    add_context(ctx);
    while (free_pool.size() > 1) spare.push_back(free_pool.pop_back());
    send_per_mille = 1000;
    for (int i = 0; i < packets; i++) begin
      voq[ctx].push_back(fixed_cell(ctx, 0, 256, 1'b1, 1'b0));
      voq[ctx].push_back(fixed_cell(ctx, 0, 1 + (i * 37) % 256, 1'b0, 1'b1));
    end
    drain(40000);
    foreach (spare[i]) free_pool.push_back(spare[i]);
    check_counts("realloc", 1'b1);
  endtask

  // The next chunk of a context is granted at a chosen skew around the commit
  // of the last cell of its head chunk.
  task automatic hazard_next_grant(int skew);
    int ctx;
    tb_cell cells[8];
    set_config(20000, (1 << TIMER_W) - 1);
    dut_reset();
    ctx = int'(voq_of(node_t'(8), 2'd3));
    add_context(ctx);
    alloc_queue.push_back(take_chunk(ctx));
    next_seq[ctx] = 8;
    for (int i = 0; i < 8; i++) begin
      cells[i] = fixed_cell(ctx, i, 40, 1'b1, 1'b1);
      walk_cell(cells[i]);
    end
    run(4);
    for (int i = 0; i < 4; i++) sent_cell(cells[i], 0);
    run(skew);
    alloc_queue.push_back(take_chunk(ctx));
    run(3);
    for (int i = 4; i < 8; i++) sent_cell(cells[i], 1);
    drain(20000);
    check_counts($sformatf("next grant skew %0d", skew), 1'b1);
  endtask

  // A VOQ_STATE returns the rest of the head chunk at a chosen skew around the
  // commit of the cell before it; the packet goes on in the next chunk.
  task automatic hazard_edge(int skew);
    int ctx;
    tb_cell cells[4];
    rob_edge_t msg;
    set_config(20000, (1 << TIMER_W) - 1);
    dut_reset();
    ctx = int'(voq_of(node_t'(3), 2'd2));
    add_context(ctx);
    alloc_queue.push_back(take_chunk(ctx));
    alloc_queue.push_back(take_chunk(ctx));
    cells[0] = fixed_cell(ctx, 0, 256, 1'b1, 1'b0);
    cells[1] = fixed_cell(ctx, 1, 256, 1'b0, 1'b0);
    cells[2] = fixed_cell(ctx, 4, 256, 1'b0, 1'b0);
    cells[3] = fixed_cell(ctx, 5, 60, 1'b0, 1'b1);
    foreach (cells[i]) walk_cell(cells[i]);
    next_seq[ctx] = 6;
    run(4);
    sent_cell(cells[0], 0);
    sent_cell(cells[1], 1);
    run(skew);
    msg.ctx = ctx_t'(ctx);
    msg.skip = seq_t'(2);
    msg.sent = seq_t'(4);
    edge_valid = 1'b1;
    edge_msg = msg;
    step();
    sent_cell(cells[2], 0);
    sent_cell(cells[3], 0);
    drain(20000);
    check_counts($sformatf("edge skew %0d", skew), 1'b1);
  endtask

  // A restart flush of a source whose packet is open, with a later cell of the
  // packet arriving at a chosen skew around the request. That cell is either
  // taken and then discarded by the flush, or dropped as arriving during the
  // restart; the egress packet is cut either way.
  task automatic hazard_flush(int skew, inout int taken, inout int refused);
    int ctx;
    int key;
    int restart_before;
    tb_cell cells[3];
    set_config(20000, (1 << TIMER_W) - 1);
    dut_reset();
    ctx = int'(voq_of(node_t'(FLUSH_NODE), 2'd2));
    add_context(ctx);
    alloc_queue.push_back(take_chunk(ctx));
    next_seq[ctx] = 4;
    cells[0] = fixed_cell(ctx, 0, 256, 1'b1, 1'b0);
    cells[1] = fixed_cell(ctx, 1, 256, 1'b0, 1'b0);
    cells[2] = fixed_cell(ctx, 3, 256, 1'b0, 1'b0);
    walk_cell(cells[0]);
    walk_cell(cells[1]);
    run(4);
    sent_cell(cells[0], 0);
    sent_cell(cells[1], 0);
    run(80);
    if (skew < 0) begin
      sent_cell(cells[2], 1);
      run(-skew);
    end
    pending_flush = 1'b1;
    pending_flush_src = node_t'(FLUSH_NODE);
    walk_cut(ctx, 1'b0);
    if (skew >= 0) begin
      run(skew);
      sent_cell(cells[2], 1);
    end
    key = ctx * CHUNK_MOD;
    restart_before = seen.restart_drop;
    while (flush_done_seen == 0 && cycle < 100_000_000) begin
      step();
      if (seen.restart_drop != restart_before && want.restart_drop == 0) begin
        want.restart_drop++;
        used_bytes[key] -= cells[2].len;
      end
    end
    if (flush_done_seen != 1) fail("flush: flush_done not seen once");
    if (want.restart_drop == 0) begin
      want.flush_drop++;
      taken++;
    end else begin
      refused++;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      grant_edge[voq_of(node_t'(FLUSH_NODE), class_t'(c))] = 0;
      next_seq[voq_of(node_t'(FLUSH_NODE), class_t'(c))]   = 0;
    end
    drain(2000);
    check_counts($sformatf("flush skew %0d", skew), 1'b1);
  endtask

  // Two waits in one chunk: the first ends well inside the loss timeout, and
  // the second starts long after, so a stamp left from the first must not
  // count for the second.
  task automatic hazard_two_waits();
    int ctx;
    tb_cell cells[4];
    set_config(600, (1 << TIMER_W) - 1);
    dut_reset();
    ctx = int'(voq_of(node_t'(9), 2'd0));
    add_context(ctx);
    alloc_queue.push_back(take_chunk(ctx));
    next_seq[ctx] = 4;
    for (int i = 0; i < 4; i++) begin
      cells[i] = fixed_cell(ctx, i, 256, i == 0, i == 3);
      walk_cell(cells[i]);
    end
    run(4);
    sent_cell(cells[1], 0);
    run(300);
    sent_cell(cells[0], 1);
    run(1200);
    sent_cell(cells[3], 0);
    run(400);
    sent_cell(cells[2], 1);
    drain(20000);
    check_counts("two waits", 1'b1);
  endtask

  // Single-cell packets of two beats from four sources of one class, held at
  // the egress until they have all arrived; the class then takes a decision
  // every other cycle, which fills the egress port.
  task automatic hazard_short_cells();
    int  contexts[4];
    real busy;
    set_config(20000, (1 << TIMER_W) - 1);
    dut_reset();
    contexts = '{
        int'(voq_of(node_t'(1), 2'd1)),
        int'(voq_of(node_t'(3), 2'd1)),
        int'(voq_of(node_t'(7), 2'd1)),
        int'(voq_of(node_t'(12), 2'd1))
    };
    foreach (contexts[i]) begin
      add_context(contexts[i]);
      for (int k = 0; k < 4 * MAX_HOLD; k++) begin
        voq[contexts[i]].push_back(fixed_cell(contexts[i], 0, 2 * BB, 1'b1, 1'b1));
      end
    end
    send_per_mille = 1000;
    long_stall = 800;
    drain(20000);
    check_counts("short cells", 1'b1);
    busy = real'(beats_seen) / real'(last_beat_cycle - first_beat_cycle + 1);
    $display("short cells: %0d beats in %0d cycles, egress busy %0.1f%%", beats_seen,
             last_beat_cycle - first_beat_cycle + 1, 100.0 * busy);
    if (beats_seen != 2 * 4 * 4 * MAX_HOLD) fail("short cells: beats missing");
    if (busy < 0.97) fail("short cells: egress busy below 97%");
  endtask

  task automatic scenario_hazards();
    int taken;
    int refused;
    hit_streams_writing = 0;
    hit_complete_next = 0;
    hit_next_granted = 0;
    hit_realloc = 0;
    hit_edge_release = 0;
    for (int skew = 0; skew < 8; skew++) begin
      hazard_streams(skew, 1);
      hazard_streams(skew, 2);
    end
    hazard_realloc(12);
    hazard_two_waits();
    hazard_short_cells();
    for (int skew = 0; skew < 40; skew++) hazard_next_grant(skew);
    for (int skew = 0; skew < 24; skew++) hazard_edge(skew);
    taken   = 0;
    refused = 0;
    for (int skew = -4; skew <= 4; skew++) hazard_flush(skew, taken, refused);
    $display(
        "hazards: streams writing %0d, completion into the next slot %0d, next chunk granted at commit %0d, free then grant %0d, return at commit %0d, flush race taken %0d refused %0d",
        hit_streams_writing, hit_complete_next, hit_next_granted, hit_realloc, hit_edge_release,
        taken, refused);
    if (hit_streams_writing == 0)
      fail("hazards: both streams never wrote the context under release");
    if (hit_complete_next == 0)
      fail("hazards: no cell completed into the slot the commit moved to");
    if (hit_next_granted == 0) fail("hazards: no chunk was granted in the cycle of the commit");
    if (hit_realloc == 0) fail("hazards: no chunk was granted again in the cycle after its free");
    if (hit_edge_release == 0) fail("hazards: no return met a commit of its context");
    if (taken == 0 || refused == 0) fail("hazards: the flush race did not span both outcomes");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    int cycles;
    int wrap_chunks;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    if (!$value$plusargs("wrap=%d", wrap_chunks)) wrap_chunks = CHUNK_MOD - 12;
    rng_state = 32'h9E37_79B9 ^ seed;
    if (rng_state == 0) rng_state = 1;
    errors = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    set_config(1000, 1000);
    model_reset();
    $display("tb_lfa_rob: seed %0d, %0d cycles, %0d beat bytes", seed, cycles, BB);
    scenario_race();
    scenario_flush_idle();
    scenario_priority();
    scenario_stream("stream", 256, 240, 4, WR_STREAMS);
    scenario_stream("stream 64", 64, 600, 1, WR_STREAMS);
    scenario_stream("stream 64 one", 64, 600, 1, 1);
    scenario_stream("stream 65 one", 65, 600, 1, 1);
    scenario_top_wait();
    scenario_reset();
    scenario_hazards();
    scenario_random(cycles, wrap_chunks);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "tb_lfa_rob failed");
    end
  end

  initial begin
    #2_000_000_000;
    $display("TEST FAILED (timeout)");
    $fatal(1, "timeout");
  end

endmodule
