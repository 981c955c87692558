// Properties of lfa_egrant, bound into the unit

`include "lfa_formal.svh"

module lfa_egrant_props
  import lfa_pkg::*;
#(
    parameter int unsigned PICK_BOUND = 2 * NUM_CTX + 2
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input cfg_t                                             cfg_i,
    input logic                                             vs_valid_i,
    input logic                                             vs_ready_o,
    input vs_msg_t                                          vs_i,
    input logic                                             grant_valid_o,
    input logic                                             grant_ready_i,
    input grant_msg_t                                       grant_o,
    input logic                                             alloc_valid_o,
    input chunk_alloc_t                                     alloc_o,
    input logic                                             pass_valid_i,
    input ctx_t                                             pass_ctx_i,
    input logic                                             free_valid_i,
    input chunk_free_t                                      free_i,
    input logic                                             flush_valid_o,
    input node_t                                            flush_src_o,
    input logic                                             flush_done_i,
    input epoch_t       [  NUM_NODES-1:0]                   peer_epoch_o,
    input logic         [  NUM_NODES-1:0]                   peer_sync_o,
    input logic         [NUM_CLASSES-1:0]                   owner_valid_i,
    input node_t        [NUM_CLASSES-1:0]                   owner_node_i,
    // named internal state
    input logic                                             vs_update,
    input vs_msg_t                                          vs1_q,
    input ctx_t                                             vs1_ctx,
    input logic                                             clear_valid,
    input node_t                                            clear_node,
    input logic                                             commit_valid_q,
    input ctx_t                                             commit_ctx_q,
    input logic         [    NUM_CTX-1:0]                   other_req,
    input logic         [  NUM_NODES-1:0]                   top_req,
    input logic                                             top_valid,
    input logic                                             owner_valid,
    input logic                                             take_inject,
    input logic                                             pick_valid,
    input ctx_t                                             pick_ctx,
    input logic                                             free_valid_q,
    input chunk_free_t                                      free_q,
    input logic                                             pass_valid_q,
    input ctx_t                                             pass_ctx_q,
    input class_t                                           commit_class,
    input logic         [            2:0][PCHUNK_CNT_W-1:0] class_held_q,
    input logic         [            2:0]                   class_one_q,
    input logic         [            2:0]                   class_two_q
);

  localparam int unsigned COUNT_W = PCHUNK_CNT_W + 1;
  localparam int unsigned TOP_BOUND = 2 * NUM_NODES + 2;
  localparam int unsigned WAIT_W = $clog2(PICK_BOUND + 1);
  localparam int unsigned TOP_WAIT_W = $clog2(TOP_BOUND + 1);
  localparam class_t TOP = class_t'(NUM_CLASSES - 1);
  localparam int unsigned SPARE_CHUNKS = (ROB_CHUNKS >= 32) ? 12 : 1;
  localparam int unsigned SPARE_SLACK = (ROB_CHUNKS >= 32) ? 8 : 2;

  typedef logic [COUNT_W-1:0] count_t;

  logic cfg_ok;
  `LFA_CHECKER_LIVE
  `LFA_CHECKER_CFG_STATIC

  // ---------------------------------------------------------------------------
  // Shadow state
  // ---------------------------------------------------------------------------

  logic [ROB_CHUNKS-1:0] owned_q;
  logic [ROB_CHUNKS-1:0] used_q;
  ctx_t [ROB_CHUNKS-1:0] owner_q;
  count_t outstanding_q;
  count_t [NUM_CTX-1:0] held_q;
  chunk_no_t [NUM_CTX-1:0] next_q;
  seq_t [NUM_CTX-1:0] demand_q;
  logic [NUM_CTX-1:0] sent_q;
  chunk_no_t [NUM_CTX-1:0] edge_q;
  epoch_t [NUM_CTX-1:0] edge_epoch_q;
  logic vs_valid_q;
  logic vs_ready_q;
  vs_msg_t vs_q;
  logic flush_pend_q;
  node_t flush_node_q;
  logic [2:0][NUM_CLASSES-1:0] own_valid_hist_q;
  node_t [2:0][NUM_CLASSES-1:0] own_node_hist_q;
  logic [NUM_CTX-1:0][WAIT_W-1:0] wait_q;
  logic [NUM_NODES-1:0][TOP_WAIT_W-1:0] top_wait_q;
  logic [NUM_NODES-1:0] standing_full_q;
  logic [NUM_CLASSES-1:0][PCHUNK_CNT_W-1:0] pool_q;
  // STANDING when the context last held nothing, which its held chunks count against
  logic [NUM_CTX-1:0][2:0] standing_at_q;

  ctx_t grant_ctx;
  ctx_t alloc_ctx;
  class_t alloc_class;
  count_t alloc_held;
  chunk_no_t next_now;
  count_t [NUM_CLASSES-1:0] class_held;
  count_t [NUM_CLASSES-1:0] other_held;
  count_t top_extra;
  logic [NUM_CLASSES-1:0] owner_steady;
  logic flush_chunks_left;
  count_t standing_total;

  assign grant_ctx = voq_of(grant_o.peer, grant_o.cls);
  assign alloc_ctx = alloc_o.ctx;
  assign alloc_class = voq_class(alloc_o.ctx);
  assign next_now = (alloc_valid_o && alloc_ctx == grant_ctx) ? alloc_o.chunk_no + chunk_no_t'(1)
      : next_q[grant_ctx];
  // Chunks held at the commit of this allocation. A pass of the commit cycle is already counted
  // here but reached the design's record only later.
  assign alloc_held = held_q[alloc_ctx] + count_t'(pass_valid_q && pass_ctx_q == alloc_ctx);

  always_comb begin
    class_held = '0;
    other_held = '0;
    top_extra  = '0;
    for (int i = 0; i < NUM_CTX; i++) begin
      class_t cls;
      cls = voq_class(ctx_t'(i));
      class_held[cls] = class_held[cls] + held_q[i];
      if (!(own_valid_hist_q[0][cls] && voq_of(own_node_hist_q[0][cls], cls) == ctx_t'(i))) begin
        other_held[cls] = other_held[cls] + held_q[i];
      end
      if (cls == TOP && held_q[i] > count_t'(standing_at_q[i])) begin
        top_extra = top_extra + held_q[i] - count_t'(standing_at_q[i]);
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      owner_steady[c] = 1'b1;
      for (int k = 0; k < 3; k++) begin
        if (own_valid_hist_q[k][c] != owner_valid_i[c]
            || (owner_valid_i[c] && own_node_hist_q[k][c] != owner_node_i[c])) begin
          owner_steady[c] = 1'b0;
        end
      end
    end
    flush_chunks_left = 1'b0;
    for (int p = 0; p < ROB_CHUNKS; p++) begin
      if (owned_q[p] && voq_node(owner_q[p]) == flush_node_q) begin
        flush_chunks_left = 1'b1;
      end
    end
    standing_total = '0;
    for (int n = 0; n < NUM_NODES; n++) begin
      if (cfg_i.peer_mask[n]) begin
        standing_total = standing_total + count_t'(cfg_i.standing_credit);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      used_q <= '0;
      owner_q <= '0;
      outstanding_q <= '0;
      held_q <= '0;
      next_q <= '0;
      demand_q <= '0;
      sent_q <= '0;
      edge_q <= '0;
      edge_epoch_q <= '0;
      vs_valid_q <= 1'b0;
      vs_ready_q <= 1'b0;
      vs_q <= '0;
      flush_pend_q <= 1'b0;
      flush_node_q <= '0;
      own_valid_hist_q <= '0;
      own_node_hist_q <= '0;
      wait_q <= '0;
      top_wait_q <= '0;
      standing_full_q <= '0;
      pool_q <= '0;
      standing_at_q <= '0;
    end else begin
      // chunks
      outstanding_q <= outstanding_q + count_t'(alloc_valid_o) - count_t'(free_valid_i);
      if (free_valid_i) begin
        owned_q[free_i.pchunk] <= 1'b0;
      end
      if (alloc_valid_o) begin
        owned_q[alloc_o.pchunk] <= 1'b1;
        used_q[alloc_o.pchunk]  <= 1'b1;
        owner_q[alloc_o.pchunk] <= alloc_ctx;
      end
      for (int i = 0; i < NUM_CTX; i++) begin
        held_q[i] <= held_q[i] + count_t'(alloc_valid_o && alloc_ctx == ctx_t'(i))
            - count_t'(pass_valid_i && pass_ctx_i == ctx_t'(i));
      end

      // demand and edges per context
      if (vs_update && seq_lt(demand_q[vs1_ctx], vs1_q.demand)) begin
        demand_q[vs1_ctx] <= vs1_q.demand;
      end
      if (alloc_valid_o) begin
        next_q[alloc_ctx] <= alloc_o.chunk_no + chunk_no_t'(1);
      end
      if (grant_valid_o && grant_ready_i) begin
        sent_q[grant_ctx] <= 1'b1;
        edge_q[grant_ctx] <= grant_o.grant_edge;
        edge_epoch_q[grant_ctx] <= grant_o.epoch;
      end
      if (clear_valid) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          next_q[voq_of(clear_node, class_t'(c))]   <= '0;
          demand_q[voq_of(clear_node, class_t'(c))] <= '0;
          sent_q[voq_of(clear_node, class_t'(c))]   <= 1'b0;
        end
      end

      // standing credit held in full since the restart
      if (alloc_valid_o && alloc_class == TOP &&
          32'(alloc_held) + 1 >= 32'(cfg_i.standing_credit)) begin
        standing_full_q[voq_node(alloc_ctx)] <= 1'b1;
      end
      if (clear_valid) begin
        standing_full_q[clear_node] <= 1'b0;
      end
      pool_q <= cfg_i.class_pool;
      for (int i = 0; i < NUM_CTX; i++) begin
        if (held_q[i] == '0 && !(alloc_valid_o && alloc_ctx == ctx_t'(i))) begin
          standing_at_q[i] <= cfg_i.standing_credit;
        end
      end

      vs_valid_q <= vs_valid_i;
      vs_ready_q <= vs_ready_o;
      vs_q <= vs_i;

      // rob flush
      if (flush_valid_o) begin
        flush_pend_q <= 1'b1;
        flush_node_q <= flush_src_o;
      end else if (flush_done_i) begin
        flush_pend_q <= 1'b0;
      end

      own_valid_hist_q <= {own_valid_hist_q[1:0], owner_valid_i};
      own_node_hist_q  <= {own_node_hist_q[1:0], owner_node_i};

      // pick waits, not counting cycles in which a free takes the record port
      for (int i = 0; i < NUM_CTX; i++) begin
        if (!other_req[i] || !cfg_ok || top_valid || owner_valid || take_inject
            || (commit_valid_q && commit_ctx_q == ctx_t'(i))) begin
          wait_q[i] <= '0;
        end else if (wait_q[i] != '1 && !free_valid_i) begin
          wait_q[i] <= wait_q[i] + WAIT_W'(1);
        end
      end
      for (int n = 0; n < NUM_NODES; n++) begin
        if (!top_req[n] || !cfg_ok || take_inject || (commit_valid_q && commit_ctx_q == voq_of(
                node_t'(n), TOP
            ))) begin
          top_wait_q[n] <= '0;
        end else if (top_wait_q[n] != '1 && !free_valid_i) begin
          top_wait_q[n] <= top_wait_q[n] + TOP_WAIT_W'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbour contracts
  // ---------------------------------------------------------------------------

  // Registers follow the software rules for pools. One phase of the egrant unit testbench sets
  // every pool to the whole buffer. The owner reserve property rests on the reserve rule, and
  // the pick bounds on both.
  logic cfg_pools_ok;
  logic cfg_reserve_ok;
  assign cfg_pools_ok = 32'(cfg_i.class_pool[0]) + 32'(cfg_i.class_pool[1]) +
      32'(cfg_i.class_pool[2]) + 32'(cfg_i.class_pool[3]) + 32'(standing_total) <= ROB_CHUNKS;
  assign cfg_reserve_ok = cfg_i.owner_reserve <= cfg_i.class_pool[0] &&
      cfg_i.owner_reserve <= cfg_i.class_pool[1] && cfg_i.owner_reserve <= cfg_i.class_pool[2];
`ifndef LFA_TB_EGRANT_UNIT
  `LFA_ASSUME_CFG(m_cfg_pools, cfg_pools_ok)
  assign cfg_ok = cfg_pools_ok && cfg_reserve_ok;
`else
  assign cfg_ok = cfg_reserve_ok;
