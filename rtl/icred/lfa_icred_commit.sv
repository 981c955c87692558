// Commit. Descriptors come back from ibuf in pick order and meet their numbers
// from the pick stage. Class 3 and the rest queue separately and leave through
// their own output registers, so a class 3 cell never waits for a lower cell
// that ltx has not taken. One head cell a cycle is handed to its register or,
// for a destination that is restarting or disabled, released. A cell marked by
// P2 or held by the grant stage sets vs_pend of its VOQ when it is handed over.
// While the block or the cell's peer is disabled, a cell that ltx has not taken
// is withdrawn from its register and its slot released.

`include "lfa_assert.svh"

module lfa_icred_commit
  import lfa_pkg::*;
  import lfa_icred_pkg::*;
#(
    parameter  int unsigned OUT_DEPTH = 4,
    localparam int unsigned RES_W     = $clog2(OUT_DEPTH + 1)
) (
    input  logic                       clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                       enable_i,
    input  logic                       withdraw_i,
    input  logic       [NUM_NODES-1:0] peer_mask_i,
    input  logic       [NUM_NODES-1:0] peer_en_i,
    input  logic       [NUM_NODES-1:0] sync_i,
    input  epoch_t     [NUM_NODES-1:0] epoch_i,
    input  logic       [  NUM_VOQ-1:0] drop_i,
    // reservations taken by the scheduler
    input  logic                       take_hi_i,
    input  logic                       take_lo_i,
    output logic                       hi_room_o,
    output logic                       lo_room_o,
    // numbers from P2 and descriptors from ibuf
    input  logic                       num_valid_i,
    input  seq_t                       num_seq_i,
    input  voq_t                       num_voq_i,
    input  logic                       num_used_i,
    input  logic                       num_chunk_i,
    input  logic                       deq_valid_i,
    input  voq_t                       deq_voq_i,
    input  cell_desc_t                 deq_desc_i,
    // commit of the head cell
    output logic                       cm_valid_o,
    output logic                       cm_send_o,
    output logic                       cm_drop_o,
    output voq_t                       cm_voq_o,
    output logic                       cm_last_o,
    output logic                       cm_chunk_o,
    // oldest cell of a VOQ that is numbered and not yet handed to ltx
    input  voq_t                       query_voq_i,
    output logic                       query_hit_o,
    output seq_t                       query_seq_o,
    // last-chunk report of the grant stage, held on the cell that crossed
    input  voq_t                       grant_voq_i,
    input  logic                       grant_last_chunk_i,
    input  seq_t                       grant_last_seq_i,
    input  logic                       ap_valid_i,
    input  node_t                      ap_node_i,
    output logic                       held_o,
    // ltx and ibuf
    output logic                       cell_valid_o,
    input  logic                       cell_ready_i,
    output tx_cell_t                   cell_o,
    output logic                       c3_valid_o,
    input  logic                       c3_ready_i,
    output tx_cell_t                   c3_o,
    output logic                       rel_valid_o,
    output islot_t                     rel_slot_o,
    output class_t                     rel_class_o,
    output logic                       rel_pulled_o
);

  localparam int unsigned NUM_DEPTH = 2;

  typedef struct packed {
    voq_t       voq;
    logic       used;
    logic       chunk;
    logic       held;
    seq_t       seq;
    cell_desc_t desc;
  } out_entry_t;

  typedef struct packed {
    voq_t voq;
    logic used;
    logic chunk;
    logic held;
    seq_t seq;
  } num_entry_t;

  // Position of the held bit in each entry
  localparam int unsigned NUM_HELD_BIT = $bits(seq_t);
  localparam int unsigned OUT_HELD_BIT = $bits(seq_t) + $bits(cell_desc_t);

  logic [NUM_DEPTH-1:0] num_mark;
  logic [OUT_DEPTH-1:0] hi_mark;
  logic [OUT_DEPTH-1:0] lo_mark;
  logic deq_mark;

  // Numbers waiting for their descriptors
  logic num_head_valid;
  num_entry_t num_head;
  num_entry_t num_push;
  logic [$clog2(NUM_DEPTH+1)-1:0] num_count;
  num_entry_t [NUM_DEPTH-1:0] num_entries;
  logic [NUM_DEPTH-1:0] num_entry_valid;

  assign num_push = '{
          voq: num_voq_i,
          used: num_used_i,
          chunk: num_chunk_i,
          held: 1'b0,
          seq: num_seq_i
      };

  lfa_icred_fifo #(
      .DEPTH   (NUM_DEPTH),
      .WIDTH   ($bits(num_entry_t)),
      .MARK_BIT(NUM_HELD_BIT)
  ) u_num_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(num_valid_i),
      .data_i(num_push),
      .pop_i(deq_valid_i),
      .mark_i(num_mark),
      .valid_o(num_head_valid),
      .data_o(num_head),
      .count_o(num_count),
      .entries_o(num_entries),
      .entry_valid_o(num_entry_valid)
  );

  // Output queues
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
  logic [RES_W-1:0] res_hi_q;
  logic [RES_W-1:0] res_lo_q;
  out_entry_t [OUT_DEPTH-1:0] hi_entries;
  out_entry_t [OUT_DEPTH-1:0] lo_entries;
  logic [OUT_DEPTH-1:0] hi_entry_valid;
  logic [OUT_DEPTH-1:0] lo_entry_valid;

  assign deq_entry = '{
          voq: deq_voq_i,
          used: num_head.used,
          chunk: num_head.chunk,
          held: num_head.held || deq_mark,
          seq: num_head.seq,
          desc: deq_desc_i
      };
  assign hi_push = deq_valid_i && (voq_class(deq_voq_i) == 2'd3);
  assign lo_push = deq_valid_i && (voq_class(deq_voq_i) != 2'd3);
  assign hi_room_o = res_hi_q < RES_W'(OUT_DEPTH);
  assign lo_room_o = res_lo_q < RES_W'(OUT_DEPTH);

  lfa_icred_fifo #(
      .DEPTH   (OUT_DEPTH),
      .WIDTH   ($bits(out_entry_t)),
      .MARK_BIT(OUT_HELD_BIT)
  ) u_hi_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(hi_push),
      .data_i(deq_entry),
      .pop_i(hi_pop),
      .mark_i(hi_mark),
      .valid_o(hi_valid),
      .data_o(hi_head),
      .count_o(hi_count),
      .entries_o(hi_entries),
      .entry_valid_o(hi_entry_valid)
  );

  lfa_icred_fifo #(
      .DEPTH   (OUT_DEPTH),
      .WIDTH   ($bits(out_entry_t)),
      .MARK_BIT(OUT_HELD_BIT)
  ) u_lo_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(lo_push),
      .data_i(deq_entry),
      .pop_i(lo_pop),
      .mark_i(lo_mark),
      .valid_o(lo_valid),
      .data_o(lo_head),
      .count_o(lo_count),
      .entries_o(lo_entries),
      .entry_valid_o(lo_entry_valid)
  );

  // The head cell is sent with its number, or released to ibuf. Class 3 goes
  // first whenever its own register is free, whatever the lower register holds.
  out_entry_t cm_entry;
  voq_t cm_voq;
  node_t cm_node;
  logic hi_drop;
  logic lo_drop;
  logic hi_go;
  logic lo_go;
  logic cm_drop_reason;
  logic cm_valid;
  logic cm_send;
  logic cm_drop;
  logic cell_valid_q;
  logic c3_valid_q;
  tx_cell_t cell_q;
  tx_cell_t c3_q;
  tx_cell_t cm_cell;
  logic lo_free;
  logic hi_free;
  logic cell_pull;
  logic c3_pull;
  logic cell_rel_q;

  function automatic logic drop_reason(voq_t voq, logic [NUM_NODES-1:0] peer_en,
                                       logic [NUM_NODES-1:0] sync, logic [NUM_VOQ-1:0] drop);
    return !peer_en[voq_node(voq)] || !sync[voq_node(voq)] || drop[voq];
  endfunction

  assign hi_drop = drop_reason(hi_head.voq, peer_en_i, sync_i, drop_i);
  assign lo_drop = drop_reason(lo_head.voq, peer_en_i, sync_i, drop_i);
  assign lo_free = !cell_valid_q || cell_ready_i;
  assign hi_free = !c3_valid_q || c3_ready_i;
  assign hi_go = enable_i && !cell_rel_q && !c3_pull && hi_valid && (hi_drop || hi_free);
  assign lo_go = enable_i && !cell_rel_q && !c3_pull && lo_valid && (lo_drop || lo_free) && !hi_go;
  assign cm_valid = hi_go || lo_go;
  assign cm_entry = hi_go ? hi_head : lo_head;
  assign cm_drop_reason = hi_go ? hi_drop : lo_drop;
  assign cm_voq = cm_entry.voq;
  assign cm_node = voq_node(cm_voq);
  assign cm_send = cm_valid && !cm_drop_reason;
  assign cm_drop = cm_valid && cm_drop_reason;
  assign hi_pop = hi_go;
  assign lo_pop = lo_go;

  // The cells of one VOQ sit in one output queue and, younger, in the number queue,
  // both in pick order, so the first match is the oldest
  always_comb begin
    logic out_hi;
    query_hit_o = 1'b0;
    query_seq_o = '0;
    out_hi = voq_class(query_voq_i) == 2'd3;
    for (int k = NUM_DEPTH - 1; k >= 0; k--) begin
      if (num_entry_valid[k] && num_entries[k].used && (num_entries[k].voq == query_voq_i)) begin
        query_hit_o = 1'b1;
        query_seq_o = num_entries[k].seq;
      end
    end
    for (int k = OUT_DEPTH - 1; k >= 0; k--) begin
      voq_t voq;
      logic used;
      seq_t seq;
      logic valid;
      voq   = out_hi ? hi_entries[k].voq : lo_entries[k].voq;
      used  = out_hi ? hi_entries[k].used : lo_entries[k].used;
      seq   = out_hi ? hi_entries[k].seq : lo_entries[k].seq;
      valid = out_hi ? hi_entry_valid[k] : lo_entry_valid[k];
      if (valid && used && (voq == query_voq_i)) begin
        query_hit_o = 1'b1;
        query_seq_o = seq;
      end
    end
  end

  // Held last-chunk report. When a GRANT makes the chunk at dseq the last granted
  // one while the cell that brought dseq there is still here, a report now would
  // show the sent edge short of that chunk. We set the cell's held bit instead, and
  // its hand-over to ltx sets vs_pend. A cell leaving in this cycle needs no mark.
  logic grant_inside;
  logic grant_cell_now;
  logic grant_node_reset;
  logic held_cell_found;
  logic held_other;

  always_comb begin
    logic out_hi;
    grant_inside = 1'b0;
    out_hi = voq_class(grant_voq_i) == 2'd3;
    for (int k = 0; k < NUM_DEPTH; k++) begin
      if (num_entry_valid[k] && num_entries[k].used && (num_entries[k].voq == grant_voq_i)) begin
        grant_inside = 1'b1;
      end
    end
    for (int k = 0; k < OUT_DEPTH; k++) begin
      if (out_hi ? (hi_entry_valid[k] && hi_entries[k].used && (hi_entries[k].voq == grant_voq_i)) :
          (lo_entry_valid[k] && lo_entries[k].used && (lo_entries[k].voq == grant_voq_i))) begin
        grant_inside = 1'b1;
      end
    end
  end

  assign grant_cell_now = cm_send && (cm_voq == grant_voq_i) && (cm_entry.seq == grant_last_seq_i);
  assign grant_node_reset = ap_valid_i && (voq_node(grant_voq_i) == ap_node_i);
  assign held_o = grant_last_chunk_i && grant_inside && !grant_cell_now && !grant_node_reset;

  function automatic logic held_match(logic valid, logic used, voq_t voq, seq_t seq,
                                      voq_t grant_voq, seq_t grant_seq);
    return valid && used && (voq == grant_voq) && (seq == grant_seq);
  endfunction

  // The head that leaves in this cycle takes its mark along into the output queue
  always_comb begin
    for (int k = 0; k < NUM_DEPTH; k++) begin
      num_mark[k] = held_o && !((k == 0) && deq_valid_i) && held_match(
        num_entry_valid[k],
        num_entries[k].used,
        num_entries[k].voq,
        num_entries[k].seq,
        grant_voq_i,
        grant_last_seq_i
      );
    end
    for (int k = 0; k < OUT_DEPTH; k++) begin
      hi_mark[k] = held_o && !((k == 0) && hi_pop) && held_match(
        hi_entry_valid[k],
        hi_entries[k].used,
        hi_entries[k].voq,
        hi_entries[k].seq,
        grant_voq_i,
        grant_last_seq_i
      );
      lo_mark[k] = held_o && !((k == 0) && lo_pop) && held_match(
        lo_entry_valid[k],
        lo_entries[k].used,
        lo_entries[k].voq,
        lo_entries[k].seq,
        grant_voq_i,
        grant_last_seq_i
      );
    end
  end

  assign deq_mark = held_o && deq_valid_i && held_match(
      num_head_valid, num_head.used, num_head.voq, num_head.seq, grant_voq_i, grant_last_seq_i
  );

  // A held cell that is released in this cycle is found too, and sets nothing
  assign held_cell_found = (num_mark != '0) || (hi_mark != '0) || (lo_mark != '0) || deq_mark ||
      (cm_drop && (cm_voq == grant_voq_i) && (cm_entry.seq == grant_last_seq_i));

  always_comb begin
    held_other = 1'b0;
    for (int k = 0; k < NUM_DEPTH; k++) begin
      held_other |= num_entry_valid[k] && num_entries[k].held && (num_entries[k].voq != grant_voq_i);
    end
    for (int k = 0; k < OUT_DEPTH; k++) begin
      held_other |= hi_entry_valid[k] && hi_entries[k].held && (hi_entries[k].voq != grant_voq_i);
      held_other |= lo_entry_valid[k] && lo_entries[k].held && (lo_entries[k].voq != grant_voq_i);
    end
  end

  assign cm_valid_o = cm_valid;
  assign cm_send_o  = cm_send;
  assign cm_drop_o  = cm_drop;
  assign cm_voq_o   = cm_voq;
  assign cm_last_o  = cm_entry.desc.last;
  assign cm_chunk_o = cm_send && (cm_entry.chunk || cm_entry.held);

  // Withdrawn offers. The release port takes the class 3 slot at once and the
  // lower slot a cycle later, from cell_q, which holds it until then. Nothing is
  // committed in either cycle, so the port is free. A class 3 pull that meets
  // the lower slot's release waits a cycle.
  logic c3_gone;
  logic cell_gone;

  assign c3_gone      = !peer_en_i[c3_q.dst] && !peer_mask_i[c3_q.dst];
  assign cell_gone    = !peer_en_i[cell_q.dst] && !peer_mask_i[cell_q.dst];
  assign c3_pull      = (withdraw_i || c3_gone) && c3_valid_q && !c3_ready_i && !cell_rel_q;
  assign cell_pull    = (withdraw_i || cell_gone) && cell_valid_q && !cell_ready_i;
  assign rel_pulled_o = c3_pull || cell_rel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_valid_q <= 1'b0;
      c3_valid_q   <= 1'b0;
      cell_rel_q   <= 1'b0;
      res_hi_q     <= '0;
      res_lo_q     <= '0;
    end else begin
      if (cm_send && lo_go) begin
        cell_valid_q <= 1'b1;
      end else if (cell_ready_i || cell_pull) begin
        cell_valid_q <= 1'b0;
      end
      if (cm_send && hi_go) begin
        c3_valid_q <= 1'b1;
      end else if (c3_ready_i || c3_pull) begin
        c3_valid_q <= 1'b0;
      end
      cell_rel_q <= cell_pull;
      res_hi_q   <= res_hi_q + RES_W'(take_hi_i) - RES_W'(hi_pop);
      res_lo_q   <= res_lo_q + RES_W'(take_lo_i) - RES_W'(lo_pop);
    end
  end

  // Output registers, clocked only when a cell is sent
  logic cell_clk;
  logic c3_clk;

  assign cm_cell = '{
          slot: cm_entry.desc.slot,
          dst: cm_node,
          cls: voq_class(cm_voq),
          epoch: epoch_i[cm_node],
          seq: cm_entry.seq,
          len_m1: cm_entry.desc.len_m1,
          first: cm_entry.desc.first,
          last: cm_entry.desc.last,
          aborted: cm_entry.desc.aborted
      };

  lfa_clk_gate u_cell_gate (
      .clk_i    (clk_i),
      .en_i     ((cm_send && lo_go) || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (cell_clk)
  );

  lfa_clk_gate u_c3_gate (
      .clk_i    (clk_i),
      .en_i     ((cm_send && hi_go) || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (c3_clk)
  );

  always_ff @(posedge cell_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_q <= '0;
    end else begin
      cell_q <= cm_cell;
    end
  end

  always_ff @(posedge c3_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      c3_q <= '0;
    end else begin
      c3_q <= cm_cell;
    end
  end

  assign cell_valid_o = cell_valid_q;
  assign cell_o = cell_q;
  assign c3_valid_o = c3_valid_q;
  assign c3_o = c3_q;

  // Released slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_o <= 1'b0;
      rel_slot_o  <= '0;
      rel_class_o <= '0;
    end else begin
      rel_valid_o <= cm_drop || c3_pull || cell_rel_q;
      if (cm_drop) begin
        rel_slot_o  <= cm_entry.desc.slot;
        rel_class_o <= voq_class(cm_voq);
      end else if (c3_pull) begin
        rel_slot_o  <= c3_q.slot;
        rel_class_o <= 2'd3;
      end else if (cell_rel_q) begin
        rel_slot_o  <= cell_q.slot;
        rel_class_o <= cell_q.cls;
      end
    end
  end

  `LFA_ASSERT_NEXT(a_cell_hold, cell_valid_o && !cell_ready_i && !withdraw_i && !cell_gone,
                   cell_valid_o, clk_i, rst_ni)
  `LFA_ASSERT_NEXT(a_cell_stable, cell_valid_o && !cell_ready_i, !cell_valid_o || $stable(cell_o),
                   clk_i, rst_ni)
  `LFA_ASSERT_NEXT(a_c3_hold, c3_valid_o && !c3_ready_i && !withdraw_i && !c3_gone, c3_valid_o,
                   clk_i, rst_ni)
  `LFA_ASSERT_NEXT(a_c3_stable, c3_valid_o && !c3_ready_i, !c3_valid_o || $stable(c3_o), clk_i,
                   rst_ni)
  `LFA_ASSERT_KNOWN(a_cell_known, {cell_valid_o, c3_valid_o}, clk_i, rst_ni)
  `LFA_ASSERT(a_c3_class, !c3_valid_o || (c3_o.cls == 2'd3), clk_i, rst_ni)
  `LFA_ASSERT(a_cell_class, !cell_valid_o || (cell_o.cls != 2'd3), clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_rel_known, rel_valid_o, clk_i, rst_ni)
  // Every descriptor finds its number, which P2 made a cycle before ibuf answers
  `LFA_ASSERT(a_deq_response, deq_valid_i |-> num_head_valid && (num_head.voq == deq_voq_i), clk_i,
              rst_ni)
  `LFA_ASSERT(a_num_fifo_room, num_valid_i |-> (num_count < 2'(NUM_DEPTH)) || deq_valid_i, clk_i,
              rst_ni)
  `LFA_ASSERT(a_reserve_bound, (res_hi_q <= RES_W'(OUT_DEPTH)) && (res_lo_q <= RES_W'(OUT_DEPTH)),
              clk_i, rst_ni)
  `LFA_ASSERT(a_reserve_covers, (hi_count <= res_hi_q) && (lo_count <= res_lo_q), clk_i, rst_ni)
  `LFA_ASSERT(a_nothing_when_off, !enable_i |-> !cm_valid, clk_i, rst_ni)
  `LFA_ASSERT(a_withdraw_when_off, withdraw_i |-> !enable_i, clk_i, rst_ni)
  `LFA_ASSERT(a_one_release, $onehot0({cm_drop, c3_pull, cell_rel_q}), clk_i, rst_ni)
  // A cell that got no number is the rest of a cut packet and is always dropped
  `LFA_ASSERT(a_send_numbered, cm_send |-> cm_entry.used, clk_i, rst_ni)
  `LFA_ASSERT(a_held_found, held_o |-> held_cell_found, clk_i, rst_ni)

  `LFA_COVER(c_last_chunk_held, cm_send && cm_entry.held, clk_i, rst_ni)
  `LFA_COVER(c_last_chunk_held_two, held_o && held_other, clk_i, rst_ni)
  `LFA_COVER(c_pull_both, c3_pull && cell_pull, clk_i, rst_ni)
  `LFA_COVER(c_pull_peer, (c3_pull || cell_pull) && !withdraw_i, clk_i, rst_ni)

endmodule
