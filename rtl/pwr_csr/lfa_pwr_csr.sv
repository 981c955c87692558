// The register block answers APB4 without wait states. The address is decoded
// in the setup phase and the read data and error are registered for the access
// phase, where writes take effect. Configuration and counters sit behind clock
// gates that open only when they change, and the park controller (load monitor
// and target link count) runs in its own submodules.

`include "lfa_assert.svh"

// Assertions sample rst_ni as a disable condition while the flops reset on it
/* verilator lint_off SYNCASYNCNET */

module lfa_pwr_csr
  import lfa_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // APB4 slave
    input  logic                         psel_i,
    input  logic                         penable_i,
    input  logic                         pwrite_i,
    input  logic        [APB_ADDR_W-1:0] paddr_i,
    input  logic        [          31:0] pwdata_i,
    input  logic        [           3:0] pstrb_i,
    input  logic        [           2:0] pprot_i,
    output logic        [          31:0] prdata_o,
    output logic                         pready_o,
    output logic                         pslverr_o,
    output logic                         irq_o,
    output cfg_t                         cfg_o,
    // status and events
    input  logic        [ NUM_LINKS-1:0] link_up_i,
    input  logic        [ NUM_LINKS-1:0] link_ready_i,
    input  logic        [ NUM_NODES-1:0] tx_peer_sync_i,
    input  logic        [ NUM_NODES-1:0] rx_peer_sync_i,
    input  seg_evt_t                     seg_evt_i,
    input  icred_evt_t                   icred_evt_i,
    input  logic                         flush_done_i,
    input  logic        [IBUF_CNT_W-1:0] flush_count_i,
    input  lrx_evt_t                     lrx_evt_i,
    input  rob_evt_t                     rob_evt_i,
    input  egrant_evt_t                  egrant_evt_i,
    // link load and park control
    input  logic        [ NUM_LINKS-1:0] link_tx_word_i,
    input  logic        [ NUM_LINKS-1:0] link_rx_word_i,
    input  logic                         host_beat_i,
    input  logic                         cell_wait_i,
    input  logic                         cell_offer_i,
    input  logic        [ NUM_LINKS-1:0] link_parked_i,
    input  logic        [ NUM_LINKS-1:0] link_usable_i,
    input  ltx_evt_t                     ltx_evt_i,
    output logic        [ NUM_LINKS-1:0] park_req_o
);

  localparam int unsigned NUM_INTS = 5;
  // A VOQ flush adds all its cells to TX_RESTART_DROP in one cycle
  localparam int unsigned INC_W = IBUF_CNT_W + 1;
  localparam int unsigned CNT_IDX_W = $clog2(NUM_COUNTERS);
  localparam logic [NUM_COUNTERS-1:0] COUNTER_MAPPED = ~(NUM_COUNTERS'(7) << 29);
  localparam logic [3:0] MIN_LINKS_RESET = 4'(MIN_LINKS_FLOOR);
  localparam logic [APB_ADDR_W-1:0] COUNTER_END = REG_COUNTER0 + APB_ADDR_W'(4 * NUM_COUNTERS);

  typedef logic [INC_W-1:0] inc_t;
  typedef logic [CNT_IDX_W-1:0] cnt_idx_t;

`ifdef LFA_SMALL
  localparam logic [IBUF_CNT_W-1:0] RESERVE_LOW_RESET = 8;
  localparam logic [IBUF_CNT_W-1:0] RESERVE_TOP_RESET = 16;
  localparam logic [RATE_W-1:0] PACER_RESET = 256;
  localparam logic [PCHUNK_CNT_W-1:0] RESERVE_RESET = 2;
  localparam logic [PCHUNK_CNT_W-1:0] POOL_RESET = 4;
