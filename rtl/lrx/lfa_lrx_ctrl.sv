// End-to-end control cells of one kind, arbitrated over the links

`include "lfa_assert.svh"

module lfa_lrx_ctrl
  import lfa_pkg::*;
  import lfa_lrx_pkg::*;
#(
    parameter desc_kind_e  KIND  = DK_GRANT,
    parameter int unsigned OUT_W = GRANT_W
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic      [NUM_LINKS-1:0] head_valid_i,
    input  lrx_desc_t [NUM_LINKS-1:0] head_i,
    output logic      [NUM_LINKS-1:0] pop_o,
    output logic                      valid_o,
    input  logic                      ready_i,
    output logic      [    OUT_W-1:0] body_o
);

  localparam int unsigned LINK_SEL_W = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;

  logic [NUM_LINKS-1:0] request;
  logic [NUM_LINKS-1:0] grant;
  logic [LINK_SEL_W-1:0] grant_idx;
  logic grant_any;
  logic load;
  logic valid_q;
  logic [OUT_W-1:0] body_q;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_request
    assign request[link] = head_valid_i[link] && (head_i[link].kind == KIND);
  end

  assign load = grant_any && (!valid_q || ready_i);

  lfa_lrx_arb #(
      .N(NUM_LINKS)
  ) u_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (request),
      .take_i(load),
      .gnt_o (grant),
      .idx_o (grant_idx),
      .any_o (grant_any)
  );

  assign pop_o = load ? grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (load) begin
      valid_q <= 1'b1;
    end else if (ready_i) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      body_q <= head_i[grant_idx].body[OUT_W-1:0];
    end
  end

  assign valid_o = valid_q;
  assign body_o  = body_q;

  `LFA_ASSERT_HANDSHAKE(a_out, valid_o, ready_i, body_o, clk_i, rst_ni)
  `LFA_ASSERT(a_pop_onehot, $onehot0(pop_o), clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_body_known, valid_o ? body_o : '0, clk_i, rst_ni)

endmodule
