// APB4 master, zero or more wait states

class lfa_apb_driver;
  virtual lfa_apb_if vif;
  int timeout = 1000;
  int wait_allowed;
  int mismatches;
  int last_waited;
  bit random_prot;

  function new(virtual lfa_apb_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // With now set the setup phase starts in the current cycle, for an access in the first cycle after reset
  task automatic access (bit write, int addr, int wdata, output int rdata, output bit error,
                         input bit now = 1'b0, input bit [3:0] strobe = 4'hF);
    int waited = 0;

    // Setup phase
    if (!now) @(negedge vif.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = APB_ADDR_W'(addr);
    vif.pwdata = wdata;
    vif.pstrb = write ? strobe : 4'h0;
    vif.pprot = random_prot ? 3'($urandom) : 3'b000;

    // Access phase
    @(negedge vif.clk);
    vif.penable = 1'b1;
    forever begin
      #4;
      if (vif.pready === 1'b1) break;
      if (++waited > timeout) $fatal(1, "APB: no pready for address %03x", addr);
      @(negedge vif.clk);
    end
    if (waited != 0 && wait_allowed == 0)
      $fatal(1, "APB: wait state at address %03x outside reset", addr);
    if (wait_allowed > 0)
      $display("APB: first access after reset, address %03x, %0d wait states", addr, waited);
    if (wait_allowed > 0) wait_allowed--;
    last_waited = waited;
    rdata = vif.prdata;
    error = vif.pslverr;
    if ($isunknown(vif.pslverr) || (!write && $isunknown(vif.prdata)))
      $fatal(1, "APB: unknown response at address %03x", addr);
    @(negedge vif.clk);
    idle();
  endtask

  task automatic write(int addr, int wdata, bit expect_error = 1'b0, bit now = 1'b0,
                       bit [3:0] strobe = 4'hF);
    int unused;
    bit error;
    access (1'b1, addr, wdata, unused, error, now, strobe);
    if (error != expect_error) begin
      $display("ERROR: APB write %03x: pslverr %0d, expected %0d", addr, error, expect_error);
      mismatches++;
    end
  endtask

  task automatic read(int addr, output int rdata, input bit expect_error = 1'b0,
                      input bit now = 1'b0);
    bit error;
    access (1'b0, addr, 0, rdata, error, now);
    if (error != expect_error) begin
      $display("ERROR: APB read %03x: pslverr %0d, expected %0d", addr, error, expect_error);
      mismatches++;
    end
  endtask

  task automatic expect_read(int addr, int expected, int mask = -1, bit expect_error = 1'b0,
                             bit now = 1'b0);
    int value;
    read(addr, value, expect_error, now);
    // Register checks carry on after a mismatch so one run lists them all; the test still fails at its end.
    if ((value & mask) != (expected & mask)) begin
      $display("ERROR: APB read %03x: %08x, expected %08x (mask %08x)", addr, value, expected,
               mask);
      mismatches++;
    end
  endtask
endclass
