// Report stage. It owns the last reported demand and the idle stamp of every VOQ
// and looks at one VOQ a cycle: a RESTART request, a VOQ flagged by a trigger or
// an enqueue, or the walker's VOQ at least every second cycle. Two cycles later,
// with the tables read and forwarded, it builds the VOQ_STATE that is due or asks
// the pick stage for a credit return. Returns queue ahead of everything else.
// While the block or the message's peer is disabled, the message that ltx has
// not taken is withdrawn and queued returns are dropped.

`include "lfa_assert.svh"

module lfa_icred_report
  import lfa_pkg::*;
  import lfa_icred_pkg::*;
(
    input  logic                       clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                       enable_i,
    input  logic                       withdraw_i,
    input  logic       [NUM_NODES-1:0] peer_mask_i,
    input  logic                       holdoff_done_i,
    input  timer_t                     idle_time_i,
    input  timer_t                     guard_time_i,
    input  stamp_t                     now_coarse_i,
    // requests
    input  logic       [  NUM_VOQ-1:0] vs_pend_i,
    input  logic       [  NUM_VOQ-1:0] chk_i,
    input  logic       [NUM_NODES-1:0] rst_req_i,
    output logic                       take_voq_o,
    output logic                       take_node_o,
    output voq_t                       sel_voq_o,
    output logic                       repend_o,
    output voq_t                       repend_voq_o,
    output logic                       restart_sent_o,
    output logic                       restart_again_o,
    output node_t                      restart_node_o,
    // walker
    input  voq_t                       walk_voq_i,
    input  logic                       walk_lap_i,
    output logic                       walk_step_o,
    // destinations
    input  logic       [NUM_NODES-1:0] report_ok_i,
    input  logic       [  NUM_VOQ-1:0] heard_i,
    input  logic       [  NUM_VOQ-1:0] ret_open_i,
    input  logic       [NUM_NODES-1:0] peer_en_i,
    input  logic       [NUM_NODES-1:0] sync_i,
    input  epoch_t     [NUM_NODES-1:0] epoch_i,
    input  logic       [NUM_NODES-1:0] c3_return_i,
    input  logic                       ap_valid_i,
    input  node_t                      ap_node_i,
    // enqueue total copy
    input  logic                       enq_we_i,
    input  voq_t                       enq_waddr_i,
    input  total_t                     enq_wdata_i,
    input  logic       [  NUM_VOQ-1:0] enq_zero_i,
    output logic                       enq_re_o,
    output voq_t                       enq_raddr_o,
    input  total_t                     enq_rdata_i,
    // pick word copy
    input  logic                       word_we_i,
    input  voq_t                       word_waddr_i,
    input  pick_word_t                 word_wdata_i,
    input  logic       [  NUM_VOQ-1:0] dseq_zero_i,
    input  logic       [  NUM_VOQ-1:0] deq_zero_i,
    output logic                       word_re_o,
    output voq_t                       word_raddr_o,
    input  pick_word_t                 word_rdata_i,
    // pick stage
    input  logic                       p1_valid_i,
    input  voq_t                       p1_voq_i,
    input  logic                       p1_return_i,
    input  logic                       p2_valid_i,
    input  voq_t                       p2_voq_i,
    input  logic                       p2_return_i,
    input  logic                       p2_num_i,
    input  seq_t                       p2_seq_i,
    output voq_t                       query_voq_o,
    input  logic                       query_hit_i,
    input  seq_t                       query_seq_i,
    output logic                       ret_req_o,
    output voq_t                       ret_voq_o,
    output seq_t                       ret_seq_o,
    input  logic                       ret_accept_i,
    input  logic                       ret_push_i,
    input  vs_msg_t                    ret_msg_i,
    // ltx
    output logic                       vs_valid_o,
    input  logic                       vs_ready_i,
    output vs_msg_t                    vs_o,
    output logic                       ret_repeat_o
);

  localparam int unsigned RET_DEPTH = 2;
  localparam int unsigned RET_CNT_W = $clog2(RET_DEPTH + 1);

  // A queued return whose peer was disabled is marked stale and never sent, even
  // once the peer is enabled again
  typedef struct packed {
    logic    stale;
    vs_msg_t msg;
  } ret_entry_t;

  localparam int unsigned RET_STALE_BIT = $bits(vs_msg_t);

  typedef enum logic [1:0] {
    SEL_WALK    = 2'd0,
    SEL_FLAG    = 2'd1,
    SEL_RESTART = 2'd2
  } sel_e;

  typedef struct packed {
    logic valid;
    sel_e kind;
    voq_t voq;
    logic pend;
    logic lap;
  } sel_t;

  // Selection
  logic  rst_found;
  node_t rst_node;
  node_t rst_last_q;
  logic  flag_found;
  voq_t  flag_voq;
  voq_t  flag_last_q;
  logic  walk_turn_q;
  sel_t  sel;
  sel_t  rd_q;
  sel_t  use_q;

  lfa_icred_rr #(
      .WIDTH(NUM_NODES)
  ) u_rst_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rst_req_i),
      .last_i (rst_last_q),
      .valid_o(rst_found),
      .idx_o  (rst_node)
  );

  lfa_icred_rr #(
      .WIDTH(NUM_VOQ)
  ) u_flag_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (vs_pend_i | chk_i),
      .last_i (flag_last_q),
      .valid_o(flag_found),
      .idx_o  (flag_voq)
  );

  always_comb begin
    sel = '{valid: enable_i, kind: SEL_WALK, voq: walk_voq_i, pend: 1'b0, lap: walk_lap_i};
    if (!walk_turn_q && rst_found) begin
      sel.kind = SEL_RESTART;
      sel.voq  = voq_of(rst_node, 2'd3);
    end else if (!walk_turn_q && flag_found) begin
      sel.kind = SEL_FLAG;
      sel.voq  = flag_voq;
      sel.pend = vs_pend_i[flag_voq];
    end
  end

  assign take_voq_o  = sel.valid && (sel.kind == SEL_FLAG);
  assign take_node_o = sel.valid && (sel.kind == SEL_RESTART);
  assign sel_voq_o   = sel.voq;
  assign walk_step_o = sel.valid && (sel.kind == SEL_WALK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_turn_q <= 1'b0;
      rst_last_q  <= '0;
      flag_last_q <= '0;
      rd_q        <= '0;
      use_q       <= '0;
    end else begin
      walk_turn_q <= !walk_turn_q;
      rd_q        <= sel;
      use_q       <= rd_q;
      if (take_node_o) begin
        rst_last_q <= rst_node;
      end
      if (take_voq_o) begin
        flag_last_q <= flag_voq;
      end
    end
  end

  // Read
  report_word_t word_rdata;

  assign enq_re_o     = rd_q.valid;
  assign enq_raddr_o  = rd_q.voq;
  assign word_re_o    = rd_q.valid;
  assign word_raddr_o = rd_q.voq;

  // Decide, with the writes of this cycle forwarded
  voq_t v;
  node_t node;
  logic [NUM_VOQ-1:0] dem_zero_q;
  total_t enq_total;
  pick_word_t pick_word;
  seq_t dseq;
  total_t queued;
  seq_t demand;
  seq_t reported;
  seq_t ret_skip;
  logic ret_range;
  logic repeat_pend;
  stamp_t idle_limit;
  logic idle;
  logic p_holds;
  logic p2_numbers;
  logic in_flight;
  seq_t sent;

  assign v = use_q.voq;
  assign node = voq_node(v);
  assign enq_total = (enq_we_i && (enq_waddr_i == v)) ? enq_wdata_i :
      (enq_zero_i[v] ? '0 : enq_rdata_i);
  always_comb begin
    pick_word = word_rdata_i;
    if (word_we_i && (word_waddr_i == v)) begin
      pick_word = word_wdata_i;
    end else begin
      if (dseq_zero_i[v]) begin
        pick_word.dseq = '0;
      end
      if (deq_zero_i[v]) begin
        pick_word.deq = '0;
      end
    end
  end
  assign dseq = pick_word.dseq;

  // The sent edge counts only cells handed to ltx: the oldest numbered cell still
  // inside icred, if any, is the next one the destination can expect
  assign query_voq_o = v;
  assign p2_numbers = p2_num_i && (p2_voq_i == v);
  assign in_flight = query_hit_i || p2_numbers;
  assign sent = query_hit_i ? query_seq_i : (p2_numbers ? p2_seq_i : dseq);
  assign queued = enq_total - pick_word.deq;
  assign demand = dseq + seq_t'(queued);
  assign reported = dem_zero_q[v] ? '0 : word_rdata.ldem;
  assign ret_skip = dem_zero_q[v] ? '0 : word_rdata.ret_skip;
  // An empty VOQ still at the edge of its last credit return carries the returned range
  assign ret_range = ret_open_i[v] && (queued == '0) && !in_flight && seq_lt(
      ret_skip, sent
  ) && (round_up(
      ret_skip
  ) == sent);
  assign repeat_pend = !dem_zero_q[v] && word_rdata.repeat_pend;

  // Idle time is checked at the walker's pace, so it may run up to three laps long
  assign idle_limit = stamp_t'(idle_time_i >> VOQ_W) + stamp_t'(2);
  assign idle = (now_coarse_i - word_rdata.stamp) >= idle_limit;
  assign p_holds = (p1_valid_i && (p1_voq_i == v)) || (p2_valid_i && (p2_voq_i == v));

  logic ret_busy;
  logic ret_room;
  logic ret_valid;
  logic ret_pop;
  logic ret_stale;
  ret_entry_t ret_head;
  ret_entry_t ret_push_entry;
  logic [RET_CNT_W-1:0] ret_count;
  ret_entry_t [RET_DEPTH-1:0] ret_entries;
  logic [RET_DEPTH-1:0] ret_entry_valid;
  logic [RET_DEPTH-1:0] ret_mark;
  logic vs_valid_q;
  vs_msg_t vs_q;
  logic vs_free;
  logic report_ok;
  logic due;
  logic lap_visit;
  logic lap_due;
  logic repeat_only;
  logic return_class;
  logic give_back;
  logic build;
  logic restart_build;

  assign report_ok = report_ok_i[node];
  assign ret_busy = ret_req_o || (p1_valid_i && p1_return_i) || (p2_valid_i && p2_return_i);
  assign ret_room = !ret_busy && (ret_count < RET_CNT_W'(RET_DEPTH));
  assign vs_free = !vs_valid_q || vs_ready_i;

  // The stamp is only current once the report of the last emptying pick is out, so
  // a VOQ with that report pending, or next in our own pipeline, keeps its credit.
  // Class 3 keeps its partly used chunk where it is standing credit.
  assign return_class = (voq_class(v) != 2'd3) || c3_return_i[node];
  assign give_back = use_q.valid && (use_q.kind == SEL_WALK) && enable_i && report_ok &&
      return_class && (queued == '0) && (dseq[1:0] != 2'd0) && idle && ret_room && !p_holds &&
      !in_flight && !vs_pend_i[v] && !(rd_q.valid && (rd_q.voq == v));
  // A resync lap reports every active VOQ, and an empty one at every lap until a
  // GRANT confirms its sent edge. The destination then learns the final sent edge
  // however many reports of it were lost.
  assign lap_visit = use_q.lap && (use_q.kind == SEL_WALK);
  assign lap_due = lap_visit && ((queued != '0) || (reported != demand) || !heard_i[v]);
  // Nothing was picked since the last report, so a report now leaves the idle
  // stamp alone, also when it is built later from vs_pend
  assign repeat_only = (queued == '0) && (reported == demand) && (lap_visit || repeat_pend);
  assign due = use_q.valid && (use_q.kind != SEL_RESTART) && report_ok && !give_back &&
      (use_q.pend || chunk_lt(
      chunk_up(reported), chunk_up(demand)
  ) || lap_due);
  // A report waits while a credit return is on its way to the output, because it
  // may already carry the moved sent edge and must not overtake the return.
  assign build = due && enable_i && vs_free && !ret_valid && !ret_busy;
  assign restart_build = use_q.valid && (use_q.kind == SEL_RESTART) && enable_i && vs_free &&
      !ret_valid && !ret_busy && peer_en_i[node] && !sync_i[node] && holdoff_done_i;

  assign repend_o = due && !build;
  assign repend_voq_o = v;
  assign restart_sent_o = restart_build;
  assign restart_node_o = node;
  assign restart_again_o = use_q.valid && (use_q.kind == SEL_RESTART) && !restart_build &&
      peer_en_i[node] && !sync_i[node] && holdoff_done_i;

  // Report word
  logic word_we;
  report_word_t word_wdata;

  // A credit return records its old edge, so a repeat carries the returned range
  // while ret_open shows that no cell was numbered since. A repeat keeps the idle stamp, so it does not put off
  // the credit return.
  always_comb begin
    word_wdata = '{
        ldem: reported,
        ret_skip: ret_skip,
        repeat_pend: repeat_pend,
        stamp: word_rdata.stamp
    };
    if (build) begin
      word_wdata.ldem = demand;
      word_wdata.repeat_pend = 1'b0;
    end
    if (build && (queued == '0) && !repeat_only) begin
      word_wdata.stamp = now_coarse_i;
    end
    if (due && lap_visit && !build) begin
      word_wdata.repeat_pend = repeat_only;
    end
    if (give_back) begin
      word_wdata.ldem = round_up(dseq);
      word_wdata.ret_skip = dseq;
      word_wdata.repeat_pend = 1'b0;
    end
  end
  assign word_we = build || give_back || (due && lap_visit);

  lfa_icred_table #(
      .WIDTH  ($bits(report_word_t)),
      .READERS(1)
  ) u_word (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (word_we),
      .waddr_i(v),
      .wdata_i(word_wdata),
      .re_i   (rd_q.valid),
      .raddr_i(rd_q.voq),
      .rdata_o(word_rdata)
  );

  // Credit return request, held until the pick stage takes it
  logic ret_req_q;
  voq_t ret_voq_q;
  seq_t ret_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_req_q <= 1'b0;
      ret_voq_q <= '0;
      ret_seq_q <= '0;
    end else begin
      if (give_back) begin
        ret_req_q <= 1'b1;
        ret_voq_q <= v;
        ret_seq_q <= dseq;
      end else if (ret_accept_i) begin
        ret_req_q <= 1'b0;
      end
    end
  end

  // Demand and lap edges read as zero after a destination-wide change until written
  logic [NUM_VOQ-1:0] dem_zero_d;
  logic zero_en;
  logic zero_clk;

  always_comb begin
    dem_zero_d = dem_zero_q;
    if (word_we) begin
      dem_zero_d[v] = 1'b0;
    end
    if (ap_valid_i) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        dem_zero_d[voq_of(ap_node_i, class_t'(cls))] = 1'b1;
      end
    end
  end

  assign zero_en = word_we || ap_valid_i || !rst_ni;

  lfa_clk_gate u_zero_gate (
      .clk_i    (clk_i),
      .en_i     (zero_en),
      .test_en_i(1'b0),
      .gclk_o   (zero_clk)
  );

  always_ff @(posedge zero_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      dem_zero_q <= '1;
    end else begin
      dem_zero_q <= dem_zero_d;
    end
  end

  assign ret_req_o = ret_req_q;
  assign ret_voq_o = ret_voq_q;
  assign ret_seq_o = ret_seq_q;

  // Output: returns first
  assign ret_push_entry = '{stale: !peer_mask_i[ret_msg_i.peer], msg: ret_msg_i};

  always_comb begin
    for (int k = 0; k < RET_DEPTH; k++) begin
      ret_mark[k] = ret_entry_valid[k] && !ret_entries[k].stale &&
          !peer_mask_i[ret_entries[k].msg.peer];
    end
  end

  lfa_icred_fifo #(
      .DEPTH   (RET_DEPTH),
      .WIDTH   ($bits(ret_entry_t)),
      .MARK_BIT(RET_STALE_BIT)
  ) u_ret_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(ret_push_i),
      .data_i(ret_push_entry),
      .pop_i(ret_pop),
      .mark_i(ret_mark),
      .valid_o(ret_valid),
      .data_o(ret_head),
      .count_o(ret_count),
      .entries_o(ret_entries),
      .entry_valid_o(ret_entry_valid)
  );

  assign ret_stale = ret_head.stale || !peer_mask_i[ret_head.msg.peer];
  assign ret_pop   = ret_valid && ((vs_free && enable_i) || withdraw_i || ret_stale);

  // Message build. A restart carries our guard time in its edge fields.
  vs_msg_t built;

  always_comb begin
    built = '{
        peer: node,
        cls: voq_class(v),
        epoch: epoch_i[node],
        sent: sent,
        demand: demand,
        skip: ret_range ? ret_skip : sent,
        restart: 1'b0
    };
    if (restart_build) begin
      built.sent    = '0;
      built.demand  = seq_t'(guard_time_i);
      built.skip    = seq_t'(guard_time_i >> $bits(seq_t));
      built.restart = 1'b1;
    end
  end

  // Message register, clocked when a message loads or leaves
  logic vs_clk;
  logic vs_pull;
  logic vs_gone;
  logic ret_load;

  assign vs_gone  = !peer_en_i[vs_q.peer] && !peer_mask_i[vs_q.peer];
  assign vs_pull  = (withdraw_i || vs_gone) && vs_valid_q && !vs_ready_i;
  assign ret_load = ret_pop && enable_i && !ret_stale;

  lfa_clk_gate u_vs_gate (
      .clk_i    (clk_i),
      .en_i     (ret_load || build || restart_build || vs_ready_i || vs_pull || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (vs_clk)
  );

  always_ff @(posedge vs_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      vs_valid_q <= 1'b0;
      vs_q       <= '0;
    end else begin
      if (ret_load) begin
        vs_valid_q <= 1'b1;
        vs_q       <= ret_head.msg;
      end else if (build || restart_build) begin
        vs_valid_q <= 1'b1;
        vs_q       <= built;
      end else if (vs_ready_i || vs_pull) begin
        vs_valid_q <= 1'b0;
      end
    end
  end

  assign vs_valid_o = vs_valid_q;
  assign vs_o = vs_q;
  assign ret_repeat_o = build && ret_range;

  `LFA_ASSERT(a_zero_gate, !zero_en |-> dem_zero_d == dem_zero_q, clk_i, rst_ni)
  `LFA_ASSERT_NEXT(a_vs_hold, vs_valid_o && !vs_ready_i && !withdraw_i && !vs_gone, vs_valid_o,
                   clk_i, rst_ni)
  `LFA_ASSERT_NEXT(a_vs_stable, vs_valid_o && !vs_ready_i, !vs_valid_o || $stable(vs_o), clk_i,
                   rst_ni)
  `LFA_ASSERT(a_nothing_when_off,
              !enable_i |-> !build && !give_back && (!ret_pop || withdraw_i || ret_stale), clk_i,
              rst_ni)
  `LFA_ASSERT(a_withdraw_when_off, withdraw_i |-> !enable_i, clk_i, rst_ni)
  `LFA_ASSERT(a_restart_after_holdoff, restart_sent_o |-> holdoff_done_i, clk_i, rst_ni)
  // A restart goes out only after the destination's counters were zeroed
  `LFA_ASSERT(a_restart_zeroed, restart_build |-> (dseq == '0), clk_i, rst_ni)
  `LFA_ASSERT(a_one_return, give_back |-> !ret_busy, clk_i, rst_ni)
  `LFA_ASSERT(a_return_first, (build || restart_build) |-> !ret_busy && !ret_valid, clk_i, rst_ni)
  `LFA_ASSERT(a_ret_fifo_room, ret_push_i |-> (ret_count < RET_CNT_W'(RET_DEPTH)), clk_i, rst_ni)
  // The sent edge of a report already counts the cell that P2 numbers in the same cycle
  // A report's sent edge never runs ahead of the numbers given out
  `LFA_ASSERT(a_report_sent_edge, build |-> !seq_lt(dseq, sent) && !seq_lt(demand, sent), clk_i,
              rst_ni)
  `LFA_ASSERT(
      a_return_edges,
      (vs_valid_o && (vs_o.skip != vs_o.sent)) |-> (vs_o.sent[1:0] == 2'd0) && (vs_o.demand == vs_o.sent),
      clk_i, rst_ni)
  `LFA_COVER(c_report_meets_pick, build && p2_numbers, clk_i, rst_ni)
  `LFA_COVER(c_report_cells_inside, build && query_hit_i, clk_i, rst_ni)
  `LFA_COVER(c_report_meets_enq, build && enq_we_i && (enq_waddr_i == v), clk_i, rst_ni)
  `LFA_COVER(c_repend, repend_o, clk_i, rst_ni)
  `LFA_COVER(c_vs_pull_peer, vs_pull && !withdraw_i, clk_i, rst_ni)
  `LFA_COVER(c_lap_repeat,
             build && lap_visit && (queued == '0) && (reported == demand) && !heard_i[v], clk_i,
             rst_ni)
  `LFA_COVER(c_lap_repeat_return, build && lap_visit && ret_range, clk_i, rst_ni)
  `LFA_COVER(c_lap_repeat_meets_enq,
             build && lap_visit && !heard_i[v] && enq_we_i && (enq_waddr_i == v), clk_i, rst_ni)

endmodule
