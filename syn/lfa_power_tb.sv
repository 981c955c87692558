// Activity capture for power: wraps the top-level testbench and dumps adapter 0

module lfa_power_tb;
  lfa_tb_top u_tb ();

  string window;
  string vcd_file;
  longint start_cycle;
  longint window_cycles;
  longint cycle;
  longint ingress_beats;
  longint egress_beats;
  longint link_tx_words;
  longint link_rx_words;
  longint first_beat;
  bit dumping;

  initial begin
    if (!$value$plusargs("power_window=%s", window)) window = "traffic";
    if (!$value$plusargs("power_vcd=%s", vcd_file)) vcd_file = "power.vcd";
    if (!$value$plusargs("power_start=%d", start_cycle)) start_cycle = 0;
    if (!$value$plusargs("power_cycles=%d", window_cycles)) window_cycles = 20000;
    cycle = 0;
    dumping = 1'b0;
    ingress_beats = 0;
    egress_beats = 0;
    link_tx_words = 0;
    link_rx_words = 0;
    first_beat = -1;
  end

  // Window start
  // An idle window opens at a fixed cycle, a traffic window power_start cycles after the
  // first beat that adapter 0 accepts, so that the credit loop can fill the links first.
  // The trace holds the whole tree whatever the $dumpvars scope, so vcd_flat.py keeps
  // adapter 0 only.
  always @(posedge u_tb.clk) begin
    cycle <= cycle + 1;
    if (first_beat < 0 && u_tb.g_adapter[0].u_dut.s_axis_tvalid_i &&
        u_tb.g_adapter[0].u_dut.s_axis_tready_o)
      first_beat <= cycle;
    if (!dumping) begin
      if ((window == "idle" && cycle >= start_cycle) ||
          (window == "traffic" && first_beat >= 0 && cycle >= first_beat + start_cycle)) begin
        $dumpfile(vcd_file);
        $dumpvars(0, u_tb.g_adapter[0].u_dut);
        dumping <= 1'b1;
        start_cycle <= cycle;
        $display("power: %s window opens at cycle %0d", window, cycle);
      end
    end
  end

  // Load seen in the window
  always @(posedge u_tb.clk) begin
    if (dumping) begin
      if (u_tb.g_adapter[0].u_dut.s_axis_tvalid_i && u_tb.g_adapter[0].u_dut.s_axis_tready_o)
        ingress_beats <= ingress_beats + 1;
      if (u_tb.g_adapter[0].u_dut.m_axis_tvalid_o && u_tb.g_adapter[0].u_dut.m_axis_tready_i)
        egress_beats <= egress_beats + 1;
      link_tx_words <= link_tx_words + longint'($countones(
          u_tb.g_adapter[0].u_dut.link_tx_valid_o & u_tb.g_adapter[0].u_dut.link_tx_ready_i
      ));
      link_rx_words <= link_rx_words + longint'($countones(
          u_tb.g_adapter[0].u_dut.link_rx_valid_i & u_tb.g_adapter[0].u_dut.link_rx_ready_o
      ));
      if (cycle - start_cycle >= window_cycles) $finish;
    end
  end

  final begin
    if (!dumping || cycle - start_cycle < window_cycles) $display("power: window cut short");
    $display("power: %s window of %0d cycles from cycle %0d", window,
             dumping ? cycle - start_cycle : 0, start_cycle);
    $display("power: ingress beats %0d, egress beats %0d, link words sent %0d, received %0d",
             ingress_beats, egress_beats, link_tx_words, link_rx_words);
  end
endmodule
