// Random traffic on one lfa_ram_1r1w against a reference array

module lfa_ram_1r1w_check #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64
) (
    input  logic        clk_i,
    input  logic        run_i,
    output int unsigned reads_o,
    output int unsigned errors_o
);

  localparam int unsigned AW = $clog2(DEPTH);

  logic we;
  logic re;
  logic [AW-1:0] waddr;
  logic [AW-1:0] raddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] expected;
  logic [WIDTH-1:0] model[DEPTH];
  logic checking;

  lfa_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word[i+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  initial begin
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    reads_o = 0;
    errors_o = 0;
    checking = 1'b0;
    wait (run_i);

    // Fill, so that every read has a known expected value
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk_i);
      we = 1'b1;
      waddr = AW'(a);
      wdata = random_word();
      model[a] = wdata;
    end
    @(negedge clk_i);
    we = 1'b0;

    // Reads and writes at random, with idle cycles in which the read data must hold
    while (run_i) begin
      @(posedge clk_i);
      #1;
      if (checking) begin
        reads_o++;
        if (rdata !== expected) begin
          errors_o++;
          $display("ERROR %m: read data %h, expected %h", rdata, expected);
        end
      end
      @(negedge clk_i);
      we = ($urandom % 3) == 0;
      waddr = AW'($urandom % DEPTH);
      wdata = random_word();
      re = ($urandom % 4) == 0;
      raddr = AW'($urandom % DEPTH);
      if (re) begin
        expected = model[raddr];
        checking = 1'b1;
      end
      if (we) begin
        model[waddr] = wdata;
      end
    end
    we = 1'b0;
    re = 1'b0;
  end

endmodule
