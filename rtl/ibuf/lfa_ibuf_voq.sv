// VOQ linked lists of the ingress buffer, with descriptors and flushed chains
//
// The enqueue side owns each VOQ's tail and enqueue total, the dequeue side its
// head and dequeue total, all in register files, and the count is the
// difference of the totals. Both pipelines read in stage 0 and decide in stage
// 1, forwarding from the writes their reads missed; when they meet on one VOQ
// the dequeue counts first. A flush runs through the dequeue pipeline and
// leaves its chain to a walker that frees one slot a cycle. The over-limit
// bitmap of admission is set wherever a stage has a VOQ's exact count, and a
// sweep through idle dequeue cycles refreshes the VOQs that move no cell.

`include "lfa_assert.svh"

// Assertions sample rst_ni as a disable condition while the flops reset on it
/* verilator lint_off SYNCASYNCNET */

module lfa_ibuf_voq
  import lfa_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // enqueue
    input  logic                                         enq_valid_i,
    input  voq_t                                         enq_voq_i,
    input  cell_desc_t                                   enq_desc_i,
    output logic       [    NUM_VOQ-1:0]                 nonempty_o,
    // VOQ limits of admission
    input  logic       [NUM_CLASSES-1:0][IBUF_CNT_W-1:0] voq_limit_i,
    output logic       [    NUM_VOQ-1:0]                 over_o,
    // dequeue
    input  logic                                         deq_valid_i,
    input  voq_t                                         deq_voq_i,
    output logic                                         deq_valid_o,
    output voq_t                                         deq_voq_o,
    output cell_desc_t                                   deq_desc_o,
    // flush
    input  logic                                         flush_valid_i,
    input  voq_t                                         flush_voq_i,
    output logic                                         flush_ready_o,
    output logic                                         flush_done_o,
    output logic       [ IBUF_CNT_W-1:0]                 flush_count_o,
    // flushed slots towards the free list
    output logic                                         walk_valid_o,
    output islot_t                                       walk_slot_o,
    output class_t                                       walk_class_o,
    input  logic                                         walk_take_i
);

  localparam int unsigned DESC_W = LEN_W + 3;
  localparam int unsigned CHAIN_DEPTH = 4;
  localparam int unsigned CHAIN_PTR_W = $clog2(CHAIN_DEPTH);

  typedef logic [IBUF_CNT_W-1:0] count_t;
  typedef logic [CHAIN_PTR_W-1:0] chain_ptr_t;
  typedef logic [CHAIN_PTR_W:0] chain_cnt_t;

  typedef struct packed {
    count_t total;
    islot_t first;
  } enq_view_t;

  typedef struct packed {
    islot_t    tail;
    enq_view_t view;
  } enq_rec_t;

  typedef struct packed {
    islot_t head;
    logic   use_first;
  } head_rec_t;

  localparam int unsigned ENQ_REC_W = $bits(enq_rec_t);
  localparam int unsigned ENQ_VIEW_W = $bits(enq_view_t);
  localparam int unsigned HEAD_REC_W = $bits(head_rec_t);

  // Entries written since reset; the RAM holds nothing valid before that
  logic       [    NUM_VOQ-1:0] enq_known_q;
  logic       [    NUM_VOQ-1:0] deq_known_q;

  // Enqueue pipeline
  logic                         e1_valid_q;
  voq_t                         e1_voq_q;
  islot_t                       e1_slot_q;
  enq_rec_t                     er_enq_rdata;
  count_t                       dt_enq_rdata;
  enq_rec_t                     e1_rec;
  count_t                       e1_dt;
  count_t                       e1_count;
  logic                         e1_empty;
  enq_rec_t                     e1_new;
  logic                         er_we;
  voq_t                         er_waddr;
  enq_rec_t                     er_wdata;

  // Dequeue pipeline
  logic                         d0_valid;
  voq_t                         d0_voq;
  logic                         flush_fire;
  logic                         d1_valid_q;
  logic                         d1_flush_q;
  logic                         d1_sweep_q;
  voq_t                         d1_voq_q;
  logic                         sweep_go;
  voq_t                         sweep_voq_q;
  logic                         d1_write;
  enq_view_t                    er_deq_rdata;
  count_t                       dt_deq_rdata;
  head_rec_t                    hr_rdata;
  count_t                       d1_dt;
  enq_view_t                    d1_rec;
  head_rec_t                    d1_hr;
  count_t                       d1_count;
  islot_t                       d1_head;
  logic                         d1_deq;
  logic                         d1_link_read;
  count_t                       d1_dt_new;
  count_t                       d1_left;
  logic                         dt_we;
  voq_t                         dt_waddr;
  count_t                       dt_wdata;
  logic                         d2_valid_q;
  logic                         d2_deq_q;
  logic                         d2_more_q;
  voq_t                         d2_voq_q;
  islot_t                       d2_slot_q;
  head_rec_t                    d2_hr;
  logic                         hr_we;
  voq_t                         hr_waddr;
  head_rec_t                    hr_wdata;

  // Writes the stage-0 reads missed
  logic                         e_last_valid_q;
  voq_t                         e_last_voq_q;
  enq_rec_t                     e_last_rec_q;
  logic                         d_last_valid_q;
  voq_t                         d_last_voq_q;
  count_t                       d_last_total_q;
  logic                         h_last_valid_q;
  voq_t                         h_last_voq_q;
  head_rec_t                    h_last_rec_q;

  // Bitmaps
  logic       [    NUM_VOQ-1:0] nonempty_q;
  logic       [    NUM_VOQ-1:0] nonempty_d;
  logic       [    NUM_VOQ-1:0] multi_q;
  logic       [    NUM_VOQ-1:0] multi_d;
  logic       [    NUM_VOQ-1:0] over_q;
  logic       [    NUM_VOQ-1:0] over_d;

  // Link and descriptor RAMs
  logic                         link_we;
  logic                         link_re;
  islot_t                       link_raddr;
  islot_t                       link_rdata;
  logic       [     DESC_W-1:0] desc_wdata;
  logic       [     DESC_W-1:0] desc_rdata;

  // Flushed chains and walker
  islot_t     [CHAIN_DEPTH-1:0] chain_head_q;
  count_t     [CHAIN_DEPTH-1:0] chain_count_q;
  class_t     [CHAIN_DEPTH-1:0] chain_class_q;
  class_t                       walk_class_q;
  chain_ptr_t                   chain_rd_q;
  chain_ptr_t                   chain_wr_q;
  chain_cnt_t                   chain_used_q;
  chain_cnt_t                   chain_claimed;
  logic                         chain_push;
  logic                         chain_pop;
  logic                         link_busy;
  logic                         walk_active_q;
  logic                         walk_wait_q;
  islot_t                       walk_head_q;
  count_t                       walk_left_q;
  islot_t                       walk_head;
  logic                         walk_read;

  // An entry reads as an empty VOQ until its writer first writes it. The
  // dequeue bit covers the head record too, because D2 writes it one cycle after D1
  // and every read in between takes it from the forwarding path.
  logic       [    NUM_VOQ-1:0] enq_known_d;
  logic       [    NUM_VOQ-1:0] deq_known_d;

  always_comb begin
    enq_known_d = enq_known_q;
    deq_known_d = deq_known_q;
    if (e1_valid_q) begin
      enq_known_d[e1_voq_q] = 1'b1;
    end
    if (d1_write) begin
      deq_known_d[d1_voq_q] = 1'b1;
    end
  end

  // E0: read the enqueue record and the dequeue total
  lfa_ram_1r1w #(
      .DEPTH(NUM_VOQ),
      .WIDTH(ENQ_REC_W)
  ) u_er_enq (
      .clk_i  (clk_i),
      .we_i   (er_we),
      .waddr_i(er_waddr),
      .wdata_i(er_wdata),
      .re_i   (enq_valid_i),
      .raddr_i(enq_voq_i),
      .rdata_o(er_enq_rdata)
  );

  lfa_ram_1r1w #(
      .DEPTH(NUM_VOQ),
      .WIDTH(IBUF_CNT_W)
  ) u_dt_enq (
      .clk_i  (clk_i),
      .we_i   (dt_we),
      .waddr_i(dt_waddr),
      .wdata_i(dt_wdata),
      .re_i   (enq_valid_i),
      .raddr_i(enq_voq_i),
      .rdata_o(dt_enq_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e1_voq_q   <= '0;
      e1_slot_q  <= '0;
    end else begin
      e1_valid_q <= enq_valid_i;
      if (enq_valid_i) begin
        e1_voq_q  <= enq_voq_i;
        e1_slot_q <= enq_desc_i.slot;
      end
    end
  end

  // E1: the dequeue in D1 this cycle counts before the enqueue
  always_comb begin
    e1_rec = enq_known_q[e1_voq_q] ? er_enq_rdata : '0;
    if (e_last_valid_q && (e_last_voq_q == e1_voq_q)) begin
      e1_rec = e_last_rec_q;
    end

    e1_dt = deq_known_q[e1_voq_q] ? dt_enq_rdata : '0;
    if (d1_write && (d1_voq_q == e1_voq_q)) begin
      e1_dt = d1_dt_new;
    end else if (d_last_valid_q && (d_last_voq_q == e1_voq_q)) begin
      e1_dt = d_last_total_q;
    end
  end

  assign e1_count = e1_rec.view.total - e1_dt;
  assign e1_empty = e1_count == '0;

  always_comb begin
    e1_new = e1_rec;
    e1_new.tail = e1_slot_q;
    e1_new.view.total = e1_rec.view.total + 1'b1;
    if (e1_empty) begin
      e1_new.view.first = e1_slot_q;
    end
  end

  // Both copies of the enqueue record take the same write
  assign er_we = e1_valid_q;
  assign er_waddr = e1_voq_q;
  assign er_wdata = e1_new;

  // D0: a flush takes the dequeue pipeline in a cycle without a dequeue, and
  // the sweep takes it in a cycle without either while some VOQ holds a cell
  assign sweep_go = !deq_valid_i && !flush_fire && (|nonempty_q);
  assign d0_valid = deq_valid_i || flush_fire || sweep_go;

  always_comb begin
    d0_voq = sweep_voq_q;
    if (deq_valid_i) begin
      d0_voq = deq_voq_i;
    end else if (flush_fire) begin
      d0_voq = flush_voq_i;
    end
  end

  lfa_ram_1r1w #(
      .DEPTH(NUM_VOQ),
      .WIDTH(ENQ_VIEW_W)
  ) u_er_deq (
      .clk_i  (clk_i),
      .we_i   (er_we),
      .waddr_i(er_waddr),
      .wdata_i(er_wdata.view),
      .re_i   (d0_valid),
      .raddr_i(d0_voq),
      .rdata_o(er_deq_rdata)
  );

  lfa_ram_1r1w #(
      .DEPTH(NUM_VOQ),
      .WIDTH(IBUF_CNT_W)
  ) u_dt_deq (
      .clk_i  (clk_i),
      .we_i   (dt_we),
      .waddr_i(dt_waddr),
      .wdata_i(dt_wdata),
      .re_i   (d0_valid),
      .raddr_i(d0_voq),
      .rdata_o(dt_deq_rdata)
  );

  lfa_ram_1r1w #(
      .DEPTH(NUM_VOQ),
      .WIDTH(HEAD_REC_W)
  ) u_hr (
      .clk_i  (clk_i),
      .we_i   (hr_we),
      .waddr_i(hr_waddr),
      .wdata_i(hr_wdata),
      .re_i   (d0_valid),
      .raddr_i(d0_voq),
      .rdata_o(hr_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
      d1_flush_q <= 1'b0;
      d1_sweep_q <= 1'b0;
      d1_voq_q   <= '0;
    end else begin
      d1_valid_q <= d0_valid;
      d1_flush_q <= flush_fire;
      d1_sweep_q <= sweep_go;
      if (d0_valid) begin
        d1_voq_q <= d0_voq;
      end
    end
  end

  // D1: head and count, with forwarding
  always_comb begin
    d1_dt = deq_known_q[d1_voq_q] ? dt_deq_rdata : '0;
    if (d_last_valid_q && (d_last_voq_q == d1_voq_q)) begin
      d1_dt = d_last_total_q;
    end

    d1_rec = enq_known_q[d1_voq_q] ? er_deq_rdata : '0;
    if (e_last_valid_q && (e_last_voq_q == d1_voq_q)) begin
      d1_rec = e_last_rec_q.view;
    end

    d1_hr = deq_known_q[d1_voq_q] ? hr_rdata : '{head: '0, use_first: 1'b1};
    if (d2_valid_q && (d2_voq_q == d1_voq_q)) begin
      d1_hr = d2_hr;
    end else if (h_last_valid_q && (h_last_voq_q == d1_voq_q)) begin
      d1_hr = h_last_rec_q;
    end
  end

  assign d1_count = d1_rec.total - d1_dt;
  assign d1_head = d1_hr.use_first ? d1_rec.first : d1_hr.head;
  assign d1_deq = d1_valid_q && !d1_flush_q && !d1_sweep_q;
  assign d1_write = d1_valid_q && !d1_sweep_q;
  assign d1_link_read = d1_deq && (d1_count > count_t'(1));
  assign d1_dt_new = d1_flush_q ? d1_rec.total : d1_dt + 1'b1;

  // Cells left once every operation before this cycle is applied
  assign d1_left = d1_count - 1'b1 + count_t'(e1_valid_q && (e1_voq_q == d1_voq_q));

  assign dt_we = d1_write;
  assign dt_waddr = d1_voq_q;
  assign dt_wdata = d1_dt_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2_valid_q <= 1'b0;
      d2_deq_q   <= 1'b0;
      d2_more_q  <= 1'b0;
      d2_voq_q   <= '0;
      d2_slot_q  <= '0;
    end else begin
      d2_valid_q <= d1_write;
      d2_deq_q   <= d1_deq;
      d2_more_q  <= d1_link_read;
      if (d1_write) begin
        d2_voq_q  <= d1_voq_q;
        d2_slot_q <= d1_head;
      end
    end
  end

  // D2: the successor read in D1 becomes the head
  always_comb begin
    d2_hr.head = '0;
    d2_hr.use_first = !d2_more_q;
    if (d2_more_q) begin
      d2_hr.head = link_rdata;
    end
  end

  assign hr_we = d2_valid_q;
  assign hr_waddr = d2_voq_q;
  assign hr_wdata = d2_hr;

  assign deq_valid_o = d2_deq_q;
  assign deq_voq_o = d2_voq_q;

  always_comb begin
    deq_desc_o = '0;
    if (d2_deq_q) begin
      deq_desc_o = '{
          slot: d2_slot_q,
          len_m1: desc_rdata[DESC_W-1-:LEN_W],
          first: desc_rdata[2],
          last: desc_rdata[1],
          aborted: desc_rdata[0]
      };
    end
  end

  // Last writes, for the reads that missed them
  logic last_clk;

  lfa_clk_gate u_last_gate (
      .clk_i(clk_i),
      .en_i     (e1_valid_q || d1_valid_q || d2_valid_q || e_last_valid_q || d_last_valid_q ||
          h_last_valid_q || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o(last_clk)
  );

  always_ff @(posedge last_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      e_last_valid_q <= 1'b0;
      e_last_voq_q   <= '0;
      e_last_rec_q   <= '0;
      d_last_valid_q <= 1'b0;
      d_last_voq_q   <= '0;
      d_last_total_q <= '0;
      h_last_valid_q <= 1'b0;
      h_last_voq_q   <= '0;
      h_last_rec_q   <= '0;
    end else begin
      e_last_valid_q <= e1_valid_q;
      if (e1_valid_q) begin
        e_last_voq_q <= e1_voq_q;
        e_last_rec_q <= e1_new;
      end
      d_last_valid_q <= d1_write;
      if (d1_write) begin
        d_last_voq_q   <= d1_voq_q;
        d_last_total_q <= d1_dt_new;
      end
      h_last_valid_q <= d2_valid_q;
      if (d2_valid_q) begin
        h_last_voq_q <= d2_voq_q;
        h_last_rec_q <= d2_hr;
      end
    end
  end

  // Bitmaps: D1 corrects multi of the VOQ it holds, then this cycle's requests apply
  always_comb begin
    nonempty_d = nonempty_q;
    multi_d = multi_q;
    if (d1_deq) begin
      multi_d[d1_voq_q] = d1_left > count_t'(1);
    end

    // Over-limit bits from the exact counts; E1 counts D1's dequeue, so it goes last
    over_d = over_q;
    if (d1_valid_q) begin
      if (d1_flush_q) begin
        over_d[d1_voq_q] = 1'b0;
      end else if (d1_sweep_q) begin
        over_d[d1_voq_q] = (d1_count != '0) && (d1_count >= voq_limit_i[voq_class(d1_voq_q)]);
      end else begin
        over_d[d1_voq_q] = (d1_count > count_t'(1)) &&
            (d1_count > voq_limit_i[voq_class(d1_voq_q)]);
      end
    end
    if (e1_valid_q) begin
      over_d[e1_voq_q] = e1_count + 1'b1 >= voq_limit_i[voq_class(e1_voq_q)];
    end

    // A VOQ with more than one cell stays non-empty; D1 settles multi next cycle
    if (deq_valid_i) begin
      nonempty_d[deq_voq_i] = multi_d[deq_voq_i];
    end

    if (flush_fire) begin
      nonempty_d[flush_voq_i] = 1'b0;
      multi_d[flush_voq_i] = 1'b0;
    end

    if (enq_valid_i) begin
      multi_d[enq_voq_i] = nonempty_d[enq_voq_i];
      nonempty_d[enq_voq_i] = 1'b1;
    end
  end

  // The four bitmaps share one gate that opens for any request or pipeline stage
  logic map_en;
  logic map_clk;

  assign map_en = enq_valid_i || deq_valid_i || flush_fire || sweep_go || e1_valid_q || d1_valid_q ||
      !rst_ni;

  lfa_clk_gate u_map_gate (
      .clk_i    (clk_i),
      .en_i     (map_en),
      .test_en_i(1'b0),
      .gclk_o   (map_clk)
  );

  always_ff @(posedge map_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q <= '0;
      multi_q <= '0;
      over_q <= '0;
      enq_known_q <= '0;
      deq_known_q <= '0;
      sweep_voq_q <= '0;
    end else begin
      nonempty_q <= nonempty_d;
      multi_q <= multi_d;
      over_q <= over_d;
      enq_known_q <= enq_known_d;
      deq_known_q <= deq_known_d;
      sweep_voq_q <= sweep_voq_q + voq_t'(sweep_go);
    end
  end

  assign nonempty_o = nonempty_q;
  assign over_o = over_q;

  // Link RAM: the old tail learns its successor only while it is still queued
  assign link_we = e1_valid_q && !e1_empty;
  assign link_re = d1_link_read || walk_read;
  assign link_raddr = d1_link_read ? d1_head : walk_head;

  lfa_ram_1r1w #(
      .DEPTH(IBUF_SLOTS),
      .WIDTH(IBUF_SLOT_W)
  ) u_link_ram (
      .clk_i  (clk_i),
      .we_i   (link_we),
      .waddr_i(e1_rec.tail),
      .wdata_i(e1_slot_q),
      .re_i   (link_re),
      .raddr_i(link_raddr),
      .rdata_o(link_rdata)
  );

  // Descriptor RAM
  assign desc_wdata = {enq_desc_i.len_m1, enq_desc_i.first, enq_desc_i.last, enq_desc_i.aborted};

  lfa_ram_1r1w #(
      .DEPTH(IBUF_SLOTS),
      .WIDTH(DESC_W)
  ) u_desc_ram (
      .clk_i  (clk_i),
      .we_i   (enq_valid_i),
      .waddr_i(enq_desc_i.slot),
      .wdata_i(desc_wdata),
      .re_i   (d1_deq),
      .raddr_i(d1_head),
      .rdata_o(desc_rdata)
  );

  // Flush
  assign chain_claimed = chain_used_q + chain_cnt_t'(d1_valid_q && d1_flush_q);
  assign flush_ready_o = !deq_valid_i &&
      (chain_claimed < chain_cnt_t'(CHAIN_DEPTH)) && !(enq_valid_i && (enq_voq_i == flush_voq_i));
  assign flush_fire = flush_valid_i && flush_ready_o;

  assign flush_done_o = d1_valid_q && d1_flush_q;
  assign flush_count_o = d1_count;
  assign chain_push = flush_done_o && (d1_count != '0);

  // Flushed chains
  assign chain_pop = !walk_active_q && (chain_used_q != '0);

  logic chain_clk;

  lfa_clk_gate u_chain_gate (
      .clk_i    (clk_i),
      .en_i     (chain_push || chain_pop || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (chain_clk)
  );

  always_ff @(posedge chain_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_head_q <= '0;
      chain_count_q <= '0;
      chain_class_q <= '0;
      chain_rd_q <= '0;
      chain_wr_q <= '0;
      chain_used_q <= '0;
    end else begin
      if (chain_push) begin
        chain_head_q[chain_wr_q] <= d1_head;
        chain_count_q[chain_wr_q] <= d1_count;
        chain_class_q[chain_wr_q] <= voq_class(d1_voq_q);
        chain_wr_q <= chain_wr_q + 1'b1;
      end
      if (chain_pop) begin
        chain_rd_q <= chain_rd_q + 1'b1;
      end
      chain_used_q <= chain_used_q + chain_cnt_t'(chain_push) - chain_cnt_t'(chain_pop);
    end
  end

  // Walker: one slot a cycle while no dequeue holds the link read port
  assign link_busy = d1_deq;
  assign walk_head = walk_wait_q ? link_rdata : walk_head_q;
  assign walk_valid_o = walk_active_q && (walk_left_q == count_t'(1) || !link_busy);
  assign walk_slot_o = walk_head;
  assign walk_class_o = walk_class_q;
  assign walk_read = walk_take_i && (walk_left_q != count_t'(1));

  logic walk_clk;

  lfa_clk_gate u_walk_gate (
      .clk_i    (clk_i),
      .en_i     (chain_pop || walk_take_i || walk_wait_q || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (walk_clk)
  );

  always_ff @(posedge walk_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_wait_q   <= 1'b0;
      walk_head_q   <= '0;
      walk_left_q   <= '0;
      walk_class_q  <= '0;
    end else if (chain_pop) begin
      walk_active_q <= 1'b1;
      walk_wait_q   <= 1'b0;
      walk_head_q   <= chain_head_q[chain_rd_q];
      walk_class_q  <= chain_class_q[chain_rd_q];
      walk_left_q   <= chain_count_q[chain_rd_q];
    end else if (walk_take_i) begin
      walk_active_q <= walk_left_q != count_t'(1);
      walk_wait_q   <= walk_read;
      walk_left_q   <= walk_left_q - 1'b1;
    end else if (walk_wait_q) begin
      walk_wait_q <= 1'b0;
      walk_head_q <= link_rdata;
    end
  end

  // Assertions
  `LFA_ASSERT(
      a_map_gate,
      !map_en |-> (nonempty_d == nonempty_q) && (multi_d == multi_q) && (over_d == over_q) && (enq_known_d == enq_known_q) && (deq_known_d == deq_known_q),
      clk_i, rst_ni)
  `LFA_ASSERT_HANDSHAKE(flush, flush_valid_i, flush_ready_o, flush_voq_i, clk_i, rst_ni)
  `LFA_ASSERT(deq_nonempty, deq_valid_i |-> nonempty_q[deq_voq_i], clk_i, rst_ni)
  `LFA_ASSERT(deq_has_cell, d1_deq |-> d1_count != '0, clk_i, rst_ni)
  `LFA_ASSERT(flush_not_with_deq, flush_fire |-> !deq_valid_i, clk_i, rst_ni)
  `LFA_ASSERT(enq_no_overflow, e1_valid_q |-> e1_count < count_t'(IBUF_SLOTS), clk_i, rst_ni)
  `LFA_ASSERT(enq_sees_deq,
              e1_valid_q && d1_deq && e1_voq_q == d1_voq_q && d1_count == count_t'(1) |-> e1_empty,
              clk_i, rst_ni)
  `LFA_ASSERT(nonempty_matches_deq, d1_deq |-> nonempty_q[d1_voq_q] == (d1_left != '0), clk_i,
              rst_ni)
  `LFA_ASSERT(nonempty_matches_enq, e1_valid_q |-> nonempty_q[e1_voq_q], clk_i, rst_ni)
  `LFA_ASSERT(multi_matches_enq,
              e1_valid_q && !(d1_deq && d1_voq_q == e1_voq_q) |-> multi_q[e1_voq_q] == !e1_empty,
              clk_i, rst_ni)
  `LFA_ASSERT(link_read_not_written, link_we && link_re |-> e1_rec.tail != link_raddr, clk_i,
              rst_ni)
  `LFA_ASSERT(one_link_reader, !(d1_link_read && walk_read), clk_i, rst_ni)
  `LFA_ASSERT(chain_no_overflow, chain_push |-> chain_used_q < chain_cnt_t'(CHAIN_DEPTH), clk_i,
              rst_ni)
  `LFA_ASSERT(walk_take_offered, walk_take_i |-> walk_valid_o, clk_i, rst_ni)
  `LFA_ASSERT(walk_left_positive, walk_active_q |-> walk_left_q != '0, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(deq_valid_known, deq_valid_o, clk_i, rst_ni)
  `LFA_ASSERT(deq_desc_known, deq_valid_o |-> !$isunknown(deq_desc_o), clk_i, rst_ni)
  `LFA_ASSERT(head_known, d1_valid_q |-> !$isunknown({d1_head, d1_count}), clk_i, rst_ni)
  `LFA_COVER(enq_deq_same, e1_valid_q && d1_deq && e1_voq_q == d1_voq_q, clk_i, rst_ni)
  `LFA_COVER(deq_back_to_back, d1_deq && d2_deq_q && d1_voq_q == d2_voq_q, clk_i, rst_ni)
  `LFA_COVER(deq_after_first, d1_deq && d1_hr.use_first && d1_count > count_t'(1), clk_i, rst_ni)
  `LFA_COVER(flush_after_enq, d1_flush_q && e_last_valid_q && e_last_voq_q == d1_voq_q, clk_i,
             rst_ni)
  `LFA_COVER(walk_step, walk_take_i && walk_wait_q, clk_i, rst_ni)
  `LFA_COVER(c_sweep_sets_over, d1_sweep_q && !over_q[d1_voq_q] && over_d[d1_voq_q], clk_i, rst_ni)
  `LFA_COVER(c_deq_clears_over, d1_deq && over_q[d1_voq_q] && !over_d[d1_voq_q], clk_i, rst_ni)
  `LFA_ASSERT(a_over_needs_cell, (over_q & ~nonempty_q & ~$past(nonempty_q)) == '0, clk_i, rst_ni)

endmodule
