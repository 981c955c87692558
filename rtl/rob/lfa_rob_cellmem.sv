// Egress cell memory: beat b of slot s in column (b + s) mod BEATS_PER_CELL, bank
// s / bank depth. The egress read always wins its macro and the two write streams
// share the rest. When both want one macro a class 3 cell goes first, otherwise they
// alternate.

`include "lfa_assert.svh"

module lfa_rob_cellmem
  import lfa_pkg::*;
  import lfa_rob_pkg::*;
(
    input  logic                                    clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                    rd_valid_i,
    input  rslot_t                                  rd_slot_i,
    input  logic   [BEAT_IDX_W-1:0]                 rd_beat_i,
    output logic   [    HOST_W-1:0]                 rd_data_o,
    input  logic   [WR_STREAMS-1:0]                 wr_valid_i,
    input  logic   [WR_STREAMS-1:0]                 wr_top_i,
    input  rslot_t [WR_STREAMS-1:0]                 wr_slot_i,
    input  logic   [WR_STREAMS-1:0][BEAT_IDX_W-1:0] wr_beat_i,
    input  logic   [WR_STREAMS-1:0][    HOST_W-1:0] wr_data_i,
    output logic   [WR_STREAMS-1:0]                 wr_grant_o
);

  localparam int unsigned BANK_DEPTH = (ROB_SLOTS > 256) ? 256 : ROB_SLOTS;
  localparam int unsigned BANKS = ROB_SLOTS / BANK_DEPTH;
  localparam int unsigned BANK_AW = $clog2(BANK_DEPTH);
  localparam int unsigned MACROS = BEATS_PER_CELL * BANKS;
  localparam int unsigned MACRO_W = $clog2(MACROS);

  typedef logic [MACRO_W-1:0] macro_t;

  // The column turns with the slot, so that a stream writing at the egress rate
  // does not fall into step with the reader on one column and lose every other cycle
  function automatic macro_t macro_of(rslot_t slot, logic [BEAT_IDX_W-1:0] beat);
    logic [BEAT_IDX_W-1:0] column;
    column = beat + slot[BEAT_IDX_W-1:0];
    return macro_t'(column) + macro_t'(BEATS_PER_CELL * (32'(slot) >> BANK_AW));
  endfunction

  macro_t rd_macro;
  macro_t rd_macro_q;
  macro_t [WR_STREAMS-1:0] wr_macro;
  logic [WR_STREAMS-1:0] wr_blocked;
  logic wr_clash;
  logic wr_turn;
  logic wr_second;
  logic wr_favour_q;
  logic [MACROS-1:0][HOST_W-1:0] macro_rdata;

  // Port arbitration
  assign rd_macro = macro_of(rd_slot_i, rd_beat_i);

  always_comb begin
    for (int w = 0; w < WR_STREAMS; w++) begin
      wr_macro[w]   = macro_of(wr_slot_i[w], wr_beat_i[w]);
      wr_blocked[w] = rd_valid_i && (wr_macro[w] == rd_macro);
    end
    wr_clash = &wr_valid_i && (wr_macro[0] == wr_macro[1]) && !wr_blocked[0];
    wr_turn = wr_top_i[0] == wr_top_i[1];
    wr_second = wr_turn ? wr_favour_q : wr_top_i[1];
    wr_grant_o[0] = wr_valid_i[0] && !wr_blocked[0] && !(wr_clash && wr_second);
    wr_grant_o[1] = wr_valid_i[1] && !wr_blocked[1] && !(wr_clash && !wr_second);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_favour_q <= 1'b0;
    end else if (wr_clash && wr_turn) begin
      wr_favour_q <= !wr_favour_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      rd_macro_q <= rd_macro;
    end
  end

  assign rd_data_o = macro_rdata[rd_macro_q];

  // Macros
  for (genvar m = 0; m < MACROS; m++) begin : g_macro
    logic rd_hit;
    logic [WR_STREAMS-1:0] wr_hit;
    logic [BANK_AW-1:0] addr;
    logic [HOST_W-1:0] wdata;

    assign rd_hit = rd_valid_i && (rd_macro == macro_t'(m));

    always_comb begin
      for (int w = 0; w < WR_STREAMS; w++) begin
        wr_hit[w] = wr_grant_o[w] && (wr_macro[w] == macro_t'(m));
      end
      if (rd_hit) begin
        addr = BANK_AW'(rd_slot_i);
      end else if (wr_hit[1]) begin
        addr = BANK_AW'(wr_slot_i[1]);
      end else begin
        addr = BANK_AW'(wr_slot_i[0]);
      end
      wdata = wr_hit[1] ? wr_data_i[1] : wr_data_i[0];
    end

    lfa_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(HOST_W)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (rd_hit || (|wr_hit)),
        .we_i   (!rd_hit),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(macro_rdata[m])
    );

    `LFA_ASSERT(a_one_access, !(rd_hit && (|wr_hit)) && !(&wr_hit), clk_i, rst_ni)
  end

endmodule
