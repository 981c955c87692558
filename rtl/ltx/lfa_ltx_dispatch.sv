// Cell dispatch: commits data and end-to-end control cells to links.
//
// Each cycle we take at most one cell, a GRANT or VOQ_STATE ahead of data, and
// commit it to the usable link with the least backlog among those that have
// credit for its class, room in their queue and fewer than COMMIT_THRESHOLD
// words waiting. Data cells also get a read job on a stream: the one that
// already reads for that link, or else the least loaded one.

`include "lfa_assert.svh"

module lfa_ltx_dispatch
  import lfa_pkg::*;
  import lfa_ltx_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      enable_i,
    input  node_t                                                     node_id_i,
    // cells from icred and egrant
    output logic       [NUM_CLASSES-1:0]                              class_ok_o,
    input  logic                                                      cell_valid_i,
    output logic                                                      cell_ready_o,
    input  tx_cell_t                                                  cell_i,
    input  logic                                                      vs_valid_i,
    output logic                                                      vs_ready_o,
    input  vs_msg_t                                                   vs_i,
    input  logic                                                      grant_valid_i,
    output logic                                                      grant_ready_o,
    input  grant_msg_t                                                grant_i,
    // link state
    input  logic       [  NUM_LINKS-1:0]                              usable_i,
    input  logic       [  NUM_LINKS-1:0][  BACKLOG_W-1:0]             backlog_i,
    input  logic       [  NUM_LINKS-1:0]                              queue_room_i,
    input  logic       [  NUM_LINKS-1:0][  ROW_CNT_W-1:0]             rows_free_i,
    input  logic       [  NUM_LINKS-1:0][      ROW_W-1:0]             tail_row_i,
    input  logic       [  NUM_LINKS-1:0][NUM_CLASSES-1:0][ROOM_W-1:0] room_i,
    input  logic       [  NUM_LINKS-1:0][NUM_CLASSES-1:0]             any_credit_i,
    // commits
    output logic       [  NUM_LINKS-1:0]                              commit_o,
    output commit_t                                                   commit_entry_o,
    // read streams
    input  logic       [ RD_STREAMS-1:0][     LOAD_W-1:0]             stream_load_i,
    input  logic       [ RD_STREAMS-1:0]                              job_done_i,
    input  logic       [ RD_STREAMS-1:0][ LINK_IDX_W-1:0]             job_done_link_i,
    output logic       [ RD_STREAMS-1:0]                              job_push_o,
    output job_t                                                      job_o
);

  localparam int unsigned JOBS_W = $clog2(LINK_QUEUE + 2);

  logic [4:0] granules;
  logic [COST_W-1:0] data_cost;
  logic [BEAT_CNT_W-1:0] data_beats;
  logic [NUM_LINKS-1:0] recent1_q;
  logic [NUM_LINKS-1:0] recent2_q;
  logic [NUM_LINKS-1:0] base_ok;
  logic [NUM_LINKS-1:0] data_cand;
  logic [NUM_LINKS-1:0] ctrl_cand;
  logic [NUM_LINKS-1:0][NUM_LINKS-1:0] ahead_q;
  logic [NUM_LINKS-1:0] data_win;
  logic [NUM_LINKS-1:0] ctrl_win;
  logic [NUM_LINKS-1:0] pick_win;
  logic [NUM_LINKS-1:0][STREAM_W-1:0] link_stream;
  logic [LINK_IDX_W-1:0] data_link;
  logic [LINK_IDX_W-1:0] ctrl_link;
  logic [LINK_IDX_W-1:0] pick_link;
  logic ctrl_turn_q;
  logic take_grant;
  logic take_vs;
  logic take_cell;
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

  hdr_data_t data_hdr;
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
  assign granules   = cell_granules(cell_i.len_m1);
  assign data_cost  = COST_W'(granules) + COST_W'(1);
  assign data_beats = BEAT_CNT_W'(cell_i.len_m1 >> $clog2(BEAT_BYTES)) + BEAT_CNT_W'(1);

  // Link order by backlog, registered to keep the compares off the decision
  // path. It is one cycle old, but a backlog only jumps at a commit, and that
  // link is held out for the next two cycles anyway.
  // The order is clocked only when it changes, which at idle is almost never.
  logic [NUM_LINKS-1:0][NUM_LINKS-1:0] ahead_d;
  logic ahead_en;
  logic ahead_clk;

  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int other = 0; other < NUM_LINKS; other++) begin
        ahead_d[link][other] = backlog_i[link] < backlog_i[other] ||
            (backlog_i[link] == backlog_i[other] && link < other);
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
      for (int link = 0; link < NUM_LINKS; link++) begin
        for (int other = 0; other < NUM_LINKS; other++) begin
          ahead_q[link][other] <= link < other;
        end
      end
    end else begin
      ahead_q <= ahead_d;
    end
  end

  // Candidate links. A link is held out for two cycles after a commit, until
  // its backlog, queue and credit show that cell.
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      base_ok[link] = usable_i[link] && queue_room_i[link] && !recent1_q[link] &&
          !recent2_q[link] && backlog_i[link] < BACKLOG_W'(COMMIT_THRESHOLD);
      data_cand[link] = base_ok[link] && rows_free_i[link] >= ROW_CNT_W'(data_beats) &&
          ROOM_W'(cell_i.len_m1[7:4]) < room_i[link][cell_i.cls];
      ctrl_cand[link] = base_ok[link] && any_credit_i[link][NUM_CLASSES-1];
    end
  end

  assign data_win  = least_backlog(data_cand, ahead_q);
  assign ctrl_win  = least_backlog(ctrl_cand, ahead_q);
  assign data_link = link_index(data_win);
  assign ctrl_link = link_index(ctrl_win);

  // Source choice: control cells alternate between GRANT and VOQ_STATE
  always_comb begin
    take_grant = 1'b0;
    take_vs = 1'b0;
    take_cell = 1'b0;
    if (enable_i) begin
      if (ctrl_cand != '0 && grant_valid_i && (!vs_valid_i || !ctrl_turn_q)) begin
        take_grant = 1'b1;
      end else if (ctrl_cand != '0 && vs_valid_i) begin
        take_vs = 1'b1;
      end else if (data_cand != '0 && cell_valid_i) begin
        take_cell = 1'b1;
      end
    end
  end

  assign take = take_grant || take_vs || take_cell;
  assign pick_link = take_cell ? data_link : ctrl_link;
  assign pick_win = take_cell ? data_win : ctrl_win;
  assign grant_ready_o = take_grant;
  assign vs_ready_o = take_vs;
  assign cell_ready_o = take_cell;

  // Headers
  always_comb begin
    data_hdr = '0;
    data_hdr.ctype = CT_DATA;
    data_hdr.cls = cell_i.cls;
    data_hdr.epoch = cell_i.epoch;
    data_hdr.dst = 8'(cell_i.dst);
    data_hdr.src = 8'(node_id_i);
    data_hdr.seq = cell_i.seq;
    data_hdr.len_m1 = cell_i.len_m1;
    data_hdr.first = cell_i.first;
    data_hdr.last = cell_i.last;
    data_hdr.aborted = cell_i.aborted;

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
    if (take_cell) begin
      pick_entry.data = 1'b1;
      pick_entry.hdr = hdr_seal(data_hdr);
      pick_entry.cls = cell_i.cls;
      pick_entry.cost = data_cost;
      pick_entry.len_m1 = cell_i.len_m1;
      pick_entry.beats = data_beats;
      pick_entry.words = WORD_W'(2) * WORD_W'(granules) + WORD_W'(2);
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
      if (data_win[link]) begin
        pick_stream = pick_stream | link_stream[link];
      end
    end
  end

  // Link and stream bookkeeping
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      job_up[link]   = take_cell && data_win[link];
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
      ctrl_turn_q   <= 1'b0;
      link_jobs_q   <= '0;
      link_stream_q <= '0;
      class_ok_q    <= '0;
    end else begin
      recent1_q <= take ? pick_win : '0;
      recent2_q <= recent1_q;
      if (take_grant) begin
        ctrl_turn_q <= 1'b1;
      end else if (take_vs) begin
        ctrl_turn_q <= 1'b0;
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
      commit_slot_q   <= cell_i.slot;
    end
  end

  assign commit_o = commit_valid_q ? NUM_LINKS'(1) << commit_link_q : '0;
  assign commit_entry_o = commit_entry_q;

  always_comb begin
    for (int stream = 0; stream < RD_STREAMS; stream++) begin
      job_push_o[stream] = commit_valid_q && commit_entry_q.data &&
          commit_stream_q == STREAM_W'(stream);
    end
    job_o.slot = commit_slot_q;
    job_o.cls = commit_entry_q.cls;
    job_o.beats_m1 = BEAT_IDX_W'(commit_entry_q.beats - BEAT_CNT_W'(1));
    job_o.link = commit_link_q;
    job_o.row = tail_row_i[commit_link_q];
  end

  // Assertions
  `LFA_ASSERT_HANDSHAKE(a_cell_in, cell_valid_i, cell_ready_o, cell_i, clk_i, rst_ni)
  `LFA_ASSERT_HANDSHAKE(a_vs_in, vs_valid_i, vs_ready_o, vs_i, clk_i, rst_ni)
  `LFA_ASSERT_HANDSHAKE(a_grant_in, grant_valid_i, grant_ready_o, grant_i, clk_i, rst_ni)
  `LFA_ASSERT(a_one_take, $onehot0({take_grant, take_vs, take_cell}), clk_i, rst_ni)
  `LFA_ASSERT(a_take_credit,
              !take_cell || ROOM_W'(cell_i.len_m1[7:4]) < room_i[pick_link][cell_i.cls], clk_i,
              rst_ni)
  `LFA_ASSERT(a_take_ctrl_credit,
              !(take_grant || take_vs) || any_credit_i[pick_link][NUM_CLASSES-1], clk_i, rst_ni)
  `LFA_ASSERT(a_one_winner, $onehot0(data_win) && $onehot0(ctrl_win), clk_i, rst_ni)
  `LFA_ASSERT(a_take_usable, !take || usable_i[pick_link], clk_i, rst_ni)
  `LFA_ASSERT(a_idle_when_disabled, enable_i || !take, clk_i, rst_ni)
  `LFA_ASSERT(a_jobs_bound, !take_cell || link_jobs_q[data_link] <= JOBS_W'(LINK_QUEUE), clk_i,
              rst_ni)
  `LFA_COVER(c_both_ctrl, grant_valid_i && vs_valid_i && take, clk_i, rst_ni)
  `LFA_COVER(c_cell_waits_for_ctrl, cell_valid_i && data_cand != '0 && (take_grant || take_vs),
             clk_i, rst_ni)

endmodule
