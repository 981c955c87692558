// Cell dispatch: commits data and end-to-end control cells to links.
//
// Nothing is taken while the block is disabled or for a peer whose bit in
// the peer mask is clear, and the commit register tells the link whether the
// peer of its cell is still enabled.
// Each cycle we take at most one cell, class 3 (GRANT, VOQ_STATE or data)
// ahead of classes 0 to 2, and commit it to the usable link with the least
// backlog among those that have credit for its class, room in the queue of its
// kind and fewer than COMMIT_THRESHOLD words waiting ahead of it. Only class 3
// words count ahead of a class 3 cell. Data cells also get a read job on a
// stream: the one that already reads for that link, or else the least loaded.

`include "lfa_assert.svh"

module lfa_ltx_dispatch
  import lfa_pkg::*;
  import lfa_ltx_pkg::*;
(
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         enable_i,
    input  logic       [  NUM_NODES-1:0]                                 peer_mask_i,
    input  node_t                                                        node_id_i,
    // cells from icred and egrant
    output logic       [NUM_CLASSES-1:0]                                 class_ok_o,
    input  logic                                                         cell_valid_i,
    output logic                                                         cell_ready_o,
    input  tx_cell_t                                                     cell_i,
    input  logic                                                         c3_valid_i,
    output logic                                                         c3_ready_o,
    input  tx_cell_t                                                     c3_i,
    input  logic                                                         vs_valid_i,
    output logic                                                         vs_ready_o,
    input  vs_msg_t                                                      vs_i,
    input  logic                                                         grant_valid_i,
    output logic                                                         grant_ready_o,
    input  grant_msg_t                                                   grant_i,
    // link state
    input  logic       [  NUM_LINKS-1:0]                                 usable_i,
    input  logic       [  NUM_LINKS-1:0][      KINDS-1:0][BACKLOG_W-1:0] backlog_i,
    input  logic       [  NUM_LINKS-1:0][      KINDS-1:0]                queue_room_i,
    input  logic       [  NUM_LINKS-1:0][      KINDS-1:0][ROW_CNT_W-1:0] rows_free_i,
    input  logic       [  NUM_LINKS-1:0][      KINDS-1:0][ REGION_W-1:0] tail_row_i,
    input  logic       [  NUM_LINKS-1:0][NUM_CLASSES-1:0][   ROOM_W-1:0] room_i,
    input  logic       [  NUM_LINKS-1:0][NUM_CLASSES-1:0]                any_credit_i,
    // commits
    output logic       [  NUM_LINKS-1:0]                                 commit_o,
    output commit_t                                                      commit_entry_o,
    output logic                                                         commit_off_o,
    // read streams
    input  logic       [ RD_STREAMS-1:0][     LOAD_W-1:0]                stream_load_i,
    input  logic       [ RD_STREAMS-1:0]                                 job_done_i,
    input  logic       [ RD_STREAMS-1:0][ LINK_IDX_W-1:0]                job_done_link_i,
    output logic       [ RD_STREAMS-1:0]                                 job_push_o,
    output job_t                                                         job_o
);

  localparam int unsigned JOBS_W = $clog2(2 * JOB_BOUND / NUM_LINKS + 1);

  islot_t data_slot;
  commit_t c3_entry;
  commit_t cell_entry;
  logic [BEAT_CNT_W-1:0] c3_beats;
  logic [BEAT_CNT_W-1:0] cell_beats;
  logic [NUM_LINKS-1:0][KINDS-1:0] recent1_q;
  logic [NUM_LINKS-1:0][KINDS-1:0] recent2_q;
  logic [NUM_LINKS-1:0][KINDS-1:0] base_ok;
  logic [NUM_LINKS-1:0] data_cand;
  logic [NUM_LINKS-1:0] c3_cand;
  logic [NUM_LINKS-1:0] ctrl_cand;
  logic [KINDS-1:0][NUM_LINKS-1:0][NUM_LINKS-1:0] ahead_q;
  logic [NUM_LINKS-1:0] data_win;
  logic [NUM_LINKS-1:0] c3_win;
  logic [NUM_LINKS-1:0] ctrl_win;
  logic [NUM_LINKS-1:0] pick_win;
  logic [NUM_LINKS-1:0][STREAM_W-1:0] link_stream;
  logic [LINK_IDX_W-1:0] data_link;
  logic [LINK_IDX_W-1:0] c3_link;
  logic [LINK_IDX_W-1:0] ctrl_link;
  logic [LINK_IDX_W-1:0] pick_link;
  logic [1:0] turn_q;
  logic [1:0] turn_next;
  logic [2:0] upper_wants;
  logic ctrl_wants;
  logic c3_wants;
  logic lower_wants;
  logic passed_q;
  logic cell_peer_ok;
  logic c3_peer_ok;
  logic vs_peer_ok;
  logic grant_peer_ok;
  logic take_grant;
  logic take_vs;
  logic take_c3;
  logic take_cell;
  logic take_data;
  logic take_upper;
  logic take;
  logic [RD_STREAMS-1:0][LOAD_W-1:0] load_eff;
  logic [STREAM_W-1:0] idle_stream;
  logic [STREAM_W-1:0] pick_stream;
  logic [NUM_LINKS-1:0][JOBS_W-1:0] link_jobs_q;
  logic [NUM_LINKS-1:0][STREAM_W-1:0] link_stream_q;
  logic [NUM_CLASSES-1:0] class_ok_q;
  logic [NUM_CLASSES-1:0] class_ok_d;
  logic [NUM_LINKS-1:0] job_up;
  logic [NUM_LINKS-1:0] job_down;

  hdr_vs_t vs_hdr;
  hdr_grant_t grant_hdr;
  commit_t pick_entry;

  logic commit_valid_q;
  logic [LINK_IDX_W-1:0] commit_link_q;
  logic [STREAM_W-1:0] commit_stream_q;
  commit_t commit_entry_q;
  islot_t commit_slot_q;

  // Candidate with the least backlog, ties to the lower link
  function automatic logic [NUM_LINKS-1:0] least_backlog(
      logic [NUM_LINKS-1:0] cand, logic [NUM_LINKS-1:0][NUM_LINKS-1:0] ahead);
    logic [NUM_LINKS-1:0] win;
    win = cand;
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int other = 0; other < NUM_LINKS; other++) begin
        if (other != link && cand[other] && ahead[other][link]) begin
          win[link] = 1'b0;
        end
      end
    end
    return win;
  endfunction

  function automatic logic [LINK_IDX_W-1:0] link_index(logic [NUM_LINKS-1:0] onehot);
    logic [LINK_IDX_W-1:0] index;
    index = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (onehot[link]) begin
        index = index | LINK_IDX_W'(link);
      end
    end
    return index;
  endfunction

  // Cell sizes
  assign c3_beats   = c3_entry.beats;
  assign cell_beats = cell_entry.beats;

  // Link order by backlog, one order per kind, registered to keep the compares
  // off the decision path. It is one cycle old, but a backlog only jumps at a
  // commit, and that link is held out for the next two cycles anyway.
  // The order is clocked only when it changes, which at idle is almost never.
  logic [KINDS-1:0][NUM_LINKS-1:0][NUM_LINKS-1:0] ahead_d;
  logic ahead_en;
  logic ahead_clk;

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        for (int other = 0; other < NUM_LINKS; other++) begin
          ahead_d[kind][link][other] = backlog_i[link][kind] < backlog_i[other][kind] ||
              (backlog_i[link][kind] == backlog_i[other][kind] && link < other);
        end
      end
    end
  end

  assign ahead_en = (ahead_d != ahead_q) || !rst_ni;

  lfa_clk_gate u_ahead_gate (
      .clk_i    (clk_i),
      .en_i     (ahead_en),
      .test_en_i(1'b0),
      .gclk_o   (ahead_clk)
  );

  always_ff @(posedge ahead_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        for (int link = 0; link < NUM_LINKS; link++) begin
          for (int other = 0; other < NUM_LINKS; other++) begin
            ahead_q[kind][link][other] <= link < other;
          end
        end
      end
    end else begin
      ahead_q <= ahead_d;
    end
  end

  // Candidate links. A link is held out for two cycles after a commit, until
  // its backlog, queue and credit show that cell: for class 3 after a class 3
  // commit, for the lower classes after any commit.
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        base_ok[link][kind] = usable_i[link] && queue_room_i[link][kind] &&
            !recent1_q[link][kind] && !recent2_q[link][kind] &&
            backlog_i[link][kind] < BACKLOG_W'(COMMIT_THRESHOLD);
      end
      data_cand[link] = base_ok[link][LOWER] &&
          rows_free_i[link][LOWER] >= ROW_CNT_W'(cell_beats) &&
          ROOM_W'(cell_i.len_m1[7:4]) < room_i[link][cell_i.cls];
      c3_cand[link] = base_ok[link][UPPER] && rows_free_i[link][UPPER] >= ROW_CNT_W'(c3_beats) &&
          ROOM_W'(c3_i.len_m1[7:4]) < room_i[link][NUM_CLASSES-1];
      ctrl_cand[link] = base_ok[link][UPPER] && any_credit_i[link][NUM_CLASSES-1];
    end
  end

  assign data_win  = least_backlog(data_cand, ahead_q[LOWER]);
  assign c3_win    = least_backlog(c3_cand, ahead_q[UPPER]);
  assign ctrl_win  = least_backlog(ctrl_cand, ahead_q[UPPER]);
  assign data_link = link_index(data_win);
  assign c3_link   = link_index(c3_win);
  assign ctrl_link = link_index(ctrl_win);

  // Source choice. A lower cell that class 3 data passed over once goes
  // first, then GRANT, VOQ_STATE and class 3 data in turn, then lower cells.
  localparam logic [1:0] TURN_GRANT = 2'd0;
  localparam logic [1:0] TURN_VS = 2'd1;
  localparam logic [1:0] TURN_C3 = 2'd2;

  assign cell_peer_ok = enable_i && peer_mask_i[cell_i.dst];
  assign c3_peer_ok = enable_i && peer_mask_i[c3_i.dst];
  assign vs_peer_ok = enable_i && peer_mask_i[vs_i.peer];
  assign grant_peer_ok = enable_i && peer_mask_i[grant_i.peer];

  assign ctrl_wants = ctrl_cand != '0 &&
      ((grant_valid_i && grant_peer_ok) || (vs_valid_i && vs_peer_ok));
  assign c3_wants = c3_cand != '0 && c3_valid_i && c3_peer_ok;
  assign lower_wants = data_cand != '0 && cell_valid_i && cell_peer_ok;
  assign upper_wants[TURN_GRANT] = ctrl_cand != '0 && grant_valid_i && grant_peer_ok;
  assign upper_wants[TURN_VS] = ctrl_cand != '0 && vs_valid_i && vs_peer_ok;
  assign upper_wants[TURN_C3] = c3_wants;

  always_comb begin
    logic [1:0] turn;
    logic [2:0] sum;
    logic found;
    take_grant = 1'b0;
    take_vs = 1'b0;
    take_c3 = 1'b0;
    take_cell = 1'b0;
    turn_next = turn_q;
    turn = turn_q;
    sum = '0;
    found = 1'b0;
    if (enable_i) begin
      if (passed_q && lower_wants) begin
        take_cell = 1'b1;
      end else begin
        for (int step = 0; step < 3; step++) begin
          sum  = 3'(turn_q) + 3'(step);
          turn = (sum >= 3'd3) ? 2'(sum - 3'd3) : 2'(sum);
          if (!found && upper_wants[turn]) begin
            found = 1'b1;
            take_grant = turn == TURN_GRANT;
            take_vs = turn == TURN_VS;
            take_c3 = turn == TURN_C3;
            turn_next = (turn == 2'd2) ? 2'd0 : turn + 2'd1;
          end
        end
        if (!found && lower_wants) begin
          take_cell = 1'b1;
        end
      end
    end
  end

  assign take_data = take_c3 || take_cell;
  assign take_upper = take_grant || take_vs || take_c3;
  assign take = take_upper || take_cell;
  assign data_slot = take_c3 ? c3_i.slot : cell_i.slot;
  assign pick_link = take_cell ? data_link : (take_c3 ? c3_link : ctrl_link);
  assign pick_win = take_cell ? data_win : (take_c3 ? c3_win : ctrl_win);
  assign grant_ready_o = take_grant;
  assign vs_ready_o = take_vs;
  assign c3_ready_o = take_c3;
  assign cell_ready_o = take_cell;

  // Data cell entries of both inputs, built before the choice so that the
  // header check stays off the decision path. The slot goes to the read job.
  // verilator lint_off UNUSEDSIGNAL
  function automatic commit_t data_entry(tx_cell_t source, node_t node_id);
    hdr_data_t hdr;
    commit_t entry;
    logic [4:0] granules;
    granules = cell_granules(source.len_m1);
    hdr = '0;
    hdr.ctype = CT_DATA;
    hdr.cls = source.cls;
    hdr.epoch = source.epoch;
    hdr.dst = 8'(source.dst);
    hdr.src = 8'(node_id);
    hdr.seq = source.seq;
    hdr.len_m1 = source.len_m1;
    hdr.first = source.first;
    hdr.last = source.last;
    hdr.aborted = source.aborted;
    entry = '0;
    entry.data = 1'b1;
    entry.hdr = hdr_seal(hdr);
    entry.cls = source.cls;
    entry.cost = COST_W'(granules) + COST_W'(1);
    entry.len_m1 = source.len_m1;
    entry.beats = BEAT_CNT_W'(source.len_m1 >> $clog2(BEAT_BYTES)) + BEAT_CNT_W'(1);
    entry.words = WORD_W'(2) * WORD_W'(granules) + WORD_W'(2);
    return entry;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign c3_entry   = data_entry(c3_i, node_id_i);
  assign cell_entry = data_entry(cell_i, node_id_i);

  // Control headers
  always_comb begin
    vs_hdr = '0;
    vs_hdr.ctype = CT_VOQ_STATE;
    vs_hdr.cls = vs_i.cls;
    vs_hdr.epoch = vs_i.epoch;
    vs_hdr.dst = 8'(vs_i.peer);
    vs_hdr.src = 8'(node_id_i);
    vs_hdr.sent = vs_i.sent;
    vs_hdr.demand = vs_i.demand;
    vs_hdr.skip = vs_i.skip;
    vs_hdr.restart = vs_i.restart;

    grant_hdr = '0;
    grant_hdr.ctype = CT_GRANT;
    grant_hdr.cls = grant_i.cls;
    grant_hdr.epoch = grant_i.epoch;
    grant_hdr.dst = 8'(grant_i.peer);
    grant_hdr.src = 8'(node_id_i);
    grant_hdr.grant_edge = grant_i.grant_edge;
    grant_hdr.sent_edge = grant_i.sent_edge;
    grant_hdr.restart = grant_i.restart;
    grant_hdr.restart_ack = grant_i.restart_ack;
  end

  always_comb begin
    pick_entry = '0;
    if (take_c3) begin
      pick_entry = c3_entry;
    end else if (take_cell) begin
      pick_entry = cell_entry;
    end else begin
      pick_entry.hdr   = take_grant ? hdr_seal(grant_hdr) : hdr_seal(vs_hdr);
      pick_entry.cls   = class_t'(NUM_CLASSES - 1);
      pick_entry.cost  = COST_W'(1);
      pick_entry.words = WORD_W'(2);
    end
  end

  // Stream choice
  always_comb begin
    for (int stream = 0; stream < RD_STREAMS; stream++) begin
      load_eff[stream] = stream_load_i[stream] +
          (job_push_o[stream] ? LOAD_W'(commit_entry_q.beats) : '0);
    end
    idle_stream = '0;
    for (int stream = 1; stream < RD_STREAMS; stream++) begin
      if (load_eff[stream] < load_eff[idle_stream]) begin
        idle_stream = STREAM_W'(stream);
      end
    end
    pick_stream = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      link_stream[link] = link_jobs_q[link] != '0 ? link_stream_q[link] : idle_stream;
      if (pick_win[link]) begin
        pick_stream = pick_stream | link_stream[link];
      end
    end
  end

  // Link and stream bookkeeping
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      job_up[link]   = take_data && pick_win[link];
      job_down[link] = 1'b0;
      for (int stream = 0; stream < RD_STREAMS; stream++) begin
        if (job_done_i[stream] && job_done_link_i[stream] == LINK_IDX_W'(link)) begin
          job_down[link] = 1'b1;
        end
      end
    end
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      class_ok_d[cls] = 1'b0;
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (usable_i[link] && room_i[link][cls] == ROOM_W'(CELL_GRANULES)) begin
          class_ok_d[cls] = enable_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent1_q     <= '0;
      recent2_q     <= '0;
      turn_q        <= TURN_GRANT;
      passed_q      <= 1'b0;
      link_jobs_q   <= '0;
      link_stream_q <= '0;
      class_ok_q    <= '0;
    end else begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        recent1_q[link][LOWER] <= take && pick_win[link];
        recent1_q[link][UPPER] <= take_upper && pick_win[link];
      end
      recent2_q <= recent1_q;
      turn_q <= turn_next;
      // icred withdraws its offers while the block is disabled or their peer cleared
      if (take_cell || !cell_peer_ok) begin
        passed_q <= 1'b0;
      end else if (take_c3 && lower_wants) begin
        passed_q <= 1'b1;
      end
      for (int link = 0; link < NUM_LINKS; link++) begin
        link_jobs_q[link] <= link_jobs_q[link] + JOBS_W'(job_up[link]) - JOBS_W'(job_down[link]);
        if (job_up[link]) begin
          link_stream_q[link] <= pick_stream;
        end
      end
      class_ok_q <= class_ok_d;
    end
  end

  assign class_ok_o = class_ok_q;

  // Commit register
  logic commit_clk;

  lfa_clk_gate u_commit_gate (
      .clk_i    (clk_i),
      .en_i     (take || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (commit_clk)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
    end else begin
      commit_valid_q <= take;
    end
  end

  always_ff @(posedge commit_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_link_q   <= '0;
      commit_stream_q <= '0;
      commit_entry_q  <= '0;
      commit_slot_q   <= '0;
    end else begin
      commit_link_q   <= pick_link;
      commit_stream_q <= pick_stream;
      commit_entry_q  <= pick_entry;
      commit_slot_q   <= data_slot;
    end
  end

  assign commit_o = commit_valid_q ? NUM_LINKS'(1) << commit_link_q : '0;
  assign commit_entry_o = commit_entry_q;

  // Peer of the committed cell, looked up again in the commit cycle
  assign commit_off_o = !enable_i || !peer_mask_i[hdr_peer(commit_entry_q.hdr)];

  always_comb begin
    for (int stream = 0; stream < RD_STREAMS; stream++) begin
      job_push_o[stream] = commit_valid_q && commit_entry_q.data &&
          commit_stream_q == STREAM_W'(stream);
    end
    job_o.slot = commit_slot_q;
    job_o.cls = commit_entry_q.cls;
    job_o.beats_m1 = BEAT_IDX_W'(commit_entry_q.beats - BEAT_CNT_W'(1));
    job_o.link = commit_link_q;
    job_o.row = tail_row_i[commit_link_q][commit_entry_q.cls==class_t'(NUM_CLASSES-1)];
  end

  // Assertions
  // An offer may be withdrawn after a cycle with the enable or its peer's bit clear
  `LFA_ASSERT_NEXT(a_cell_in_hold, cell_valid_i && !cell_ready_o && cell_peer_ok, cell_valid_i,
                   clk_i, rst_ni)
  `LFA_ASSERT_NEXT(a_cell_in_same, cell_valid_i && !cell_ready_o, !cell_valid_i || $stable(cell_i),
                   clk_i, rst_ni)
  `LFA_ASSERT_NEXT(a_c3_in_hold, c3_valid_i && !c3_ready_o && c3_peer_ok, c3_valid_i, clk_i, rst_ni)
  `LFA_ASSERT_NEXT(a_c3_in_same, c3_valid_i && !c3_ready_o, !c3_valid_i || $stable(c3_i), clk_i,
                   rst_ni)
  `LFA_ASSERT_NEXT(a_vs_in_hold, vs_valid_i && !vs_ready_o && vs_peer_ok, vs_valid_i, clk_i, rst_ni)
  `LFA_ASSERT_NEXT(a_vs_in_same, vs_valid_i && !vs_ready_o, !vs_valid_i || $stable(vs_i), clk_i,
                   rst_ni)
  `LFA_ASSERT_NEXT(a_grant_in_hold, grant_valid_i && !grant_ready_o && grant_peer_ok,
                   grant_valid_i, clk_i, rst_ni)
  `LFA_ASSERT_NEXT(a_grant_in_same, grant_valid_i && !grant_ready_o, !grant_valid_i || $stable
                   (grant_i), clk_i, rst_ni)
  `LFA_ASSERT(
      a_peer_taken,
      !(take_cell && !cell_peer_ok) && !(take_c3 && !c3_peer_ok) && !(take_vs && !vs_peer_ok) && !(take_grant && !grant_peer_ok),
      clk_i, rst_ni)
  `LFA_ASSERT(a_c3_class, !c3_valid_i || c3_i.cls == class_t'(NUM_CLASSES - 1), clk_i, rst_ni)
  `LFA_ASSERT(a_cell_class, !cell_valid_i || cell_i.cls != class_t'(NUM_CLASSES - 1), clk_i, rst_ni)
  `LFA_ASSERT(a_one_take, $onehot0({take_grant, take_vs, take_c3, take_cell}), clk_i, rst_ni)
  `LFA_ASSERT(a_take_credit,
              !take_data || ROOM_W'(pick_entry.len_m1[7:4]) < room_i[pick_link][pick_entry.cls],
              clk_i, rst_ni)
  `LFA_ASSERT(a_take_ctrl_credit,
              !(take_grant || take_vs) || any_credit_i[pick_link][NUM_CLASSES-1], clk_i, rst_ni)
  `LFA_ASSERT(a_one_winner, $onehot0(data_win) && $onehot0(c3_win) && $onehot0(ctrl_win), clk_i,
              rst_ni)
  `LFA_ASSERT(a_take_usable, !take || usable_i[pick_link], clk_i, rst_ni)
  `LFA_ASSERT(a_idle_when_disabled, enable_i || !take, clk_i, rst_ni)
  `LFA_ASSERT(a_jobs_bound,
              !take_data || link_jobs_q[pick_link] < JOBS_W'(2 * JOB_BOUND / NUM_LINKS), clk_i,
              rst_ni)
  // A lower cell goes while a class 3 cell could only once class 3 passed it over
  `LFA_ASSERT(a_upper_first, !take_cell || passed_q || !(c3_wants || ctrl_wants), clk_i, rst_ni)
  `LFA_ASSERT(a_passed_first, !(enable_i && passed_q && lower_wants) || take_cell, clk_i, rst_ni)
  `LFA_ASSERT(a_passed_waits, !passed_q || cell_valid_i, clk_i, rst_ni)
  `LFA_ASSERT(a_turn_range, turn_q != 2'd3, clk_i, rst_ni)
  `LFA_COVER(c_both_ctrl, grant_valid_i && vs_valid_i && take, clk_i, rst_ni)
  `LFA_COVER(c_cell_waits_for_ctrl, cell_valid_i && data_cand != '0 && (take_grant || take_vs),
             clk_i, rst_ni)
  `LFA_COVER(c_c3_passes_cell, cell_valid_i && !cell_ready_o && take_c3, clk_i, rst_ni)
  `LFA_COVER(c_c3_meets_ctrl, c3_wants && ctrl_wants, clk_i, rst_ni)
  `LFA_COVER(c_passed_lower_goes, passed_q && take_cell && c3_wants, clk_i, rst_ni)

endmodule