`else
  localparam logic [IBUF_CNT_W-1:0] RESERVE_LOW_RESET = 32;
  localparam logic [IBUF_CNT_W-1:0] RESERVE_TOP_RESET = 64;
  localparam logic [RATE_W-1:0] PACER_RESET = 512;
  localparam logic [PCHUNK_CNT_W-1:0] RESERVE_RESET = 4;
  localparam logic [PCHUNK_CNT_W-1:0] POOL_RESET = 16;
`endif

  localparam cfg_t CFG_RESET = '{
      enable: 1'b0,
      node_id: '0,
      peer_mask: '0,
      reserve: {RESERVE_TOP_RESET, {(NUM_CLASSES - 1) {RESERVE_LOW_RESET}}},
      class_shift: {NUM_CLASSES{SHIFT_W'(6)}},
      voq_shift: {NUM_CLASSES{SHIFT_W'(5)}},
      dwrr_quantum: {3{QUANTUM_W'(2048)}},
      egress_weight: {3{WEIGHT_W'(1)}},
      resync_period: timer_t'(4096),
      loss_timeout: timer_t'(2048),
      drain_time: timer_t'(256),
      guard_time: timer_t'(8192),
      idle_time: timer_t'(1024),
      owner_idle_timeout: '1,
      pacer_rate: PACER_RESET,
      source_cap: '0,
      standing_credit: 3'd1,
      owner_reserve: RESERVE_RESET,
      class_pool: {NUM_CLASSES{POOL_RESET}},
      link_alloc: {NUM_CLASSES{8'd32}},
      link_sync_period: timer_t'(256),
      link_init_timeout: timer_t'(1024)
  };

  localparam park_cfg_t PARK_CFG_RESET = '{
      auto_park: 1'b1,
      min_links: link_cnt_t'(MIN_LINKS_FLOOR),
      park_load: 8'd128,
      unpark_load: 8'd192,
      load_shift: LOAD_SHIFT_W'(15),
      unpark_wait: timer_t'(2048),
      park_mask: '0
  };

  // APB
  logic                               setup;
  logic                               access;
  logic                               captured_q;
  logic                               decode_err;
  logic                               access_err;
  logic                               write;
  logic      [            31:0]       wmerge;
  logic      [            31:0]       rdata;
  logic                               mapped;
  logic                               read_only;
  logic      [            31:0]       rdata_q;
  logic                               err_q;
  logic                               apb_clk;

  // Registers
  cfg_t                               cfg_q;
  park_cfg_t                          park_cfg_q;
  logic                               cfg_clk;
  logic      [             3:0]       min_links_wr;
  logic      [LOAD_SHIFT_W-1:0]       load_shift_wr;
  logic      [            63:0]       peer_mask_wide;
  logic      [            63:0]       tx_sync_wide;
  logic      [            63:0]       rx_sync_wide;
  logic      [    NUM_INTS-1:0]       int_status_q;
  logic      [    NUM_INTS-1:0]       int_enable_q;
  logic      [    NUM_INTS-1:0]       int_set;
  logic      [   NUM_LINKS-1:0]       link_ready_q;
  logic      [   NUM_LINKS-1:0]       link_parked_q;
  logic                               int_en;
  logic                               int_clk;

  // Park controller
  logic      [ LINK_LOAD_W-1:0]       load;
  link_cnt_t                          links_up;
  link_cnt_t                          links_down;
  link_cnt_t                          links_host;
  link_cnt_t                          target;

  // Counters
  logic                               cnt_hit;
  cnt_idx_t                           cnt_idx;
  logic      [NUM_COUNTERS-1:0][31:0] cnt_q;
  inc_t      [NUM_COUNTERS-1:0]       cnt_inc;
  logic      [NUM_COUNTERS-1:0]       cnt_clear;

  // pprot carries no meaning for this block
  logic                               unused_pprot;
  assign unused_pprot = ^pprot_i;

  // APB phases
  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign write = access && pwrite_i && !access_err;

  // Byte lanes merged into the old value
  function automatic logic [31:0] merge(logic [31:0] old);
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[8*lane+:8] = pstrb_i[lane] ? pwdata_i[8*lane+:8] : old[8*lane+:8];
    end
    return merged;
  endfunction

  assign peer_mask_wide = 64'(cfg_q.peer_mask);
  assign tx_sync_wide = 64'(tx_peer_sync_i);
  assign rx_sync_wide = 64'(rx_peer_sync_i);

  // Counter address
  assign cnt_hit = (paddr_i >= REG_COUNTER0) && (paddr_i < COUNTER_END) && (paddr_i[1:0] == '0);
  assign cnt_idx = cnt_idx_t'((paddr_i - REG_COUNTER0) >> 2);

  // Read decode
  always_comb begin
    rdata = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    unique case (paddr_i)
      REG_ID: begin
        rdata = LFA_ID_VALUE;
        read_only = 1'b1;
      end
      REG_BUILD: begin
        rdata = {8'd0, 8'(BEAT_BYTES), 8'(NUM_NODES), 4'(NUM_LINKS), BUILD_CODE};
        read_only = 1'b1;
      end
      REG_CTRL: rdata = 32'(cfg_q.enable);
      REG_NODE_ID: rdata = 32'(cfg_q.node_id);
      REG_PEER_MASK_LO: rdata = peer_mask_wide[31:0];
      REG_PEER_MASK_HI: rdata = peer_mask_wide[63:32];
      REG_EGRESS_WEIGHT: rdata = 32'(cfg_q.egress_weight);
      REG_RESYNC_PERIOD: rdata = 32'(cfg_q.resync_period);
      REG_LOSS_TIMEOUT: rdata = 32'(cfg_q.loss_timeout);
      REG_DRAIN_TIME: rdata = 32'(cfg_q.drain_time);
      REG_GUARD_TIME: rdata = 32'(cfg_q.guard_time);
      REG_IDLE_TIME: rdata = 32'(cfg_q.idle_time);
      REG_OWNER_IDLE: rdata = 32'(cfg_q.owner_idle_timeout);
      REG_PACER_RATE: rdata = 32'(cfg_q.pacer_rate);
      REG_SOURCE_CAP: rdata = 32'(cfg_q.source_cap);
      REG_STANDING: rdata = 32'(cfg_q.standing_credit);
      REG_OWNER_RESERVE: rdata = 32'(cfg_q.owner_reserve);
      REG_LINK_ALLOC: rdata = 32'(cfg_q.link_alloc);
      REG_LINK_SYNC_PERIOD: rdata = 32'(cfg_q.link_sync_period);
      REG_LINK_INIT_TIMEOUT: rdata = 32'(cfg_q.link_init_timeout);
      REG_INT_STATUS: rdata = 32'(int_status_q);
      REG_INT_ENABLE: rdata = 32'(int_enable_q);
      REG_PARK_CTRL: rdata = 32'(park_cfg_q.auto_park);
      REG_MIN_LINKS: rdata = 32'(park_cfg_q.min_links);
      REG_PARK_LOAD: rdata = 32'(park_cfg_q.park_load);
      REG_UNPARK_LOAD: rdata = 32'(park_cfg_q.unpark_load);
      REG_LOAD_SHIFT: rdata = 32'(park_cfg_q.load_shift);
      REG_UNPARK_WAIT: rdata = 32'(park_cfg_q.unpark_wait);
      REG_PARK_MASK: rdata = 32'(park_cfg_q.park_mask);
      REG_PARK_STATUS: begin
        rdata = {4'd0, 4'(target), 8'(park_req_o), 8'(link_usable_i), 8'(link_parked_i)};
        read_only = 1'b1;
      end
      REG_LOAD_AVG: begin
        rdata = 32'(load);
        read_only = 1'b1;
      end
      REG_LINK_STATUS: begin
        rdata = {16'd0, 8'(link_ready_i), 8'(link_up_i)};
        read_only = 1'b1;
      end
      REG_TX_SYNC_LO: begin
        rdata = tx_sync_wide[31:0];
        read_only = 1'b1;
      end
      REG_TX_SYNC_HI: begin
        rdata = tx_sync_wide[63:32];
        read_only = 1'b1;
      end
      REG_RX_SYNC_LO: begin
        rdata = rx_sync_wide[31:0];
        read_only = 1'b1;
      end
      REG_RX_SYNC_HI: begin
        rdata = rx_sync_wide[63:32];
        read_only = 1'b1;
      end
      default: mapped = 1'b0;
    endcase

    // register arrays
    for (int idx = 0; idx < NUM_CLASSES; idx++) begin
      if (paddr_i == REG_RESERVE0 + APB_ADDR_W'(4 * idx)) begin
        rdata  = 32'(cfg_q.reserve[idx]);
        mapped = 1'b1;
      end
      if (paddr_i == REG_ADMIT_SHIFT0 + APB_ADDR_W'(4 * idx)) begin
        rdata  = {20'd0, cfg_q.voq_shift[idx], 4'd0, cfg_q.class_shift[idx]};
        mapped = 1'b1;
      end
      if (paddr_i == REG_CLASS_POOL0 + APB_ADDR_W'(4 * idx)) begin
        rdata  = 32'(cfg_q.class_pool[idx]);
        mapped = 1'b1;
      end
    end
    for (int idx = 0; idx < 3; idx++) begin
      if (paddr_i == REG_DWRR_QUANTUM0 + APB_ADDR_W'(4 * idx)) begin
        rdata  = 32'(cfg_q.dwrr_quantum[idx]);
        mapped = 1'b1;
      end
    end
    if (cnt_hit && COUNTER_MAPPED[cnt_idx]) begin
      rdata  = cnt_q[cnt_idx];
      mapped = 1'b1;
    end
  end

  // Setup phase: register the answer for the access phase. An access whose
  // setup phase fell in reset was not captured, so it is answered from the
  // decode directly in its first cycle out of reset.
  // Gates stay open in reset so that flops behind them reset even when rst_ni
  // never falls, as at the start of a simulation
  lfa_clk_gate u_apb_gate (
      .clk_i    (clk_i),
      .en_i     (psel_i || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (apb_clk)
  );

  always_ff @(posedge apb_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q    <= '0;
      err_q      <= 1'b0;
      captured_q <= 1'b0;
    end else if (setup) begin
      rdata_q    <= rdata;
      err_q      <= decode_err;
      captured_q <= 1'b1;
    end else if (access) begin
      captured_q <= 1'b0;
    end
  end

  assign decode_err = !mapped || (pwrite_i && read_only);
  assign access_err = captured_q ? err_q : decode_err;
  assign pready_o = rst_ni;
  assign prdata_o = captured_q ? rdata_q : rdata;
  assign pslverr_o = access && access_err;

  // Configuration writes
  assign wmerge = merge(rdata);

  // Out-of-range park settings are stored clamped, so a read shows what is used
  always_comb begin
    min_links_wr = wmerge[3:0];
    if (min_links_wr < MIN_LINKS_RESET) begin
      min_links_wr = MIN_LINKS_RESET;
    end else if (min_links_wr > 4'(NUM_LINKS)) begin
      min_links_wr = 4'(NUM_LINKS);
    end
    load_shift_wr = wmerge[LOAD_SHIFT_W-1:0];
    if (load_shift_wr > LOAD_SHIFT_W'(LOAD_SHIFT_MAX)) begin
      load_shift_wr = LOAD_SHIFT_W'(LOAD_SHIFT_MAX);
    end
  end

  lfa_clk_gate u_cfg_gate (
      .clk_i    (clk_i),
      .en_i     (write || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (cfg_clk)
  );

  always_ff @(posedge cfg_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CFG_RESET;
      park_cfg_q <= PARK_CFG_RESET;
      int_enable_q <= '0;
    end else begin
      unique case (paddr_i)
        REG_CTRL: cfg_q.enable <= wmerge[0];
        REG_NODE_ID: cfg_q.node_id <= node_t'(wmerge);
        REG_PEER_MASK_LO: cfg_q.peer_mask <= NUM_NODES'({peer_mask_wide[63:32], wmerge});
        REG_PEER_MASK_HI: cfg_q.peer_mask <= NUM_NODES'({wmerge, peer_mask_wide[31:0]});
        REG_EGRESS_WEIGHT: cfg_q.egress_weight <= (3 * WEIGHT_W)'(wmerge);
        REG_RESYNC_PERIOD: cfg_q.resync_period <= timer_t'(wmerge);
        REG_LOSS_TIMEOUT: cfg_q.loss_timeout <= timer_t'(wmerge);
        REG_DRAIN_TIME: cfg_q.drain_time <= timer_t'(wmerge);
        REG_GUARD_TIME: cfg_q.guard_time <= timer_t'(wmerge);
        REG_IDLE_TIME: cfg_q.idle_time <= timer_t'(wmerge);
        REG_OWNER_IDLE: cfg_q.owner_idle_timeout <= timer_t'(wmerge);
        REG_PACER_RATE: cfg_q.pacer_rate <= RATE_W'(wmerge);
        REG_SOURCE_CAP: cfg_q.source_cap <= timer_t'(wmerge);
        REG_STANDING: cfg_q.standing_credit <= wmerge[2:0];
        REG_OWNER_RESERVE: cfg_q.owner_reserve <= PCHUNK_CNT_W'(wmerge);
        REG_LINK_ALLOC: cfg_q.link_alloc <= wmerge;
        REG_LINK_SYNC_PERIOD: cfg_q.link_sync_period <= timer_t'(wmerge);
        REG_LINK_INIT_TIMEOUT: cfg_q.link_init_timeout <= timer_t'(wmerge);
        REG_INT_ENABLE: int_enable_q <= wmerge[NUM_INTS-1:0];
        REG_PARK_CTRL: park_cfg_q.auto_park <= wmerge[0];
        REG_MIN_LINKS: park_cfg_q.min_links <= link_cnt_t'(min_links_wr);
        REG_PARK_LOAD: park_cfg_q.park_load <= wmerge[7:0];
        REG_UNPARK_LOAD: park_cfg_q.unpark_load <= wmerge[7:0];
        REG_LOAD_SHIFT: park_cfg_q.load_shift <= load_shift_wr;
        REG_UNPARK_WAIT: park_cfg_q.unpark_wait <= timer_t'(wmerge);
        REG_PARK_MASK: park_cfg_q.park_mask <= wmerge[NUM_LINKS-1:0];
        default: ;
      endcase
      for (int idx = 0; idx < NUM_CLASSES; idx++) begin
        if (paddr_i == REG_RESERVE0 + APB_ADDR_W'(4 * idx)) begin
          cfg_q.reserve[idx] <= IBUF_CNT_W'(wmerge);
        end
        if (paddr_i == REG_ADMIT_SHIFT0 + APB_ADDR_W'(4 * idx)) begin
          cfg_q.class_shift[idx] <= wmerge[SHIFT_W-1:0];
          cfg_q.voq_shift[idx]   <= wmerge[8+:SHIFT_W];
        end
        if (paddr_i == REG_CLASS_POOL0 + APB_ADDR_W'(4 * idx)) begin
          cfg_q.class_pool[idx] <= PCHUNK_CNT_W'(wmerge);
        end
      end
      for (int idx = 0; idx < 3; idx++) begin
        if (paddr_i == REG_DWRR_QUANTUM0 + APB_ADDR_W'(4 * idx)) begin
          cfg_q.dwrr_quantum[idx] <= QUANTUM_W'(wmerge);
        end
      end
    end
  end

  assign cfg_o = cfg_q;

  // Interrupt causes
  always_comb begin
    int_set = '0;
    int_set[INT_DROP] = |{seg_evt_i.admit_drop, seg_evt_i.ceiling_abort, seg_evt_i.bad_keep,
                          seg_evt_i.short_beat, seg_evt_i.field_change, seg_evt_i.too_long,
                          seg_evt_i.bad_dest, icred_evt_i.restart_drop, flush_done_i && (flush_count_i != '0), lrx_evt_i.hdr_fail,
                          lrx_evt_i.crc_fail, lrx_evt_i.hunt_word, lrx_evt_i.overrun,
                          rob_evt_i.out_of_window, rob_evt_i.no_chunk, rob_evt_i.duplicate,
                          rob_evt_i.epoch_drop, rob_evt_i.restart_drop, rob_evt_i.late_drop,
                          rob_evt_i.flush_drop, rob_evt_i.orphan_drop};
    int_set[INT_LOSS] = rob_evt_i.lost_cell || rob_evt_i.cut_short;
    int_set[INT_RESTART] = egrant_evt_i.restart_done;
    int_set[INT_LINK] = link_ready_i != link_ready_q;
    int_set[INT_PARK] = link_parked_i != link_parked_q;
  end

  // The link flags change only together with a LINK or PARK cause
  assign int_en = write || (int_set != '0) || !rst_ni;

  lfa_clk_gate u_int_gate (
      .clk_i    (clk_i),
      .en_i     (int_en),
      .test_en_i(1'b0),
      .gclk_o   (int_clk)
  );

  // A cause that fires in the cycle of its W1C stays set
  always_ff @(posedge int_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q  <= '0;
      link_ready_q  <= '0;
      link_parked_q <= '0;
    end else begin
      link_ready_q  <= link_ready_i;
      link_parked_q <= link_parked_i;
      if (write && (paddr_i == REG_INT_STATUS) && pstrb_i[0]) begin
        int_status_q <= (int_status_q & ~pwdata_i[NUM_INTS-1:0]) | int_set;
      end else begin
        int_status_q <= int_status_q | int_set;
      end
    end
  end

  assign irq_o = |(int_status_q & int_enable_q);

  // Counter increments
  always_comb begin
    cnt_inc = '0;
    cnt_inc[CNT_ADMIT_DROP] = inc_t'(seg_evt_i.admit_drop);
    cnt_inc[CNT_CEILING_ABORT] = inc_t'(seg_evt_i.ceiling_abort);
    cnt_inc[CNT_BAD_KEEP] = inc_t'(seg_evt_i.bad_keep);
    cnt_inc[CNT_SHORT_BEAT] = inc_t'(seg_evt_i.short_beat);
    cnt_inc[CNT_FIELD_CHANGE] = inc_t'(seg_evt_i.field_change);
    cnt_inc[CNT_TOO_LONG] = inc_t'(seg_evt_i.too_long);
    cnt_inc[CNT_BAD_DEST] = inc_t'(seg_evt_i.bad_dest);
    cnt_inc[CNT_TX_RESTART_DROP] = inc_t'(icred_evt_i.restart_drop) +
        (flush_done_i ? inc_t'(flush_count_i) : '0);
    for (int link = 0; link < NUM_LINKS; link++) begin
      cnt_inc[CNT_TX_RESTART_DROP] += inc_t'(ltx_evt_i.restart_drop[link]);
    end
    cnt_inc[CNT_CREDIT_RETURN] = inc_t'(icred_evt_i.credit_return);
    cnt_inc[CNT_RESTART_SENT] = inc_t'(icred_evt_i.restart_sent);
    cnt_inc[CNT_HDR_FAIL] = inc_t'($countones(lrx_evt_i.hdr_fail));
    cnt_inc[CNT_CRC_FAIL] = inc_t'($countones(lrx_evt_i.crc_fail));
    cnt_inc[CNT_HUNT_WORD] = inc_t'($countones(lrx_evt_i.hunt_word));
    cnt_inc[CNT_OVERRUN] = inc_t'($countones(lrx_evt_i.overrun));
    cnt_inc[CNT_LINK_INIT] = inc_t'($countones(lrx_evt_i.link_init));
    cnt_inc[CNT_OUT_OF_WINDOW] = inc_t'(rob_evt_i.out_of_window);
    cnt_inc[CNT_NO_CHUNK] = inc_t'(rob_evt_i.no_chunk);
    cnt_inc[CNT_DUPLICATE] = inc_t'(rob_evt_i.duplicate);
    cnt_inc[CNT_EPOCH_DROP] = inc_t'(rob_evt_i.epoch_drop);
    cnt_inc[CNT_RX_RESTART_DROP] = inc_t'(rob_evt_i.restart_drop);
    cnt_inc[CNT_LATE_DROP] = inc_t'(rob_evt_i.late_drop);
    cnt_inc[CNT_LOST_CELL] = inc_t'(rob_evt_i.lost_cell);
    cnt_inc[CNT_CUT_SHORT] = inc_t'(rob_evt_i.cut_short);
    cnt_inc[CNT_RESTART_CUT] = inc_t'(rob_evt_i.restart_cut);
    cnt_inc[CNT_FLUSH_DROP] = inc_t'(rob_evt_i.flush_drop);
    cnt_inc[CNT_OWNER_IDLE] = inc_t'(rob_evt_i.owner_idle);
    cnt_inc[CNT_ORPHAN_DROP] = inc_t'(rob_evt_i.orphan_drop);
    cnt_inc[CNT_RESTART_DONE] = inc_t'(egrant_evt_i.restart_done);
    cnt_inc[CNT_RESTART_REPEAT] = inc_t'(egrant_evt_i.restart_repeat);
    cnt_inc[CNT_STALE_VS] = inc_t'(egrant_evt_i.stale_vs);
    cnt_inc[CNT_PARK_DONE] = inc_t'($countones(ltx_evt_i.park_done));
    cnt_inc[CNT_UNPARK_DONE] = inc_t'($countones(ltx_evt_i.unpark_done));
    cnt_inc[CNT_PARK_RETRY] = inc_t'($countones(ltx_evt_i.park_retry));
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      cnt_inc[int'(CNT_PKT_IN0)+cls]  = inc_t'(seg_evt_i.pkt_in[cls]);
      cnt_inc[int'(CNT_CELL_IN0)+cls] = inc_t'(seg_evt_i.cell_in[cls]);
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (ltx_evt_i.cell_out[link] && ltx_evt_i.cell_cls[link] == class_t'(cls)) begin
          cnt_inc[int'(CNT_CELL_OUT0)+cls] += inc_t'(1);
          cnt_inc[int'(CNT_PKT_OUT0)+cls] += inc_t'(ltx_evt_i.pkt_out[link]);
        end
      end
      cnt_inc[int'(CNT_PKT_DELIVERED0)+cls]  = inc_t'(rob_evt_i.pkt_out[cls]);
      cnt_inc[int'(CNT_CELL_DELIVERED0)+cls] = inc_t'(rob_evt_i.cell_out[cls]);
    end
  end

  // Counters; a write of any value clears
  always_comb begin
    for (int idx = 0; idx < NUM_COUNTERS; idx++) begin
      cnt_clear[idx] = access && pwrite_i && cnt_hit && (cnt_idx == cnt_idx_t'(idx));
    end
  end

  lfa_pwr_cnt #(
      .INC_W         (INC_W),
      .COUNTER_MAPPED(COUNTER_MAPPED)
  ) u_cnt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (cnt_inc),
      .clear_i(cnt_clear),
      .count_o(cnt_q)
  );

  // Load monitor and park controller
  lfa_pwr_load u_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_tx_word_i(link_tx_word_i),
      .link_rx_word_i(link_rx_word_i),
      .load_shift_i  (park_cfg_q.load_shift),
      .park_load_i   (park_cfg_q.park_load),
      .unpark_load_i (park_cfg_q.unpark_load),
      .min_links_i   (park_cfg_q.min_links),
      .host_beat_i   (host_beat_i),
      .load_o        (load),
      .links_up_o    (links_up),
      .links_down_o  (links_down),
      .links_host_o  (links_host)
  );

  lfa_pwr_park u_park (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .auto_park_i  (park_cfg_q.auto_park),
      .unpark_wait_i(park_cfg_q.unpark_wait),
      .park_mask_i  (park_cfg_q.park_mask),
      .links_up_i   (links_up),
      .links_down_i (links_down),
      .cell_wait_i  (cell_wait_i),
      .cell_offer_i (cell_offer_i),
      .link_up_i    (link_up_i),
      .target_o     (target),
      .links_host_i (links_host),
      .park_req_o   (park_req_o)
  );

  // Assertions
  `LFA_ASSERT(enable_follows_setup, access |-> $past(psel_i), clk_i, rst_ni)
  `LFA_ASSERT(addr_stable, access |-> $stable(paddr_i) && $stable(pwrite_i), clk_i, rst_ni)
  `LFA_ASSERT(irq_level, irq_o == |(int_status_q & int_enable_q), clk_i, rst_ni)
  `LFA_ASSERT(no_error_on_id, access && !pwrite_i && paddr_i == REG_ID |-> !pslverr_o, clk_i,
              rst_ni)
  `LFA_ASSERT_KNOWN(apb_out_known, {prdata_o, pslverr_o, irq_o}, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(cfg_known, {cfg_o, park_cfg_q}, clk_i, rst_ni)
  `LFA_ASSERT(
      min_links_floor,
      park_cfg_q.min_links >= link_cnt_t'(MIN_LINKS_FLOOR) && park_cfg_q.min_links <= link_cnt_t'(NUM_LINKS),
      clk_i, rst_ni)
  `LFA_COVER(write_error, access && pwrite_i && err_q, clk_i, rst_ni)
  `LFA_COVER(irq_raised, irq_o, clk_i, rst_ni)

endmodule
