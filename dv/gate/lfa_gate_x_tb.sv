// Reset of the small-build netlist from unknown values, with every control output checked

`timescale 1ns / 1ps

module lfa_gate_x_tb;
  import lfa_pkg::*;

  localparam int unsigned RESET_CYCLES = 20;
  localparam int unsigned SETTLE_CYCLES = 8;
  localparam int unsigned IDLE_CYCLES = 3000;

  logic clk;
  logic rst_n;

  logic s_axis_tready;
  logic m_axis_tvalid;
  logic [HOST_W-1:0] m_axis_tdata;
  logic [KEEP_W-1:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic [CLASS_W+NODE_W-1:0] m_axis_tid;
  logic [NODE_W-1:0] m_axis_tdest;
  logic [CLASS_W:0] m_axis_tuser;
  logic [NUM_LINKS-1:0] link_tx_valid;
  logic [NUM_LINKS-1:0][LINK_W-1:0] link_tx_data;
  logic [NUM_LINKS-1:0] link_rx_ready;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Inputs idle and known, links up with nothing arriving
  lfa_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(1'b0),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i ('0),
      .s_axis_tkeep_i ('0),
      .s_axis_tlast_i (1'b0),
      .s_axis_tid_i   ('0),
      .s_axis_tdest_i ('0),
      .s_axis_tuser_i ('0),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(1'b1),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tkeep_o (m_axis_tkeep),
      .m_axis_tlast_o (m_axis_tlast),
      .m_axis_tid_o   (m_axis_tid),
      .m_axis_tdest_o (m_axis_tdest),
      .m_axis_tuser_o (m_axis_tuser),
      .link_up_i      ('1),
      .link_tx_valid_o(link_tx_valid),
      .link_tx_ready_i('1),
      .link_tx_data_o (link_tx_data),
      .link_rx_valid_i('0),
      .link_rx_ready_o(link_rx_ready),
      .link_rx_data_i ('0),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       ('0),
      .pstrb_i        ('0),
      .pprot_i        ('0),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  int unsigned checked;
  int unsigned unknown;
  bit checking;

  // One test per signal, because Icarus reported the first concatenation it saw as unknown
  // while every part of it was known
  function automatic bit control_unknown();
    bit found;
    found = $isunknown(s_axis_tready);
    found |= $isunknown(m_axis_tvalid);
    found |= $isunknown(link_tx_valid);
    found |= $isunknown(link_rx_ready);
    found |= $isunknown(pready);
    found |= $isunknown(pslverr);
    found |= $isunknown(irq);
    return found;
  endfunction

  function automatic bit sideband_unknown();
    bit found;
    found = $isunknown(m_axis_tkeep);
    found |= $isunknown(m_axis_tlast);
    found |= $isunknown(m_axis_tid);
    found |= $isunknown(m_axis_tdest);
    found |= $isunknown(m_axis_tuser);
    return found;
  endfunction

  // Control outputs, and the data that goes with a valid beat or word, sampled 2 ns
  // before the next rising edge, once the zero-delay netlist has settled
  always @(posedge clk) begin
    #8;
    if (checking) begin
      checked++;
      if (control_unknown()) begin
        unknown++;
        if (unknown <= 10) begin
          $display(
              "gate-x: unknown control output at %0t: tready %b tvalid %b link_tx_valid %b link_rx_ready %b pready %b pslverr %b irq %b",
              $time, s_axis_tready, m_axis_tvalid, link_tx_valid, link_rx_ready, pready, pslverr,
              irq);
        end
      end
      if (m_axis_tvalid === 1'b1 && sideband_unknown()) begin
        unknown++;
        $display("gate-x: unknown egress sideband with tvalid at %0t", $time);
      end
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (link_tx_valid[link] === 1'b1 && $isunknown(link_tx_data[link])) begin
          unknown++;
          if (unknown <= 10)
            $display("gate-x: unknown link %0d word with valid at %0t", link, $time);
        end
      end
      if (psel && penable && pready === 1'b1 && !pwrite && $isunknown(prdata)) begin
        unknown++;
        $display("gate-x: unknown read data at %0t, address %h", $time, paddr);
      end
    end
  end

  task automatic apb_read(input logic [APB_ADDR_W-1:0] address);
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= address;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (pready !== 1'b1);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  int unsigned link_words;
  // Words offered on the links, which are always ready
  always @(posedge clk) begin
    if (checking && !$isunknown(link_tx_valid)) begin
      link_words += $countones(link_tx_valid);
    end
  end

  initial begin
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // The reset synchroniser releases the units a few cycles after the port
    repeat (SETTLE_CYCLES) @(posedge clk);
    checking = 1'b1;
    repeat (IDLE_CYCLES / 2) @(posedge clk);
    apb_read(REG_ID);
    apb_read(REG_BUILD);
    apb_read(REG_CTRL);
    apb_read(12'hFFC);
    repeat (IDLE_CYCLES / 2) @(posedge clk);
    checking = 1'b0;

    $display("gate-x: %0d cycles checked, %0d link words sent, %0d unknown", checked, link_words,
             unknown);
    if (checked > 0 && unknown == 0) $display("gate-x: PASSED");
    else $display("gate-x: FAILED");
    $finish;
  end
endmodule
