// Idle enable measurement: two adapters with their links crossed, configured
// and synchronised, then left without traffic while the gate monitors count

module tb_lfa_power;

  import lfa_pkg::*;

  localparam int PORTS = 2;
  localparam int IDLE_CYCLES = 32_768;
  localparam int SYNC_LIMIT = 200_000;

  bind lfa_clk_gate lfa_gate_mon u_mon (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .test_en_i(test_en_i)
  );

  logic clk;
  logic [PORTS-1:0] rst_n;
  logic [PORTS-1:0][NUM_LINKS-1:0] tx_valid;
  logic [PORTS-1:0][NUM_LINKS-1:0] tx_ready;
  logic [PORTS-1:0][NUM_LINKS-1:0][LINK_W-1:0] tx_data;
  logic [PORTS-1:0][NUM_LINKS-1:0] rx_ready;
  logic [PORTS-1:0] psel;
  logic [PORTS-1:0] penable;
  logic [PORTS-1:0] pwrite;
  logic [PORTS-1:0][APB_ADDR_W-1:0] paddr;
  logic [PORTS-1:0][31:0] pwdata;
  logic [PORTS-1:0][31:0] prdata;
  logic [PORTS-1:0] pready;
  logic [PORTS-1:0] pslverr;
  logic [PORTS-1:0] s_tready;
  logic [PORTS-1:0] m_tvalid;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The links of one adapter are wired to the same links of the other
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    localparam int OTHER = 1 - port;

    /* verilator lint_off PINCONNECTEMPTY */
    lfa_top u_dut (
        .clk_i          (clk),
        .rst_ni         (rst_n[port]),
        .s_axis_tvalid_i(1'b0),
        .s_axis_tready_o(s_tready[port]),
        .s_axis_tdata_i ('0),
        .s_axis_tkeep_i ('0),
        .s_axis_tlast_i (1'b0),
        .s_axis_tid_i   ('0),
        .s_axis_tdest_i ('0),
        .s_axis_tuser_i ('0),
        .m_axis_tvalid_o(m_tvalid[port]),
        .m_axis_tready_i(1'b1),
        .m_axis_tdata_o (),
        .m_axis_tkeep_o (),
        .m_axis_tlast_o (),
        .m_axis_tid_o   (),
        .m_axis_tdest_o (),
        .m_axis_tuser_o (),
        .link_up_i      ('1),
        .link_tx_valid_o(tx_valid[port]),
        .link_tx_ready_i(rx_ready[OTHER]),
        .link_tx_data_o (tx_data[port]),
        .link_rx_valid_i(tx_valid[OTHER]),
        .link_rx_ready_o(rx_ready[port]),
        .link_rx_data_i (tx_data[OTHER]),
        .psel_i         (psel[port]),
        .penable_i      (penable[port]),
        .pwrite_i       (pwrite[port]),
        .paddr_i        (paddr[port]),
        .pwdata_i       (pwdata[port]),
        .pstrb_i        (4'hF),
        .pprot_i        (3'd0),
        .prdata_o       (prdata[port]),
        .pready_o       (pready[port]),
        .pslverr_o      (pslverr[port]),
        .irq_o          ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  task automatic apb(input int port, input bit write, input int addr, input int data,
                     output int rdata);
    @(negedge clk);
    psel[port] = 1'b1;
    penable[port] = 1'b0;
    pwrite[port] = write;
    paddr[port] = APB_ADDR_W'(addr);
    pwdata[port] = data;
    @(negedge clk);
    penable[port] = 1'b1;
    forever begin
      #1;
      if (pready[port]) break;
      @(negedge clk);
    end
    rdata = prdata[port];
    if (pslverr[port]) $fatal(1, "power: APB error at %03x", addr);
    @(negedge clk);
    psel[port] = 1'b0;
    penable[port] = 1'b0;
  endtask

  task automatic configure(input int port);
    int rdata;
    int node;
    int peer;
    node = port + 1;
    peer = 2 - port;
    apb(port, 1'b1, REG_NODE_ID, node, rdata);
    apb(port, 1'b1, REG_PEER_MASK_LO, 1 << peer, rdata);
    apb(port, 1'b1, REG_CTRL, 1, rdata);
  endtask

  int rdata;
  longint waited;
  bit synced;

  initial begin
    lfa_power_pkg::measure = 1'b0;
    psel = '0;
    penable = '0;
    pwrite = '0;
    paddr = '0;
    pwdata = '0;

    // Drive reset high first so that it falls even from random initial values
    rst_n = '1;
    #1;
    rst_n = '0;
    repeat (8) @(negedge clk);
    rst_n = '1;
    repeat (8) @(negedge clk);
    fork
      configure(0);
      configure(1);
    join

    // Links up and both directions synchronised
    waited = 0;
    synced = 1'b0;
    while (!synced && waited < SYNC_LIMIT) begin
      int link_status;
      int tx_sync;
      int rx_sync;
      synced = 1'b1;
      for (int port = 0; port < PORTS; port++) begin
        apb(port, 1'b0, REG_LINK_STATUS, 0, link_status);
        apb(port, 1'b0, REG_TX_SYNC_LO, 0, tx_sync);
        apb(port, 1'b0, REG_RX_SYNC_LO, 0, rx_sync);
        if (link_status[15:8] != 8'(NUM_LINKS'('1)) || tx_sync != 1 << (2 - port) ||
            rx_sync != 1 << (2 - port)) begin
          synced = 1'b0;
        end
      end
      repeat (256) @(negedge clk);
      waited += 256 + 18;
    end
    if (!synced) $fatal(1, "power: adapters not synchronised after %0d cycles", waited);
    $display("power: synchronised after about %0d cycles", waited);

    // Settle, then measure without traffic and without register accesses
    repeat (4096) @(negedge clk);
    lfa_power_pkg::measure = 1'b1;
    repeat (IDLE_CYCLES) @(negedge clk);
    lfa_power_pkg::measure = 1'b0;
    if (s_tready !== '1 || m_tvalid !== '0) $fatal(1, "power: ports not idle");
    $display("WINDOW %0d", IDLE_CYCLES);
    $display("TEST PASSED");
    $finish;
  end

endmodule
