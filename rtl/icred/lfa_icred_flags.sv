// Per-VOQ flag bitmaps of icred. The commit keeps open and drop, every stage
// that finds a report due sets vs_pend, an enqueue sets chk, and the report
// stage clears both when it takes the VOQ. heard and ret_open follow the grant
// stage and every move of dseq. A destination-wide change rewrites the flags of
// its four VOQs last, so it wins over the rest.

`include "lfa_assert.svh"

module lfa_icred_flags
  import lfa_pkg::*;
  import lfa_icred_pkg::*;
(
    input  logic                   clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic   [NUM_NODES-1:0] peer_en_i,
    input  logic   [NUM_NODES-1:0] sync_i,
    input  sat_t   [  NUM_VOQ-1:0] avail_i,
    // destination-wide change
    input  logic                   ap_valid_i,
    input  node_t                  ap_node_i,
    input  apply_e                 ap_kind_i,
    // commit
    input  logic                   cm_send_i,
    input  logic                   cm_drop_i,
    input  voq_t                   cm_voq_i,
    input  logic                   cm_last_i,
    input  logic                   cm_chunk_i,
    // grant stage
    input  voq_t                   grant_voq_i,
    input  logic                   grant_last_chunk_i,
    input  logic                   grant_held_i,
    input  logic                   grant_heard_i,
    // report requests
    input  logic                   take_i,
    input  voq_t                   take_voq_i,
    input  logic                   enq_valid_i,
    input  voq_t                   enq_voq_i,
    input  logic                   pick_report_i,
    input  voq_t                   pick_report_voq_i,
    input  logic                   repend_i,
    input  voq_t                   repend_voq_i,
    // moves of dseq in P2
    input  logic                   dseq_moved_i,
    input  logic                   dseq_returned_i,
    input  voq_t                   dseq_voq_i,
    output logic   [  NUM_VOQ-1:0] drop_o,
    output logic   [  NUM_VOQ-1:0] vs_pend_o,
    output logic   [  NUM_VOQ-1:0] chk_o,
    output logic   [  NUM_VOQ-1:0] heard_o,
    output logic   [  NUM_VOQ-1:0] ret_open_o
);

  node_t cm_node;

  assign cm_node = voq_node(cm_voq_i);

  // Packet, drop and report flags
  logic [NUM_VOQ-1:0] open_q;
  logic [NUM_VOQ-1:0] drop_q;
  logic [NUM_VOQ-1:0] vs_pend_q;
  logic [NUM_VOQ-1:0] chk_q;
  logic [NUM_VOQ-1:0] open_d;
  logic [NUM_VOQ-1:0] drop_d;
  logic [NUM_VOQ-1:0] vs_pend_d;
  logic [NUM_VOQ-1:0] chk_d;
  logic flag_en;
  logic flag_clk;

  always_comb begin
    voq_t v;
    v         = '0;
    open_d    = open_q;
    drop_d    = drop_q;
    vs_pend_d = vs_pend_q;
    chk_d     = chk_q;

    // Commit
    if (cm_send_i) begin
      open_d[cm_voq_i] = !cm_last_i;
    end
    if (cm_drop_i && peer_en_i[cm_node]) begin
      drop_d[cm_voq_i] = !cm_last_i;
      open_d[cm_voq_i] = 1'b0;
    end

    // Report requests: taken by the report stage, set again by any new trigger
    if (take_i) begin
      vs_pend_d[take_voq_i] = 1'b0;
      chk_d[take_voq_i] = 1'b0;
    end
    if (enq_valid_i) begin
      chk_d[enq_voq_i] = 1'b1;
    end
    if (pick_report_i) begin
      vs_pend_d[pick_report_voq_i] = 1'b1;
    end
    if (cm_chunk_i && peer_en_i[cm_node] && sync_i[cm_node]) begin
      vs_pend_d[cm_voq_i] = 1'b1;
    end
    if (grant_last_chunk_i && !grant_held_i) begin
      vs_pend_d[grant_voq_i] = 1'b1;
    end
    if (repend_i) begin
      vs_pend_d[repend_voq_i] = 1'b1;
    end

    // Destination-wide change, last so that it wins
    if (ap_valid_i) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        v = voq_of(ap_node_i, class_t'(cls));
        open_d[v] = 1'b0;
        drop_d[v] = (ap_kind_i != APPLY_DISABLE) && (drop_q[v] || open_q[v]);
        vs_pend_d[v] = (ap_kind_i == APPLY_ADOPT) && (avail_i[v] != '0);
      end
    end
  end

  assign flag_en = cm_send_i || cm_drop_i || take_i || enq_valid_i || pick_report_i || cm_chunk_i ||
      grant_last_chunk_i || repend_i || ap_valid_i || !rst_ni;

  lfa_clk_gate u_flag_gate (
      .clk_i    (clk_i),
      .en_i     (flag_en),
      .test_en_i(1'b0),
      .gclk_o   (flag_clk)
  );

  always_ff @(posedge flag_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= '0;
      drop_q    <= '0;
      vs_pend_q <= '0;
      chk_q     <= '0;
    end else begin
      open_q    <= open_d;
      drop_q    <= drop_d;
      vs_pend_q <= vs_pend_d;
      chk_q     <= chk_d;
    end
  end

  assign drop_o    = drop_q;
  assign vs_pend_o = vs_pend_q;
  assign chk_o     = chk_q;

  // Sent edge confirmed by a GRANT, cleared whenever P2 moves dseq. A restart,
  // adopt or disable leaves dseq at 0, which needs no report. ret_open marks a
  // dseq last moved by a credit return, whose repeats carry the returned range.
  logic [NUM_VOQ-1:0] heard_q;
  logic [NUM_VOQ-1:0] ret_open_q;
  logic [NUM_VOQ-1:0] heard_d;
  logic [NUM_VOQ-1:0] ret_open_d;
  logic heard_en;
  logic heard_clk;

  always_comb begin
    heard_d = heard_q;
    ret_open_d = ret_open_q;
    if (grant_heard_i) begin
      heard_d[grant_voq_i] = 1'b1;
    end
    if (dseq_moved_i) begin
      heard_d[dseq_voq_i] = 1'b0;
      ret_open_d[dseq_voq_i] = dseq_returned_i;
    end
    if (ap_valid_i) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        heard_d[voq_of(ap_node_i, class_t'(cls))] = 1'b1;
        ret_open_d[voq_of(ap_node_i, class_t'(cls))] = 1'b0;
      end
    end
  end

  assign heard_en = grant_heard_i || dseq_moved_i || ap_valid_i || !rst_ni;

  lfa_clk_gate u_heard_gate (
      .clk_i    (clk_i),
      .en_i     (heard_en),
      .test_en_i(1'b0),
      .gclk_o   (heard_clk)
  );

  always_ff @(posedge heard_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      heard_q    <= '1;
      ret_open_q <= '0;
    end else begin
      heard_q    <= heard_d;
      ret_open_q <= ret_open_d;
    end
  end

  assign heard_o    = heard_q;
  assign ret_open_o = ret_open_q;

  `LFA_ASSERT(
      a_flag_gate,
      !flag_en |-> (open_d == open_q) && (drop_d == drop_q) && (vs_pend_d == vs_pend_q) && (chk_d == chk_q),
      clk_i, rst_ni)
  `LFA_ASSERT(a_heard_gate, !heard_en |-> (heard_d == heard_q) && (ret_open_d == ret_open_q),
              clk_i, rst_ni)
  `LFA_ASSERT(a_return_moves, dseq_returned_i |-> dseq_moved_i, clk_i, rst_ni)
  `LFA_ASSERT(a_move_unconfirms, dseq_moved_i && !ap_valid_i |=> !heard_q[$past(dseq_voq_i)],
              clk_i, rst_ni)

  `LFA_COVER(c_drop_rest, cm_drop_i && drop_q[cm_voq_i], clk_i, rst_ni)

endmodule
