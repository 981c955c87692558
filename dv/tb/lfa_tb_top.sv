// Lydd-FA adapters joined through the switch-element model

module lfa_tb_top;
  import lfa_pkg::*;
  import lfa_tb_pkg::*;

  logic clk;
  initial clk = 1'b0;
  always #5 clk = !clk;

  lfa_host_if host_if[PORTS] (.clk(clk));
  lfa_apb_if apb_if[PORTS] (.clk(clk));
  lfa_link_if link_if[PORTS] (.clk(clk));

  for (genvar port = 0; port < PORTS; port++) begin : g_adapter
    lfa_top u_dut (
        .clk_i          (clk),
        .rst_ni         (apb_if[port].rst_n),
        .s_axis_tvalid_i(host_if[port].in_tvalid),
        .s_axis_tready_o(host_if[port].in_tready),
        .s_axis_tdata_i (host_if[port].in_tdata),
        .s_axis_tkeep_i (host_if[port].in_tkeep),
        .s_axis_tlast_i (host_if[port].in_tlast),
        .s_axis_tid_i   (host_if[port].in_tid),
        .s_axis_tdest_i (host_if[port].in_tdest),
        .s_axis_tuser_i (host_if[port].in_tuser),
        .m_axis_tvalid_o(host_if[port].out_tvalid),
        .m_axis_tready_i(host_if[port].out_tready),
        .m_axis_tdata_o (host_if[port].out_tdata),
        .m_axis_tkeep_o (host_if[port].out_tkeep),
        .m_axis_tlast_o (host_if[port].out_tlast),
        .m_axis_tid_o   (host_if[port].out_tid),
        .m_axis_tdest_o (host_if[port].out_tdest),
        .m_axis_tuser_o (host_if[port].out_tuser),
        .link_up_i      (link_if[port].link_up),
        .link_tx_valid_o(link_if[port].tx_valid),
        .link_tx_ready_i(link_if[port].tx_ready),
        .link_tx_data_o (link_if[port].tx_data),
        .link_rx_valid_i(link_if[port].rx_valid),
        .link_rx_ready_o(link_if[port].rx_ready),
        .link_rx_data_i (link_if[port].rx_data),
        .psel_i         (apb_if[port].psel),
        .penable_i      (apb_if[port].penable),
        .pwrite_i       (apb_if[port].pwrite),
        .paddr_i        (apb_if[port].paddr),
        .pwdata_i       (apb_if[port].pwdata),
        .pstrb_i        (apb_if[port].pstrb),
        .pprot_i        (apb_if[port].pprot),
        .prdata_o       (apb_if[port].prdata),
        .pready_o       (apb_if[port].pready),
        .pslverr_o      (apb_if[port].pslverr),
        .irq_o          (apb_if[port].irq)
    );
  end

  lfa_env env = new();

  for (genvar port = 0; port < PORTS; port++) begin : g_attach
    initial env.attach(port, host_if[port], apb_if[port], link_if[port]);
  end

  initial begin
    lfa_test test;
    string name;
    int seed;
    longint limit;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    // The attach blocks run at time zero too, so wait for them before the test starts
    #1;
    if ($value$plusargs("max_cycles=%d", limit)) env.max_cycles = limit;
    $display("test %s, seed %0d, %s build, %0d adapters", name, seed,
             NUM_LINKS == 4 ? "small" : "large", PORTS);
    test = new(env, name);
    test.run();
  end
endmodule
