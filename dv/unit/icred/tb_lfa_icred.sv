// Unit testbench for lfa_icred

`timescale 1ns / 1ps

module tb_lfa_icred;
  import lfa_pkg::*;

  // Latencies of the design that the checks allow for, in cycles
  localparam int CUT_WINDOW = 2;
  localparam int SETTLE = 4;
  localparam int HIST = 8;
  localparam int REPORT_LAG = 1;
  localparam int LIVE_LIMIT = 800;
  localparam int STALL_LIMIT = 1000;
  localparam int FLUSH_LIMIT = 200;
  localparam int VOQS = NUM_VOQ;

  typedef struct {
    int         id;
    voq_t       voq;
    cell_desc_t desc;
    longint     enq_t;
    longint     deq_t;
    bit         numbered;
    int         gen;
  } cell_t;

  typedef struct {
    longint     due;
    grant_msg_t msg;
  } pending_grant_t;

  longint cyc;
  logic clk;
  logic rst_n;
  int seed;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic seq_t round_up(seq_t seq);
    return (seq[1:0] == 2'd0) ? seq : {seq[SEQ_W-1:2] + chunk_no_t'(1), 2'b00};
  endfunction

  function automatic chunk_no_t chunk_up(seq_t seq);
    seq_t rounded;
    rounded = round_up(seq);
    return rounded[SEQ_W-1:2];
  endfunction

  function automatic void dump_voq(int v);
    $display("dut: avail %0d cred %0d drop %0d open %0d vs_pend %0d sync %0d", u_dut.avail[v],
             u_dut.cred[v], u_dut.drop_q[v], u_dut.u_vs.u_flags.open_q[v], u_dut.u_vs.vs_pend_q[v],
             u_dut.sync_q[voq_node(voq_t'(v))]);
    $display("dest: G %0d demand %0d expected %0d running %0d cap %0d", dest.gedge[v],
             dest.demand[v], dest.expected[v], dest.running[voq_node(voq_t'(v))],
             dest.cap[voq_node(voq_t'(v))]);
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of the source side, written from the unit interfaces
  // ---------------------------------------------------------------------------

  class icred_ref;
    cfg_t cfg;
    longint holdoff_end;
    longint off_t;

    // per destination
    bit enabled[NUM_NODES];
    longint enable_t[NUM_NODES];
    longint disable_t[NUM_NODES];
    bit sync[NUM_NODES];
    longint sync_t[NUM_NODES];
    epoch_t epoch[NUM_NODES];
    longint cut_t[NUM_NODES];
    epoch_t old_epoch[NUM_NODES];
    epoch_t pre_adopt_epoch[NUM_NODES];
    longint adopt_t[NUM_NODES];
    bit adopted[NUM_NODES];
    bit return3[NUM_NODES];
    longint restart_vs_t[NUM_NODES];
    longint restart_base_t[NUM_NODES];
    int restart_vs_count;
    int restart_vs_n[NUM_NODES];
    int sync_mismatch[NUM_NODES];
    int gen[NUM_NODES];

    // per VOQ
    seq_t seq[NUM_VOQ];
    bit open[NUM_VOQ];
    seq_t old_seq[NUM_VOQ];
    bit old_open[NUM_VOQ];
    chunk_no_t gedge[NUM_VOQ];
    longint gedge_t[NUM_VOQ];
    longint last_chunk_t[NUM_VOQ];
    seq_t last_chunk_seq[NUM_VOQ];
    cell_t waiting[NUM_VOQ][$];
    cell_t flight[NUM_VOQ][$];
    longint empty_t[NUM_VOQ];
    longint empty_span[NUM_VOQ];
    longint wait_empty_t[NUM_VOQ];
    longint last_out_t[NUM_VOQ];
    longint drop_deq_t[NUM_VOQ];
    bit deq_open[NUM_VOQ];
    seq_t reported[NUM_VOQ];
    longint lag_chunk_t[NUM_VOQ];
    longint lag_empty_t[NUM_VOQ];
    bit ret_pend[NUM_VOQ];
    seq_t ret_old[NUM_VOQ];
    seq_t last_skip[NUM_VOQ];
    seq_t last_ret[NUM_VOQ];
    int ret_repeats;
    seq_t hist_sent[NUM_VOQ][HIST];
    seq_t hist_numbered[NUM_VOQ][HIST];
    bit jump_pend[NUM_VOQ];
    seq_t jump_at[NUM_VOQ];
    seq_t jump_to[NUM_VOQ];
    seq_t hist_demand[NUM_VOQ][HIST];
    seq_t hist_demand_alt[NUM_VOQ][HIST];

    // results
    longint cell_bytes[NUM_CLASSES];
    int cells_sent;
    int cells_dropped;
    int returns_seen;
    int returns3_seen;
    int restarts_cut;
    int adopts;
    int vs_count;
    int acks_ignored_sync;
    int acks_ignored_own;
    bit stall_check;
    bit dest_down[NUM_NODES];

    function new();
      cells_sent = 0;
      cells_dropped = 0;
      returns_seen = 0;
      returns3_seen = 0;
      ret_repeats = 0;
      restarts_cut = 0;
      adopts = 0;
      vs_count = 0;
      acks_ignored_sync = 0;
      acks_ignored_own = 0;
      restart_vs_count = 0;
      stall_check = 1'b0;
      off_t = -100;
      holdoff_end = 0;
      for (int c = 0; c < NUM_CLASSES; c++) cell_bytes[c] = 0;
      for (int d = 0; d < NUM_NODES; d++) dest_down[d] = 1'b0;
      reset_all(0);
    endfunction

    function void fail(string msg);
      $fatal(1, "[%0d] %s", cyc, msg);
    endfunction

    function void reset_all(longint t);
      for (int d = 0; d < NUM_NODES; d++) begin
        enabled[d] = 1'b0;
        enable_t[d] = t;
        disable_t[d] = -1000;
        sync[d] = 1'b0;
        sync_t[d] = t;
        epoch[d] = '0;
        cut_t[d] = -1000;
        old_epoch[d] = '0;
        pre_adopt_epoch[d] = '0;
        adopt_t[d] = -1000000;
        adopted[d] = 1'b0;
        return3[d] = 1'b0;
        restart_vs_t[d] = t;
        restart_base_t[d] = t;
        restart_vs_n[d] = 0;
        sync_mismatch[d] = 0;
        gen[d] = 0;
      end
      for (int v = 0; v < NUM_VOQ; v++) begin
        seq[v] = '0;
        open[v] = 1'b0;
        old_seq[v] = '0;
        old_open[v] = 1'b0;
        gedge[v] = '0;
        gedge_t[v] = t;
        last_chunk_t[v] = -1;
        last_chunk_seq[v] = '0;
        waiting[v].delete();
        flight[v].delete();
        empty_t[v] = t;
        empty_span[v] = 0;
        wait_empty_t[v] = t;
        last_out_t[v] = t;
        drop_deq_t[v] = -1000;
        deq_open[v] = 1'b0;
        reported[v] = '0;
        lag_chunk_t[v] = -1;
        lag_empty_t[v] = -1;
        ret_pend[v] = 1'b0;
        ret_old[v] = '0;
        last_skip[v] = '0;
        last_ret[v] = '0;
        jump_pend[v] = 1'b0;
        for (int k = 0; k < HIST; k++) begin
          hist_sent[v][k] = '0;
          hist_numbered[v][k] = '0;
          hist_demand[v][k] = '0;
          hist_demand_alt[v][k] = '0;
        end
      end
    endfunction

    function void arm_stall(longint t);
      stall_check = 1'b1;
      for (int v = 0; v < NUM_VOQ; v++) last_out_t[v] = t;
    endfunction

    function int queued(int v);
      return waiting[v].size() + flight[v].size();
    endfunction

    function seq_t demand(int v);
      return numbered(v) + seq_t'(waiting[v].size());
    endfunction

    // Next number the source will use: cells in flight are numbered at their dequeue
    function seq_t numbered(int v);
      seq_t count;
      count = '0;
      foreach (flight[v][k]) begin
        if (flight[v][k].numbered && (flight[v][k].gen == gen[voq_node(voq_t'(v))])) count++;
      end
      return (jump_pend[v] && (count >= jump_at[v] - seq[v])) ?
          jump_to[v] + count - (jump_at[v] - seq[v]) : seq[v] + count;
    endfunction

    // Numbering towards d is cut: cells committed just before keep the old numbers
    function void cut(int d, longint t);
      cut_t[d] = t;
      gen[d]++;
      old_epoch[d] = epoch[d];
      restart_base_t[d] = t;
      restart_vs_t[d] = t;
      restart_vs_n[d] = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int v = int'(voq_of(node_t'(d), class_t'(c)));
        old_seq[v] = seq[v];
        old_open[v] = open[v];
        seq[v] = '0;
        open[v] = 1'b0;
        deq_open[v] = 1'b0;
        gedge[v] = '0;
        gedge_t[v] = t;
        last_chunk_t[v] = -1;
        reported[v] = '0;
        ret_pend[v] = 1'b0;
        last_skip[v] = '0;
        last_ret[v] = '0;
        jump_pend[v] = 1'b0;
        lag_chunk_t[v] = -1;
        lag_empty_t[v] = -1;
      end
    endfunction

    // Clearing CTRL.enable restarts every enabled peer, and no RESTART goes out until it is set
    function void block_off(longint t);
      off_t = t;
      for (int d = 0; d < NUM_NODES; d++) begin
        if (!enabled[d]) continue;
        if (sync[d]) sync_t[d] = t;
        sync[d] = 1'b0;
        cut(d, t);
        adopt_t[d] = -1000000;
      end
    endfunction

    function void block_on(longint t);
      for (int d = 0; d < NUM_NODES; d++) begin
        restart_base_t[d] = t;
        restart_vs_t[d]   = t;
        restart_vs_n[d]   = 0;
      end
    endfunction

    function void set_peer(int d, bit on, longint t);
      if (on && !enabled[d]) begin
        enabled[d] = 1'b1;
        enable_t[d] = t;
        restart_base_t[d] = t;
        restart_vs_t[d] = t;
        restart_vs_n[d] = 0;
      end else if (!on && enabled[d]) begin
        enabled[d]   = 1'b0;
        disable_t[d] = t;
        if (sync[d]) begin
          sync[d]   = 1'b0;
          sync_t[d] = t;
        end
        cut(d, t);
        adopt_t[d] = -1000000;
      end
    endfunction

    function void on_enq(cell_t item, longint t);
      int v = int'(item.voq);
      if (queued(v) == 0) begin
        empty_span[v] = t - empty_t[v];
        last_out_t[v] = t;
      end
      waiting[v].push_back(item);
    endfunction

    function void on_deq(int v, longint t, output cell_t item);
      if (waiting[v].size() == 0) fail($sformatf("dequeue of empty VOQ %0d", v));
      item = waiting[v].pop_front();
      item.deq_t = t;
      if (waiting[v].size() == 0) wait_empty_t[v] = t;
      // A cell of a packet cut by a restart is dropped, and the design waits for its
      // descriptor before it picks the VOQ again
      item.numbered = item.desc.first || deq_open[v];
      item.gen = gen[voq_node(voq_t'(v))];
      if (!item.numbered) drop_deq_t[v] = t;
      deq_open[v] = !item.desc.last && (item.desc.first || deq_open[v]);
      flight[v].push_back(item);
    endfunction

    function void on_flush(int v, longint t);
      if (enabled[voq_node(voq_t'(v))]) fail($sformatf("flush of enabled VOQ %0d", v));
      waiting[v].delete();
      wait_empty_t[v] = t;
      if (flight[v].size() == 0) empty_t[v] = t;
    endfunction

    function void resolved(int v, longint t);
      last_out_t[v] = t;
      if (queued(v) == 0) empty_t[v] = t;
    endfunction

    function void on_grant(grant_msg_t g, longint t);
      int d = int'(g.peer);
      int v = int'(voq_of(g.peer, g.cls));
      if (!cfg.enable || !enabled[d]) return;
      if (g.restart_ack) begin
        if (t < holdoff_end) return;
        // A synchronised source takes no answer, a restarting one only a new epoch
        if (sync[d]) begin
          if (g.epoch != epoch[d]) acks_ignored_sync++;
          return;
        end
        if (g.epoch == epoch[d]) begin
          acks_ignored_own++;
          return;
        end
        pre_adopt_epoch[d] = epoch[d];
        cut(d, t);
        sync[d] = 1'b1;
        sync_t[d] = t;
        epoch[d] = g.epoch;
        adopt_t[d] = t;
        adopted[d] = 1'b1;
        // The answer's sent edge is the destination's STANDING
        return3[d] = g.sent_edge == '0;
        adopts++;
        gedge[voq_of(g.peer, 2'd3)]   = g.grant_edge;
        gedge_t[voq_of(g.peer, 2'd3)] = t;
        for (int c = 0; c < NUM_CLASSES; c++) last_out_t[voq_of(g.peer, class_t'(c))] = t;
      end else if (g.restart) begin
        // The window is the smaller of our guard time and the destination's
        if ((t - adopt_t[d]) < longint'(guard_window(cfg.guard_time, grant_guard(g)))) return;
        cut(d, t);
        restarts_cut++;
        if (sync[d]) sync_t[d] = t;
        sync[d] = 1'b0;
        adopt_t[d] = -1000000;
      end else if (sync[d] && (g.epoch == epoch[d]) && chunk_lt(gedge[v], g.grant_edge)) begin
        gedge[v]   = g.grant_edge;
        gedge_t[v] = t;
        // the sent edge already waits at the start of the new last chunk
        if ((numbered(
                v
            ) [1:0] == 2'd0) && (chunk_no_t'(numbered(
                v
            ) >> 2) == gedge[v] - 1'b1) && (waiting[v].size() >= 2) && (last_chunk_t[v] < 0)) begin
          last_chunk_t[v]   = t;
          last_chunk_seq[v] = numbered(v);
        end
      end
    endfunction

    function void check_desc(cell_t head, logic [LEN_W-1:0] len_m1, logic first, logic last,
                             logic aborted);
      if ((head.desc.len_m1 != len_m1) || (head.desc.first != first) ||
          (head.desc.last != last) || (head.desc.aborted != aborted)) begin
        fail($sformatf("cell %0d fields changed", head.id));
      end
    endfunction

    function void on_cell(tx_cell_t c, longint t);
      int d = int'(c.dst);
      int v = int'(voq_of(c.dst, c.cls));
      cell_t head;
      if (!cfg.enable && (t > off_t + SETTLE)) fail("cell while disabled");
      if (flight[v].size() == 0) fail($sformatf("cell for VOQ %0d that was never dequeued", v));
      head = flight[v].pop_front();
      if (head.desc.slot != c.slot) begin
        fail($sformatf("VOQ %0d out of order: slot %0d, expected %0d", v, c.slot, head.desc.slot));
      end
      check_desc(head, c.len_m1, c.first, c.last, c.aborted);
      resolved(v, t);
      if (!enabled[d] && (t > disable_t[d] + CUT_WINDOW))
        fail($sformatf("cell to disabled %0d", d));

      // Cells numbered before the cut took effect
      if ((t <= cut_t[d] + CUT_WINDOW) && (c.epoch == old_epoch[d]) && (c.seq == old_seq[v])) begin
        if (c.first == old_open[v]) fail($sformatf("VOQ %0d broken packet before cut", v));
        old_seq[v]  = old_seq[v] + 1'b1;
        old_open[v] = !c.last;
        cells_sent++;
        return;
      end

      if (!sync[d]) fail($sformatf("cell to unsynchronised %0d", d));
      if (jump_pend[v] && (seq[v] == jump_at[v])) begin
        seq[v] = jump_to[v];
        jump_pend[v] = 1'b0;
      end
      if (c.epoch != epoch[d])
        fail($sformatf("VOQ %0d epoch %0d, expected %0d", v, c.epoch, epoch[d]));
      if (c.seq != seq[v]) begin
        // An idle return may have moved the counter before this cell
        if (((c.cls != 2'd3) || return3[d]) && (seq[v][1:0] != 2'd0) && (c.seq == round_up(
                seq[v]
            )) && (empty_span[v] + SETTLE >= longint'(cfg.idle_time))) begin
          ret_pend[v] = 1'b1;
          ret_old[v] = seq[v];
          seq[v] = c.seq;
        end else begin
          fail($sformatf("VOQ %0d seq %0d, expected %0d", v, c.seq, seq[v]));
        end
      end
      if (!chunk_lt(chunk_no_t'(c.seq >> 2), gedge[v])) begin
        fail($sformatf("VOQ %0d seq %0d beyond grant edge %0d", v, c.seq, gedge[v]));
      end
      if (c.first == open[v]) fail($sformatf("VOQ %0d packet broken (first %0d)", v, c.first));
      seq[v]  = seq[v] + 1'b1;
      open[v] = !c.last;
      if (jump_pend[v] && (seq[v] == jump_at[v])) begin
        seq[v] = jump_to[v];
        jump_pend[v] = 1'b0;
      end
      // sent edge entered the last granted chunk with cells behind it
      if ((seq[v][1:0] == 2'd0) && (chunk_no_t'(seq[v] >> 2) == gedge[v] - 1'b1) && (queued(
              v
          ) >= 2) && (t > gedge_t[v] + SETTLE) && (last_chunk_t[v] < 0)) begin
        last_chunk_t[v]   = t;
        last_chunk_seq[v] = seq[v];
      end
      cell_bytes[c.cls] += longint'(c.len_m1) + 1;
      cells_sent++;
    endfunction

    function void on_rel(islot_t slot, class_t cls, longint t);
      int v = -1;
      int d;
      cell_t head;
      bit ok;
      for (int n = 0; n < NUM_NODES; n++) begin
        int u = int'(voq_of(node_t'(n), cls));
        if ((flight[u].size() != 0) && (flight[u][0].desc.slot == slot)) v = u;
      end
      if (v < 0) fail($sformatf("release of slot %0d that is not the next cell of a VOQ", slot));
      d = int'(voq_node(voq_t'(v)));
      head = flight[v].pop_front();
      ok = !enabled[d] || (disable_t[d] >= head.deq_t);
      ok |= (cut_t[d] + CUT_WINDOW >= head.deq_t);
      ok |= !head.desc.first && !open[v];
      if (!ok) fail($sformatf("VOQ %0d cell %0d dropped without cause", v, head.id));
      resolved(v, t);
      cells_dropped++;
    endfunction

    // The sent edge lies between the cells sent and the cells numbered, and the
    // demand belongs to the same cycle
    function bit hist_has(int v, seq_t sent, seq_t demand_edge);
      for (int k = 0; k < HIST; k++) begin
        if (!seq_lt(
                sent, hist_sent[v][k]
            ) && !seq_lt(
                hist_numbered[v][k], sent
            ) && ((hist_demand[v][k] == demand_edge) ||
                  (hist_demand_alt[v][k] == demand_edge))) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void on_vs(vs_msg_t m, longint t);
      int d = int'(m.peer);
      int v = int'(voq_of(m.peer, m.cls));
      vs_count++;
      if (!cfg.enable && (t > off_t + SETTLE)) fail("VOQ_STATE while disabled");
      if (!enabled[d] && (t > disable_t[d] + SETTLE))
        fail($sformatf("VOQ_STATE to disabled %0d", d));
      if (m.restart) begin
        if (t < holdoff_end) fail($sformatf("RESTART to %0d inside the hold-off", d));
        if (sync[d] && (t > sync_t[d] + SETTLE)) fail($sformatf("RESTART to synchronised %0d", d));
        if ((m.sent != '0) || (vs_guard(
                m
            ) != cfg.guard_time) || (m.skip >> (TIMER_W - $bits(
                seq_t
            )) != '0)) begin
          fail($sformatf(
               "RESTART to %0d with sent %0h demand %0h skip %0h", d, m.sent, m.demand, m.skip));
        end
        // The request carries the current epoch, 0 after reset
        if ((m.epoch != epoch[d]) && !((t <= adopt_t[d] + SETTLE) && (m.epoch == pre_adopt_epoch[d])))
          fail($sformatf("RESTART to %0d with epoch %0d, expected %0d", d, m.epoch, epoch[d]));
        // the first repeat may fall on any sweep, later ones are a period apart
        if ((restart_vs_n[d] >= 2) &&
            (t - restart_vs_t[d] < longint'(cfg.resync_period) - 2 * VOQS)) begin
          fail($sformatf("RESTART to %0d repeated after %0d cycles", d, t - restart_vs_t[d]));
        end
        restart_vs_t[d] = t;
        restart_vs_n[d]++;
        restart_vs_count++;
        return;
      end
      if ((t <= cut_t[d] + SETTLE) && (m.epoch == old_epoch[d])) return;
      if (!sync[d]) fail($sformatf("VOQ_STATE to unsynchronised %0d", d));
      if (m.epoch != epoch[d]) fail($sformatf("VOQ_STATE epoch %0d to %0d", m.epoch, d));
      if (m.skip != m.sent) begin
        if ((m.cls == 2'd3) && !return3[d]) fail("credit return on class 3 with standing credit");
        if ((m.sent != round_up(m.skip)) || (m.demand != m.sent) || (m.skip[1:0] == 2'd0)) begin
          fail($sformatf("bad return edges skip %0d sent %0d demand %0d", m.skip, m.sent, m.demand
               ));
        end
        if (ret_pend[v] && (ret_old[v] == m.skip)) begin
          ret_pend[v] = 1'b0;
        end else if ((m.skip == last_skip[v]) && (m.sent == last_ret[v]) && (seq[v] == m.sent) &&
                     (queued(
                v
            ) == 0) && (flight[v].size() == 0) && !jump_pend[v]) begin
          // an unconfirmed return repeated with its range, nothing numbered since
          ret_repeats++;
          reported[v] = m.demand;
          return;
        end else if (!jump_pend[v] && (m.skip == numbered(
                v
            )) && ((queued(
                v
            ) == 0) ? (t - empty_t[v] + SETTLE >= longint'(cfg.idle_time)) :
                ((waiting[v].size() == 0) ? (t - wait_empty_t[v] + SETTLE >= longint'(cfg.idle_time)
                 ) : (empty_span[v] + SETTLE >= longint'(cfg.idle_time))))) begin
          // cells still in flight carry the numbers below the skip start
          if (flight[v].size() == 0) begin
            seq[v] = m.sent;
          end else begin
            jump_pend[v] = 1'b1;
            jump_at[v]   = m.skip;
            jump_to[v]   = m.sent;
          end
        end else begin
          fail($sformatf("VOQ %0d unexpected return skip %0d (seq %0d)", v, m.skip, seq[v]));
        end
        returns_seen++;
        if (m.cls == 2'd3) returns3_seen++;
        last_skip[v] = m.skip;
        last_ret[v]  = m.sent;
        reported[v]  = m.demand;
        return;
      end
      if (!hist_has(v, m.sent, m.demand)) begin
        fail($sformatf(
             "VOQ %0d sent edge %0d demand %0d, model sent %0d to %0d demand %0d",
             v,
             m.sent,
             m.demand,
             seq[v],
             numbered(
                 v
             ),
             demand(
                 v
             )
             ));
      end
      // A report counts every cell handed to ltx before the cycle it was built in
      if ((t - cut_t[d] > HIST) && (t - sync_t[d] > HIST) && seq_lt(
              m.sent, hist_sent[v][(t-REPORT_LAG)%HIST]
          )) begin
        fail($sformatf(
             "VOQ %0d sent edge %0d misses cells sent by %0d (%0d)",
             v,
             m.sent,
             t - REPORT_LAG,
             hist_sent[v][(t-REPORT_LAG)%HIST]
             ));
      end
      if (seq_lt(reported[v], m.demand)) reported[v] = m.demand;
      if (queued(v) == 0) reported[v] = m.demand;
      // The report that follows the step into the last chunk may still show cells
      // numbered but not yet handed to ltx as unsent
      if ((last_chunk_t[v] >= 0) && (t > last_chunk_t[v] + 2)) last_chunk_t[v] = -1;
    endfunction

    // Per-cycle bookkeeping and liveness
    // The design counts an enqueue a cycle after the pulse, and we see a commit a
    // cycle after it happens, so both orders are kept for the demand edge.
    function void tick(longint t, logic [NUM_NODES-1:0] peer_sync, bit enq_now, voq_t enq_voq);
      for (int v = 0; v < NUM_VOQ; v++) begin
        hist_sent[v][t%HIST] = seq[v];
        hist_numbered[v][t%HIST] = numbered(v);
        hist_demand[v][t%HIST] = demand(v);
        hist_demand_alt[v][t%HIST] = demand(v) - seq_t'(enq_now && (enq_voq == voq_t'(v)));
      end
      if (!cfg.enable) return;
      for (int d = 0; d < NUM_NODES; d++) begin
        if (peer_sync[d] != sync[d]) begin
          sync_mismatch[d]++;
          if (sync_mismatch[d] > 200) fail($sformatf("peer_sync[%0d] is %0d", d, peer_sync[d]));
        end else begin
          sync_mismatch[d] = 0;
        end
        if (!enabled[d]) continue;
        if (!sync[d]) begin
          longint base = (restart_vs_t[d] > holdoff_end) ? restart_vs_t[d] : holdoff_end;
          if (t - base > longint'(cfg.resync_period) + 3 * VOQS + LIVE_LIMIT) begin
            fail($sformatf("no RESTART to %0d for %0d cycles", d, t - base));
          end
          continue;
        end
        if (t < sync_t[d] + SETTLE) continue;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          int v = int'(voq_of(node_t'(d), class_t'(c)));
          // a destination that is down grants nothing
          if (dest_down[d]) last_out_t[v] = t;
          // demand moved a chunk past the last report
          if (chunk_lt(chunk_up(reported[v]), chunk_up(demand(v)))) begin
            if (lag_chunk_t[v] < 0) lag_chunk_t[v] = t;
            if (t - lag_chunk_t[v] > LIVE_LIMIT) fail($sformatf("VOQ %0d demand not reported", v));
          end else begin
            lag_chunk_t[v] = -1;
          end
          if ((last_chunk_t[v] >= 0) && (t - last_chunk_t[v] > LIVE_LIMIT)) begin
            fail($sformatf("VOQ %0d entered its last granted chunk unreported", v));
          end
          // queue emptied
          if ((queued(v) == 0) && (reported[v] != seq[v]) && !ret_pend[v]) begin
            if (lag_empty_t[v] < 0) lag_empty_t[v] = t;
            if (t - lag_empty_t[v] > LIVE_LIMIT) fail($sformatf("VOQ %0d empty not reported", v));
          end else begin
            lag_empty_t[v] = -1;
          end
          // idle credit return
          if (((c != 3) || return3[d]) && (queued(
                  v
              ) == 0) && (seq[v][1:0] != 2'd0) &&
                  (t - empty_t[v] > longint'(cfg.idle_time) + 3 * VOQS + LIVE_LIMIT)) begin
            fail($sformatf("VOQ %0d kept part of a chunk", v));
          end
          // progress of a queue in credit
          if (stall_check && (waiting[v].size() != 0) && (t - last_out_t[v] > STALL_LIMIT)) begin
            $display(
                "model: seq %0d G %0d waiting %0d flight %0d open %0d first %0d sync_t %0d cut_t %0d",
                seq[v], gedge[v], waiting[v].size(), flight[v].size(), open[v],
                waiting[v][0].desc.first, sync_t[d], cut_t[d]);
            dump_voq(v);
            fail($sformatf("VOQ %0d made no progress", v));
          end
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Destination model: the egrant side of every peer
  // ---------------------------------------------------------------------------

  class dest_model;
    cfg_t cfg;
    bit running[NUM_NODES];
    epoch_t epoch[NUM_NODES];
    longint ack_t[NUM_NODES];
    chunk_no_t gedge[NUM_VOQ];
    seq_t demand[NUM_VOQ];
    seq_t expected[NUM_VOQ];
    seq_t held[NUM_VOQ];
    int cap[NUM_NODES];
    pending_grant_t queue[$];
    int lose_ack_percent;
    int stale_percent;
    bit grant_on_arrival;
    int acks_sent;
    bit reset_pending[NUM_NODES];
    longint reset_post_t[NUM_NODES];
    // GUARD_TIME of the destination adapter, or 0 for the same as ours
    timer_t dest_guard;

    function timer_t guard();
      return (dest_guard != '0) ? dest_guard : cfg.guard_time;
    endfunction

    function new();
      for (int d = 0; d < NUM_NODES; d++) begin
        running[d] = 1'b0;
        epoch[d] = epoch_t'($urandom);
        ack_t[d] = -1000000;
        cap[d] = 2 + $urandom % 6;
        reset_pending[d] = 1'b0;
        reset_post_t[d] = 0;
      end
      dest_guard = '0;
      for (int v = 0; v < NUM_VOQ; v++) begin
        gedge[v] = '0;
        demand[v] = '0;
        expected[v] = '0;
        held[v] = '0;
      end
      acks_sent = 0;
      lose_ack_percent = 20;
      stale_percent = 5;
      grant_on_arrival = 1'b1;
    endfunction

    function void post(longint due, grant_msg_t msg);
      pending_grant_t item;
      int pos;
      item.due = due;
      item.msg = msg;
      pos = queue.size();
      while ((pos > 0) && (queue[pos-1].due > due)) pos--;
      queue.insert(pos, item);
    endfunction

    function grant_msg_t grant_of(int v);
      grant_msg_t msg;
      msg = '0;
      msg.peer = voq_node(voq_t'(v));
      msg.cls = voq_class(voq_t'(v));
      msg.epoch = epoch[voq_node(voq_t'(v))];
      msg.grant_edge = gedge[v];
      msg.sent_edge = held[v];
      return msg;
    endfunction

    function void update(int v, longint t, bit reply);
      chunk_no_t target;
      chunk_no_t limit;
      limit  = chunk_no_t'(expected[v] >> 2) + chunk_no_t'(cap[voq_node(voq_t'(v))]);
      target = chunk_up(demand[v]);
      if (chunk_lt(limit, target)) target = limit;
      if ((voq_class(
              voq_t'(v)
          ) == 2'd3) && chunk_lt(
              target, chunk_no_t'(expected[v] >> 2) + chunk_no_t'(cfg.standing_credit)
          )) begin
        target = chunk_no_t'(expected[v] >> 2) + chunk_no_t'(cfg.standing_credit);
      end
      if (chunk_lt(gedge[v], target)) begin
        gedge[v] = target;
        reply = 1'b1;
      end
      if (reply) post(t + 4 + $urandom % 40, grant_of(v));
      if (chance(stale_percent) && (gedge[v] > 2)) begin
        grant_msg_t stale = grant_of(v);
        stale.grant_edge = gedge[v] - chunk_no_t'(1 + $urandom % 2);
        post(t + 50 + $urandom % 100, stale);
      end
      if (chance(stale_percent)) begin
        grant_msg_t other = grant_of(v);
        other.epoch = other.epoch + epoch_t'(1 + $urandom % 3);
        other.grant_edge = gedge[v] + chunk_no_t'(8);
        post(t + $urandom % 100, other);
      end
    endfunction

    function void restart_flow(int d, longint t);
      grant_msg_t msg;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int v = int'(voq_of(node_t'(d), class_t'(c)));
        gedge[v] = (c == 3) ? chunk_no_t'(cfg.standing_credit) : '0;
        demand[v] = '0;
        expected[v] = '0;
        held[v] = '0;
      end
      msg = '0;
      msg.peer = node_t'(d);
      msg.cls = 2'd3;
      msg.epoch = epoch[d];
      msg.grant_edge = chunk_no_t'(cfg.standing_credit);
      msg.sent_edge = seq_t'(cfg.standing_credit);
      msg.restart_ack = 1'b1;
      ack_t[d] = t;
      running[d] = 1'b1;
      if (!chance(lose_ack_percent)) begin
        post(t + 20 + $urandom % 200, msg);
        acks_sent++;
        if (chance(30)) post(t + 300 + $urandom % 500, msg);
      end
    endfunction

    function void on_vs(vs_msg_t m, longint t);
      int d = int'(m.peer);
      int v = int'(voq_of(m.peer, m.cls));
      if (m.restart) begin
        reset_pending[d] = 1'b0;
        // A repeat gets the current class 3 edge and restarts the guard. It carries the
        // epoch from before the answer, so a RESTART with the current epoch is new.
        if (running[d] && (m.epoch != epoch[d]) && (t - ack_t[d] < longint'(guard_window(
                guard(), vs_guard(m)
            )))) begin
          grant_msg_t msg = grant_of(int'(voq_of(m.peer, 2'd3)));
          msg.sent_edge = seq_t'(cfg.standing_credit);
          msg.restart_ack = 1'b1;
          ack_t[d] = t;
          post(t + 10 + $urandom % 50, msg);
          return;
        end

        // An old answer in the reported epoch overtakes the new one
        if (chance(30)) begin
          grant_msg_t old_ack = '0;
          old_ack.peer = node_t'(d);
          old_ack.cls = 2'd3;
          old_ack.epoch = m.epoch;
          old_ack.grant_edge = chunk_no_t'(cfg.standing_credit);
          old_ack.sent_edge = seq_t'(cfg.standing_credit);
          old_ack.restart_ack = 1'b1;
          post(t + 2 + $urandom % 10, old_ack);
        end

        // The new epoch steps over the reported one
        epoch[d] = epoch[d] + 1'b1;
        if (epoch[d] == m.epoch) epoch[d] = epoch[d] + 1'b1;
        restart_flow(d, t);
        return;
      end
      if (!running[d] || (m.epoch != epoch[d])) return;
      if (seq_lt(demand[v], m.demand)) demand[v] = m.demand;
      if (seq_lt(expected[v], m.sent)) expected[v] = m.sent;
      if (seq_lt(held[v], m.sent)) held[v] = m.sent;
      update(v, t, 1'b1);
    endfunction

    function void on_cell(tx_cell_t c, longint t);
      int v = int'(voq_of(c.dst, c.cls));
      if (!running[c.dst] || (c.epoch != epoch[c.dst])) return;
      if (seq_lt(expected[v], c.seq + 1'b1)) expected[v] = c.seq + 1'b1;
      if (grant_on_arrival && (c.seq[1:0] == 2'd3)) update(v, t, 1'b0);
    endfunction

    // The destination resets: it stops the flow and asks for a restart
    function void dest_reset(int d, longint t);
      grant_msg_t msg;
      running[d] = 1'b0;
      reset_pending[d] = 1'b1;
      reset_post_t[d] = t;
      msg = '0;
      msg.peer = node_t'(d);
      msg.cls = class_t'($urandom);
      msg.epoch = epoch_t'($urandom);
      msg.restart = 1'b1;
      msg.sent_edge = seq_t'(guard());
      msg.grant_edge = chunk_no_t'(guard() >> $bits(seq_t));
      post(t, msg);
    endfunction

    // GRANT with RESTART is repeated until the VOQ_STATE with RESTART arrives
    function void tick(longint t);
      for (int d = 0; d < NUM_NODES; d++) begin
        if (reset_pending[d] && (t - reset_post_t[d] > longint'(cfg.resync_period))) begin
          grant_msg_t msg;
          msg = '0;
          msg.peer = node_t'(d);
          msg.cls = class_t'($urandom);
          msg.restart = 1'b1;
          msg.sent_edge = seq_t'(guard());
          msg.grant_edge = chunk_no_t'(guard() >> $bits(seq_t));
          reset_post_t[d] = t;
          post(t, msg);
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  cfg_t cfg;
  logic [NUM_VOQ-1:0] nonempty;
  logic enq_valid;
  voq_t enq_voq;
  logic deq_req_valid;
  voq_t deq_req_voq;
  logic deq_rsp_valid;
  voq_t deq_rsp_voq;
  cell_desc_t deq_rsp_desc;
  logic rel_valid;
  islot_t rel_slot;
  class_t rel_class;
  logic flush_valid;
  voq_t flush_voq;
  logic flush_ready;
  logic flush_open;
  logic [NUM_CLASSES-1:0] class_ok;
  logic cell_valid;
  logic cell_ready;
  tx_cell_t tx_cell;
  logic c3_valid;
  logic c3_ready;
  tx_cell_t tx_c3;
  logic vs_valid;
  logic vs_ready;
  vs_msg_t vs;
  // Like ibuf, no flush is taken while an enqueue of its VOQ is offered
  assign flush_ready = flush_open && !(enq_valid && (enq_voq == flush_voq));

  // ltx stand-in: like ltx, it takes nothing while CTRL.enable or the peer's bit is
  // clear. A directed case holds every offer to hold_node.
  logic cell_take;
  logic c3_take;
  logic vs_take;
  int hold_node = -1;
  logic grant_valid;
  logic grant_ready;
  grant_msg_t grant;
  logic [NUM_NODES-1:0] peer_sync;
  icred_evt_t evt;

  assign cell_ready = cell_take && cfg.enable && cfg.peer_mask[tx_cell.dst] &&
      (int'(tx_cell.dst) != hold_node);
  assign c3_ready = c3_take && cfg.enable && cfg.peer_mask[tx_c3.dst] &&
      (int'(tx_c3.dst) != hold_node);
  assign vs_ready = vs_take && cfg.enable && cfg.peer_mask[vs.peer] && (int'(vs.peer) != hold_node);

  lfa_icred u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .nonempty_i   (nonempty),
      .enq_valid_i  (enq_valid),
      .enq_voq_i    (enq_voq),
      .deq_valid_o  (deq_req_valid),
      .deq_voq_o    (deq_req_voq),
      .deq_valid_i  (deq_rsp_valid),
      .deq_voq_i    (deq_rsp_voq),
      .deq_desc_i   (deq_rsp_desc),
      .rel_valid_o  (rel_valid),
      .rel_slot_o   (rel_slot),
      .rel_class_o  (rel_class),
      .flush_valid_o(flush_valid),
      .flush_voq_o  (flush_voq),
      .flush_ready_i(flush_ready),
      .class_ok_i   (class_ok),
      .cell_valid_o (cell_valid),
      .cell_ready_i (cell_ready),
      .cell_o       (tx_cell),
      .c3_valid_o   (c3_valid),
      .c3_ready_i   (c3_ready),
      .c3_o         (tx_c3),
      .vs_valid_o   (vs_valid),
      .vs_ready_i   (vs_ready),
      .vs_o         (vs),
      .grant_valid_i(grant_valid),
      .grant_ready_o(grant_ready),
      .grant_i      (grant),
      .peer_sync_o  (peer_sync),
      .evt_o        (evt)
  );

  // ---------------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------------

  icred_ref ref_model;
  dest_model dest;
  islot_t free_slots[$];
  int next_id;
  int open_cells[NUM_VOQ];
  int traffic_nodes[$];
  int class_weight[NUM_CLASSES];
  int enq_percent;
  int ready_percent;
  int vs_ready_percent;
  int class_ok_percent;
  bit traffic_on;
  bit saturate;
  cell_t rsp_pipe[IBUF_DEQ_LAT][$];
  bit in_flight_cell;
  tx_cell_t shown_cell;
  bit in_flight_c3;
  tx_cell_t shown_c3;
  bit shown_vs;
  vs_msg_t shown_vs_msg;
  longint enable_off_t;
  bit enable_seen[2];
  logic [NUM_NODES-1:0] mask_seen[2];
  longint shown_cell_t;
  longint shown_c3_t;
  longint shown_vs_t;
  int flush_ready_percent;
  int flush_apply_hits;
  islot_t pulled_slots[$];
  longint pulled_t[$];
  int pulled_cells;
  int pulled_vs;
  longint c3_elig_t;
  longint c3_since[NUM_NODES];
  int deq_count[NUM_CLASSES];
  int cells_taken;
  int evt_returns;
  int evt_restarts;
  int evt_drops;
  longint flush_seen_t[NUM_VOQ];

  // Directed hazard cases: enqueue pattern and hits seen at the ports
  int force_voq;
  int force_period;
  int force_limit;
  int force_cells;
  int trickle_voqs[$];
  longint plan_t[NUM_VOQ];
  longint plan2_t[NUM_VOQ];
  bit react_on;
  int hz_b2b_grant;
  int hz_enq_deq_one;
  int hz_vs_numbered;
  int hz_confirm_pick;
  int hz_grant_restart;
  int hz_ack_grant;
  int hz_return_deq;
  int hz_return_tight;
  int hz_resync_deq;
  int hz_max_wait;
  bit hz_track_wait;
  bit prev_grant_taken;
  grant_msg_t prev_grant;
  logic prev_deq_valid;
  voq_t prev_deq_voq;
  int deq_hist[HIST];
  longint last_enq_t[NUM_VOQ];
  longint return_t[NUM_VOQ];

  // Lost emptying report: a burst of single-cell packets for one VOQ, whose last
  // cell and the report sent when the VOQ emptied never reach the destination
  int burst_voq;
  int burst_left;
  longint burst_at;
  int lose_voq;
  seq_t lose_final;
  longint lose_t;
  longint lose_end;
  int after_loss;
  longint after_t;
  vs_msg_t after_vs;
  int lose_more;
  int lose_ret;
  int lost_repeats;
  vs_msg_t after_list[$];
  longint after_times[$];
  int race_hits;
  // The lap's visit of the VOQ comes lead cycles after we aim, and an enqueue aimed
  // at offset 0 is written in the cycle that visit builds its report
  int race_offsets[6] = '{0, -1, 1, 0, -2, 2};

  function automatic void free_slot(islot_t slot);
    free_slots.push_back(slot);
  endfunction

  // One cell for a given VOQ, in packets of up to max_cells cells
  function automatic bit make_cell_for(int v, int max_cells, output cell_t item);
    if (free_slots.size() == 0) return 1'b0;
    if (open_cells[v] == 0) begin
      open_cells[v]   = 1 + $urandom % max_cells;
      item.desc.first = 1'b1;
    end else begin
      item.desc.first = 1'b0;
    end
    open_cells[v]--;
    item.desc.last = (open_cells[v] == 0);
    item.desc.aborted = 1'b0;
    item.desc.len_m1 = item.desc.last ? LEN_W'($urandom) : '1;
    item.desc.slot = free_slots.pop_front();
    item.id = next_id++;
    item.voq = voq_t'(v);
    item.enq_t = cyc;
    item.deq_t = -1;
    return 1'b1;
  endfunction

  // One cell for a random VOQ of the traffic set; packets stay whole per VOQ
  function automatic bit make_cell(output cell_t item);
    int d;
    int c;
    int pick;
    int total;
    int v;
    if ((free_slots.size() == 0) || (traffic_nodes.size() == 0)) return 1'b0;
    d = traffic_nodes[$urandom%traffic_nodes.size()];
    total = 0;
    for (int k = 0; k < NUM_CLASSES; k++) total += class_weight[k];
    if (total == 0) return 1'b0;
    pick = $urandom % total;
    c = 0;
    while (pick >= class_weight[c]) begin
      pick -= class_weight[c];
      c++;
    end
    v = int'(voq_of(node_t'(d), class_t'(c)));
    // keep every backlogged VOQ topped up
    if (saturate) begin
      foreach (traffic_nodes[k]) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          int u = int'(voq_of(node_t'(traffic_nodes[k]), class_t'(cls)));
          if ((class_weight[cls] != 0) && (ref_model.waiting[u].size() < ref_model.waiting[v].size())) begin
            v = u;
            c = cls;
          end
        end
      end
      if (ref_model.waiting[v].size() > 12) return 1'b0;
    end
    if (open_cells[v] == 0) begin
      open_cells[v]   = (c == 3) ? 1 + $urandom % 2 : 1 + $urandom % 6;
      item.desc.first = 1'b1;
    end else begin
      item.desc.first = 1'b0;
    end
    open_cells[v]--;
    item.desc.last = (open_cells[v] == 0);
    item.desc.aborted = item.desc.last && chance(3);
    item.desc.len_m1 = item.desc.last ? LEN_W'($urandom) : '1;
    item.desc.slot = free_slots.pop_front();
    item.id = next_id++;
    item.voq = voq_t'(v);
    item.enq_t = cyc;
    item.deq_t = -1;
    return 1'b1;
  endfunction

  function automatic cfg_t default_cfg();
    cfg_t c;
    c = '0;
    c.enable = 1'b1;
    c.node_id = '0;
    for (int k = 0; k < 3; k++) begin
      c.dwrr_quantum[k]  = QUANTUM_W'(256 << ($urandom % 4));
      c.egress_weight[k] = 8'd1;
    end
    c.resync_period = timer_t'(1500 + $urandom % 1000);
    c.loss_timeout = timer_t'(2048);
    c.drain_time = timer_t'(256);
    c.guard_time = c.resync_period + timer_t'(300 + $urandom % 300);
    c.idle_time = timer_t'(300 + $urandom % 700);
    c.owner_idle_timeout = '1;
    c.standing_credit = 3'(1 + $urandom % 2);
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop: sample the edge, then drive the next cycle
  // ---------------------------------------------------------------------------

  function automatic void check_pull(string what, node_t node);
    if ((enable_seen[0] || enable_seen[1]) && (mask_seen[0][node] || mask_seen[1][node])) begin
      $fatal(
          1,
          "[%0d] %s withdrawn with CTRL.enable and the bit of peer %0d set in the last two cycles",
          cyc, what, node);
    end
  endfunction

  // An offer shown before its peer or the block was disabled is never taken after that
  function automatic void check_take(string what, node_t node, longint shown_t);
    if ((shown_t <= ref_model.disable_t[node]) && (cyc + 1 >= ref_model.disable_t[node])) begin
      $fatal(1, "[%0d] %s to %0d shown at %0d taken after the peer was disabled at %0d", cyc, what,
             node, shown_t, ref_model.disable_t[node]);
    end
    if ((shown_t <= ref_model.off_t + 1) && (cyc >= ref_model.off_t)) begin
      $fatal(1, "[%0d] %s to %0d shown at %0d taken after the unit off at %0d", cyc, what, node,
             shown_t, ref_model.off_t);
    end
  endfunction

  task automatic reset_models();
    free_slots.delete();
    for (int s = 0; s < IBUF_SLOTS; s++) free_slots.push_back(islot_t'(s));
    for (int v = 0; v < NUM_VOQ; v++) open_cells[v] = 0;
    for (int k = 0; k < IBUF_DEQ_LAT; k++) rsp_pipe[k].delete();
    ref_model.reset_all(cyc);
    dest.queue.delete();
    for (int d = 0; d < NUM_NODES; d++) dest.running[d] = 1'b0;
    in_flight_cell = 1'b0;
    in_flight_c3 = 1'b0;
    shown_vs = 1'b0;
    pulled_slots.delete();
    pulled_t.delete();
    enable_seen = '{1'b1, 1'b1};
    mask_seen   = '{'1, '1};
    c3_elig_t   = -1;
    for (int d = 0; d < NUM_NODES; d++) c3_since[d] = -1;
  endtask

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (rst_n) sample_and_drive();
  end

  task automatic sample_and_drive();
    cell_t item;
    logic [NUM_VOQ-1:0] nonempty_next;

    ref_model.cfg = cfg;
    dest.cfg = cfg;

    // Inputs seen by the design in this cycle
    if (grant_valid && grant_ready) begin
      ref_model.on_grant(grant, cyc);
    end

    // Offers withdrawn in the last cycle: only after two cycles with the enable or
    // the peer's bit clear
    if (in_flight_cell && !cell_valid) begin
      check_pull("cell", shown_cell.dst);
      pulled_slots.push_back(shown_cell.slot);
      pulled_t.push_back(cyc);
      in_flight_cell = 1'b0;
    end
    if (in_flight_c3 && !c3_valid) begin
      check_pull("class 3 cell", shown_c3.dst);
      pulled_slots.push_back(shown_c3.slot);
      pulled_t.push_back(cyc);
      in_flight_c3 = 1'b0;
    end
    if (shown_vs && !vs_valid) begin
      check_pull($sformatf("VOQ_STATE to %0d", shown_vs_msg.peer), shown_vs_msg.peer);
      pulled_vs++;
      shown_vs = 1'b0;
    end

    // Outputs of this cycle
    if (cell_valid && !in_flight_cell) begin
      ref_model.on_cell(tx_cell, cyc);
      shown_cell = tx_cell;
      shown_cell_t = cyc;
      in_flight_cell = 1'b1;
    end else if (cell_valid && (tx_cell != shown_cell)) begin
      $fatal(1, "[%0d] cell changed while waiting", cyc);
    end
    if (cell_valid && cell_ready) begin
      check_take("cell", tx_cell.dst, shown_cell_t);
      cells_taken++;
      if (!lost_cell(tx_cell)) dest.on_cell(tx_cell, cyc);
      free_slot(tx_cell.slot);
      in_flight_cell = 1'b0;
    end
    if (cell_valid && (tx_cell.cls == 2'd3)) $fatal(1, "[%0d] class 3 cell on the lower port", cyc);
    if (c3_valid && (tx_c3.cls != 2'd3)) $fatal(1, "[%0d] lower cell on the class 3 port", cyc);
    if (c3_valid && !in_flight_c3) begin
      ref_model.on_cell(tx_c3, cyc);
      shown_c3 = tx_c3;
      shown_c3_t = cyc;
      in_flight_c3 = 1'b1;
    end else if (c3_valid && (tx_c3 != shown_c3)) begin
      $fatal(1, "[%0d] class 3 cell changed while waiting", cyc);
    end
    if (c3_valid && c3_ready) begin
      check_take("class 3 cell", tx_c3.dst, shown_c3_t);
      cells_taken++;
      if (!lost_cell(tx_c3)) dest.on_cell(tx_c3, cyc);
      free_slot(tx_c3.slot);
      in_flight_c3 = 1'b0;
    end
    if (vs_valid && !shown_vs) begin
      ref_model.on_vs(vs, cyc);
      shown_vs = 1'b1;
      shown_vs_msg = vs;
      shown_vs_t = cyc;
    end
    if (vs_valid && vs_ready) begin
      check_take("VOQ_STATE", vs.peer, shown_vs_t);
      if (!lost_report(vs)) dest.on_vs(vs, cyc);
      shown_vs = 1'b0;
    end
    if (rel_valid) begin
      int pulled;
      pulled = -1;
      foreach (pulled_slots[k]) if (pulled_slots[k] == rel_slot) pulled = k;
      if (pulled >= 0) begin
        // A withdrawn cell was counted as sent and is dropped now
        pulled_slots.delete(pulled);
        pulled_t.delete(pulled);
        pulled_cells++;
        ref_model.cells_dropped++;
      end else begin
        ref_model.on_rel(rel_slot, rel_class, cyc);
      end
      free_slot(rel_slot);
    end
    if ((pulled_t.size() != 0) && (cyc > pulled_t[0] + 2)) begin
      $fatal(1, "[%0d] slot %0d of a withdrawn cell not released", cyc, pulled_slots[0]);
    end
    enable_seen[1] = enable_seen[0];
    enable_seen[0] = cfg.enable;
    mask_seen[1]   = mask_seen[0];
    mask_seen[0]   = cfg.peer_mask;
    if (evt.restart_drop) evt_drops++;
    if (evt.credit_return) evt_returns++;
    if (evt.restart_sent) evt_restarts++;

    // Nothing moves while the unit is off
    if (!cfg.enable && (cyc > enable_off_t + 2) && deq_req_valid) begin
      $fatal(1, "[%0d] dequeue while disabled", cyc);
    end

    // Class 3 goes first when it has a VOQ in credit
    if (deq_req_valid && (voq_class(
            deq_req_voq
        ) != 2'd3) && (c3_elig_t >= 0) && (cyc - c3_elig_t >= 4)) begin
      for (int d = 0; d < NUM_NODES; d++) begin
        if (c3_since[d] >= 0) begin
          $display("class 3 VOQ %0d eligible since %0d, model seq %0d G %0d", voq_of(
                   node_t'(d), 2'd3), c3_since[d], ref_model.seq[voq_of(node_t'(d), 2'd3)],
                   ref_model.gedge[voq_of(node_t'(d), 2'd3)]);
          dump_voq(int'(voq_of(node_t'(d), 2'd3)));
        end
      end
      $display("res_hi %0d class_ok %b", u_dut.u_commit.res_hi_q, u_dut.class_ok_q);
      $fatal(1, "[%0d] class %0d dequeued ahead of an eligible class 3 VOQ", cyc, voq_class(
             deq_req_voq));
    end

    hazard_watch();
    // Design probe, counted only to show that the flush case met its hazard
    if (u_dut.u_pick.ap_valid_i && u_dut.u_pick.p2_valid_q &&
        (u_dut.u_pick.p2_op_q == lfa_icred_pkg::OP_FLUSH) &&
        (voq_node(
            u_dut.u_pick.p2_voq_q
        ) == u_dut.u_pick.ap_node_i)) begin
      flush_apply_hits++;
    end

    // ibuf: dequeue, its response, flush
    for (int k = IBUF_DEQ_LAT - 1; k > 0; k--) rsp_pipe[k] = rsp_pipe[k-1];
    rsp_pipe[0].delete();
    if (deq_req_valid) begin
      ref_model.on_deq(int'(deq_req_voq), cyc, item);
      rsp_pipe[0].push_back(item);
      deq_count[voq_class(deq_req_voq)]++;
      if (voq_class(deq_req_voq) == 2'd3) c3_since[voq_node(deq_req_voq)] = -1;
    end
    if (rsp_pipe[IBUF_DEQ_LAT-1].size() != 0) begin
      item = rsp_pipe[IBUF_DEQ_LAT-1][0];
      deq_rsp_valid <= 1'b1;
      deq_rsp_voq   <= item.voq;
      deq_rsp_desc  <= item.desc;
    end else begin
      deq_rsp_valid <= 1'b0;
    end
    if (flush_valid && flush_ready) begin
      foreach (ref_model.waiting[int'(flush_voq)][k])
      free_slot(ref_model.waiting[int'(flush_voq)][k].desc.slot);
      open_cells[int'(flush_voq)] = 0;
      ref_model.on_flush(int'(flush_voq), cyc);
      flush_seen_t[int'(flush_voq)] = cyc;
    end

    class3_watch();
    for (int d = 0; d < NUM_NODES; d++) ref_model.dest_down[d] = !dest.running[d];
    ref_model.tick(cyc, peer_sync, enq_valid, enq_voq);

    // Next cycle
    for (int v = 0; v < NUM_VOQ; v++) nonempty_next[v] = (ref_model.waiting[v].size() != 0);
    nonempty <= nonempty_next;
    if (directed_enq(item)) begin
      enq_valid <= 1'b1;
      enq_voq   <= item.voq;
      ref_model.on_enq(item, cyc + 1);
    end else if (traffic_on && cfg.enable && chance(enq_percent) && make_cell(item)) begin
      enq_valid <= 1'b1;
      enq_voq   <= item.voq;
      ref_model.on_enq(item, cyc + 1);
    end else begin
      enq_valid <= 1'b0;
    end
    cell_take  <= chance(ready_percent);
    c3_take    <= chance(ready_percent);
    vs_take    <= chance(vs_ready_percent);
    flush_open <= chance(flush_ready_percent);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (chance(10)) class_ok[c] <= chance(class_ok_percent);
    end
    dest.tick(cyc);
    if (!(grant_valid && !grant_ready)) begin
      if ((dest.queue.size() != 0) && (dest.queue[0].due <= cyc)) begin
        grant_valid <= 1'b1;
        grant <= dest.queue.pop_front().msg;
      end else begin
        grant_valid <= 1'b0;
      end
    end
  endtask

  // Directed enqueues: one VOQ every force_period cycles up to force_limit cells
  // waiting, or single-cell packets planned for given cycles
  function automatic bit directed_enq(output cell_t item);
    if (!cfg.enable) return 1'b0;
    if ((burst_voq >= 0) && (burst_left > 0) && (cyc >= burst_at)) begin
      burst_left--;
      return make_cell_for(burst_voq, 1, item);
    end
    if ((force_voq >= 0) && ((cyc % force_period) == 0) &&
        (ref_model.waiting[force_voq].size() < force_limit)) begin
      return make_cell_for(force_voq, force_cells, item);
    end
    foreach (trickle_voqs[k]) begin
      int v;
      v = trickle_voqs[k];
      if ((plan2_t[v] >= 0) && (plan2_t[v] <= cyc) && (plan_t[v] < 0)) begin
        plan2_t[v] = -1;
        if ((ref_model.waiting[v].size() < 2) && (open_cells[v] == 0)) begin
          return make_cell_for(v, 1, item);
        end
      end
      if ((plan_t[v] >= 0) && (plan_t[v] <= cyc)) begin
        plan_t[v] = -1;
        if ((ref_model.waiting[v].size() < 2) && (open_cells[v] == 0)) begin
          return make_cell_for(v, 1, item);
        end
      end
    end
    return 1'b0;
  endfunction

  // With no other report work the sweep visits one VOQ a cycle, and a return
  // shows five cycles after its decision. The next VOQ of the set that holds part
  // of a chunk is therefore decided (distance - 5) cycles after we see this
  // return, and its enqueue is aimed at that cycle or the two after it.
  function automatic void plan_next(int u);
    int best;
    best = -1;
    foreach (trickle_voqs[k]) begin
      int w;
      w = trickle_voqs[k];
      if ((w > u + 5) && (return_t[w] < cyc - 2 * VOQS) && (ref_model.numbered(
              w
          ) [1:0] != 2'd0) && ((best < 0) || (w < best))) begin
        best = w;
      end
    end
    if (best >= 0) begin
      int gap;
      gap = best - u;
      plan_t[best] = cyc + longint'(gap + int'($urandom % 3)) - 6;
      if (plan_t[best] <= cyc) plan_t[best] = cyc + 1;
      // half the time a second cell follows in the next cycle
      if (chance(50)) plan2_t[best] = plan_t[best] + 1;
    end
  endfunction

  // The last cell of the burst never reaches the destination
  function automatic bit lost_cell(tx_cell_t c);
    return (lose_voq >= 0) && (lose_end < 0) && (int'(voq_of(c.dst, c.cls)) == lose_voq) &&
        (c.seq == lose_final - seq_t'(1));
  endfunction

  // Neither does any report of the VOQ until shortly after its last cell left,
  // which covers the report sent because the VOQ emptied and a report of the
  // step into the last granted chunk, nor the next lose_more reports. With
  // lose_ret, the next lose_ret credit returns and their repeats are lost
  // instead. Later reports of the VOQ are recorded.
  function automatic bit lost_report(vs_msg_t m);
    int v;
    v = int'(voq_of(m.peer, m.cls));
    if ((lose_voq < 0) || m.restart || (v != lose_voq)) return 1'b0;
    if (lose_ret > 0) begin
      if (m.skip != m.sent) begin
        lose_ret--;
        lose_t = cyc;
        lost_repeats++;
        return 1'b1;
      end
    end else if ((lose_end < 0) || (cyc <= lose_end)) begin
      if (m.demand == lose_final) lose_t = cyc;
      return 1'b1;
    end else if (lose_more > 0) begin
      if ((m.sent != lose_final) || (m.demand != lose_final) || (m.skip != lose_final)) begin
        $fatal(1, "[%0d] VOQ %0d repeat sent %0d demand %0d skip %0d, final %0d", cyc, v, m.sent,
               m.demand, m.skip, lose_final);
      end
      if ((lost_repeats > 0) && (cyc - lose_t > longint'(cfg.resync_period) + 4 * VOQS + 100)) begin
        $fatal(1, "[%0d] VOQ %0d repeat %0d came %0d cycles after the one before", cyc, v,
               lost_repeats + 1, cyc - lose_t);
      end
      lose_more--;
      lose_t = cyc;
      lost_repeats++;
      return 1'b1;
    end
    if (after_loss == 0) begin
      after_t  = cyc;
      after_vs = m;
    end
    after_list.push_back(m);
    after_times.push_back(cyc);
    after_loss++;
    return 1'b0;
  endfunction

  // Hazards as seen at the ports, counted so that each directed case shows it ran
  task automatic hazard_watch();
    bit grant_taken;
    int v;
    grant_taken = grant_valid && grant_ready;
    v = int'(deq_req_voq);

    // one VOQ dequeued in consecutive cycles while its GRANT is taken
    if (deq_req_valid && prev_deq_valid && (deq_req_voq == prev_deq_voq) &&
        ((grant_taken && !grant.restart && !grant.restart_ack &&
          (voq_of(
            grant.peer, grant.cls
        ) == deq_req_voq)) ||
            (prev_grant_taken && !prev_grant.restart && !prev_grant.restart_ack && (voq_of(
            prev_grant.peer, prev_grant.cls
        ) == deq_req_voq)))) begin
      hz_b2b_grant++;
    end

    // one VOQ enqueued and dequeued in the same cycle with one cell queued; the model
    // already holds the new cell
    if (deq_req_valid && enq_valid && (enq_voq == deq_req_voq) &&
        (ref_model.waiting[v].size() == 2)) begin
      hz_enq_deq_one++;
    end
    if (deq_req_valid && hz_track_wait && (ref_model.waiting[v].size() != 0)) begin
      int waited;
      waited = int'(cyc - ref_model.waiting[v][0].enq_t);
      if (waited > hz_max_wait) hz_max_wait = waited;
    end

    // a report built in the cycle its VOQ is numbered
    if (vs_valid && !shown_vs && !vs.restart && (vs.skip == vs.sent) &&
        (deq_hist[(cyc-REPORT_LAG)%HIST] == int'(voq_of(
            vs.peer, vs.cls
        )))) begin
      hz_vs_numbered++;
    end

    // a GRANT that confirms the sent edge in the cycle a pick moves it on
    if (u_dut.u_grant.grant_valid_q && !u_dut.u_grant.grant_q.restart &&
        !u_dut.u_grant.grant_q.restart_ack && u_dut.dseq_moved &&
        (u_dut.word_waddr == u_dut.g_voq) &&
        (u_dut.u_grant.grant_q.sent_edge == u_dut.word_wdata.dseq - seq_t'(1))) begin
      hz_confirm_pick++;
    end

    // a GRANT and a restart, or an adopt and a GRANT, for one destination back to back
    if (grant_taken && prev_grant_taken && (grant.peer == prev_grant.peer)) begin
      if (grant.restart && !grant.restart_ack && !prev_grant.restart && !prev_grant.restart_ack) begin
        hz_grant_restart++;
      end
      if (!grant.restart && !grant.restart_ack && prev_grant.restart_ack) hz_ack_grant++;
    end

    // a credit return whose VOQ is enqueued while the return is on its way: the cell
    // is picked from the returned edge, once credit allows
    if (enq_valid) last_enq_t[int'(enq_voq)] = cyc;
    if (vs_valid && !shown_vs && !vs.restart && (vs.skip != vs.sent)) begin
      int u;
      u = int'(voq_of(vs.peer, vs.cls));
      return_t[u] = cyc;
      if (cyc - last_enq_t[u] <= 8) hz_return_deq++;
      // enqueued in the decision cycle or the next, so its pick could meet the
      // return in P1 or P2
      if ((cyc - last_enq_t[u] >= 4) && (cyc - last_enq_t[u] <= 5)) hz_return_tight++;
      if (react_on) plan_next(u);
    end

    // a resync lap of the sweep while one VOQ is dequeued in every cycle
    if (deq_req_valid && prev_deq_valid && (deq_req_voq == prev_deq_voq) &&
        u_dut.u_vs.sweep_lap) begin
      hz_resync_deq++;
    end

    deq_hist[cyc%HIST] = deq_req_valid ? v : -1;
    prev_deq_valid = deq_req_valid;
    prev_deq_voq = deq_req_voq;
    prev_grant_taken = grant_taken;
    prev_grant = grant;
  endtask

  // Model view of class-3 VOQs that could be dequeued, each with the cycle it became so
  task automatic class3_watch();
    int c3_in_flight;
    c3_in_flight = 0;
    for (int d = 0; d < NUM_NODES; d++) begin
      c3_in_flight += ref_model.flight[int'(voq_of(node_t'(d), 2'd3))].size();
    end
    c3_elig_t = -1;
    for (int d = 0; d < NUM_NODES; d++) begin
      int v;
      v = int'(voq_of(node_t'(d), 2'd3));
      if (ref_model.enabled[d] && ref_model.sync[d] && (cyc > ref_model.sync_t[d] + SETTLE) &&
          (cyc > ref_model.cut_t[d] + SETTLE) && (ref_model.waiting[v].size() != 0) &&
          (cyc > ref_model.drop_deq_t[v] + IBUF_DEQ_LAT + SETTLE) &&
          (ref_model.waiting[v][0].desc.first || ref_model.open[v]) && class_ok[3] &&
          cfg.enable && (c3_in_flight < 2) &&
          chunk_lt(
              chunk_no_t'((ref_model.seq[v] + seq_t'(ref_model.flight[v].size()) + 1) >> 2),
              ref_model.gedge[v]
          )) begin
        if (c3_since[d] < 0) c3_since[d] = cyc;
        if ((c3_elig_t < 0) || (c3_since[d] < c3_elig_t)) c3_elig_t = c3_since[d];
      end else begin
        c3_since[d] = -1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenario
  // ---------------------------------------------------------------------------

  task automatic run(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic set_peers(logic [NUM_NODES-1:0] mask);
    cfg.peer_mask = mask;
    for (int d = 0; d < NUM_NODES; d++) ref_model.set_peer(d, mask[d], cyc + 1);
  endtask

  task automatic do_reset(logic [NUM_NODES-1:0] mask);
    rst_n = 1'b0;
    enq_valid = 1'b0;
    deq_rsp_valid = 1'b0;
    grant_valid = 1'b0;
    cell_take = 1'b0;
    c3_take = 1'b0;
    vs_take = 1'b0;
    flush_open = 1'b0;
    nonempty = '0;
    class_ok = '1;
    repeat (3) @(negedge clk);
    reset_models();
    ref_model.cfg = cfg;
    dest.cfg = cfg;
    rst_n = 1'b1;
    ref_model.holdoff_end = cyc + 2 * longint'(cfg.guard_time) + 1;
    set_peers(mask);

    // An enqueue and a grant in the first cycle out of reset
    begin
      cell_t first_cell;
      if (make_cell(first_cell)) begin
        enq_valid = 1'b1;
        enq_voq   = first_cell.voq;
        ref_model.on_enq(first_cell, cyc);
      end
      grant = '0;
      grant.peer = node_t'(traffic_nodes[0]);
      grant.grant_edge = 14'd8;
      grant_valid = 1'b1;
    end
  endtask

  function automatic void expect_range(string what, real value, real low, real high);
    if ((value < low) || (value > high)) begin
      $fatal(1, "%s is %f, expected %f to %f", what, value, low, high);
    end
    $display("%s = %f (expected %f to %f)", what, value, low, high);
  endfunction

  // Wait until every queued cell of the enabled peers has gone
  task automatic drain(int limit);
    int left;
    traffic_on = 1'b0;
    for (int k = 0; k < limit; k++) begin
      @(negedge clk);
      left = 0;
      for (int v = 0; v < NUM_VOQ; v++) begin
        if (ref_model.enabled[voq_node(voq_t'(v))]) left += ref_model.queued(v);
      end
      if ((left == 0) && !cell_valid && !c3_valid) return;
    end
    $fatal(1, "[%0d] %0d cells still queued after draining", cyc, left);
  endtask

  logic [NUM_NODES-1:0] peers;
  int restart_node;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_lfa_icred seed %0d, %0d nodes", seed, NUM_NODES);
    cyc = 0;
    ref_model = new();
    dest = new();
    next_id = 0;
    evt_returns = 0;
    evt_restarts = 0;
    evt_drops = 0;
    cells_taken = 0;
    deq_count = '{default: 0};
    for (int v = 0; v < NUM_VOQ; v++) flush_seen_t[v] = -1;
    for (int v = 0; v < NUM_VOQ; v++) last_enq_t[v] = -1000;
    for (int v = 0; v < NUM_VOQ; v++) return_t[v] = -1000;
    for (int k = 0; k < HIST; k++) deq_hist[k] = -1;
    force_voq = -1;
    force_period = 1;
    force_limit = 0;
    force_cells = 1;
    for (int v = 0; v < NUM_VOQ; v++) plan_t[v] = -1;
    for (int v = 0; v < NUM_VOQ; v++) plan2_t[v] = -1;
    react_on = 1'b0;
    burst_voq = -1;
    burst_left = 0;
    burst_at = 0;
    lose_voq = -1;
    lose_t = -1;
    lose_end = -1;
    after_loss = 0;
    lose_more = 0;
    lose_ret = 0;
    lost_repeats = 0;
    race_hits = 0;
    hz_b2b_grant = 0;
    hz_enq_deq_one = 0;
    hz_vs_numbered = 0;
    hz_confirm_pick = 0;
    hz_grant_restart = 0;
    hz_ack_grant = 0;
    hz_return_deq = 0;
    hz_return_tight = 0;
    hz_resync_deq = 0;
    hz_max_wait = 0;
    hz_track_wait = 1'b0;
    prev_grant_taken = 1'b0;
    prev_deq_valid = 1'b0;
    enable_off_t = -100;
    pulled_cells = 0;
    pulled_vs = 0;
    flush_ready_percent = 60;
    flush_apply_hits = 0;
    class_weight = '{30, 20, 20, 10};
    enq_percent = 40;
    ready_percent = 60;
    vs_ready_percent = 60;
    class_ok_percent = 90;
    traffic_on = 1'b0;
    saturate = 1'b0;
    cfg = default_cfg();
    peers = '0;
    while ($countones(peers) < 6) peers[$urandom%NUM_NODES] = 1'b1;
    traffic_nodes.delete();
    for (int d = 0; d < NUM_NODES; d++) if (peers[d]) traffic_nodes.push_back(d);
    do_reset(peers);

    // Hold-off: cells queue, an early RESTART_ACK is ignored
    traffic_on = 1'b1;
    ref_model.stall_check = 1'b0;
    run(int'(cfg.guard_time));
    begin
      grant_msg_t early;
      early = '0;
      early.peer = node_t'(traffic_nodes[0]);
      early.cls = 2'd3;
      early.epoch = 2'd1;
      early.grant_edge = 14'd4;
      early.restart_ack = 1'b1;
      dest.post(cyc, early);
    end
    run(int'(cfg.guard_time) + 2000);
    for (int k = 0; k < traffic_nodes.size(); k++) begin
      if (!ref_model.sync[traffic_nodes[k]])
        $fatal(1, "peer %0d not synchronised", traffic_nodes[k]);
    end

    // Mixed traffic with losses, stale grants and destination restarts
    ref_model.arm_stall(cyc);
    for (int round = 0; round < 6; round++) begin
      run(3000 + $urandom % 3000);
      restart_node = traffic_nodes[1+$urandom%(traffic_nodes.size()-1)];
      if (!dest.reset_pending[restart_node] &&
          (cyc - dest.ack_t[restart_node] > 2 * longint'(cfg.guard_time))) begin
        dest.dest_reset(restart_node, cyc);
      end
      // a restart inside the guard time must be ignored
      if (round == 2) begin
        restart_node = traffic_nodes[0];
        if (!dest.reset_pending[restart_node]) dest.dest_reset(restart_node, cyc);
        wait_adopt(restart_node);
        run(int'(cfg.guard_time) / 4);
        dest.post(cyc, restart_grant(restart_node));
        run(int'(cfg.guard_time));
        if (!peer_sync[restart_node]) $fatal(1, "restart inside the guard time was taken");

        // A synchronised source ignores answers in other epochs
        for (int k = 1; k < 4; k++) begin
          grant_msg_t stray = '0;
          stray.peer = node_t'(restart_node);
          stray.cls = 2'd3;
          stray.epoch = dest.epoch[restart_node] + epoch_t'(k);
          stray.grant_edge = chunk_no_t'(cfg.standing_credit);
          stray.sent_edge = seq_t'(cfg.standing_credit);
          stray.restart_ack = 1'b1;
          dest.post(cyc + 100 * k, stray);
        end
        run(1000);
        if (ref_model.acks_ignored_sync < 3) $fatal(1, "stray answers not seen by the source");

        // A destination with a shorter guard time asks again past its own guard time but
        // inside ours, as after its reset, and the source restarts
        begin
          int cuts;
          run(2 * int'(cfg.guard_time));
          dest.dest_reset(restart_node, cyc);
          wait_adopt(restart_node);
          dest.dest_guard = timer_t'(int'(cfg.guard_time) / 8);
          run(int'(cfg.guard_time) / 4);
          cuts = ref_model.restarts_cut;
          dest.post(cyc, restart_grant(restart_node));
          run(200);
          if (ref_model.restarts_cut != cuts + 1) begin
            $fatal(1, "RESTART past the destination's guard time was ignored");
          end
          for (int k = 0; k < 20000 && !ref_model.sync[restart_node]; k++) run(1);
          if (!ref_model.sync[restart_node]) $fatal(1, "no adopt for %0d", restart_node);
          dest.dest_guard = '0;
        end
      end
      // idle gap for credit returns
      if (round == 3) begin
        traffic_on = 1'b0;
        run(int'(cfg.idle_time) + 3 * VOQS + 500);
        traffic_on = 1'b1;
      end
    end

    // Unit off with cells and a VOQ_STATE offered and not taken. The offers are
    // withdrawn, the cells' slots released, and nothing is dequeued or sent.
    ref_model.stall_check = 1'b0;
    ready_percent = 0;
    vs_ready_percent = 0;
    for (int k = 0; (k < 2000) && !(cell_valid && c3_valid && vs_valid); k++) run(1);
    if (!(cell_valid || c3_valid)) $fatal(1, "no cell offered before the unit is turned off");
    begin
      int cells_before;
      int vs_before;
      cells_before = pulled_cells;
      vs_before = pulled_vs;
      cfg.enable = 1'b0;
      enable_off_t = cyc;
      ref_model.block_off(cyc);
      run(SETTLE);
      if (cell_valid || c3_valid || vs_valid) begin
        $fatal(1,
               "offers still up %0d cycles after CTRL.enable was cleared: cell %0d c3 %0d vs %0d",
               SETTLE, cell_valid, c3_valid, vs_valid);
      end
      ready_percent = 60;
      vs_ready_percent = 60;
      run(500);
      if ((pulled_cells == cells_before) || (pulled_slots.size() != 0)) begin
        $fatal(1, "%0d cells withdrawn and released at the unit off, %0d not released",
               pulled_cells - cells_before, pulled_slots.size());
      end
      $display("unit off: %0d cells and %0d VOQ_STATE withdrawn", pulled_cells - cells_before,
               pulled_vs - vs_before);
    end
    cfg.enable = 1'b1;
    ref_model.block_on(cyc);
    run(2000);
    ref_model.arm_stall(cyc);

    // Peer disabled with cells queued, then enabled again
    begin
      int d;
      int pick;
      int most;
      // the traffic node with the most cells waiting, so the flush has work
      pick = traffic_nodes.size() - 1;
      most = -1;
      foreach (traffic_nodes[k]) begin
        int queued_cells;
        queued_cells = 0;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          queued_cells += ref_model.waiting[voq_of(node_t'(traffic_nodes[k]), class_t'(c))].size();
        end
        if ((k != 0) && (queued_cells > most)) begin
          most = queued_cells;
          pick = k;
        end
      end
      d = traffic_nodes[pick];
      traffic_nodes.delete(pick);
      run(50);
      peers[d] = 1'b0;
      set_peers(peers);
      run(int'(cfg.guard_time) + 200);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (ref_model.queued(int'(voq_of(node_t'(d), class_t'(c)))) != 0) begin
          $fatal(1, "disabled peer %0d still has cells", d);
        end
        open_cells[voq_of(node_t'(d), class_t'(c))] = 0;
      end
      peers[d] = 1'b1;
      set_peers(peers);
      traffic_nodes.push_back(d);
      run(3000);
    end

    // Several peers disabled in consecutive cycles, each with cells queued
    begin
      int group[$];
      longint start;
      for (int k = traffic_nodes.size() - 1; (k > 0) && (group.size() < 3); k--) begin
        group.push_back(traffic_nodes[k]);
      end

      // Hold the link so cells back up in the group's VOQs
      ready_percent = 0;
      enq_percent   = 100;
      run(60);
      foreach (group[k]) begin
        foreach (traffic_nodes[j]) begin
          if (traffic_nodes[j] == group[k]) begin
            traffic_nodes.delete(j);
            break;
          end
        end
      end
      enq_percent = 40;
      run(4);
      foreach (group[k]) begin
        int queued_cells;
        queued_cells = 0;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          queued_cells += ref_model.waiting[voq_of(node_t'(group[k]), class_t'(c))].size();
        end
        $display("peer %0d disabled with %0d cells waiting", group[k], queued_cells);
      end
      start = cyc;
      foreach (group[k]) begin
        peers[group[k]] = 1'b0;
        set_peers(peers);
        run(1);
      end

      // every VOQ of every peer in the group is flushed
      ready_percent = 60;
      run(FLUSH_LIMIT);
      foreach (group[k]) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          int v;
          v = int'(voq_of(node_t'(group[k]), class_t'(c)));
          if (flush_seen_t[v] < start) begin
            $fatal(1, "[%0d] VOQ %0d of disabled peer %0d not flushed within %0d cycles", cyc, v,
                   group[k], FLUSH_LIMIT);
          end
          if (ref_model.waiting[v].size() != 0) begin
            $fatal(1, "[%0d] disabled peer %0d still has cells waiting in VOQ %0d", cyc, group[k],
                   v);
          end
        end
      end

      run(int'(cfg.guard_time) + 200);
      foreach (group[k]) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (ref_model.queued(int'(voq_of(node_t'(group[k]), class_t'(c)))) != 0) begin
            $fatal(1, "disabled peer %0d still has cells", group[k]);
          end
          open_cells[voq_of(node_t'(group[k]), class_t'(c))] = 0;
        end
        peers[group[k]] = 1'b1;
        traffic_nodes.push_back(group[k]);
      end
      set_peers(peers);
      run(1000);
    end

    held_offer_case();
    flush_apply_case();

    // Grants only in answer to VOQ_STATE, so a backlog moves on the last-chunk report
    dest.grant_on_arrival = 1'b0;
    for (int d = 0; d < NUM_NODES; d++) dest.cap[d] = 2;
    enq_percent = 70;
    run(1500);
    traffic_on = 1'b0;
    run(3000);
    traffic_on = 1'b1;
    enq_percent = 40;
    dest.grant_on_arrival = 1'b1;
    for (int d = 0; d < NUM_NODES; d++) dest.cap[d] = 2 + $urandom % 6;
    run(2000);

    // DWRR shares with every class backlogged and plenty of credit
    ref_model.stall_check = 1'b0;
    class_weight = '{10, 10, 10, 0};
    class_ok_percent = 100;
    class_ok <= '1;
    ready_percent = 50;
    saturate = 1'b1;
    enq_percent = 100;
    for (int d = 0; d < NUM_NODES; d++) dest.cap[d] = 64;
    run(3000);
    begin
      longint start[NUM_CLASSES];
      real total;
      real quantum_total;
      for (int c = 0; c < NUM_CLASSES; c++) start[c] = ref_model.cell_bytes[c];
      run(30000);
      total = 0;
      quantum_total = 0;
      for (int c = 0; c < 3; c++) begin
        total += real'(ref_model.cell_bytes[c] - start[c]);
        quantum_total += real'(cfg.dwrr_quantum[c]);
      end
      for (int c = 0; c < 3; c++) begin
        real share;
        real want;
        share = real'(ref_model.cell_bytes[c] - start[c]) / total;
        want  = real'(cfg.dwrr_quantum[c]) / quantum_total;
        expect_range($sformatf("class %0d share", c), share, want * 0.95 - 0.005,
                     want * 1.05 + 0.005);
      end
    end

    // Class 3 against saturated lower classes
    class_weight = '{10, 10, 10, 15};
    run(10000);
    saturate = 1'b0;
    enq_percent = 40;
    ready_percent = 60;
    class_ok_percent = 90;
    ref_model.arm_stall(cyc);
    class_weight = '{30, 20, 20, 10};
    run(4000);

    // Reset in the middle of traffic; the design starts again behind its hold-off
    ref_model.stall_check = 1'b0;
    do_reset(peers);
    traffic_on = 1'b1;
    run(2 * int'(cfg.guard_time) + 3000);
    ref_model.arm_stall(cyc);
    run(3000);

    hazard_cases();

    // Everything queued leaves
    drain(20000);
    run(int'(cfg.idle_time) + 3 * VOQS + 1000);
    for (int v = 0; v < NUM_VOQ; v++) begin
      if (ref_model.ret_pend[v]) $fatal(1, "VOQ %0d return never reported", v);
    end

    $display(
        "cells sent %0d, dropped %0d, VOQ_STATE %0d, returns %0d, restarts cut %0d, adopts %0d",
        ref_model.cells_sent, ref_model.cells_dropped, ref_model.vs_count, ref_model.returns_seen,
        ref_model.restarts_cut, ref_model.adopts);
    $display(
        "dequeues per class %0d %0d %0d %0d, cells taken %0d, events: returns %0d restarts %0d drops %0d",
        deq_count[0], deq_count[1], deq_count[2], deq_count[3], cells_taken, evt_returns,
        evt_restarts, evt_drops);
    if ((evt_drops == 0) || (evt_drops > ref_model.cells_dropped)) begin
      $fatal(1, "restart_drop events %0d, cells dropped %0d", evt_drops, ref_model.cells_dropped);
    end
    if (ref_model.returns_seen == 0) $fatal(1, "no credit return seen");
    if (ref_model.restarts_cut == 0) $fatal(1, "no restart from a destination seen");
    if (ref_model.acks_ignored_own == 0)
      $fatal(1, "no answer in the own epoch seen while restarting");
    if (ref_model.cells_dropped == 0) $fatal(1, "no cell dropped by a restart");
    // Every VOQ_STATE with a returned range counts, repeats included. The reset and
    // the unit off each discard up to three counted returns not yet shown: two
    // queued for the VOQ_STATE register and one on its way.
    if ((evt_returns < ref_model.returns_seen + ref_model.ret_repeats) ||
        (evt_returns > ref_model.returns_seen + ref_model.ret_repeats + 6)) begin
      $fatal(1, "credit_return events %0d, returns seen %0d and repeated %0d", evt_returns,
             ref_model.returns_seen, ref_model.ret_repeats);
    end
    if ((evt_restarts < ref_model.restart_vs_count) || (evt_restarts > ref_model.restart_vs_count + 1)) begin
      $fatal(1, "restart_sent events %0d, RESTART seen %0d", evt_restarts,
             ref_model.restart_vs_count);
    end
    if (ref_model.returns3_seen != 0) $fatal(1, "class 3 returned credit with standing credit");

    standing_zero_case();
    $display("TEST PASSED");
    $finish;
  end

  // STANDING 0, learnt from the sent edge of every answer: an idle class 3 VOQ inside a
  // chunk gives the rest of it back as classes 0 to 2 do, and the model's check of a VOQ
  // that keeps part of a chunk now covers class 3
  task automatic standing_zero_case();
    int returns_before;
    int repeats_before;
    int events_before;
    int returns;
    cfg.standing_credit = '0;
    do_reset(peers);
    class_weight = '{10, 10, 10, 40};
    traffic_on   = 1'b1;
    run(2 * int'(cfg.guard_time) + 2000);
    foreach (traffic_nodes[k]) begin
      if (!ref_model.sync[traffic_nodes[k]] || !ref_model.return3[traffic_nodes[k]])
        $fatal(1, "peer %0d not synchronised without standing credit", traffic_nodes[k]);
    end
    ref_model.arm_stall(cyc);
    returns_before = ref_model.returns_seen;
    repeats_before = ref_model.ret_repeats;
    events_before  = evt_returns;
    for (int round = 0; round < 4; round++) begin
      traffic_on = 1'b1;
      run(3000);
      drain(20000);
      run(int'(cfg.idle_time) + 3 * VOQS + LIVE_LIMIT + 200);
    end
    returns = ref_model.returns_seen - returns_before + ref_model.ret_repeats - repeats_before;
    $display("STANDING 0: %0d class 3 credit returns, %0d returns in all, %0d events",
             ref_model.returns3_seen, returns, evt_returns - events_before);
    if (ref_model.returns3_seen == 0) $fatal(1, "no class 3 credit return at STANDING 0");
    if ((evt_returns - events_before < returns) || (evt_returns - events_before > returns + 1))
      $fatal(
          1,
          "credit_return events %0d at STANDING 0, returns %0d",
          evt_returns - events_before,
          returns
      );
    class_weight = '{30, 20, 20, 10};
  endtask

  // A burst of single-cell packets for VOQ v, whose last cell and emptying report
  // are lost. Without race the next resync lap must report the VOQ exactly once
  // more, with the final sent edge. With race a new cell of the VOQ is enqueued
  // so that its count is written in the cycle the lap builds that report, at the
  // given offset from the lap's visit. A class 0 to 2 burst ends on a chunk
  // boundary, after any credit return of the idle VOQ has gone, so no return follows.
  task automatic lost_empty_case(int v, int cells, bit race, int offset, int more = 0);
    longint limit;
    drain(20000);
    run(50);
    if (voq_class(voq_t'(v)) != 2'd3) begin
      run(int'(cfg.idle_time) + 3 * VOQS + 200);
      cells = 4 + int'(seq_t'(0) - ref_model.seq[v]) % 4;
    end
    // The burst starts as a resync lap ends, so the next lap comes after the loss
    while (!u_dut.u_vs.sweep_lap) @(negedge clk);
    while (u_dut.u_vs.sweep_lap) @(negedge clk);
    // credit for the whole burst, because its reports are lost
    if (chunk_lt(dest.gedge[v], chunk_no_t'((ref_model.numbered(v) >> 2) + 4))) begin
      dest.gedge[v] = chunk_no_t'((ref_model.numbered(v) >> 2) + 4);
    end
    dest.post(cyc, dest.grant_of(v));
    run(60);
    burst_voq  = v;
    burst_at   = cyc;
    burst_left = cells;
    while (burst_left > 0) @(negedge clk);
    @(negedge clk);
    lose_final = ref_model.demand(v);
    lose_t = -1;
    lose_end = -1;
    after_loss = 0;
    lose_more = race ? 0 : more;
    lose_ret = 0;
    lost_repeats = 0;
    lose_voq = v;
    for (int k = 0; (k < 4000) && (ref_model.queued(v) != 0); k++) @(negedge clk);
    lose_end = cyc + 100;
    run(101);
    if (lose_t < 0) $fatal(1, "[%0d] VOQ %0d emptying report never built", cyc, v);
    if (seq_lt(lose_final - seq_t'(1), dest.expected[v])) begin
      $fatal(1, "[%0d] VOQ %0d destination expects %0d before the repeat, final %0d", cyc, v,
             dest.expected[v], lose_final);
    end

    // One resync period for the lap to arm, then at most two sweeps, each of
    // which steps at least every second cycle
    limit = lose_t + longint'(cfg.resync_period) + 4 * VOQS + 100;
    if (race) begin
      int lead;
      lead = 6;
      while ((cyc < limit) && !(u_dut.u_vs.sweep_lap && (int'(u_dut.u_vs.sweep_voq) == v - lead)))
      @(negedge clk);
      burst_at   = cyc + longint'(lead + offset);
      burst_left = 1;
      for (int k = 0; k < lead + 20; k++) begin
        @(negedge clk);
        if (u_dut.u_vs.u_report.build && u_dut.u_vs.u_report.lap_visit &&
            (int'(u_dut.u_vs.u_report.v) == v) && !u_dut.u_vs.heard_q[v] && u_dut.u_vs.u_report.enq_we_i &&
            (int'(u_dut.u_vs.u_report.enq_waddr_i) == v)) begin
          race_hits++;
        end
      end
      lose_voq = -1;
      drain(20000);
      run(int'(cfg.resync_period) + 4 * VOQS + 200);
      // The destination has the sent edge of every cell handed to ltx
      if (dest.expected[v] != ref_model.seq[v]) begin
        $fatal(1, "[%0d] VOQ %0d destination expects %0d, source sent up to %0d", cyc, v,
               dest.expected[v], ref_model.seq[v]);
      end
      return;
    end

    // Every lost repeat moves the limit on by one lap
    while ((cyc < lose_t + longint'(cfg.resync_period) + 4 * VOQS + 100) && (after_loss == 0))
      @(negedge clk);
    if (after_loss == 0) begin
      $fatal(1, "[%0d] VOQ %0d report %0d after the loss not sent within %0d cycles", cyc, v,
             lost_repeats + 1, int'(cfg.resync_period) + 4 * VOQS + 100);
    end
    if ((lost_repeats != more) || (lose_more != 0)) begin
      $fatal(1, "[%0d] VOQ %0d %0d repeats lost, expected %0d", cyc, v, lost_repeats, more);
    end
    if ((after_vs.sent != lose_final) || (after_vs.demand != lose_final) ||
        (after_vs.skip != lose_final)) begin
      $fatal(1, "[%0d] VOQ %0d repeat sent %0d demand %0d skip %0d, final %0d", cyc, v,
             after_vs.sent, after_vs.demand, after_vs.skip, lose_final);
    end
    if (dest.expected[v] != lose_final) begin
      $fatal(1, "[%0d] VOQ %0d destination expects %0d after the repeat, final %0d", cyc, v,
             dest.expected[v], lose_final);
    end
    run(2 * int'(cfg.resync_period) + 4 * VOQS);
    if (after_loss != 1) begin
      $fatal(1, "[%0d] VOQ %0d reported %0d times after the loss, expected once", cyc, v,
             after_loss);
    end
    $display(
        "VOQ %0d: emptying report and %0d repeats lost, last at %0d, repeated after %0d cycles, sent edge %0d",
        v, more, lose_t, after_t - lose_t, lose_final);
    lose_voq = -1;
  endtask

  // Two cells for VOQ v while ltx takes nothing: the first waits at the output and
  // the second in the output queue when the VOQ empties, so the emptying report
  // carries a sent edge one short. Nothing is lost. The next lap must report the
  // final edge once, and then the VOQ must stay quiet.
  task automatic short_edge_case(int v);
    seq_t   final_edge;
    longint first_t;
    drain(20000);
    run(50);
    while (!u_dut.u_vs.sweep_lap) @(negedge clk);
    while (u_dut.u_vs.sweep_lap) @(negedge clk);
    if (chunk_lt(dest.gedge[v], chunk_no_t'((ref_model.numbered(v) >> 2) + 4))) begin
      dest.gedge[v] = chunk_no_t'((ref_model.numbered(v) >> 2) + 4);
    end
    dest.post(cyc, dest.grant_of(v));
    run(60);
    final_edge = ref_model.numbered(v) + seq_t'(2);
    lose_final = final_edge;
    lose_end = 0;
    lose_ret = 0;
    lose_more = 0;
    after_loss = 0;
    lost_repeats = 0;
    after_list.delete();
    after_times.delete();
    lose_voq = v;
    ready_percent = 0;
    burst_voq = v;
    burst_at = cyc;
    burst_left = 2;
    while (burst_left > 0) @(negedge clk);
    for (int k = 0; (k < 4000) && (ref_model.queued(v) != 0); k++) @(negedge clk);
    run(200);
    ready_percent = 100;
    run(2 * int'(cfg.resync_period) + 8 * VOQS + 200);
    // Reports with the short edge, then exactly one with the final edge
    first_t = -1;
    after_t = -1;
    foreach (after_list[k]) begin
      vs_msg_t m;
      m = after_list[k];
      if ((m.sent == final_edge - seq_t'(2)) && (m.demand == final_edge) && (first_t < 0)) begin
        // a report of the demand before the second cell was numbered
      end else if ((m.sent == final_edge - seq_t'(1)) && (m.demand == final_edge) &&
                   (after_t < 0)) begin
        first_t = after_times[k];
      end else if ((first_t >= 0) && (after_t < 0) && (m.sent == final_edge) &&
                   (m.demand == final_edge) && (m.skip == final_edge)) begin
        after_t = after_times[k];
        if (k != after_list.size() - 1) begin
          $fatal(1, "[%0d] VOQ %0d reported %0d times once the edge was confirmed", cyc, v,
                 after_list.size() - 1 - k);
        end
        if (after_t - first_t > longint'(cfg.resync_period) + 4 * VOQS + 100) begin
          $fatal(1, "[%0d] VOQ %0d: final edge reported %0d cycles after the short one", cyc, v,
                 after_t - first_t);
        end
      end else begin
        $fatal(1, "[%0d] VOQ %0d: report %0d sent %0d demand %0d skip %0d, final edge %0d", cyc, v,
               k, m.sent, m.demand, m.skip, final_edge);
      end
    end
    if ((first_t < 0) || (after_list.size() < 2) ||
        (after_list[after_list.size()-1].sent != final_edge)) begin
      $fatal(1, "[%0d] VOQ %0d: no short emptying report followed by the final edge (%0d reports)",
             cyc, v, after_list.size());
    end
    $display("VOQ %0d: short emptying edge %0d, final edge %0d reported %0d cycles later", v,
             final_edge - seq_t'(1), final_edge, after_t - first_t);
    lose_voq = -1;
  endtask

  // Two VOQs of different destinations use up their credit while the cells that
  // reach the edge wait inside icred behind a stalled ltx, and then a GRANT of one
  // more chunk comes for each. The report of each VOQ that follows its crossing
  // cell must show the sent edge inside the new last chunk soon after the cell
  // leaves, long before a resync lap could repeat it.
  task automatic two_held_case(int node_a, int node_b);
    int     voqs      [2];
    seq_t   crossing  [2];
    longint left_t    [2];
    longint report_t  [2];
    int     old_stale;
    int     window;
    voqs[0] = int'(voq_of(node_t'(node_a), 2'd0));
    voqs[1] = int'(voq_of(node_t'(node_b), 2'd1));
    // A report due takes a few cycles through the report stage, a resync lap
    // comes every RESYNC_PERIOD (1,500 cycles or more here)
    window = 100;
    old_stale = dest.stale_percent;
    dest.stale_percent = 0;
    dest.cap[node_a] = 0;
    dest.cap[node_b] = 0;
    ready_percent = 100;
    drain(20000);
    run(int'(cfg.idle_time) + 3 * VOQS + 200);

    // Each VOQ sends all but two cells of its credit while ltx takes everything
    foreach (voqs[k]) begin
      int v;
      int room;
      v = voqs[k];
      room = int'(seq_t'({ref_model.gedge[v], 2'b00} - ref_model.numbered(v)));
      if (room < 2) begin
        dest.gedge[v] = ref_model.gedge[v] + chunk_no_t'(1);
        dest.post(cyc, dest.grant_of(v));
        run(100);
        room = int'(seq_t'({ref_model.gedge[v], 2'b00} - ref_model.numbered(v)));
      end
      if (room > 2) begin
        burst_voq  = v;
        burst_at   = cyc;
        burst_left = room - 2;
        while (burst_left > 0) @(negedge clk);
      end
    end
    burst_voq = -1;
    drain(20000);

    // With ltx stalled, the last two cells of credit and more behind them
    ready_percent = 0;
    run(4);
    foreach (voqs[k]) begin
      crossing[k] = {ref_model.gedge[voqs[k]], 2'b00} - seq_t'(1);
      burst_voq   = voqs[k];
      burst_at    = cyc;
      burst_left  = 10;
      while (burst_left > 0) @(negedge clk);
      run(20);
    end
    burst_voq = -1;
    foreach (voqs[k]) begin
      if ((ref_model.numbered(
              voqs[k]
          ) != crossing[k] + seq_t'(1)) || seq_lt(
              crossing[k], ref_model.seq[voqs[k]]
          )) begin
        $fatal(1, "[%0d] VOQ %0d: numbered %0d, at ltx %0d, crossing cell %0d", cyc, voqs[k],
               ref_model.numbered(voqs[k]), ref_model.seq[voqs[k]], crossing[k]);
      end
    end

    // One more chunk for each, taken while both crossing cells are still inside
    foreach (voqs[k]) begin
      dest.gedge[voqs[k]] = ref_model.gedge[voqs[k]] + chunk_no_t'(1);
      dest.post(cyc + k, dest.grant_of(voqs[k]));
    end
    for (
        int t = 0;
        (t < 200) && ((ref_model.gedge[voqs[0]] != dest.gedge[voqs[0]]) ||
                                  (ref_model.gedge[voqs[1]] != dest.gedge[voqs[1]]));
        t++
    ) begin
      @(negedge clk);
    end
    foreach (voqs[k]) begin
      if ((ref_model.gedge[voqs[k]] != dest.gedge[voqs[k]]) || seq_lt(
              crossing[k], ref_model.seq[voqs[k]]
          )) begin
        $fatal(1, "[%0d] VOQ %0d: GRANT of edge %0d not taken before the crossing cell left", cyc,
               voqs[k], dest.gedge[voqs[k]]);
      end
    end
    run(30);

    // ltx takes again: each crossing cell leaves and its report must follow
    ready_percent = 100;
    foreach (voqs[k]) begin
      left_t[k]   = -1;
      report_t[k] = -1;
    end
    for (int t = 0; (t < 4 * window) && ((report_t[0] < 0) || (report_t[1] < 0)); t++) begin
      @(negedge clk);
      foreach (voqs[k]) begin
        if ((left_t[k] < 0) && seq_lt(crossing[k], ref_model.seq[voqs[k]])) left_t[k] = cyc;
        if ((left_t[k] >= 0) && (report_t[k] < 0) && vs_valid && vs_ready && !vs.restart &&
            (int'(voq_of(
                vs.peer, vs.cls
            )) == voqs[k]) && !seq_lt(
                vs.sent, crossing[k] + seq_t'(1)
            ))
          report_t[k] = cyc;
      end
    end
    foreach (voqs[k]) begin
      if (left_t[k] < 0) $fatal(1, "[%0d] VOQ %0d: crossing cell never left", cyc, voqs[k]);
      if ((report_t[k] < 0) || (report_t[k] - left_t[k] > longint'(window))) begin
        $fatal(1, "[%0d] VOQ %0d: no report of sent edge %0d within %0d cycles of its cell", cyc,
               voqs[k], crossing[k] + seq_t'(1), window);
      end
    end
    $display("two VOQs held at their last chunk: reported %0d and %0d cycles after their cells",
             report_t[0] - left_t[0], report_t[1] - left_t[1]);

    // Credit for the cells left behind
    foreach (voqs[k]) begin
      dest.gedge[voqs[k]] = dest.gedge[voqs[k]] + chunk_no_t'(4);
      dest.post(cyc, dest.grant_of(voqs[k]));
    end
    dest.cap[node_a]   = 4;
    dest.cap[node_b]   = 4;
    dest.stale_percent = old_stale;
    drain(20000);
  endtask

  // A class 0 to 2 VOQ stops inside a chunk and its credit return is lost, with
  // more of its repeats. Each repeat must carry the returned range, and once one
  // arrives the VOQ must stay quiet.
  task automatic lost_return_case(int v, int more);
    seq_t old_edge;
    seq_t new_edge;
    int   cells;
    drain(20000);
    run(int'(cfg.idle_time) + 3 * VOQS + 200);
    while (!u_dut.u_vs.sweep_lap) @(negedge clk);
    while (u_dut.u_vs.sweep_lap) @(negedge clk);
    if (chunk_lt(dest.gedge[v], chunk_no_t'((ref_model.numbered(v) >> 2) + 4))) begin
      dest.gedge[v] = chunk_no_t'((ref_model.numbered(v) >> 2) + 4);
    end
    dest.post(cyc, dest.grant_of(v));
    run(60);
    cells = 5 + int'(seq_t'(0) - ref_model.seq[v]) % 4 + $urandom % 3;
    old_edge = ref_model.numbered(v) + seq_t'(cells);
    new_edge = round_up(old_edge);
    if (old_edge[1:0] == 2'd0) $fatal(1, "return case ends on a chunk boundary");
    burst_voq  = v;
    burst_at   = cyc;
    burst_left = cells;
    while (burst_left > 0) @(negedge clk);
    for (int k = 0; (k < 4000) && (ref_model.queued(v) != 0); k++) @(negedge clk);
    run(100);
    lose_final = new_edge;
    lose_end = 0;
    lose_more = 0;
    lose_ret = 1 + more;
    lost_repeats = 0;
    after_loss = 0;
    lose_t = -1;
    lose_voq = v;
    for (int k = 0; (k < int'(cfg.idle_time) + 8 * VOQS + 1000) && (lost_repeats == 0); k++)
      @(negedge clk);
    if (lost_repeats == 0) $fatal(1, "[%0d] VOQ %0d: no credit return", cyc, v);
    while ((cyc < lose_t + longint'(cfg.resync_period) + 4 * VOQS + 100) && (after_loss == 0))
      @(negedge clk);
    if ((after_loss == 0) || (lost_repeats != 1 + more)) begin
      $fatal(1, "[%0d] VOQ %0d: return repeat %0d not sent within a lap", cyc, v, lost_repeats + 1);
    end
    if ((after_vs.skip != old_edge) || (after_vs.sent != new_edge) ||
        (after_vs.demand != new_edge)) begin
      $fatal(1, "[%0d] VOQ %0d: return repeat skip %0d sent %0d demand %0d, expected %0d %0d", cyc,
             v, after_vs.skip, after_vs.sent, after_vs.demand, old_edge, new_edge);
    end
    run(2 * int'(cfg.resync_period) + 4 * VOQS);
    if (after_loss != 1) begin
      $fatal(1, "[%0d] VOQ %0d reported %0d times after the return arrived", cyc, v,
             after_loss - 1);
    end
    $display("VOQ %0d: credit return %0d to %0d and %0d repeats lost, repeated with its range", v,
             old_edge, new_edge, more);
    lose_voq = -1;
  endtask

  function automatic grant_msg_t restart_grant(int d);
    grant_msg_t msg;
    msg = '0;
    msg.peer = node_t'(d);
    msg.cls = 2'd0;
    msg.epoch = dest.epoch[d];
    msg.restart = 1'b1;
    msg.sent_edge = seq_t'(dest.guard());
    msg.grant_edge = chunk_no_t'(dest.guard() >> $bits(seq_t));
    return msg;
  endfunction

  // Directed cases for the table pipelines; the reference model checks every cell and
  // report, and each case must show at the ports that its hazard happened
  function automatic bit offered_to(int d);
    return (cell_valid && (int'(tx_cell.dst) == d)) || (c3_valid && (int'(tx_c3.dst) == d)) ||
        (vs_valid && (int'(vs.peer) == d));
  endfunction

  task automatic enable_peer(int d);
    for (int c = 0; c < NUM_CLASSES; c++) open_cells[voq_of(node_t'(d), class_t'(c))] = 0;
    peers[d] = 1'b1;
    set_peers(peers);
    traffic_nodes.push_back(d);
    wait_adopt(d);
  endtask

  // A cell and a VOQ_STATE to one peer stay offered because ltx holds them, and the
  // peer is disabled and enabled again. Both are withdrawn at the disable, the cell's
  // slot is released once, and neither is taken after the peer is enabled again.
  task automatic held_offer_case();
    int d;
    int held;
    int cells_before;
    int vs_before;
    ref_model.stall_check = 1'b0;
    traffic_on = 1'b1;
    d = traffic_nodes[traffic_nodes.size()-1];
    hold_node = d;
    for (int k = 0; k < 5000; k++) begin
      if (vs_valid && (int'(vs.peer) == d) && ((cell_valid && (int'(tx_cell.dst) == d)) ||
                                               (c3_valid && (int'(tx_c3.dst) == d))))
        break;
      run(1);
    end
    held = int'(cell_valid && (int'(tx_cell.dst) == d)) + int'(c3_valid && (int'(tx_c3.dst) == d));
    if (!(vs_valid && (int'(vs.peer) == d)) || (held == 0)) begin
      $fatal(1, "[%0d] no cell and VOQ_STATE to %0d held", cyc, d);
    end
    cells_before = pulled_cells;
    vs_before = pulled_vs;
    traffic_nodes.delete(traffic_nodes.size() - 1);
    peers[d] = 1'b0;
    set_peers(peers);
    run(SETTLE);
    if (offered_to(d)) begin
      $fatal(1, "[%0d] offers to %0d still up %0d cycles after its disable", cyc, d, SETTLE);
    end
    run(int'(cfg.guard_time) + 200);
    if ((pulled_cells != cells_before + held) || (pulled_vs != vs_before + 1) ||
        (pulled_slots.size() != 0)) begin
      $fatal(1, "[%0d] %0d of %0d cells and %0d VOQ_STATE withdrawn at the disable of %0d", cyc,
             pulled_cells - cells_before, held, pulled_vs - vs_before, d);
    end
    $display("offers held at a peer disable: peer %0d, %0d cells and a VOQ_STATE withdrawn", d,
             held);
    hold_node = -1;
    enable_peer(d);
    run(2000);
    ref_model.arm_stall(cyc);
  endtask

  // A peer is disabled while one of its VOQs is picked in every cycle and cells keep
  // arriving for it, so its flushes run while its last picked cells commit. The
  // enqueues hold back only the flush of their own VOQ, which is not of class 0.
  // Trials go on until a flush of the peer is in P2 in the cycle its disable is
  // applied.
  task automatic flush_apply_case();
    int d;
    int v;
    int trials;
    ref_model.stall_check = 1'b0;
    traffic_on = 1'b0;
    ready_percent = 100;
    drain(20000);
    flush_apply_hits = 0;
    for (trials = 0; (trials < 16) && (flush_apply_hits == 0); trials++) begin
      flush_ready_percent = (trials % 2 == 0) ? 100 : 60;
      d = traffic_nodes[1+trials%(traffic_nodes.size()-1)];
      v = int'(voq_of(node_t'(d), class_t'(1 + trials % 2)));
      dest.gedge[v] = dest.gedge[v] + chunk_no_t'(160);
      dest.post(cyc, dest.grant_of(v));
      force_voq = v;
      force_period = 1;
      force_limit = 8;
      force_cells = 6;
      run(100 + trials);
      foreach (traffic_nodes[k]) begin
        if (traffic_nodes[k] == d) begin
          traffic_nodes.delete(k);
          break;
        end
      end
      peers[d] = 1'b0;
      set_peers(peers);
      run(2 + trials % 4);
      force_voq = -1;
      run(int'(cfg.guard_time) + 200);
      enable_peer(d);
      run(300);
    end
    $display("flush meeting the disable of its peer: %0d in %0d trials", flush_apply_hits, trials);
    if (flush_apply_hits == 0) $fatal(1, "no flush met the disable of its peer");
    flush_ready_percent = 60;
    ready_percent = 60;
    traffic_on = 1'b1;
    run(1000);
    ref_model.arm_stall(cyc);
  endtask

  task automatic hazard_cases();
    int d;
    int v;
    traffic_on = 1'b0;
    class_ok_percent = 100;
    class_ok <= '1;
    ready_percent = 100;
    vs_ready_percent = 80;
    d = traffic_nodes[0];
    for (int n = 0; n < NUM_NODES; n++) dest.cap[n] = 4;
    dest.lose_ack_percent = 0;
    drain(20000);
    ref_model.arm_stall(cyc);

    // Back-to-back dequeues of one VOQ while its GRANTs arrive, across two resync laps.
    // The destination grants one chunk ahead, so the VOQ often runs on its last
    // cells of credit when a GRANT meets a pick.
    dest.cap[d] = 1;
    v = int'(voq_of(node_t'(d), 2'd0));
    force_voq = v;
    force_period = 1;
    force_limit = 12;
    force_cells = 6;
    run(2 * int'(cfg.resync_period) + 4 * VOQS);
    force_voq = -1;
    drain(20000);
    dest.cap[d] = 4;
    $display("back-to-back dequeues meeting a GRANT: %0d, reports meeting a numbering: %0d",
             hz_b2b_grant, hz_vs_numbered);
    $display("resync laps meeting back-to-back dequeues: %0d", hz_resync_deq);
    if (hz_b2b_grant == 0) $fatal(1, "no back-to-back dequeue met a GRANT");
    if (hz_resync_deq == 0) $fatal(1, "no resync lap met back-to-back dequeues");

    // Enqueue and dequeue of one VOQ in one cycle with one cell queued: with credit
    // granted far ahead, every cell leaves at the first chance
    v = int'(voq_of(node_t'(d), 2'd1));
    dest.gedge[v] = dest.gedge[v] + chunk_no_t'(160);
    dest.post(cyc, dest.grant_of(v));
    force_voq = v;
    force_period = 2;
    force_limit = 2;
    force_cells = 1;
    run(400);
    hz_max_wait   = 0;
    hz_track_wait = 1'b1;
    run(600);
    hz_track_wait = 1'b0;
    force_voq = -1;
    drain(20000);
    $display("enqueue and dequeue of one cell in one cycle: %0d, longest wait %0d cycles",
             hz_enq_deq_one, hz_max_wait);
    if (hz_enq_deq_one == 0) $fatal(1, "no enqueue met a dequeue of the last cell");
    // Two cycles from enqueue to dequeue, plus a cycle for each credit return of an
    // idle VOQ elsewhere that holds the scheduler. A count lost in the hazard leaves
    // the last cell of the stream behind, which the drain below finds.
    if (hz_max_wait > 6)
      $fatal(1, "a cell waited %0d cycles in an otherwise idle VOQ", hz_max_wait);
    if (hz_vs_numbered == 0) $fatal(1, "no report was built while its VOQ was numbered");
    $display("confirming GRANT meeting a pick: %0d", hz_confirm_pick);
    if (hz_confirm_pick == 0) $fatal(1, "no confirming GRANT met a pick of its VOQ");

    // A GRANT and then a restart of one destination in consecutive cycles, then the
    // adopt and a GRANT in consecutive cycles
    force_voq = int'(voq_of(node_t'(d), 2'd0));
    force_period = 3;
    force_limit = 8;
    force_cells = 4;
    run(200);
    begin
      grant_msg_t more;
      v = int'(voq_of(node_t'(d), 2'd0));
      dest.gedge[v] = dest.gedge[v] + chunk_no_t'(1);
      more = dest.grant_of(v);
      dest.post(cyc + 2, more);
      dest.dest_reset(d, cyc + 2);
    end
    wait_restart_ack_posted(d);
    wait_adopt(d);
    run(2000);
    force_voq = -1;
    drain(20000);
    $display("GRANT then restart: %0d, adopt then GRANT: %0d", hz_grant_restart, hz_ack_grant);
    if (hz_grant_restart == 0) $fatal(1, "no GRANT met a restart of its destination");
    if (hz_ack_grant == 0) $fatal(1, "no adopt met a GRANT of its destination");

    // Credit returns meeting enqueues and dequeues of their VOQs: every VOQ of the
    // set is left idle inside a chunk, and as the sweep returns them one by one an
    // enqueue is aimed at the next one's return
    trickle_voqs.delete();
    foreach (traffic_nodes[k]) begin
      for (int c = 0; c < 3; c++) begin
        trickle_voqs.push_back(int'(voq_of(node_t'(traffic_nodes[k]), class_t'(c))));
      end
    end
    trickle_voqs.sort();
    for (int round = 0; (round < 60) && (hz_return_tight < 3); round++) begin
      react_on = 1'b0;
      foreach (trickle_voqs[k]) plan_t[trickle_voqs[k]] = cyc + k;
      run(trickle_voqs.size() + 50);
      drain(20000);
      react_on = 1'b1;
      run(int'(cfg.idle_time) + 6 * VOQS);
    end
    react_on = 1'b0;
    trickle_voqs.delete();
    drain(20000);
    $display(
        "credit returns meeting an enqueue of their VOQ: %0d, in the decision cycle or the next: %0d",
        hz_return_deq, hz_return_tight);
    if (hz_return_tight < 3) $fatal(1, "too few credit returns met an enqueue of their VOQ");

    // Lost emptying reports: class 0 stopping on a chunk boundary, then class 3,
    // then the repeat meeting a new enqueue of its VOQ
    begin
      int node;
      node = traffic_nodes[0];
      foreach (traffic_nodes[k]) if (traffic_nodes[k] > node) node = traffic_nodes[k];
      v = int'(voq_of(node_t'(node), 2'd0));
      for (int more = 0; more < 3; more++) lost_empty_case(v, 0, 1'b0, 0, more);
      v = int'(voq_of(node_t'(node), 2'd3));
      for (int more = 0; more < 3; more++) lost_empty_case(v, 1 + $urandom % 3, 1'b0, 0, more);
      short_edge_case(v);
      v = int'(voq_of(node_t'(node), 2'd1));
      for (int more = 0; more < 2; more++) lost_return_case(v, more);
      $display("credit returns repeated with their range: %0d", ref_model.ret_repeats);
      if (ref_model.ret_repeats == 0) $fatal(1, "no credit return was repeated");
      v = int'(voq_of(node_t'(node), 2'd3));
      foreach (race_offsets[k]) begin
        if (race_hits < 2) lost_empty_case(v, 1 + $urandom % 3, 1'b1, race_offsets[k]);
      end
      $display("lost emptying reports repeated in the cycle of an enqueue: %0d", race_hits);
      if (race_hits == 0) $fatal(1, "no repeat met an enqueue of its VOQ");
    end

    // Two VOQs held at their last chunk at once
    begin
      int other;
      other = -1;
      foreach (traffic_nodes[k]) if (traffic_nodes[k] != d) other = traffic_nodes[k];
      if (other < 0) $fatal(1, "one traffic node only, no second VOQ to hold");
      two_held_case(d, other);
    end

    dest.lose_ack_percent = 20;
    ready_percent = 60;
    vs_ready_percent = 60;
    class_ok_percent = 90;
    for (int n = 0; n < NUM_NODES; n++) dest.cap[n] = 2 + $urandom % 6;
  endtask

  // The destination has seen our RESTART and queued its answer; a GRANT of the new
  // epoch is queued right behind it
  task automatic wait_restart_ack_posted(int d);
    for (int k = 0; k < 20000; k++) begin
      @(negedge clk);
      foreach (dest.queue[j]) begin
        if (dest.queue[j].msg.restart_ack && (dest.queue[j].msg.peer == node_t'(d)) &&
            (dest.queue[j].msg.epoch == dest.epoch[d])) begin
          int v;
          v = int'(voq_of(node_t'(d), 2'd0));
          dest.gedge[v] = chunk_no_t'(2);
          dest.post(dest.queue[j].due, dest.grant_of(v));
          return;
        end
      end
    end
    $fatal(1, "no RESTART_ACK queued for %0d", d);
  endtask

  task automatic wait_adopt(int d);
    for (int k = 0; k < 20000; k++) begin
      @(negedge clk);
      if (ref_model.sync[d] && (cyc - ref_model.adopt_t[d] < 10)) return;
    end
    $fatal(1, "no adopt for %0d", d);
  endtask

endmodule
