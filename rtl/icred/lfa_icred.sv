// Ingress credit and dequeue. Per VOQ we keep the next sequence number, the grant
// edge and the queued cells, pick one VOQ a cycle for ibuf to dequeue, and number
// the cells as their descriptors come back, just before they go to ltx. VOQ_STATE
// messages are flagged per VOQ and built from the live counters when ltx takes
// them, and the restart exchange with each destination runs beside the data path.

`include "lfa_assert.svh"

module lfa_icred
  import lfa_pkg::*;
(
    input  logic                         clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  cfg_t                         cfg_i,
    // ibuf
    input  logic       [    NUM_VOQ-1:0] nonempty_i,
    input  logic                         enq_valid_i,
    input  voq_t                         enq_voq_i,
    output logic                         deq_valid_o,
    output voq_t                         deq_voq_o,
    input  logic                         deq_valid_i,
    input  voq_t                         deq_voq_i,
    input  cell_desc_t                   deq_desc_i,
    output logic                         rel_valid_o,
    output islot_t                       rel_slot_o,
    output class_t                       rel_class_o,
    output logic                         flush_valid_o,
    output voq_t                         flush_voq_o,
    input  logic                         flush_ready_i,
    // ltx
    input  logic       [NUM_CLASSES-1:0] class_ok_i,
    output logic                         cell_valid_o,
    input  logic                         cell_ready_i,
    output tx_cell_t                     cell_o,
    output logic                         vs_valid_o,
    input  logic                         vs_ready_i,
    output vs_msg_t                      vs_o,
    // GRANT from lrx
    input  logic                         grant_valid_i,
    output logic                         grant_ready_o,
    input  grant_msg_t                   grant_i,
    output logic       [  NUM_NODES-1:0] peer_sync_o,
    output icred_evt_t                   evt_o
);

  // Cells picked and not yet numbered, per output queue
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned RES_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned PEND_W = RES_W;
  localparam int unsigned NOW_W = TIMER_W + 1;
  localparam int unsigned STAMP_W = NOW_W - VOQ_W;

  typedef logic [PEND_W-1:0] pend_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [NOW_W-1:0] now_t;

  typedef struct packed {
    voq_t       voq;
    cell_desc_t desc;
  } out_entry_t;

  typedef enum logic [1:0] {
    APPLY_RESTART,
    APPLY_ADOPT,
    APPLY_DISABLE
  } apply_e;

  function automatic chunk_no_t chunk_of(seq_t seq);
    return chunk_no_t'(seq >> 2);
  endfunction

  function automatic chunk_no_t chunk_up(seq_t seq);
    return chunk_no_t'((seq + seq_t'(3)) >> 2);
  endfunction

  // Free-running time and static configuration
  now_t now_q;
  logic enable_q;
  logic [NUM_NODES-1:0] peer_en_q;
  logic [NUM_CLASSES-1:0] class_ok_q;
  now_t holdoff_q;
  logic holdoff_done_q;
  stamp_t now_coarse;

  assign now_coarse = now_q[NOW_W-1:VOQ_W];

  // Per-VOQ state. It is kept in flops because enqueue, dequeue, numbering, grant,
  // walker and report build all read and write it in one cycle, more ports than a
  // register-file macro has; each array stays at or below 4,096 bits.
  logic [IBUF_CNT_W-1:0] icnt_q[NUM_VOQ];
  pend_t pend_q[NUM_VOQ];
  seq_t seq_q[NUM_VOQ];
  chunk_no_t gedge_q[NUM_VOQ];
  seq_t ldem_q[NUM_VOQ];
  stamp_t stamp_q[NUM_VOQ];
  logic [NUM_VOQ-1:0] cred1_q;
  logic [NUM_VOQ-1:0] cred2_q;
  logic [NUM_VOQ-1:0] open_q;
  logic [NUM_VOQ-1:0] drop_q;
  logic [NUM_VOQ-1:0] vs_pend_q;

  // Per-destination state
  logic [NUM_NODES-1:0] sync_q;
  epoch_t epoch_q[NUM_NODES];
  logic [NUM_NODES-1:0] rst_pend_q;
  logic [NUM_NODES-1:0] guard_on_q;
  now_t gstamp_q[NUM_NODES];
  logic [NUM_NODES-1:0] dis_pend_q;
  logic [NUM_NODES-1:0] flush_pend_q;

  // ---------------------------------------------------------------------------
  // Eligibility and pick
  // ---------------------------------------------------------------------------

  logic pick_valid;
  voq_t pick_voq;
  logic [NUM_CLASSES-1:0][NUM_NODES-1:0] elig;
  logic [NUM_NODES-1:0] drained;
  logic [RES_W-1:0] res_hi_q;
  logic [RES_W-1:0] res_lo_q;

  // The VOQ in pick_valid is dequeued this cycle and its counters move only at
  // the clock edge, so it may be picked again only with a second cell and credit.
  always_comb begin
    for (int v = 0; v < NUM_VOQ; v++) begin
      logic base;
      logic again;
      logic second;
      base = enable_q && peer_en_q[voq_node(voq_t'(v))] && sync_q[voq_node(voq_t'(v))] &&
          nonempty_i[v];
      again = pick_valid && (pick_voq == voq_t'(v));
      second = (icnt_q[v] > IBUF_CNT_W'(1)) && cred2_q[v];
      elig[voq_class(voq_t'(v))][voq_node(voq_t'(v))] = base &&
          (drop_q[v] ? (pend_q[v] == '0) && !again : cred1_q[v] && (!again || second));
    end
  end

  always_comb begin
    for (int node = 0; node < NUM_NODES; node++) begin
      drained[node] = !(pick_valid && (voq_node(pick_voq) == node_t'(node)));
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (pend_q[voq_of(node_t'(node), class_t'(cls))] != '0) begin
          drained[node] = 1'b0;
        end
      end
    end
  end

  logic charge_valid;
  logic [LEN_W:0] charge_bytes;
  logic take_hi;
  logic take_lo;

  assign charge_valid = deq_valid_i;
  assign charge_bytes = {1'b0, deq_desc_i.len_m1} + (LEN_W + 1)'(1);

  lfa_icred_sched u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .elig_i        (elig),
      .class_ok_i    (class_ok_q),
      .hi_room_i     (res_hi_q < RES_W'(OUT_DEPTH)),
      .lo_room_i     (res_lo_q < RES_W'(OUT_DEPTH)),
      .quantum_i     (cfg_i.dwrr_quantum),
      .charge_valid_i(charge_valid),
      .charge_class_i(voq_class(deq_voq_i)),
      .charge_bytes_i(charge_bytes),
      .take_hi_o     (take_hi),
      .take_lo_o     (take_lo),
      .pick_valid_o  (pick_valid),
      .pick_voq_o    (pick_voq)
  );

  assign deq_valid_o = pick_valid;
  assign deq_voq_o   = pick_voq;

  // ---------------------------------------------------------------------------
  // Descriptor queues and numbering
  // ---------------------------------------------------------------------------

  logic hi_push;
  logic lo_push;
  logic hi_pop;
  logic lo_pop;
  logic hi_valid;
  logic lo_valid;
  out_entry_t hi_head;
  out_entry_t lo_head;
  out_entry_t deq_entry;
  logic [RES_W-1:0] hi_count;
  logic [RES_W-1:0] lo_count;

  assign deq_entry = '{voq: deq_voq_i, desc: deq_desc_i};
  assign hi_push   = deq_valid_i && (voq_class(deq_voq_i) == 2'd3);
  assign lo_push   = deq_valid_i && (voq_class(deq_voq_i) != 2'd3);

  lfa_icred_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(out_entry_t))
  ) u_hi_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (hi_push),
      .data_i (deq_entry),
      .pop_i  (hi_pop),
      .valid_o(hi_valid),
      .data_o (hi_head),
      .count_o(hi_count)
  );

  lfa_icred_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(out_entry_t))
  ) u_lo_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (lo_push),
      .data_i (deq_entry),
      .pop_i  (lo_pop),
      .valid_o(lo_valid),
      .data_o (lo_head),
      .count_o(lo_count)
  );

  // Commit: the head cell is numbered and sent, or released to ibuf
  out_entry_t cm_entry;
  voq_t cm_voq;
  node_t cm_node;
  logic cm_have;
  logic cm_drop_reason;
  logic cm_valid;
  logic cm_send;
  logic cm_drop;
  logic cm_enq_same;
  logic [IBUF_CNT_W:0] cm_left;
  seq_t cm_seq_next;
  logic cell_valid_q;
  tx_cell_t cell_q;
  logic out_free;

  assign cm_have = hi_valid || lo_valid;
  assign cm_entry = hi_valid ? hi_head : lo_head;
  assign cm_voq = cm_entry.voq;
  assign cm_node = voq_node(cm_voq);
  assign cm_drop_reason = !peer_en_q[cm_node] || !sync_q[cm_node] || drop_q[cm_voq];
  assign out_free = !cell_valid_q || cell_ready_i;
  assign cm_valid = enable_q && cm_have && (cm_drop_reason || out_free);
  assign cm_send = cm_valid && !cm_drop_reason;
  assign cm_drop = cm_valid && cm_drop_reason;
  assign hi_pop = cm_valid && hi_valid;
  assign lo_pop = cm_valid && !hi_valid;
  assign cm_enq_same = enq_valid_i && (enq_voq_i == cm_voq);
  assign cm_left = {1'b0, icnt_q[cm_voq]} + (IBUF_CNT_W + 1)'(pend_q[cm_voq]) +
      (IBUF_CNT_W + 1)'(cm_enq_same) - (IBUF_CNT_W + 1)'(1);
  assign cm_seq_next = seq_q[cm_voq] + seq_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_valid_q <= 1'b0;
      cell_q       <= '0;
      res_hi_q     <= '0;
      res_lo_q     <= '0;
    end else begin
      if (cm_send) begin
        cell_valid_q <= 1'b1;
        cell_q <= '{
            slot: cm_entry.desc.slot,
            dst: cm_node,
            cls: voq_class(cm_voq),
            epoch: epoch_q[cm_node],
            seq: seq_q[cm_voq],
            len_m1: cm_entry.desc.len_m1,
            first: cm_entry.desc.first,
            last: cm_entry.desc.last,
            aborted: cm_entry.desc.aborted
        };
      end else if (cell_ready_i) begin
        cell_valid_q <= 1'b0;
      end
      res_hi_q <= res_hi_q + RES_W'(take_hi) - RES_W'(hi_pop);
      res_lo_q <= res_lo_q + RES_W'(take_lo) - RES_W'(lo_pop);
    end
  end

  assign cell_valid_o = cell_valid_q;
  assign cell_o = cell_q;

  // Released slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_o <= 1'b0;
      rel_slot_o  <= '0;
      rel_class_o <= '0;
    end else begin
      rel_valid_o <= cm_drop;
      if (cm_drop) begin
        rel_slot_o  <= cm_entry.desc.slot;
        rel_class_o <= voq_class(cm_voq);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // GRANT intake
  // ---------------------------------------------------------------------------

  logic grant_valid_q;
  grant_msg_t grant_q;
  node_t g_node;
  voq_t g_voq;
  logic g_peer_ok;
  logic g_is_ack;
  logic g_is_restart;
  logic g_in_guard;
  logic g_ack_new;
  logic g_restart_new;
  logic g_needs_apply;
  logic g_normal;
  logic g_kill;
  logic g_apply;
  logic g_take;
  logic g_done;
  logic drop_needs_b;

  assign g_node = grant_q.peer;
  assign g_voq = voq_of(grant_q.peer, grant_q.cls);
  assign g_peer_ok = enable_q && peer_en_q[g_node];
  assign g_is_ack = grant_q.restart_ack;
  assign g_is_restart = grant_q.restart && !grant_q.restart_ack;
  assign g_in_guard = guard_on_q[g_node] && ((now_q - gstamp_q[g_node]) < now_t'(cfg_i.guard_time));
  // A synchronised source takes no answer at all, and a restarting one only a new epoch,
  // because a repeated answer from an earlier restart may still be in flight.
  assign g_ack_new = g_is_ack && holdoff_done_q && !sync_q[g_node] &&
      (grant_q.epoch != epoch_q[g_node]);
  assign g_restart_new = g_is_restart && !g_in_guard;
  assign g_needs_apply = grant_valid_q && g_peer_ok && (g_ack_new || g_restart_new);
  assign g_normal = g_peer_ok && !g_is_ack && !grant_q.restart && sync_q[g_node] &&
      (grant_q.epoch == epoch_q[g_node]) && chunk_lt(
      gedge_q[g_voq], grant_q.grant_edge
  );

  // A dropped cell moves its VOQ's credit edge back; that recompute shares the
  // grant's port, so a grant for another VOQ waits a cycle.
  assign drop_needs_b = cm_drop && !(pick_valid && (pick_voq == cm_voq));
  assign g_take = grant_valid_q && g_normal && !(drop_needs_b && (cm_voq != g_voq));

  // A grant that arrives while the sent edge waits at the start of the new last
  // chunk counts as entering it; a cell sent in the same cycle is seen by commit.
  logic g_last_chunk;
  assign g_last_chunk = g_take && !(cm_send && (cm_voq == g_voq)) && (chunk_of(
      seq_q[g_voq]
  ) == grant_q.grant_edge - chunk_no_t'(1)) && ((icnt_q[g_voq] != '0) || (pend_q[g_voq] != '0));

  // Sent edge entering the last granted chunk with cells still queued
  logic cm_last_chunk;
  chunk_no_t cm_edge;
  assign cm_edge = (g_take && (g_voq == cm_voq)) ? grant_q.grant_edge : gedge_q[cm_voq];
  assign cm_last_chunk = (cm_seq_next[1:0] == 2'd0) && (chunk_of(
      cm_seq_next
  ) == cm_edge - chunk_no_t'(1)) && (cm_left != '0);

  // Restart and adopt first stop the destination, then wait for its cells in flight
  assign g_kill = g_needs_apply && sync_q[g_node];
  assign g_apply = g_needs_apply && !sync_q[g_node] && drained[g_node];
  assign g_done = grant_valid_q && (g_needs_apply ? g_apply : (g_normal ? g_take : 1'b1));
  assign grant_ready_o = !grant_valid_q || g_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_q <= 1'b0;
      grant_q       <= '0;
    end else if (grant_ready_o) begin
      grant_valid_q <= grant_valid_i;
      if (grant_valid_i) begin
        grant_q <= grant_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Destination-wide changes: restart, adopt, disable
  // ---------------------------------------------------------------------------

  logic   dis_found;
  node_t  dis_node;
  logic   ap_valid;
  node_t  ap_node;
  apply_e ap_kind;

  lfa_icred_rr #(
      .WIDTH(NUM_NODES)
  ) u_dis_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (dis_pend_q & ~peer_en_q & drained),
      .last_i ('0),
      .valid_o(dis_found),
      .idx_o  (dis_node)
  );

  always_comb begin
    ap_valid = g_apply || dis_found;
    ap_node  = g_apply ? g_node : dis_node;
    ap_kind  = APPLY_DISABLE;
    if (g_apply) begin
      ap_kind = g_ack_new ? APPLY_ADOPT : APPLY_RESTART;
    end
  end

  // ---------------------------------------------------------------------------
  // Background walker and VOQ_STATE output
  // ---------------------------------------------------------------------------

  voq_t walk_voq;
  node_t walk_node;
  logic walk_block;
  logic walk_report;
  logic walk_restart;
  logic walk_guard_end;
  logic ret_push;
  logic ret_room;
  vs_msg_t ret_msg;
  seq_t walk_seq_new;
  logic sel_valid;
  voq_t sel_voq;
  node_t sel_node;
  logic vs_take;
  logic vs_take_restart;
  node_t vs_take_node;
  voq_t vs_take_voq;
  logic vs_built;
  seq_t vs_built_demand;
  logic restart_sent;
  logic [NUM_NODES-1:0] rst_req;

  assign walk_node = voq_node(walk_voq);
  assign walk_block = (sel_valid && (sel_voq == walk_voq)) || (g_take && (g_voq == walk_voq)) ||
      (ap_valid && (ap_node == walk_node));

  lfa_icred_walk u_walk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .resync_period_i(cfg_i.resync_period),
      .guard_time_i   (cfg_i.guard_time),
      .idle_time_i    (cfg_i.idle_time),
      .now_i          (now_q),
      .enable_i       (enable_q),
      .walk_voq_o     (walk_voq),
      .icnt_i         (icnt_q[walk_voq]),
      .pend_zero_i    (pend_q[walk_voq] == '0),
      .seq_i          (seq_q[walk_voq]),
      .ldem_i         (ldem_q[walk_voq]),
      .stamp_i        (stamp_q[walk_voq]),
      .epoch_i        (epoch_q[walk_node]),
      .sync_i         (sync_q[walk_node]),
      .peer_en_i      (peer_en_q[walk_node]),
      .gstamp_i       (gstamp_q[walk_node]),
      .block_i        (walk_block),
      .ret_room_i     (ret_room),
      .report_o       (walk_report),
      .restart_o      (walk_restart),
      .guard_end_o    (walk_guard_end),
      .ret_push_o     (ret_push),
      .ret_msg_o      (ret_msg),
      .seq_new_o      (walk_seq_new)
  );

  assign sel_node = voq_node(sel_voq);
  assign rst_req  = rst_pend_q & peer_en_q & ~sync_q & {NUM_NODES{holdoff_done_q}};

  lfa_icred_vs u_vs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_q),
      .holdoff_done_i(holdoff_done_q),
      .vs_pend_i     (vs_pend_q),
      .rst_req_i     (rst_req),
      .ret_push_i    (ret_push),
      .ret_msg_i     (ret_msg),
      .ret_room_o    (ret_room),
      .sel_valid_o   (sel_valid),
      .sel_voq_o     (sel_voq),
      .sel_seq_i     (seq_q[sel_voq]),
      .sel_queued_i  (seq_t'(icnt_q[sel_voq]) + seq_t'(pend_q[sel_voq])),
      .sel_epoch_i   (epoch_q[sel_node]),
      .sel_sync_i    (sync_q[sel_node]),
      .sel_peer_en_i (peer_en_q[sel_node]),
      .take_o        (vs_take),
      .take_restart_o(vs_take_restart),
      .take_node_o   (vs_take_node),
      .take_voq_o    (vs_take_voq),
      .built_o       (vs_built),
      .built_demand_o(vs_built_demand),
      .restart_sent_o(restart_sent),
      .vs_valid_o    (vs_valid_o),
      .vs_ready_i    (vs_ready_i),
      .vs_o          (vs_o)
  );

  // ---------------------------------------------------------------------------
  // Peer flush
  // ---------------------------------------------------------------------------

  logic   flush_active_q;
  node_t  flush_node_q;
  class_t flush_class_q;
  logic   flush_found;
  node_t  flush_pick;
  logic   flush_hit;

  lfa_icred_rr #(
      .WIDTH(NUM_NODES)
  ) u_flush_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (flush_pend_q),
      .last_i ('0),
      .valid_o(flush_found),
      .idx_o  (flush_pick)
  );

  assign flush_valid_o = flush_active_q;
  assign flush_voq_o = voq_of(flush_node_q, flush_class_q);
  assign flush_hit = flush_active_q && flush_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_active_q <= 1'b0;
      flush_node_q   <= '0;
      flush_class_q  <= '0;
    end else if (!flush_active_q) begin
      if (flush_found) begin
        flush_active_q <= 1'b1;
        flush_node_q   <= flush_pick;
        flush_class_q  <= '0;
      end
    end else if (flush_ready_i) begin
      flush_class_q <= flush_class_q + class_t'(1);
      if (flush_class_q == 2'd3) begin
        flush_active_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Credit recompute ports
  // ---------------------------------------------------------------------------

  function automatic logic [1:0] credit_bits(seq_t next_seq, chunk_no_t edge_no);
    return {
      chunk_lt(chunk_of(next_seq + seq_t'(1)), edge_no), chunk_lt(chunk_of(next_seq), edge_no)
    };
  endfunction

  // Port A follows the dequeue, port B a grant or a dropped cell
  seq_t a_sum;
  chunk_no_t a_edge;
  logic b_valid;
  voq_t b_voq;
  seq_t b_sum;
  chunk_no_t b_edge;

  assign a_sum = seq_q[pick_voq] + seq_t'(pend_q[pick_voq]) + seq_t'(1) -
      seq_t'(cm_drop && (cm_voq == pick_voq));
  assign a_edge = (g_take && (g_voq == pick_voq)) ? grant_q.grant_edge : gedge_q[pick_voq];
  assign b_voq = g_take ? g_voq : cm_voq;
  assign b_valid = (g_take || drop_needs_b) && !(pick_valid && (pick_voq == b_voq));
  assign b_sum = seq_q[b_voq] + seq_t'(pend_q[b_voq]) - seq_t'(cm_drop && (cm_voq == b_voq));
  assign b_edge = g_take ? grant_q.grant_edge : gedge_q[b_voq];

  // Demand check one cycle after the enqueue, once the count has moved
  logic enq_valid_q;
  voq_t enq_voq_q;
  seq_t enq_demand;
  logic enq_report;

  assign enq_demand = seq_q[enq_voq_q] + seq_t'(icnt_q[enq_voq_q]) + seq_t'(pend_q[enq_voq_q]);
  assign enq_report = enq_valid_q && sync_q[voq_node(
      enq_voq_q
  )] && peer_en_q[voq_node(
      enq_voq_q
  )] && chunk_lt(
      chunk_up(ldem_q[enq_voq_q]), chunk_up(enq_demand)
  );

  // ---------------------------------------------------------------------------
  // Per-VOQ state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int v = 0; v < NUM_VOQ; v++) begin
        icnt_q[v]  <= '0;
        pend_q[v]  <= '0;
        seq_q[v]   <= '0;
        gedge_q[v] <= '0;
        ldem_q[v]  <= '0;
        stamp_q[v] <= '0;
      end
      cred1_q     <= '0;
      cred2_q     <= '0;
      open_q      <= '0;
      drop_q      <= '0;
      vs_pend_q   <= '0;
      enq_valid_q <= 1'b0;
      enq_voq_q   <= '0;
    end else begin
      enq_valid_q <= enq_valid_i;
      enq_voq_q   <= enq_voq_i;

      // Queued cells
      if (enq_valid_i && !(pick_valid && (pick_voq == enq_voq_i))) begin
        icnt_q[enq_voq_i] <= icnt_q[enq_voq_i] + IBUF_CNT_W'(1);
      end
      if (pick_valid && !(enq_valid_i && (enq_voq_i == pick_voq))) begin
        icnt_q[pick_voq] <= icnt_q[pick_voq] - IBUF_CNT_W'(1);
      end
      if (flush_hit) begin
        icnt_q[flush_voq_o] <= '0;
      end
      for (int v = 0; v < NUM_VOQ; v++) begin
        pend_q[v] <= pend_q[v] + pend_t'(pick_valid && (pick_voq == voq_t'(v))) -
            pend_t'(cm_valid && (cm_voq == voq_t'(v)));
      end

      // Commit
      if (cm_send) begin
        seq_q[cm_voq]  <= cm_seq_next;
        open_q[cm_voq] <= !cm_entry.desc.last;
      end
      if (cm_drop && peer_en_q[cm_node]) begin
        drop_q[cm_voq] <= !cm_entry.desc.last;
        open_q[cm_voq] <= 1'b0;
      end
      if (cm_valid && (cm_left == '0)) begin
        stamp_q[cm_voq] <= now_coarse;
      end

      // Grant and credit bits
      if (g_take) begin
        gedge_q[g_voq] <= grant_q.grant_edge;
      end
      if (pick_valid) begin
        {cred2_q[pick_voq], cred1_q[pick_voq]} <= credit_bits(a_sum, a_edge);
      end
      if (b_valid) begin
        {cred2_q[b_voq], cred1_q[b_voq]} <= credit_bits(b_sum, b_edge);
      end

      // Idle credit return
      if (ret_push) begin
        seq_q[walk_voq] <= walk_seq_new;
        ldem_q[walk_voq] <= walk_seq_new;
        {cred2_q[walk_voq], cred1_q[walk_voq]} <= credit_bits(walk_seq_new, gedge_q[walk_voq]);
      end

      // Reported demand and report flags
      if (vs_built) begin
        ldem_q[sel_voq] <= vs_built_demand;
      end
      if (vs_take && !vs_take_restart) begin
        vs_pend_q[vs_take_voq] <= 1'b0;
      end
      if (enq_report) begin
        vs_pend_q[enq_voq_q] <= 1'b1;
      end
      if (cm_valid && sync_q[cm_node] && peer_en_q[cm_node] &&
          ((cm_left == '0) || (cm_send && cm_last_chunk))) begin
        vs_pend_q[cm_voq] <= 1'b1;
      end
      if (g_last_chunk) begin
        vs_pend_q[g_voq] <= 1'b1;
      end
      if (walk_report) begin
        vs_pend_q[walk_voq] <= 1'b1;
      end

      // Destination-wide change, last so that it wins
      if (ap_valid) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          voq_t v;
          logic adopt3;
          v = voq_of(ap_node, class_t'(cls));
          adopt3 = (ap_kind == APPLY_ADOPT) && (cls == 3);
          seq_q[v] <= '0;
          gedge_q[v] <= adopt3 ? grant_q.grant_edge : '0;
          ldem_q[v] <= '0;
          {cred2_q[v], cred1_q[v]} <= adopt3 ? credit_bits('0, grant_q.grant_edge) : 2'b00;
          open_q[v] <= 1'b0;
          drop_q[v] <= (ap_kind != APPLY_DISABLE) && (drop_q[v] || open_q[v]);
          vs_pend_q[v] <= (ap_kind == APPLY_ADOPT) && (icnt_q[v] != '0);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-destination state
  // ---------------------------------------------------------------------------

  logic [NUM_NODES-1:0] peer_fall;
  logic [NUM_NODES-1:0] peer_rise;

  assign peer_fall = peer_en_q & ~cfg_i.peer_mask;
  assign peer_rise = ~peer_en_q & cfg_i.peer_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q          <= '0;
      enable_q       <= 1'b0;
      peer_en_q      <= '0;
      class_ok_q     <= '0;
      holdoff_q      <= '0;
      holdoff_done_q <= 1'b0;
      sync_q         <= '0;
      rst_pend_q     <= '0;
      guard_on_q     <= '0;
      dis_pend_q     <= '0;
      flush_pend_q   <= '0;
      for (int node = 0; node < NUM_NODES; node++) begin
        epoch_q[node]  <= '0;
        gstamp_q[node] <= '0;
      end
    end else begin
      now_q      <= now_q + now_t'(1);
      enable_q   <= cfg_i.enable;
      peer_en_q  <= cfg_i.peer_mask;
      class_ok_q <= class_ok_i;

      // Hold-off after our own reset
      if (!holdoff_done_q) begin
        holdoff_q <= holdoff_q + now_t'(1);
        if (holdoff_q >= {cfg_i.guard_time, 1'b0}) begin
          holdoff_done_q <= 1'b1;
        end
      end

      // Peers enabled and disabled
      sync_q     <= sync_q & ~peer_fall;
      dis_pend_q <= (dis_pend_q | peer_fall) & ~peer_rise;
      rst_pend_q <= (rst_pend_q & ~peer_fall) | peer_rise;

      if (g_kill) begin
        sync_q[g_node] <= 1'b0;
      end
      if (vs_take && vs_take_restart) begin
        rst_pend_q[vs_take_node] <= 1'b0;
      end
      if (walk_restart) begin
        rst_pend_q[walk_node] <= 1'b1;
      end
      if (walk_guard_end) begin
        guard_on_q[walk_node] <= 1'b0;
      end
      if (!flush_active_q && flush_found) begin
        flush_pend_q[flush_pick] <= 1'b0;
      end
      // Checked against the live mask, as seg is, because our copy lags a cycle
      if (enq_valid_i && !cfg_i.peer_mask[voq_node(enq_voq_i)]) begin
        flush_pend_q[voq_node(enq_voq_i)] <= 1'b1;
      end

      if (ap_valid) begin
        case (ap_kind)
          APPLY_ADOPT: begin
            sync_q[ap_node]     <= 1'b1;
            epoch_q[ap_node]    <= grant_q.epoch;
            guard_on_q[ap_node] <= 1'b1;
            gstamp_q[ap_node]   <= now_q;
            rst_pend_q[ap_node] <= 1'b0;
          end
          APPLY_RESTART: begin
            sync_q[ap_node]     <= 1'b0;
            guard_on_q[ap_node] <= 1'b0;
            rst_pend_q[ap_node] <= 1'b1;
          end
          default: begin
            sync_q[ap_node]       <= 1'b0;
            guard_on_q[ap_node]   <= 1'b0;
            rst_pend_q[ap_node]   <= 1'b0;
            dis_pend_q[ap_node]   <= 1'b0;
            flush_pend_q[ap_node] <= 1'b1;
          end
        endcase
      end
    end
  end

  assign peer_sync_o = sync_q;

  // Fields of cfg_t used by other units
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.node_id, cfg_i.admit_thresh, cfg_i.ceiling, cfg_i.egress_weight,
      cfg_i.loss_timeout, cfg_i.drain_time, cfg_i.owner_idle_timeout, cfg_i.pacer_rate,
      cfg_i.source_cap, cfg_i.standing_credit, cfg_i.owner_reserve, cfg_i.class_pool,
      cfg_i.link_alloc, cfg_i.link_sync_period, cfg_i.link_init_timeout};

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        evt_o.cell_out[cls] <= cell_valid_q && cell_ready_i && (cell_q.cls == class_t'(cls));
      end
      evt_o.restart_drop  <= cm_drop && peer_en_q[cm_node];
      evt_o.credit_return <= ret_push;
      evt_o.restart_sent  <= restart_sent;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `LFA_ASSERT_HANDSHAKE(a_cell_hs, cell_valid_o, cell_ready_i, cell_o, clk_i, rst_ni)
  `LFA_ASSERT_HANDSHAKE(a_flush_hs, flush_valid_o, flush_ready_i, flush_voq_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_deq_known, deq_valid_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_cell_known, cell_valid_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_vs_known, vs_valid_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_rel_known, rel_valid_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_flush_known, flush_valid_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_grant_ready_known, grant_ready_o, clk_i, rst_ni)

  // Our own count agrees with the ibuf bitmap, and a dequeue always finds a cell
  for (genvar v = 0; v < NUM_VOQ; v++) begin : g_voq_checks
    `LFA_ASSERT(a_nonempty_agrees, nonempty_i[v] == (icnt_q[v] != '0), clk_i, rst_ni)
    `LFA_ASSERT(a_pend_bound, pend_q[v] <= pend_t'(OUT_DEPTH), clk_i, rst_ni)
  end
  `LFA_ASSERT(a_deq_has_cell, deq_valid_o |-> (icnt_q[deq_voq_o] != '0), clk_i, rst_ni)
  `LFA_ASSERT(a_deq_response, deq_valid_i |-> (pend_q[deq_voq_i] != '0), clk_i, rst_ni)
  `LFA_ASSERT(a_reserve_bound, (res_hi_q <= RES_W'(OUT_DEPTH)) && (res_lo_q <= RES_W'(OUT_DEPTH)),
              clk_i, rst_ni)
  `LFA_ASSERT(a_reserve_covers, (hi_count <= res_hi_q) && (lo_count <= res_lo_q), clk_i, rst_ni)

  // A numbered cell is always inside the grant
  `LFA_ASSERT(a_send_in_credit, cm_send |-> chunk_lt(chunk_of(seq_q[cm_voq]), gedge_q[cm_voq]),
              clk_i, rst_ni)
  `LFA_ASSERT(a_flush_not_deq, (flush_valid_o && deq_valid_o) |-> (flush_voq_o != deq_voq_o),
              clk_i, rst_ni)
  `LFA_ASSERT(a_flush_no_enq, (flush_hit && enq_valid_i) |-> (flush_voq_o != enq_voq_i), clk_i,
              rst_ni)
  `LFA_ASSERT(a_apply_quiet, ap_valid |-> drained[ap_node], clk_i, rst_ni)
  `LFA_ASSERT(a_nothing_when_off, !enable_q |-> !cm_valid, clk_i, rst_ni)
  `LFA_ASSERT_NEXT(a_no_deq_when_off, !enable_q, !deq_valid_o, clk_i, rst_ni)

  `LFA_COVER(c_restart_apply, ap_valid && (ap_kind == APPLY_RESTART), clk_i, rst_ni)
  `LFA_COVER(c_adopt_apply, ap_valid && (ap_kind == APPLY_ADOPT), clk_i, rst_ni)
  `LFA_COVER(c_credit_return, ret_push, clk_i, rst_ni)
  `LFA_COVER(c_drop_rest, cm_drop && drop_q[cm_voq], clk_i, rst_ni)
  `LFA_COVER(c_back_to_back, pick_valid && $past(pick_valid) && (pick_voq == $past(pick_voq)),
             clk_i, rst_ni)

endmodule
