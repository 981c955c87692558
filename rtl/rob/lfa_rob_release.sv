// Release pipeline. In A the arbiter picks a ready context, whose expected
// slot is the one bit of the expected-slot map in its head chunk, so E and the
// slot come from the chunk table without a table read, and the slot
// descriptor is read. In B the cell is committed against the current slot
// state, E + 1 is written and the expected slot moves on. A class is busy while
// its decision is in B, so a context is never in both stages.

`include "lfa_assert.svh"

module lfa_rob_release
  import lfa_pkg::*;
  import lfa_rob_pkg::*;
(
    input  logic                                         clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic         [            2:0][WEIGHT_W-1:0] weight_i,
    input  timer_t                                       owner_idle_timeout_i,
    input  logic         [    NUM_CTX-1:0]               ready_i,
    input  logic         [ ROB_CHUNKS-1:0]               ct_valid_i,
    input  ctx_t         [ ROB_CHUNKS-1:0]               ct_ctx_i,
    input  chunk_no_t    [ ROB_CHUNKS-1:0]               ct_chunk_i,
    input  slot_state_e  [  ROB_SLOTS-1:0]               state_i,
    input  logic         [  ROB_SLOTS-1:0]               expect_i,
    input  logic                                         alloc_valid_i,
    input  chunk_alloc_t                                 alloc_i,
    // egress queue room and flush
    input  logic         [            2:0]               low_room_i,
    input  logic         [            1:0]               top_room_i,
    input  logic                                         pause_i,
    input  logic                                         own_clear_i,
    input  class_t                                       own_clear_cls_i,
    // slot descriptor read
    output logic                                         desc_re_o,
    output rslot_t                                       desc_slot_o,
    input  slot_desc_t                                   desc_i,
    // E written, for the header check's table
    output ctx_write_t                                   e_write_o,
    // commit
    output logic                                         busy_o,
    output logic                                         b_step_o,
    output ctx_t                                         b_ctx_o,
    output seq_t                                         b_e_o,
    output rslot_t                                       b_slot_o,
    output pchunk_t                                      b_pchunk_o,
    output slot_state_e                                  b_state_o,
    output logic                                         next_valid_o,
    output rslot_t                                       next_slot_o,
    output logic                                         next_fresh_o,
    output logic                                         push_o,
    output out_entry_t                                   entry_o,
    output logic         [NUM_CLASSES-1:0]               own_valid_o,
    output node_t        [NUM_CLASSES-1:0]               own_node_o,
    output logic                                         owner_idle_o,
    output logic                                         orphan_o
);

  logic [NUM_CLASSES-1:0] a_enable;
  logic b_top;
  logic a_valid;
  ctx_t a_ctx;
  logic a_idle;
  logic [NUM_CLASSES-1:0] class_busy;
  cam_t a_head;
  logic [1:0] a_index;

  logic b_valid_q;
  logic b_idle_q;
  ctx_t b_ctx_q;
  seq_t b_e_q;
  pchunk_t b_pchunk_q;
  slot_state_e b_state;
  class_t b_cls;
  node_t b_node;
  logic b_own;
  logic b_step;
  cam_t b_next;
  out_entry_t b_entry;

  logic [NUM_CLASSES-1:0] own_valid_q;
  node_t [NUM_CLASSES-1:0] own_node_q;
  logic [NUM_CLASSES-1:0] own_valid_d;
  node_t [NUM_CLASSES-1:0] own_node_d;
  timer_t [NUM_CLASSES-1:0] idle_cnt_q;
  logic [NUM_CLASSES-1:0] owner_ready;
  logic [NUM_CLASSES-1:0] idle_expired;

  // Stage A
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_busy[c] = b_valid_q && voq_class(b_ctx_q) == class_t'(c);
    end
  end

  // The cell in B still needs its entry in the queue of its class
  assign b_top = b_valid_q && (voq_class(b_ctx_q) == 2'd3);

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (c == 3) begin
        a_enable[c] = !pause_i && (top_room_i > 2'(b_top));
      end else begin
        a_enable[c] = !pause_i && (low_room_i > 3'(b_valid_q && !b_top));
      end
    end
  end

  assign busy_o = b_valid_q;

  lfa_rob_arb u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .weight_i      (weight_i),
      .ready_i       (ready_i),
      .own_valid_i   (own_valid_q),
      .own_node_i    (own_node_q),
      .idle_expired_i(idle_expired),
      .class_busy_i  (class_busy),
      .enable_i      (a_enable),
      .sel_valid_o   (a_valid),
      .sel_ctx_o     (a_ctx),
      .sel_idle_o    (a_idle)
  );

  // Head chunk: the one chunk of the context that holds an expected slot
  always_comb begin
    a_head = '0;
    for (int p = 0; p < ROB_CHUNKS; p++) begin
      if (ct_valid_i[p] && ct_ctx_i[p] == a_ctx && (|chunk_bits(expect_i, pchunk_t'(p)))) begin
        a_head.hit = 1'b1;
        a_head.pchunk = a_head.pchunk | pchunk_t'(p);
      end
    end
    a_index = expect_index(chunk_bits(expect_i, a_head.pchunk));
  end

  assign desc_re_o   = a_valid && !a_idle;
  assign desc_slot_o = slot_of(a_head.pchunk, a_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid) begin
      b_idle_q   <= a_idle;
      b_ctx_q    <= a_ctx;
      b_e_q      <= {ct_chunk_i[a_head.pchunk], a_index};
      b_pchunk_q <= a_head.pchunk;
    end
  end

  // E has one writer, the commit
  assign e_write_o.valid = b_step;
  assign e_write_o.ctx = b_ctx_q;
  assign e_write_o.value = b_e_q + seq_t'(1);

  // Stage B
  assign b_state = state_i[slot_of(b_pchunk_q, b_e_q[1:0])];
  assign b_cls = voq_class(b_ctx_q);
  assign b_node = voq_node(b_ctx_q);
  assign b_own = own_valid_q[b_cls] && own_node_q[b_cls] == b_node;
  assign b_step = b_valid_q && !b_idle_q;

  always_comb begin
    b_entry = '0;
    b_entry.op = OUT_NONE;
    b_entry.slot = slot_of(b_pchunk_q, b_e_q[1:0]);
    b_entry.len_m1 = desc_i.len_m1;
    b_entry.cls = b_cls;
    b_entry.src = b_node;
    b_entry.free = b_step && (b_e_q[1:0] == 2'd3);
    b_entry.free_ctx = b_ctx_q;
    b_entry.free_pchunk = b_pchunk_q;
    if (b_valid_q && b_idle_q) begin
      b_entry.op   = OUT_NULL;
      b_entry.last = 1'b1;
      b_entry.cut  = 1'b1;
    end else if (b_step && b_state == SLOT_LOST && b_own) begin
      b_entry.op   = OUT_NULL;
      b_entry.last = 1'b1;
      b_entry.cut  = 1'b1;
    end else if (b_step && b_state == SLOT_ARRIVED && (b_own || desc_i.first)) begin
      b_entry.op   = OUT_DATA;
      b_entry.last = desc_i.last || desc_i.aborted;
      b_entry.cut  = desc_i.aborted;
    end
  end

  assign push_o = b_valid_q && (b_entry.op != OUT_NONE || b_entry.free);
  assign entry_o = b_entry;

  // The expected slot moves on: inside the chunk, to the next chunk, or to a
  // chunk granted in this very cycle
  assign b_next = cam_lookup(
      ct_valid_i, ct_ctx_i, ct_chunk_i, b_ctx_q, b_e_q[SEQ_W-1:2] + chunk_no_t'(1)
  );

  always_comb begin
    next_valid_o = 1'b0;
    next_fresh_o = 1'b0;
    next_slot_o  = slot_of(b_pchunk_q, b_e_q[1:0] + 2'd1);
    if (b_step) begin
      if (b_e_q[1:0] != 2'd3) begin
        next_valid_o = 1'b1;
      end else if (b_next.hit) begin
        next_valid_o = 1'b1;
        next_slot_o  = slot_of(b_next.pchunk, 2'd0);
      end else if (alloc_valid_i && alloc_i.ctx == b_ctx_q) begin
        next_valid_o = 1'b1;
        next_fresh_o = 1'b1;
        next_slot_o  = slot_of(alloc_i.pchunk, 2'd0);
      end
    end
  end

  assign b_step_o = b_step;
  assign b_ctx_o = b_ctx_q;
  assign b_e_o = b_e_q;
  assign b_slot_o = slot_of(b_pchunk_q, b_e_q[1:0]);
  assign b_pchunk_o = b_pchunk_q;
  assign b_state_o = b_state;
  assign owner_idle_o = b_valid_q && b_idle_q;
  assign orphan_o = b_step && b_state == SLOT_ARRIVED && !b_own && !desc_i.first;

  // Class owners
  always_comb begin
    own_valid_d = own_valid_q;
    own_node_d  = own_node_q;
    if (b_valid_q && b_idle_q) begin
      own_valid_d[b_cls] = 1'b0;
    end else if (b_step && b_state == SLOT_LOST) begin
      own_valid_d[b_cls] = own_valid_q[b_cls] && !b_own;
    end else if (b_step && b_state == SLOT_ARRIVED) begin
      if (b_own) begin
        own_valid_d[b_cls] = !(desc_i.last || desc_i.aborted);
      end else if (desc_i.first) begin
        own_valid_d[b_cls] = !(desc_i.last || desc_i.aborted);
        own_node_d[b_cls]  = b_node;
      end
    end
    if (own_clear_i) begin
      own_valid_d[own_clear_cls_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_valid_q <= '0;
      own_node_q  <= '0;
    end else begin
      own_valid_q <= own_valid_d;
      own_node_q  <= own_node_d;
    end
  end

  assign own_valid_o = own_valid_q;
  assign own_node_o  = own_node_q;

  // Owner idle timers
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      owner_ready[c] = ready_i[voq_of(own_node_q[c], class_t'(c))];
      idle_expired[c] = own_valid_q[c] && !owner_ready[c]
          && (idle_cnt_q[c] >= owner_idle_timeout_i);
    end
  end

  // Idle counters run only while a class has an owner, or to clear once it ends
  logic idle_clk;

  lfa_clk_gate u_idle_gate (
      .clk_i    (clk_i),
      .en_i     ((|own_valid_q) || (idle_cnt_q != '0) || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (idle_clk)
  );

  always_ff @(posedge idle_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_cnt_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!own_valid_q[c] || owner_ready[c] || (b_step && b_cls == class_t'(c))) begin
          idle_cnt_q[c] <= '0;
        end else if (idle_cnt_q[c] != '1) begin
          idle_cnt_q[c] <= idle_cnt_q[c] + timer_t'(1);
        end
      end
    end
  end

  `LFA_ASSERT(a_head_found, !(a_valid && !a_idle) || a_head.hit, clk_i, rst_ni)
  `LFA_ASSERT(a_release_one_stage, !(a_valid && b_valid_q && a_ctx == b_ctx_q), clk_i, rst_ni)
  `LFA_ASSERT(
      a_next_in_order,
      !(next_valid_o && next_fresh_o) || alloc_i.chunk_no == b_e_q[SEQ_W-1:2] + chunk_no_t'(1),
      clk_i, rst_ni)
  `LFA_ASSERT(a_commit_settled, !b_step || slot_done(b_state), clk_i, rst_ni)
  `LFA_ASSERT(a_ready_settled, !(a_valid && !a_idle) || ready_i[a_ctx], clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_push_known, {push_o, b_valid_q}, clk_i, rst_ni)

endmodule
