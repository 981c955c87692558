// Unit testbench of lfa_pwr_csr: the register map of the C header, counters and
// interrupt, and the park controller against a model of the load average

module tb_lfa_regs;

  import lfa_pkg::*;

  import "DPI-C" function int lfa_reg_count();
  import "DPI-C" function void lfa_reg_entry(
    input  int index,
    output int addr,
    output int access,
    output int reset_value,
    output int after_ones,
    output int after_zeros
  );
  import "DPI-C" function int lfa_cnt_by_name(input string name);
  import "DPI-C" function int lfa_int_by_name(input string name);

  localparam int ACC_RW = 0;
  localparam int ACC_RO = 1;
  localparam int ACC_W1C = 2;
  localparam int ACC_CLR = 3;
  localparam int NL = NUM_LINKS;
  localparam int MODEL_CYCLES = 60_000;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  cfg_t cfg;
  logic [NL-1:0] link_up;
  logic [NL-1:0] link_ready;
  logic [NUM_NODES-1:0] tx_sync;
  logic [NUM_NODES-1:0] rx_sync;
  seg_evt_t seg_evt;
  icred_evt_t icred_evt;
  logic flush_done;
  logic [IBUF_CNT_W-1:0] flush_count;
  lrx_evt_t lrx_evt;
  rob_evt_t rob_evt;
  egrant_evt_t egrant_evt;
  ltx_evt_t ltx_evt;
  logic [NL-1:0] tx_word;
  logic [NL-1:0] rx_word;
  logic cell_wait;
  logic cell_offer;
  logic host_in;
  logic [NL-1:0] link_parked;
  logic [NL-1:0] link_usable;
  logic [NL-1:0] park_req;

  lfa_pwr_csr dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (3'd0),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .irq_o         (irq),
      .cfg_o         (cfg),
      .link_up_i     (link_up),
      .link_ready_i  (link_ready),
      .tx_peer_sync_i(tx_sync),
      .rx_peer_sync_i(rx_sync),
      .seg_evt_i     (seg_evt),
      .icred_evt_i   (icred_evt),
      .flush_done_i  (flush_done),
      .flush_count_i (flush_count),
      .lrx_evt_i     (lrx_evt),
      .rob_evt_i     (rob_evt),
      .egrant_evt_i  (egrant_evt),
      .link_tx_word_i(tx_word),
      .link_rx_word_i(rx_word),
      .host_beat_i   (host_in),
      .cell_wait_i   (cell_wait),
      .cell_offer_i  (cell_offer),
      .link_parked_i (link_parked),
      .link_usable_i (link_usable),
      .ltx_evt_i     (ltx_evt),
      .park_req_o    (park_req)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors = 0;

  function automatic void fail(string msg);
    $display("ERROR %0t: %s", $time, msg);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // APB master: drives at the falling edge, samples the access cycle 1 ns later
  // ---------------------------------------------------------------------------

  int unsigned m_load_at_setup;
  logic [NL-1:0] req_at_setup;

  task automatic apb(input bit write, input int addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = APB_ADDR_W'(addr);
    pwdata = wdata;
    pstrb = strb;
    m_load_at_setup = m_load;
    req_at_setup = park_req;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      #1;
      if (pready) break;
      @(negedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    if (write) apply_shadow(addr, wdata, strb);
  endtask

  task automatic wr(input int addr, input logic [31:0] wdata, input bit expect_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, wdata, 4'hF, rdata, err);
    if (err !== expect_err)
      fail($sformatf("write %03x: pslverr %b, expected %b", addr, err, expect_err));
  endtask

  task automatic rd(input int addr, output logic [31:0] rdata, input bit expect_err = 1'b0);
    logic err;
    apb(1'b0, addr, 32'h0, 4'h0, rdata, err);
    if (err !== expect_err)
      fail($sformatf("read %03x: pslverr %b, expected %b", addr, err, expect_err));
  endtask

  task automatic expect_rd(input int addr, input logic [31:0] value, input string what,
                           input logic [31:0] mask = '1);
    logic [31:0] rdata;
    rd(addr, rdata);
    if ((rdata & mask) !== (value & mask))
      fail($sformatf("%s: %03x read %08x, expected %08x", what, addr, rdata, value));
  endtask

  // Automatic parking is on after reset, so T and the park requests of PARK_STATUS
  // move on their own UNPARK_WAIT cycles after reset; the map checks leave them out
  function automatic logic [31:0] map_mask(int addr);
    return (APB_ADDR_W'(addr) == REG_PARK_STATUS) ? 32'hF000_FFFF : 32'hFFFF_FFFF;
  endfunction

  // ---------------------------------------------------------------------------
  // Park controller model, from the register specification
  // ---------------------------------------------------------------------------

  // Shadow of the park settings as the design should hold them
  bit s_auto;
  int s_min;
  int s_park_load;
  int s_unpark_load;
  int s_shift;
  int s_wait;
  int s_mask;

  function automatic void shadow_reset();
    s_auto = 1;
    s_min = 2;
    s_park_load = 128;
    s_unpark_load = 192;
    s_shift = 15;
    s_wait = 2048;
    s_mask = 0;
  endfunction

  function automatic void apply_shadow(int addr, logic [31:0] data, logic [3:0] strb);
    if (strb != 4'hF) return;
    case (APB_ADDR_W'(addr))
      REG_PARK_CTRL: s_auto = data[0];
      REG_MIN_LINKS: s_min = (data[3:0] < 2) ? 2 : (data[3:0] > NL) ? NL : int'(data[3:0]);
      REG_PARK_LOAD: s_park_load = data[7:0];
      REG_UNPARK_LOAD: s_unpark_load = data[7:0];
      REG_LOAD_SHIFT: s_shift = (data[4:0] > 20) ? 20 : int'(data[4:0]);
      REG_UNPARK_WAIT: s_wait = data[TIMER_W-1:0];
      REG_PARK_MASK: s_mask = data[NL-1:0];
      default: ;
    endcase
  endfunction

  // Model state, one register per pipeline step of the specification
  longint unsigned m_acc;
  longint unsigned m_short;
  int m_sample;
  int m_load;
  int m_up;
  int m_down;
  bit m_wait;
  int m_run;
  int m_score;
  int m_target;
  bit m_report;
  bit m_host_sample;
  longint unsigned m_host_acc;
  int m_host;
  logic [NL-1:0] m_park_req;
  bit model_on;

  function automatic int links_needed(int load, int threshold);
    int needed;
    needed = 1;
    for (int n = 1; n <= NL; n++) if (load > n * threshold) needed = n + 1;
    if (needed > NL) needed = NL;
    if (needed < s_min) needed = s_min;
    return needed;
  endfunction

  function automatic void model_reset();
    m_acc = 0;
    m_short = 0;
    m_sample = 0;
    m_load = 0;
    m_up = NL;
    m_down = NL;
    m_wait = 0;
    m_run = 0;
    m_score = 0;
    m_target = NL;
    m_report = 0;
    m_host_sample = 0;
    m_host_acc = 0;
    m_host = NL;
    m_park_req = '0;
  endfunction

  // One clock edge of the model, from the inputs driven in the cycle before
  function automatic void model_step();
    longint unsigned shifted;
    longint unsigned short_load;
    int short_shift;
    int fall_shift;
    int sample_d;
    int load_d;
    int up_d;
    int down_d;
    int run_d;
    int score_d;
    int target_d;
    int host_d;
    int keep;
    int rank;
    logic [NL-1:0] available;
    logic [NL-1:0] park_d;
    bit run_done;
    bit backlog_long;
    bit report;

    sample_d = ($countones(tx_word) > $countones(rx_word)) ? $countones(tx_word) :
        $countones(rx_word);
    shifted = m_acc >> s_shift;
    load_d = (shifted > 4095) ? 4095 : int'(shifted);
    up_d = links_needed(m_load, s_unpark_load);
    down_d = links_needed(m_load, s_park_load);

    run_done = m_run >= s_wait;
    if (cell_wait != m_wait) run_d = 1;
    else run_d = run_done ? m_run : m_run + 1;

    // Backlog score: up while a cell waits, cleared after a quiet UNPARK_WAIT, down while none
    // is offered, held past 4 x UNPARK_WAIT
    backlog_long = m_score > 4 * s_wait;
    score_d = m_score;
    if (cell_wait) score_d = backlog_long ? m_score : m_score + 1;
    else if (!m_wait && run_done) score_d = 0;
    else if (!cell_offer && m_score > 0) score_d = m_score - 1;

    // Host load over 2^(k-5): a beat is 32 link words per 256 bytes plus two header words
    fall_shift = (s_shift > 5) ? s_shift - 5 : 0;
    host_d = links_needed(int'(m_host_acc >> fall_shift), s_unpark_load);
    m_host_acc = m_host_acc + (m_host_sample ? 34 * BEAT_BYTES : 0) - (m_host_acc >> fall_shift);
    m_host_sample = host_in;

    // A backlog report brings back the links of the host load in its first cycle, and T never
    // parks below them
    report = (m_wait && run_done) || backlog_long;
    keep = (m_host > m_down) ? m_host : m_down;
    target_d = m_target;
    if (!s_auto) target_d = NL;
    else if (report && !m_report && m_target < m_host) target_d = m_host;
    else if (m_target < m_up) target_d = m_up;
    else if (m_target > keep && !m_wait && run_done && m_score == 0) target_d = keep;

    available = link_up & ~NL'(s_mask);
    rank = 0;
    park_d = '0;
    for (int link = 0; link < NL; link++) begin
      park_d[link] = link_up[link] && !(available[link] && rank < m_target);
      rank += available[link];
    end

    // Short average over 2^(k-6), long one falling over 2^(k-5) while the short one is below it
    short_shift = (s_shift > 6) ? s_shift - 6 : 0;
    short_load  = m_short >> short_shift;
    if (short_load < longint'(m_load))
      m_acc = m_acc + (short_load << (s_shift - fall_shift)) - (m_acc >> fall_shift);
    else m_acc = m_acc + short_load - shifted;
    m_short = m_short + (longint'(m_sample) << 8) - (m_short >> short_shift);
    m_sample = sample_d;
    m_load = load_d;
    m_up = up_d;
    m_down = down_d;
    m_wait = cell_wait;
    m_run = run_d;
    m_score = score_d;
    m_target = target_d;
    m_host = host_d;
    m_report = report;
    m_park_req = park_d;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) model_reset();
    else if (model_on) model_step();
  end

  // The park request port is compared in every cycle while the model runs
  int req_changes;
  int load_checks;
  int target_values[int];
  logic [NL-1:0] last_req;

  always @(negedge clk) begin
    if (model_on && rst_n) begin
      if (park_req != last_req) req_changes++;
      last_req = park_req;
      if (!target_values.exists(m_target) && $test$plusargs("debug"))
        $display("%0t target %0d up %b req %b mask %b", $time, m_target, link_up, park_req, s_mask);
      target_values[m_target] = 1;
    end
    if (model_on && rst_n && park_req !== m_park_req) begin
      fail($sformatf(
           "park_req %b, model %b (target %0d, load %0d)", park_req, m_park_req, m_target, m_load));
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  task automatic clear_events();
    seg_evt = '0;
    icred_evt = '0;
    flush_done = 1'b0;
    flush_count = '0;
    lrx_evt = '0;
    rob_evt = '0;
    egrant_evt = '0;
    ltx_evt = '0;
  endtask

  task automatic quiet_inputs();
    clear_events();
    link_up = '0;
    link_ready = '0;
    tx_sync = '0;
    rx_sync = '0;
    tx_word = '0;
    rx_word = '0;
    cell_wait = 1'b0;
    cell_offer = 1'b0;
    host_in = 1'b0;
    link_parked = '0;
    link_usable = '0;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    shadow_reset();
  endtask

  // Event names and the interrupt cause the counter table gives each
  localparam int NUM_EVENTS = 57;

  function automatic string event_name(int id);
    string names[NUM_EVENTS] = '{
        "ADMIT_DROP",
        "CEILING_ABORT",
        "BAD_KEEP",
        "SHORT_BEAT",
        "FIELD_CHANGE",
        "TOO_LONG",
        "BAD_DEST",
        "TX_RESTART_DROP",
        "CREDIT_RETURN",
        "RESTART_SENT",
        "HDR_FAIL",
        "CRC_FAIL",
        "HUNT_WORD",
        "OVERRUN",
        "LINK_INIT",
        "OUT_OF_WINDOW",
        "NO_CHUNK",
        "DUPLICATE",
        "EPOCH_DROP",
        "RX_RESTART_DROP",
        "LATE_DROP",
        "LOST_CELL",
        "CUT_SHORT",
        "FLUSH_DROP",
        "OWNER_IDLE",
        "ORPHAN_DROP",
        "RESTART_DONE",
        "RESTART_REPEAT",
        "STALE_VS",
        "PKT_IN0",
        "PKT_IN1",
        "PKT_IN2",
        "PKT_IN3",
        "CELL_IN0",
        "CELL_IN1",
        "CELL_IN2",
        "CELL_IN3",
        "CELL_OUT0",
        "CELL_OUT1",
        "CELL_OUT2",
        "CELL_OUT3",
        "PKT_DELIVERED0",
        "PKT_DELIVERED1",
        "PKT_DELIVERED2",
        "PKT_DELIVERED3",
        "CELL_DELIVERED0",
        "CELL_DELIVERED1",
        "CELL_DELIVERED2",
        "CELL_DELIVERED3",
        "PARK_DONE",
        "UNPARK_DONE",
        "PARK_RETRY",
        "RESTART_CUT",
        "PKT_OUT0",
        "PKT_OUT1",
        "PKT_OUT2",
        "PKT_OUT3"
    };
    return names[id];
  endfunction

  function automatic string event_cause(string name);
    case (name)
      "CREDIT_RETURN", "RESTART_SENT", "LINK_INIT", "OWNER_IDLE", "RESTART_REPEAT", "STALE_VS",
          "PARK_DONE", "UNPARK_DONE", "PARK_RETRY", "RESTART_CUT":
      return "none";
      "LOST_CELL", "CUT_SHORT": return "LOSS";
      "RESTART_DONE": return "RESTART";
      default: begin
        if (name.substr(0, 3) == "PKT_" || name.substr(0, 4) == "CELL_") return "none";
        return "DROP";
      end
    endcase
  endfunction

  // Raise one event source for one cycle with the given link bits; returns the count it adds
  task automatic pulse_event(int id, logic [NL-1:0] links, output int adds);
    @(negedge clk);
    adds = 1;
    case (id)
      0: seg_evt.admit_drop = 1'b1;
      1: seg_evt.ceiling_abort = 1'b1;
      2: seg_evt.bad_keep = 1'b1;
      3: seg_evt.short_beat = 1'b1;
      4: seg_evt.field_change = 1'b1;
      5: seg_evt.too_long = 1'b1;
      6: seg_evt.bad_dest = 1'b1;
      7: begin
        // A dequeue drop, a VOQ flush of three cells and two discarded cells on
        // each chosen link in the same cycle
        icred_evt.restart_drop = 1'b1;
        flush_done = 1'b1;
        flush_count = IBUF_CNT_W'(3);
        for (int link = 0; link < NL; link++) begin
          ltx_evt.restart_drop[link] = links[link] ? 2'd2 : 2'd0;
        end
        adds = 4 + 2 * $countones(links);
      end
      8: icred_evt.credit_return = 1'b1;
      9: icred_evt.restart_sent = 1'b1;
      10: lrx_evt.hdr_fail = links;
      11: lrx_evt.crc_fail = links;
      12: lrx_evt.hunt_word = links;
      13: lrx_evt.overrun = links;
      14: lrx_evt.link_init = links;
      15: rob_evt.out_of_window = 1'b1;
      16: rob_evt.no_chunk = 1'b1;
      17: rob_evt.duplicate = 1'b1;
      18: rob_evt.epoch_drop = 1'b1;
      19: rob_evt.restart_drop = 1'b1;
      20: rob_evt.late_drop = 1'b1;
      21: rob_evt.lost_cell = 1'b1;
      22: rob_evt.cut_short = 1'b1;
      23: rob_evt.flush_drop = 1'b1;
      24: rob_evt.owner_idle = 1'b1;
      25: rob_evt.orphan_drop = 1'b1;
      26: egrant_evt.restart_done = 1'b1;
      27: egrant_evt.restart_repeat = 1'b1;
      28: egrant_evt.stale_vs = 1'b1;
      29, 30, 31, 32: seg_evt.pkt_in[id-29] = 1'b1;
      33, 34, 35, 36: seg_evt.cell_in[id-33] = 1'b1;
      37, 38, 39, 40: begin
        ltx_evt.cell_out = links;
        for (int link = 0; link < NL; link++) ltx_evt.cell_cls[link] = class_t'(id - 37);
      end
      41, 42, 43, 44: rob_evt.pkt_out[id-41] = 1'b1;
      45, 46, 47, 48: rob_evt.cell_out[id-45] = 1'b1;
      49: ltx_evt.park_done = links;
      50: ltx_evt.unpark_done = links;
      51: ltx_evt.park_retry = links;
      52: rob_evt.restart_cut = 1'b1;
      53, 54, 55, 56: begin
        ltx_evt.cell_out = links;
        ltx_evt.pkt_out  = links;
        for (int link = 0; link < NL; link++) ltx_evt.cell_cls[link] = class_t'(id - 53);
      end
      default: fail($sformatf("no event %0d", id));
    endcase
    if (id inside {[10 : 14], [37 : 40], [49 : 51], [53 : 56]}) adds = $countones(links);
    @(negedge clk);
    clear_events();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // An access whose setup phase falls in reset completes in the first cycle after it
  task automatic test_first_cycle();
    logic [31:0] rdata;
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = REG_PARK_STATUS;
    pstrb = '0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (pready !== 1'b0) fail("pready high in reset");
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (pready !== 1'b1) fail("pready low in the first cycle after reset");
    if (pslverr !== 1'b0) fail("first-cycle read raised pslverr");
    if (prdata !== 32'(NL) << 24) fail($sformatf("first-cycle PARK_STATUS read %08x", prdata));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    shadow_reset();

    // A write in the same position takes effect
    @(negedge clk);
    rst_n  = 1'b0;
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = REG_MIN_LINKS;
    pwdata = 32'(NL);
    pstrb  = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (pready !== 1'b1 || pslverr !== 1'b0) fail("first-cycle write not accepted");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    shadow_reset();
    apply_shadow(REG_MIN_LINKS, 32'(NL), 4'hF);
    expect_rd(REG_MIN_LINKS, 32'(NL), "first-cycle write");
    apply_reset();
  endtask

  // Address, reset value and access type of every register in the header
  task automatic test_map();
    int count;
    int addr;
    int access;
    int reset_value;
    int after_ones;
    int after_zeros;
    logic [31:0] rdata;
    bit mapped[int];

    count = lfa_reg_count();
    if (count < 60) fail($sformatf("header table has only %0d registers", count));
    for (int idx = 0; idx < count; idx++) begin
      lfa_reg_entry(idx, addr, access, reset_value, after_ones, after_zeros);
      mapped[addr] = 1'b1;
      expect_rd(addr, reset_value, "reset value", map_mask(addr));
      case (access)
        ACC_RO: begin
          wr(addr, 32'hFFFF_FFFF, 1'b1);
          expect_rd(addr, reset_value, "read-only after write", map_mask(addr));
        end
        ACC_RW: begin
          wr(addr, 32'hFFFF_FFFF);
          expect_rd(addr, after_ones, "all ones written");
          wr(addr, 32'h0);
          expect_rd(addr, after_zeros, "zero written");
          wr(addr, reset_value);
          expect_rd(addr, reset_value, "reset value written back");
        end
        ACC_W1C: begin
          wr(addr, 32'hFFFF_FFFF);
          expect_rd(addr, reset_value, "W1C of nothing");
        end
        ACC_CLR: begin
          wr(addr, 32'hFFFF_FFFF);
          expect_rd(addr, 0, "counter after write");
        end
        default: fail($sformatf("unknown access %0d", access));
      endcase
    end

    // Every other word address, and every misaligned one, is unmapped
    for (int word = 0; word < (1 << APB_ADDR_W); word += 4) begin
      if (!mapped.exists(word)) begin
        rd(word, rdata, 1'b1);
        if (rdata !== 0) fail($sformatf("unmapped %03x read %08x", word, rdata));
        wr(word, 32'hFFFF_FFFF, 1'b1);
      end else begin
        rd(word + 1, rdata, 1'b1);
        wr(word + 2, 32'hFFFF_FFFF, 1'b1);
      end
    end

    // Nothing written above changed a register
    for (int idx = 0; idx < count; idx++) begin
      lfa_reg_entry(idx, addr, access, reset_value, after_ones, after_zeros);
      expect_rd(addr, reset_value, "after unmapped writes", map_mask(addr));
    end

    // Byte lanes
    begin
      logic err;
      apb(1'b1, REG_LINK_ALLOC, 32'hA1B2_C3D4, 4'b0101, rdata, err);
      expect_rd(REG_LINK_ALLOC, 32'h20B2_20D4, "byte lanes");
      wr(REG_LINK_ALLOC, 32'h2020_2020);
    end
  endtask

  // Each event source reaches exactly its own counter and interrupt cause
  task automatic test_counters();
    int idx;
    int also;
    int adds;
    int cause;
    logic [31:0] rdata;
    logic [NL-1:0] links;

    for (int id = 0; id < NUM_EVENTS; id++) begin
      idx = lfa_cnt_by_name(event_name(id));
      if (idx < 0) begin
        fail({"no counter in the header for ", event_name(id)});
        continue;
      end
      wr(REG_INT_STATUS, 32'hFFFF_FFFF);
      links = NL'($urandom) | NL'(1);
      // A data cell with last raises its CELL_OUT counter too
      also  = (id inside {[53 : 56]}) ? lfa_cnt_by_name(event_name(id - 16)) : -1;
      pulse_event(id, links, adds);
      pulse_event(id, links, adds);
      for (int other = 0; other < NUM_COUNTERS; other++) begin
        if (other inside {29, 30, 31}) continue;
        rd(REG_COUNTER0 + 4 * other, rdata);
        if (rdata !== ((other == idx || other == also) ? 2 * adds : 0)) begin
          fail($sformatf("%s: counter %0d read %0d", event_name(id), other, rdata));
        end
      end
      cause = lfa_int_by_name(event_cause(event_name(id)));
      expect_rd(REG_INT_STATUS, cause, {"interrupt cause of ", event_name(id)});
      wr(REG_COUNTER0 + 4 * idx, 32'h0);
      if (also >= 0) wr(REG_COUNTER0 + 4 * also, 32'h0);
    end
    wr(REG_INT_STATUS, 32'hFFFF_FFFF);

    // A clear and an event in the same cycle: the clear wins
    idx = lfa_cnt_by_name("HDR_FAIL");
    pulse_event(10, '1, adds);
    expect_rd(REG_COUNTER0 + 4 * idx, NL, "before clear");
    fork
      wr(REG_COUNTER0 + 4 * idx, 32'h5);
      begin
        @(negedge clk);
        @(negedge clk);
        lrx_evt.hdr_fail = '1;
        @(negedge clk);
        clear_events();
      end
    join
    expect_rd(REG_COUNTER0 + 4 * idx, 0, "clear meets event");

    // A read and an event in its access cycle: the read sees the value before
    pulse_event(10, NL'(1), adds);
    fork
      begin
        rd(REG_COUNTER0 + 4 * idx, rdata);
        if (rdata !== 1) fail($sformatf("read meets event: %0d", rdata));
      end
      begin
        @(negedge clk);
        @(negedge clk);
        lrx_evt.hdr_fail = NL'(1);
        @(negedge clk);
        clear_events();
      end
    join
    expect_rd(REG_COUNTER0 + 4 * idx, 2, "after the event");

    // Saturation: the counter is preset near the top through the testbench
    idx = lfa_cnt_by_name("PARK_DONE");
    dut.u_cnt.g_cnt[52].g_mapped.count_q = 32'hFFFF_FFFD;
    pulse_event(49, '1, adds);
    expect_rd(REG_COUNTER0 + 4 * idx, 32'hFFFF_FFFF, "saturated");
    pulse_event(49, NL'(1), adds);
    expect_rd(REG_COUNTER0 + 4 * idx, 32'hFFFF_FFFF, "stays saturated");
    wr(REG_COUNTER0 + 4 * idx, 0);
    expect_rd(REG_COUNTER0 + 4 * idx, 0, "saturated counter cleared");
  endtask

  task automatic test_interrupt();
    int drop;
    int link_cause;
    int park_cause;
    logic [31:0] rdata;
    drop = lfa_int_by_name("DROP");
    link_cause = lfa_int_by_name("LINK");
    park_cause = lfa_int_by_name("PARK");
    if (park_cause == 0 || park_cause == link_cause) fail("no interrupt cause of its own for PARK");
    wr(REG_INT_STATUS, 32'hFFFF_FFFF);
    wr(REG_INT_ENABLE, drop);
    @(negedge clk);
    if (irq !== 1'b0) fail("irq with no cause");

    // Set, enabled, level
    @(negedge clk);
    seg_evt.admit_drop = 1'b1;
    @(negedge clk);
    clear_events();
    if (irq !== 1'b1) fail("irq not raised in the cycle after the event");
    repeat (5) @(negedge clk);
    if (irq !== 1'b1) fail("irq not a level");

    // Writing 0 leaves, writing 1 clears
    wr(REG_INT_STATUS, 32'h0);
    expect_rd(REG_INT_STATUS, drop, "W1C with 0");
    wr(REG_INT_STATUS, drop);
    expect_rd(REG_INT_STATUS, 0, "W1C with 1");
    if (irq !== 1'b0) fail("irq after clear");

    // W1C and a new event in the same cycle: the bit stays set
    fork
      wr(REG_INT_STATUS, drop);
      begin
        @(negedge clk);
        @(negedge clk);
        rob_evt.duplicate = 1'b1;
        @(negedge clk);
        clear_events();
      end
    join
    expect_rd(REG_INT_STATUS, drop, "W1C meets event");
    wr(REG_INT_STATUS, drop);

    // A cause is set whatever the enable, and a masked one raises no irq
    wr(REG_INT_ENABLE, 0);
    @(negedge clk);
    link_parked = NL'(1);
    @(negedge clk);
    link_parked = '0;
    expect_rd(REG_INT_STATUS, park_cause, "park change");
    if (irq !== 1'b0) fail("masked cause raised irq");
    wr(REG_INT_ENABLE, park_cause);
    @(negedge clk);
    if (irq !== 1'b1) fail("enabled cause raised no irq");
    wr(REG_INT_STATUS, 32'hFFFF_FFFF);
    @(negedge clk);
    link_ready = NL'(2);
    @(negedge clk);
    expect_rd(REG_INT_STATUS, link_cause, "link ready change");
    link_ready = '0;
    wr(REG_INT_ENABLE, 0);
    repeat (2) @(negedge clk);
    wr(REG_INT_STATUS, 32'hFFFF_FFFF);
    rd(REG_INT_STATUS, rdata);
  endtask

  // Status registers follow their inputs
  task automatic test_status();
    logic [31:0] rdata;
    wr(REG_PARK_CTRL, 0);
    @(negedge clk);
    link_parked = NL'(5);
    link_usable = NL'(2);
    link_up = '1;
    link_ready = NL'(3);
    tx_sync = NUM_NODES'(9);
    rx_sync = NUM_NODES'(6);
    wr(REG_PARK_MASK, 32'(NL'(1) << (NL - 1)));
    repeat (3) @(negedge clk);
    expect_rd(REG_PARK_STATUS, {4'd0, 4'(NL), 8'(NL'(1) << (NL - 1)), 8'(NL'(2)), 8'(NL'(5))},
              "park status");
    expect_rd(REG_LINK_STATUS, {16'd0, 8'(NL'(3)), 8'(link_up)}, "link status");
    expect_rd(REG_TX_SYNC_LO, 9, "tx sync");
    expect_rd(REG_RX_SYNC_LO, 6, "rx sync");
    wr(REG_PARK_MASK, 0);
    wr(REG_PARK_CTRL, 1);
    quiet_inputs();
    wr(REG_INT_STATUS, 32'hFFFF_FFFF);
    rd(REG_INT_STATUS, rdata);
  endtask

  // All surplus links are asked to park in one cycle, and a long wait unparks them
  task automatic test_park_directed();
    logic [NL-1:0] start_req;
    int waited;
    model_on = 1'b1;
    link_up  = '1;
    wr(REG_UNPARK_WAIT, 20);
    wr(REG_LOAD_SHIFT, 4);
    wr(REG_PARK_CTRL, 1);
    waited = 0;
    start_req = park_req;
    while (park_req == start_req && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (park_req != ~NL'(3)) fail($sformatf("surplus links not parked together: %b", park_req));

    // Software mask parks a kept link; the next available one is kept instead
    wr(REG_PARK_MASK, 1);
    repeat (4) @(negedge clk);
    if (park_req != ~NL'(6)) fail($sformatf("masked link 0: %b", park_req));
    wr(REG_PARK_MASK, 0);

    // A link that goes down counts as parked
    link_up[1] = 1'b0;
    repeat (2) @(negedge clk);
    if (park_req != (~NL'(7) & link_up)) fail($sformatf("link 1 down: %b", park_req));
    link_up[1] = 1'b1;

    // cell_wait held for the unpark wait brings back the links of the host load, none without it
    cell_wait  = 1'b1;
    cell_offer = 1'b1;
    repeat (25) @(negedge clk);
    if (park_req != ~NL'(3)) fail($sformatf("held cell_wait unparked while idle: %b", park_req));

    // The report acts in its first cycle, so a host load that starts later waits for the next
    wr(REG_UNPARK_LOAD, 16);
    host_in = 1'b1;
    repeat (8) @(negedge clk);
    if (park_req != ~NL'(3)) fail($sformatf("held cell_wait unparked late: %b", park_req));
    cell_wait = 1'b0;
    repeat (2) @(negedge clk);
    cell_wait = 1'b1;
    repeat (25) @(negedge clk);
    if (park_req != '0) fail($sformatf("held cell_wait did not unpark: %b", park_req));
    cell_wait = 1'b0;
    cell_offer = 1'b0;
    host_in = 1'b0;
    repeat (40) @(negedge clk);
    if (park_req != ~NL'(3)) fail($sformatf("links not parked again: %b", park_req));

    // A backlog that a link takes from every eighth cycle unparks after 4 x 20 waiting cycles
    cell_offer = 1'b1;
    host_in = 1'b1;
    for (int cycle = 0; cycle < 104; cycle++) begin
      cell_wait = cycle % 8 != 7;
      @(negedge clk);
      if (cycle < 88 && park_req == '0) fail($sformatf("backlog unparked after %0d cycles", cycle));
    end
    if (park_req != '0) fail($sformatf("backlog did not unpark: %b", park_req));

    // Links that still take cells hold the score, and a quiet unpark wait clears it
    cell_wait = 1'b0;
    host_in   = 1'b0;
    repeat (15) @(negedge clk);
    if (park_req != '0) fail($sformatf("links parked before the unpark wait: %b", park_req));
    repeat (15) @(negedge clk);
    if (park_req != ~NL'(3)) fail($sformatf("links not parked after the backlog: %b", park_req));
    cell_offer = 1'b0;
    wr(REG_PARK_CTRL, 0);
    repeat (3) @(negedge clk);
    if (park_req != '0) fail($sformatf("manual mode keeps a park request: %b", park_req));
  endtask

  // Random traffic, cell_wait, links and settings against the model
  task automatic test_park_random();
    int density;
    int run_left;
    int phase;
    int phase_left;
    int down_left;
    req_changes = 0;
    load_checks = 0;
    target_values.delete();
    model_on = 1'b1;
    link_up  = '1;
    wr(REG_LOAD_SHIFT, 6);
    wr(REG_UNPARK_WAIT, 48);
    wr(REG_PARK_LOAD, 64);
    wr(REG_UNPARK_LOAD, 96);
    wr(REG_PARK_CTRL, 1);
    density = 0;
    down_left = 0;
    run_left = 0;
    phase = 0;
    phase_left = 0;
    fork
      // Traffic and cell_wait
      for (int cycle = 0; cycle < MODEL_CYCLES; cycle++) begin
        @(negedge clk);
        // Every other phase steps through the load levels, so every seed visits most link counts
        if (phase_left == 0) begin
          density = phase % 2 == 0 ? (phase * 23) % 101 : $urandom_range(100);
          phase_left = $urandom_range(2000, 100);
          phase++;
        end
        phase_left--;
        for (int link = 0; link < NL; link++) begin
          tx_word[link] = $urandom_range(99) < density;
          rx_word[link] = $urandom_range(99) < density / 2;
        end
        if (run_left == 0) begin
          cell_wait = density > 60 ? $urandom_range(1) : ($urandom_range(9) == 0);
          run_left  = $urandom_range(80, 1);
        end
        run_left--;
        cell_offer = cell_wait || $urandom_range(99) < density;
        host_in = $urandom_range(99) < density;
        if (down_left > 0) begin
          down_left--;
          if (down_left == 0) link_up = '1;
        end else if ($urandom_range(3000) == 0) begin
          link_up[$urandom_range(NL-1)] = 1'b0;
          down_left = $urandom_range(2000, 200);
        end
      end
      // Settings and reads, with LOAD_AVG read at least every fourth step
      for (int step = 0; model_on; step++) begin
        logic [31:0] rdata;
        repeat ($urandom_range(3000, 500)) @(negedge clk);
        if (!model_on) break;
        case (step % 4 == 3 ? 6 : $urandom_range(
            8
        ))
          0: wr(REG_PARK_LOAD, $urandom_range(160, 16));
          1: wr(REG_UNPARK_LOAD, $urandom_range(255, 64));
          // Out-of-range values now and then, so that T is not held at NL for long
          2: begin
            int links = $urandom_range(3) == 0 ? $urandom_range(NL + 2) : $urandom_range(NL - 1);
            wr(REG_MIN_LINKS, links);
          end
          3: wr(REG_PARK_MASK, $urandom_range(3) == 0 ? 1 << $urandom_range(NL - 1) : 0);
          4: wr(REG_LOAD_SHIFT, $urandom_range(9, 2));
          5: wr(REG_UNPARK_WAIT, $urandom_range(100));
          6: begin
            rd(REG_LOAD_AVG, rdata);
            load_checks++;
            if (rdata !== m_load_at_setup) begin
              fail($sformatf("LOAD_AVG %0d, model %0d", rdata, m_load_at_setup));
            end
          end
          // Manual mode for a while, so that T also falls from every link to the park count
          8: begin
            wr(REG_PARK_CTRL, 0);
            repeat ($urandom_range(200, 20)) @(negedge clk);
            wr(REG_PARK_CTRL, 1);
          end
          default: begin
            rd(REG_PARK_STATUS, rdata);
            if (rdata[23:16] !== 8'(req_at_setup)) fail("PARK_STATUS request field");
          end
        endcase
      end
      begin
        repeat (MODEL_CYCLES) @(negedge clk);
        model_on = 1'b0;
      end
    join
    quiet_inputs();
    $display("park model: %0d park_req changes, %0d target values, %0d LOAD_AVG reads",
             req_changes, target_values.num(), load_checks);
    if (req_changes < 20 || target_values.num() < NL - 1 || load_checks < 2) begin
      fail("random park test did not exercise the controller");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    model_on = 1'b0;
    quiet_inputs();
    shadow_reset();
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_first_cycle();
    test_map();
    test_counters();
    test_interrupt();
    test_status();
    apply_reset();
    test_park_directed();
    quiet_inputs();
    apply_reset();
    test_park_random();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (2_000_000) @(negedge clk);
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
