// Pick stage of lfa_egrant. It turns the class pool counts into registered headroom flags, builds
// the request bitmaps of the three levels and picks at most one context a cycle: a restart's
// standing chunk first, then class 3, then the egress packet owners, then the round robin of the
// other contexts. The flags and requests discount the commit in flight. Only a standing renewal
// and an owner that holds no chunk may take the spare free chunks, so a restart's standing
// chunks, placed or granted later, wait for them like a pool grant.

`include "lfa_assert.svh"

module lfa_egrant_pick
  import lfa_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic   [ NUM_CLASSES-1:0][PCHUNK_CNT_W-1:0] class_pool_i,
    input  logic   [PCHUNK_CNT_W-1:0]                   owner_reserve_i,
    input  logic                                        standing_zero_i,
    // class holdings, with class 3 counted only beyond standing credit
    input  logic   [             2:0][PCHUNK_CNT_W-1:0] class_held_i,
    input  logic   [PCHUNK_CNT_W-1:0]                   top_extra_i,
    // egress packet owners
    input  logic   [ NUM_CLASSES-1:0]                   owner_valid_i,
    input  node_t  [ NUM_CLASSES-1:0]                   owner_node_i,
    input  logic   [ NUM_CLASSES-1:0]                   owner_changed_i,
    input  logic   [ NUM_CLASSES-1:0][PCHUNK_CNT_W-1:0] owner_held_i,
    input  logic   [ NUM_CLASSES-1:0]                   owner_need_i,
    // commit in flight
    input  logic                                        commit_valid_i,
    input  ctx_t                                        commit_ctx_i,
    input  class_t                                      commit_class_i,
    // requests
    input  logic   [     NUM_CTX-1:0]                   hungry_i,
    input  logic   [   NUM_NODES-1:0]                   node_ok_i,
    input  logic   [   NUM_NODES-1:0]                   standing_i,
    // standing credit held in full since the restart, so a standing grant renews it
    input  logic   [   NUM_NODES-1:0]                   renew_i,
    input  logic                                        tokens_low_ok_i,
    input  logic                                        tokens_top_ok_i,
    input  logic                                        free_ok_i,
    input  logic                                        spare_ok_i,
    input  logic                                        hold_i,
    input  logic                                        inject_valid_i,
    input  node_t                                       inject_node_i,
    // pick
    output logic                                        pick_valid_o,
    output ctx_t                                        pick_ctx_o,
    output logic                                        take_inject_o,
    // named for the bound checkers
    output logic   [   NUM_NODES-1:0]                   top_req_o,
    output logic   [     NUM_CTX-1:0]                   other_req_o,
    output logic                                        top_valid_o,
    output logic                                        owner_valid_o,
    output logic   [             2:0]                   class_one_o,
    output logic   [             2:0]                   class_two_o
);

  localparam int unsigned HELD_W = PCHUNK_CNT_W;
  localparam int unsigned ROOM_W = HELD_W + 2;
  localparam class_t TOP = class_t'(NUM_CLASSES - 1);

  typedef logic signed [ROOM_W-1:0] room_t;
  typedef logic [HELD_W-1:0] held_t;

  logic [2:0] class_one_q;
  logic [2:0] class_two_q;
  logic [NUM_CLASSES-1:0] other_one_q;
  logic [NUM_CLASSES-1:0] other_two_q;
  logic top_one_q;
  logic top_two_q;
  logic [2:0] class_ok;
  logic [NUM_CLASSES-1:0] other_ok;
  logic top_ok;
  ctx_t [NUM_CLASSES-1:0] owner_ctx;
  held_t [NUM_CLASSES-1:0] reserve;
  logic [NUM_CTX-1:0] owner_hot;
  logic [NUM_NODES-1:0] top_req;
  logic [2:0] owner_req;
  logic [NUM_CTX-1:0] other_req;
  logic top_valid;
  node_t top_node;
  logic owner_valid;
  logic [1:0] owner_pick;
  logic other_valid;
  ctx_t other_ctx;
  logic take_inject;
  logic take_top;
  logic take_owner;
  logic take_other;

  // Class pools. Each flag pair is computed from the counts at the start of the cycle less
  // the commit under way, and the pick in the next cycle discounts the commit then.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      owner_ctx[c] = voq_of(owner_node_i[c], class_t'(c));
    end
    owner_hot = '0;
    for (int c = 0; c < 3; c++) begin
      if (owner_valid_i[c]) begin
        owner_hot[owner_ctx[c]] = 1'b1;
      end
    end
  end

  // The other contexts leave an owner at least one chunk of its pool. Class 3 needs that only
  // while it has no standing credit, because the standing rule renews an owner without a chunk.
  always_comb begin
    for (int c = 0; c < 3; c++) begin
      reserve[c] = owner_reserve_i;
      if (owner_valid_i[c] && owner_reserve_i == '0) begin
        reserve[c] = held_t'(1);
      end
    end
    reserve[TOP] = held_t'(owner_valid_i[TOP] && standing_zero_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_one_q <= '0;
      class_two_q <= '0;
      other_one_q <= '0;
      other_two_q <= '0;
      top_one_q   <= 1'b0;
      top_two_q   <= 1'b0;
    end else begin
      for (int c = 0; c < 3; c++) begin
        room_t class_room;
        room_t other_room;
        logic  class_taking;
        logic  other_taking;
        class_taking = commit_valid_i && commit_class_i == class_t'(c);
        other_taking = class_taking && !(owner_valid_i[c] && commit_ctx_i == owner_ctx[c]);
        class_room = room_t'(class_pool_i[c]) - room_t'(class_held_i[c]) - room_t'(class_taking);
        other_room = room_t'(class_pool_i[c]) - room_t'(reserve[c]) -
            (room_t'(class_held_i[c]) - room_t'(owner_held_i[c])) - room_t'(other_taking);
        class_one_q[c] <= class_room >= room_t'(1);
        class_two_q[c] <= class_room >= room_t'(2);
        other_one_q[c] <= other_room >= room_t'(1);
        other_two_q[c] <= other_room >= room_t'(2);
      end
      begin
        room_t top_room;
        room_t other_room;
        logic  other_taking;
        other_taking = commit_valid_i && commit_class_i == TOP &&
            !(owner_valid_i[TOP] && commit_ctx_i == owner_ctx[TOP]);
        top_room = room_t'(class_pool_i[TOP]) - room_t'(top_extra_i) -
            room_t'(commit_valid_i && commit_class_i == TOP);
        other_room = room_t'(class_pool_i[TOP]) - room_t'(reserve[TOP]) -
            (room_t'(top_extra_i) - room_t'(owner_held_i[TOP])) - room_t'(other_taking);
        top_one_q <= top_room >= room_t'(1);
        top_two_q <= top_room >= room_t'(2);
        other_one_q[TOP] <= other_room >= room_t'(1);
        other_two_q[TOP] <= other_room >= room_t'(2);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < 3; c++) begin
      logic class_taking;
      class_taking = commit_valid_i && commit_class_i == class_t'(c);
      class_ok[c] = class_two_q[c] || (class_one_q[c] && !class_taking);
      other_ok[c] = !owner_changed_i[c] && (other_two_q[c] || (other_one_q[c] &&
          !(class_taking && !(owner_valid_i[c] && commit_ctx_i == owner_ctx[c]))));
    end
    top_ok = top_two_q || (top_one_q && !(commit_valid_i && commit_class_i == TOP));
    other_ok[TOP] = !owner_changed_i[TOP] && (other_two_q[TOP] || (other_one_q[TOP] &&
        !(commit_valid_i && commit_class_i == TOP &&
        !(owner_valid_i[TOP] && commit_ctx_i == owner_ctx[TOP]))));
  end

  // Requests
  always_comb begin
    for (int n = 0; n < NUM_NODES; n++) begin
      ctx_t ctx;
      logic owner;
      ctx = voq_of(node_t'(n), TOP);
      owner = owner_valid_i[TOP] && owner_node_i[TOP] == node_t'(n);
      top_req[n] = node_ok_i[n] && !(commit_valid_i && commit_ctx_i == ctx) && tokens_top_ok_i &&
          free_ok_i && ((standing_i[n] && renew_i[n]) || ((standing_i[n] || (hungry_i[ctx] &&
          top_ok && (owner || other_ok[TOP]))) && (spare_ok_i || (owner && owner_need_i[TOP]))));
    end
    for (int c = 0; c < 3; c++) begin
      owner_req[c] = owner_valid_i[c] && hungry_i[owner_ctx[c]] && node_ok_i[owner_node_i[c]] &&
          !(commit_valid_i && commit_ctx_i == owner_ctx[c]) && class_ok[c] && tokens_low_ok_i &&
          free_ok_i && (spare_ok_i || owner_need_i[c]);
    end
    for (int i = 0; i < NUM_CTX; i++) begin
      class_t cls;
      cls = voq_class(ctx_t'(i));
      other_req[i] = 1'b0;
      if (cls != TOP) begin
        other_req[i] = hungry_i[i] && !owner_hot[i] && node_ok_i[voq_node(ctx_t'(i))] &&
            !(commit_valid_i && commit_ctx_i == ctx_t'(i)) && class_ok[cls[1:0]] &&
            other_ok[cls[1:0]] && tokens_low_ok_i && free_ok_i && spare_ok_i;
      end
    end
  end

  lfa_egrant_rr #(
      .WIDTH(NUM_NODES)
  ) u_top_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (top_req),
      .advance_i(take_top),
      .valid_o  (top_valid),
      .idx_o    (top_node)
  );

  lfa_egrant_rr #(
      .WIDTH(3)
  ) u_owner_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (owner_req),
      .advance_i(take_owner),
      .valid_o  (owner_valid),
      .idx_o    (owner_pick)
  );

  lfa_egrant_rr #(
      .WIDTH(NUM_CTX)
  ) u_other_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (other_req),
      .advance_i(take_other),
      .valid_o  (other_valid),
      .idx_o    (other_ctx)
  );

  // A free arriving now takes the record port of the account stage, so nothing is picked
  assign take_inject = !hold_i && inject_valid_i && free_ok_i && spare_ok_i;
  assign take_top = !hold_i && !take_inject && top_valid;
  assign take_owner = !hold_i && !take_inject && !top_valid && owner_valid;
  assign take_other = !hold_i && !take_inject && !top_valid && !owner_valid && other_valid;
  assign pick_valid_o = take_inject || take_top || take_owner || take_other;

  always_comb begin
    if (take_inject) begin
      pick_ctx_o = voq_of(inject_node_i, TOP);
    end else if (take_top) begin
      pick_ctx_o = voq_of(top_node, TOP);
    end else if (take_owner) begin
      pick_ctx_o = owner_ctx[owner_pick];
    end else begin
      pick_ctx_o = other_ctx;
    end
  end

  assign take_inject_o = take_inject;
  assign top_req_o = top_req;
  assign other_req_o = other_req;
  assign top_valid_o = top_valid;
  assign owner_valid_o = owner_valid;
  assign class_one_o = class_one_q;
  assign class_two_o = class_two_q;

  `LFA_COVER(c_eg_owner_pick, take_owner, clk_i, rst_ni)
  `LFA_COVER(c_eg_top_over_other, take_top && other_valid, clk_i, rst_ni)
  `LFA_COVER(c_eg_free_holds_pick,
             hold_i && (inject_valid_i || top_valid || owner_valid || other_valid), clk_i, rst_ni)

endmodule