`endif
  `LFA_ASSUME_CFG(m_cfg_reserve, cfg_reserve_ok)

  // lrx: VOQ_STATE held until taken, with edges near the grant edge. The testbenches also send
  // edges far from it: a VOQ_STATE of the old epoch that arrives after a restart, and in the
  // egrant unit testbench edges anywhere in the sequence space.
  `LFA_ASSUME(m_vs_hold, !(vs_valid_q && !vs_ready_q) || (vs_valid_i && vs_i == vs_q))
`ifndef LFA_TB_ANY_VS_EDGE
  `LFA_ASSUME(m_vs_demand, !vs_valid_i || (!seq_lt(vs_i.demand, vs_i.sent
              ) && vs_i.demand - vs_i.sent <= seq_t'(IBUF_SLOTS)))
  `LFA_ASSUME(m_vs_sent, !vs_valid_i || {next_q[voq_of(vs_i.peer, vs_i.cls
              )], 2'b00} - vs_i.sent < seq_t'(WINDOW_CELLS))
`endif

  // rob: frees only placed chunks, and ends a flush only after freeing the source's chunks. The
  // rob model of the egrant unit testbench can free outside this rule, so that testbench leaves
  // the rule out, and with it every check that counts chunks held (LFA_TB_EGRANT_UNIT).
`ifndef LFA_TB_EGRANT_UNIT
  `LFA_ASSUME(m_free_owned,
              !free_valid_i || (owned_q[free_i.pchunk] && owner_q[free_i.pchunk] == free_i.ctx))
`endif
  `LFA_ASSUME(m_flush_done, !flush_done_i || (flush_pend_q && !flush_valid_o && !flush_chunks_left))
  // rob passes only chunks a context holds
  `LFA_ASSUME(
      m_pass_held,
      !pass_valid_i || held_q[pass_ctx_i] != '0 || (alloc_valid_o && alloc_ctx == pass_ctx_i))

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // reorder space
`ifndef LFA_TB_EGRANT_UNIT
  `LFA_PROVE(p_eg_alloc_free_chunk, !alloc_valid_o || !owned_q[alloc_o.pchunk])
  `LFA_PROVE(p_eg_outstanding, outstanding_q <= count_t'(ROB_CHUNKS))

  // Reorder space, inductive form. Every chunk is in exactly one place: placed in rob,
  // on its way in (alloc_o) or out (free_q), or in the free list, which holds the
  // never-used chunks from fresh_q up, its buffer, the read in flight and the list RAM.
  // The counts of the free list are tied to the chunk count and its flags.
  `LFA_PROVE(
      p_eg_space_total,
      32'(outstanding_q) + 32'(u_pool.count_q) + 32'(alloc_valid_o) + 32'(free_valid_q) == ROB_CHUNKS)
  `LFA_PROVE(p_eg_space_owned, 32'($countones(owned_q)) == 32'(outstanding_q))
`endif
  `LFA_PROVE(p_eg_space_take, !commit_valid_q || u_pool.count_q != '0)
  `LFA_PROVE(p_eg_space_one, !u_pool.one_q || 32'(u_pool.count_q) >= 1)
  `LFA_PROVE(p_eg_space_two, !u_pool.two_q || 32'(u_pool.count_q) >= 2)
  `LFA_PROVE(
      p_eg_space_list,
      32'(u_pool.count_q) == ROB_CHUNKS - 32'(u_pool.fresh_q) + 32'(u_pool.buf_count_q) + 32'(u_pool.read_q) + 32'(u_pool.ram_count_q))
  `LFA_PROVE(p_eg_space_fresh, 32'(u_pool.fresh_q) <= ROB_CHUNKS)
  `LFA_PROVE(p_eg_space_buffer, u_pool.buf_count_q <= 2'd2)
  `LFA_PROVE(p_eg_space_read, !u_pool.read_q || u_pool.buf_count_q != '0)
  `LFA_PROVE(p_eg_space_ahead,
             u_pool.ram_count_q == '0 || 32'(u_pool.buf_count_q) + 32'(u_pool.read_q) >= 2)
  `LFA_PROVE(p_eg_space_ring, u_pool.tail_q == u_pool.head_q + PCHUNK_W'(u_pool.ram_count_q))

  // The list RAM is read by name, which is possible where it is held in flops
  if (ROB_CHUNKS < 32) begin : g_space_chunks
    for (genvar p = 0; p < ROB_CHUNKS; p++) begin : g_chunk
      int unsigned places;

      always_comb begin
        places = 32'(owned_q[p]);
        places += 32'(alloc_valid_o && alloc_o.pchunk == pchunk_t'(p));
        places += 32'(free_valid_q && free_q.pchunk == pchunk_t'(p));
        places += 32'(32'(p) >= 32'(u_pool.fresh_q));
        for (int b = 0; b < 2; b++) begin
          places += 32'(32'(b) < 32'(u_pool.buf_count_q) && u_pool.buf_q[b] == pchunk_t'(p));
        end
        places += 32'(u_pool.read_q && u_pool.read_data == pchunk_t'(p));
        for (int r = 0; r < ROB_CHUNKS; r++) begin
          places += 32'(32'(r) < 32'(u_pool.ram_count_q)
              && u_pool.u_list_ram.g_flops.mem_q[pchunk_t'(u_pool.head_q + pchunk_t'(r))]
              == pchunk_t'(p));
        end
      end

      `LFA_PROVE(p_eg_space_place, places == 1)
    end
  end

  // Pool changes and picks per class
  logic [NUM_CLASSES-1:0] pool_moved;
  logic [NUM_CLASSES-1:0] class_picked;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pool_moved[c]   = cfg_i.class_pool[c] != pool_q[c];
      class_picked[c] = pick_valid && !take_inject && voq_class(pick_ctx) == class_t'(c);
    end
  end

  // Class pools, inductive form. The pool counters of the design run one cycle ahead
  // of the checker on a take and one behind it on a free, and a take always finds room.
  // The room flags follow CLASS_POOL a cycle late. Software changes a pool only while the
  // block is disabled, so in the cycle after a change a flag may claim room the new pool lacks
  // only while no context of the class is picked.
  for (genvar c = 0; c < NUM_CLASSES - 1; c++) begin : g_pool
    logic [31:0] ahead;
    logic [31:0] pool;
    logic flag_late;

    assign ahead = 32'(alloc_valid_o && alloc_class == class_t'(c)) + 32'(pass_valid_q && voq_class(
        pass_ctx_q
    ) == class_t'(c));
    assign pool = 32'(cfg_i.class_pool[c]);
    assign flag_late = pool_moved[c] && !class_picked[c];

`ifndef LFA_TB_EGRANT_UNIT
    `LFA_PROVE(p_eg_pool_count, 32'(class_held_q[c]) == 32'(class_held[c]) + ahead)
`endif
    `LFA_PROVE(p_eg_pool_one, !class_one_q[c] || 32'(class_held_q[c]) + 1 <= pool || flag_late)
    `LFA_PROVE(p_eg_pool_two, !class_two_q[c] || 32'(class_held_q[c]) + 2 <= pool || flag_late)
    `LFA_PROVE(p_eg_pool_take,
               !(commit_valid_q && commit_class == class_t'(c)) || 32'(class_held_q[c]) + 1 <= pool)
  end
`ifndef LFA_TB_EGRANT_UNIT
  // Contexts times chunks, so only up to the small build
  if (ROB_CHUNKS <= 32) begin : g_held_sizes
    for (genvar i = 0; i < NUM_CTX; i++) begin : g_held
      int unsigned chunks;

      always_comb begin
        chunks = 0;
        for (int p = 0; p < ROB_CHUNKS; p++) begin
          chunks += 32'(owned_q[p] && owner_q[p] == ctx_t'(i));
        end
      end

      // rob frees a chunk only after or with its pass
      `LFA_ASSUME(m_free_passed,
                  !(free_valid_i && free_i.ctx == ctx_t'(i))
                  || 32'(held_q[i]) < chunks + 32'(pass_valid_i && pass_ctx_i == ctx_t'(i)))
      `LFA_PROVE(p_eg_pool_held, 32'(held_q[i]) <= chunks)
    end
  end
`endif

  // events that the BMC depth must reach
  `LFA_REACH(c_eg_grant, grant_valid_o && grant_ready_i && !grant_o.restart && !grant_o.restart_ack)
  `LFA_REACH(c_eg_all_held, outstanding_q == count_t'(ROB_CHUNKS))
  `LFA_REACH(c_eg_list_ram, u_pool.ram_count_q != '0)
  `LFA_REACH(c_eg_reuse, alloc_valid_o && used_q[alloc_o.pchunk])

  // chunk numbers and GRANT edges
  `LFA_PROVE(p_eg_alloc_in_order, !alloc_valid_o || alloc_o.chunk_no == next_q[alloc_ctx])
  `LFA_PROVE(
      p_eg_grant_placed,
      !(grant_valid_o && !grant_o.restart && !grant_o.restart_ack && peer_sync_o[grant_o.peer] && grant_o.epoch == peer_epoch_o[grant_o.peer]) || !chunk_lt(
      next_now, grant_o.grant_edge))
  `LFA_PROVE(
      p_eg_grant_monotonic,
      !(grant_valid_o && !grant_o.restart && !grant_o.restart_ack && sent_q[grant_ctx] && grant_o.epoch == edge_epoch_q[grant_ctx]) || !chunk_lt(
      grant_o.grant_edge, edge_q[grant_ctx]))

  // a grant needs demand beyond the edge or standing credit
`ifndef LFA_TB_EGRANT_UNIT
  `LFA_PROVE(p_eg_grant_reason, !alloc_valid_o || seq_lt({alloc_o.chunk_no, 2'b00},
                                                         demand_q[alloc_ctx]
             ) || (alloc_class == TOP && held_q[alloc_ctx] < count_t'(cfg_i.standing_credit)))

  // class pools and owner reserve, which is at least one chunk while the class has an owner
  for (genvar c = 0; c < NUM_CLASSES - 1; c++) begin : g_class
    count_t reserve;
    assign reserve = (owner_valid_i[c] && cfg_i.owner_reserve == '0) ? count_t'(1) :
        count_t'(cfg_i.owner_reserve);
    `LFA_PROVE(p_eg_class_pool, class_held[c] <= count_t'(cfg_i.class_pool[c]))
    `LFA_PROVE_IF(p_eg_owner_reserve, cfg_reserve_ok,
                  !(alloc_valid_o && alloc_class == class_t'(c)
               && owner_steady[c]
               && !(owner_valid_i[c] && voq_of(
                  owner_node_i[c], class_t'(c)
                  ) == alloc_ctx)) ||
                      other_held[c] + count_t'(1) + reserve <= count_t'(cfg_i.class_pool[c]))
  end
  `LFA_PROVE(p_eg_top_pool, top_extra <= count_t'(cfg_i.class_pool[TOP]))

  // class 3 without standing credit leaves its owner a chunk of the pool
  `LFA_PROVE(
      p_eg_top_owner_reserve,
      !(alloc_valid_o && alloc_class == TOP && cfg_i.standing_credit == '0 && owner_steady[TOP] && owner_valid_i[TOP] && voq_of(
      owner_node_i[TOP], TOP
      ) != alloc_ctx) || other_held[TOP] + count_t'(2) <= count_t'(cfg_i.class_pool[TOP]))
`endif

  // spare free chunks, left by every grant but a standing renewal and an owner's next chunk while
  // the configuration comes close to the buffer size. A standing grant renews only after the
  // context has held STANDING chunks since its restart, so the standing chunks of a restart are
  // no renewal, whether placed before the answer or granted after it.
  logic alloc_owner;
  logic alloc_renewal;
  logic alloc_node_full;
  logic spare_on;
  assign alloc_node_full = standing_full_q[voq_node(alloc_ctx)];
  assign alloc_renewal = alloc_class == TOP && alloc_held < count_t'(cfg_i.standing_credit) &&
      alloc_node_full;
  assign spare_on = 32'(cfg_i.class_pool[0]) + 32'(cfg_i.class_pool[1]) + 32'(cfg_i.class_pool[2])
      + 32'(cfg_i.class_pool[3]) + 32'(cfg_i.enable ? standing_total : '0) + SPARE_SLACK > ROB_CHUNKS;
  always_comb begin
    alloc_owner = 1'b0;
    for (int k = 0; k < 3; k++) begin
      if (own_valid_hist_q[k][alloc_class] && voq_of(
              own_node_hist_q[k][alloc_class], alloc_class
          ) == alloc_ctx) begin
        alloc_owner = 1'b1;
      end
    end
  end
`ifndef LFA_TB_EGRANT_UNIT
  `LFA_PROVE(
      p_eg_spare,
      !alloc_valid_o || alloc_owner || alloc_renewal || !spare_on || 32'(outstanding_q) + 1 + SPARE_CHUNKS <= ROB_CHUNKS)
`endif

  // Progress of a hungry context that has a chunk, tokens and pool room. Both register rules
  // are needed for the chunk and the pool room, so the bounds and their waits pause while one
  // is broken.
  for (genvar i = 0; i < NUM_CTX; i++) begin : g_wait
    `LFA_PROVE_IF(p_eg_pick_bound, cfg_ok, wait_q[i] < WAIT_W'(PICK_BOUND))
  end
  for (genvar n = 0; n < NUM_NODES; n++) begin : g_top_wait
    `LFA_PROVE_IF(p_eg_top_pick_bound, cfg_ok, top_wait_q[n] < TOP_WAIT_W'(TOP_BOUND))
  end

endmodule
