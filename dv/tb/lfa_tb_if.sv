// Testbench interfaces of one adapter

// Interfaces keep their clock for the drivers that wait on it.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */
// The class-based drivers write these signals through virtual interfaces.
/* verilator lint_off UNDRIVEN */

interface lfa_host_if
  import lfa_pkg::*;
(
    input logic clk
);
  // ingress
  logic                      in_tvalid;
  logic                      in_tready;
  logic [        HOST_W-1:0] in_tdata;
  logic [        KEEP_W-1:0] in_tkeep;
  logic                      in_tlast;
  logic [       CLASS_W-1:0] in_tid;
  logic [        NODE_W-1:0] in_tdest;
  logic [       CLASS_W-1:0] in_tuser;

  // egress
  logic                      out_tvalid;
  logic                      out_tready;
  logic [        HOST_W-1:0] out_tdata;
  logic [        KEEP_W-1:0] out_tkeep;
  logic                      out_tlast;
  logic [CLASS_W+NODE_W-1:0] out_tid;
  logic [        NODE_W-1:0] out_tdest;
  logic [         CLASS_W:0] out_tuser;
endinterface

interface lfa_apb_if
  import lfa_pkg::*;
(
    input logic clk
);
  logic                  rst_n;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;
endinterface

interface lfa_link_if
  import lfa_pkg::*;
(
    input logic clk
);
  logic [NUM_LINKS-1:0]             link_up;
  logic [NUM_LINKS-1:0]             tx_valid;
  logic [NUM_LINKS-1:0]             tx_ready;
  logic [NUM_LINKS-1:0][LINK_W-1:0] tx_data;
  logic [NUM_LINKS-1:0]             rx_valid;
  logic [NUM_LINKS-1:0]             rx_ready;
  logic [NUM_LINKS-1:0][LINK_W-1:0] rx_data;
endinterface
