// Random traffic on one lfa_ram_sp against a reference array

module lfa_ram_sp_check #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 256
) (
    input  logic        clk_i,
    input  logic        run_i,
    output int unsigned reads_o,
    output int unsigned errors_o
);

  localparam int unsigned AW = $clog2(DEPTH);

  logic en;
  logic we;
  logic [AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] expected;
  logic [WIDTH-1:0] model[DEPTH];
  logic checking;

  lfa_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk_i),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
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
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    reads_o = 0;
    errors_o = 0;
    checking = 1'b0;
    wait (run_i);

    // Fill
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk_i);
      en = 1'b1;
      we = 1'b1;
      addr = AW'(a);
      wdata = random_word();
      model[a] = wdata;
    end
    @(negedge clk_i);
    en = 1'b0;

    // The wrapper holds read data only until the next access, so a write ends the check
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
      en = ($urandom % 2) == 0;
      we = 1'(($urandom % 2) == 0);
      addr = AW'($urandom % DEPTH);
      wdata = random_word();
      if (en && !we) begin
        expected = model[addr];
        checking = 1'b1;
      end
      if (en && we) begin
        model[addr] = wdata;
        checking = 1'b0;
      end
    end
    en = 1'b0;
  end

endmodule
