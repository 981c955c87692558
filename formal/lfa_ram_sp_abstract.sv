// Proof stand-in for the single-port RAM wrapper

module lfa_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  // Read data is free in every cycle, which covers any contents the macros could
  // hold and keeps the payload out of the state the solver carries
  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign rdata_o = free_data;

endmodule
