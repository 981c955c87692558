// Random-stimulus harness that runs the formal checkers as concurrent assertions

module lfa_formal_tb
  import lfa_pkg::*;
#(
    parameter int unsigned CYCLES = 6000
);

  localparam int unsigned FIFO_DEPTH = 4;

  logic clk;
  logic rst_n;
  cfg_t cfg;

  // egrant and rob, wired as in the top level
  logic vs_valid;
  logic vs_ready;
  vs_msg_t vs;
  logic grant_valid;
  logic grant_ready;
  grant_msg_t grant;
  logic alloc_valid;
  chunk_alloc_t alloc;
  logic pass_valid;
  ctx_t pass_ctx;
  logic free_valid;
  chunk_free_t free;
  logic edge_valid;
  rob_edge_t edge_msg;
  logic flush_valid;
  node_t flush_src;
  logic flush_done;
  epoch_t [NUM_NODES-1:0] peer_epoch;
  logic [NUM_NODES-1:0] peer_sync;
  logic [NUM_CLASSES-1:0] owner_valid;
  node_t [NUM_CLASSES-1:0] owner_node;
  egrant_evt_t egrant_evt;
  rob_evt_t rob_evt;

  logic [WR_STREAMS-1:0] rxs_valid;
  logic [WR_STREAMS-1:0] rxs_ready;
  logic [WR_STREAMS-1:0] rxs_sop;
  logic [WR_STREAMS-1:0] rxs_eop;
  rx_cell_t [WR_STREAMS-1:0] rxs_hdr;
  logic [WR_STREAMS-1:0][HOST_W-1:0] rxs_data;

  logic tvalid;
  logic tready;
  logic [HOST_W-1:0] tdata;
  logic [KEEP_W-1:0] tkeep;
  logic tlast;
  logic [CLASS_W+NODE_W-1:0] tid;
  node_t tdest;
  logic [CLASS_W:0] tuser;

  lfa_egrant u_egrant (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .vs_valid_i   (vs_valid),
      .vs_ready_o   (vs_ready),
      .vs_i         (vs),
      .grant_valid_o(grant_valid),
      .grant_ready_i(grant_ready),
      .grant_o      (grant),
      .alloc_valid_o(alloc_valid),
      .alloc_o      (alloc),
      .pass_valid_i (pass_valid),
      .pass_ctx_i   (pass_ctx),
      .free_valid_i (free_valid),
      .free_i       (free),
      .edge_valid_o (edge_valid),
      .edge_o       (edge_msg),
      .flush_valid_o(flush_valid),
      .flush_src_o  (flush_src),
      .flush_done_i (flush_done),
      .peer_epoch_o (peer_epoch),
      .peer_sync_o  (peer_sync),
      .owner_valid_i(owner_valid),
      .owner_node_i (owner_node),
      .evt_o        (egrant_evt)
  );

  lfa_rob u_rob (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .rxs_valid_i    (rxs_valid),
      .rxs_ready_o    (rxs_ready),
      .rxs_sop_i      (rxs_sop),
      .rxs_eop_i      (rxs_eop),
      .rxs_hdr_i      (rxs_hdr),
      .rxs_data_i     (rxs_data),
      .alloc_valid_i  (alloc_valid),
      .alloc_i        (alloc),
      .pass_valid_o   (pass_valid),
      .pass_ctx_o     (pass_ctx),
      .free_valid_o   (free_valid),
      .free_o         (free),
      .edge_valid_i   (edge_valid),
      .edge_i         (edge_msg),
      .flush_valid_i  (flush_valid),
      .flush_src_i    (flush_src),
      .flush_done_o   (flush_done),
      .peer_epoch_i   (peer_epoch),
      .peer_sync_i    (peer_sync),
      .owner_valid_o  (owner_valid),
      .owner_node_o   (owner_node),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tkeep_o (tkeep),
      .m_axis_tlast_o (tlast),
      .m_axis_tid_o   (tid),
      .m_axis_tdest_o (tdest),
      .m_axis_tuser_o (tuser),
      .evt_o          (rob_evt)
  );

  // Clock, reset and registers
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.peer_mask = '1;
    cfg.egress_weight = {8'd1, 8'd1, 8'd1};
    cfg.resync_period = 20'd64;
    cfg.loss_timeout = 20'd96;
    cfg.drain_time = 20'd4;
    cfg.guard_time = 20'd32;
    cfg.idle_time = 20'd32;
    cfg.owner_idle_timeout = 20'd2000;
    cfg.pacer_rate = 12'd256;
    cfg.standing_credit = 3'd1;
    cfg.owner_reserve = '0;
    cfg.class_pool[0] = PCHUNK_CNT_W'(1);
    cfg.class_pool[1] = PCHUNK_CNT_W'(1);
  end

  // Source model per context: next sequence, grant edge, cells waiting, cells left in packet
  seq_t [NUM_CTX-1:0] src_next;
  chunk_no_t [NUM_CTX-1:0] src_grant;
  logic [NUM_CTX-1:0][3:0] src_queued;
  logic [NUM_CTX-1:0][1:0] src_pkt_left;

  // Cells waiting per stream
  rx_cell_t [WR_STREAMS-1:0][FIFO_DEPTH-1:0] fifo_q;
  logic [WR_STREAMS-1:0][2:0] fifo_count;
  logic [WR_STREAMS-1:0][BEAT_IDX_W:0] beat_q;

  int unsigned cycle;
  int unsigned cells_sent;
  int unsigned packets_out;
  int unsigned beats_out;

  function automatic logic in_grant(seq_t next, chunk_no_t edge_no);
    return seq_lt(next, {edge_no, 2'b00});
  endfunction

  always_comb begin
    for (int w = 0; w < WR_STREAMS; w++) begin
      logic [BEAT_IDX_W:0] beats;
      rxs_hdr[w] = fifo_q[w][0];
      beats = (BEAT_IDX_W + 1)'((32'(fifo_q[w][0].len_m1) / BEAT_BYTES) + 1);
      rxs_sop[w] = beat_q[w] == '0;
      rxs_eop[w] = beat_q[w] + 1'b1 == beats;
      rxs_data[w] = {HOST_W / 32{fifo_q[w][0].seq, 8'(beat_q[w]), 8'(w)}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_next <= '0;
      src_grant <= '0;
      src_queued <= '0;
      src_pkt_left <= '0;
      fifo_q <= '0;
      fifo_count <= '0;
      beat_q <= '0;
      rxs_valid <= '0;
      vs_valid <= 1'b0;
      vs <= '0;
      grant_ready <= 1'b0;
      tready <= 1'b0;
      cells_sent <= 0;
      packets_out <= 0;
      beats_out <= 0;
    end else begin
      logic [WR_STREAMS-1:0][2:0] count;
      count = fifo_count;
      tready <= ($urandom_range(99) < 75);
      grant_ready <= ($urandom_range(99) < 80);

      // grants raise the source's edge
      if (grant_valid && grant_ready && peer_sync[grant.peer]
          && grant.epoch == peer_epoch[grant.peer]) begin
        ctx_t ctx;
        ctx = voq_of(grant.peer, grant.cls);
        if (chunk_lt(src_grant[ctx], grant.grant_edge)) begin
          src_grant[ctx] <= grant.grant_edge;
        end
      end

      // VOQ_STATE: restart until synchronised, then edges
      if (!vs_valid || vs_ready) begin
        vs_valid <= 1'b0;
        if ($urandom_range(99) < 20) begin
          node_t  node;
          class_t cls;
          ctx_t   ctx;
          node = node_t'($urandom_range(NUM_NODES - 1));
          cls  = class_t'($urandom_range(NUM_CLASSES - 1));
          ctx  = voq_of(node, cls);
          vs_valid <= 1'b1;
          vs.peer <= node;
          vs.cls <= cls;
          vs.epoch <= peer_epoch[node];
          vs.restart <= !peer_sync[node];
          vs.sent <= src_next[ctx];
          vs.skip <= src_next[ctx];
          vs.demand <= src_next[ctx] + seq_t'(src_queued[ctx]);
        end
      end

      // new host cells for the sources
      if ($urandom_range(99) < 10) begin
        int unsigned ctx;
        ctx = $urandom_range(NUM_CTX - 1);
        if (src_queued[ctx] < 4'd12) begin
          src_queued[ctx] <= src_queued[ctx] + 4'd1;
        end
      end

      // beats into rob
      for (int w = 0; w < WR_STREAMS; w++) begin
        if (rxs_valid[w] && rxs_ready[w]) begin
          if (rxs_eop[w]) begin
            beat_q[w] <= '0;
            fifo_q[w] <= {rx_cell_t'(0), fifo_q[w][FIFO_DEPTH-1:1]};
            count[w] = count[w] - 3'd1;
          end else begin
            beat_q[w] <= beat_q[w] + 1'b1;
          end
        end
      end

      // one cell sent per cycle at most, onto either stream
      begin
        int unsigned ctx;
        int unsigned w;
        ctx = $urandom_range(NUM_CTX - 1);
        w   = $urandom_range(WR_STREAMS - 1);
        if (peer_sync[voq_node(
                ctx_t'(ctx)
            )] && src_queued[ctx] != 0 && in_grant(
                src_next[ctx], src_grant[ctx]
            ) && count[w] < 3'(FIFO_DEPTH)) begin
          rx_cell_t new_cell;
          logic [1:0] left;
          left = (src_pkt_left[ctx] == 0) ? 2'($urandom_range(3)) : src_pkt_left[ctx] - 2'd1;
          new_cell = '0;
          new_cell.src = voq_node(ctx_t'(ctx));
          new_cell.cls = voq_class(ctx_t'(ctx));
          new_cell.epoch = peer_epoch[new_cell.src];
          new_cell.seq = src_next[ctx];
          new_cell.first = src_pkt_left[ctx] == 0;
          new_cell.last = left == 0;
          new_cell.len_m1 = new_cell.last ? 8'($urandom_range(255)) : 8'd255;
          src_pkt_left[ctx] <= left;
          src_next[ctx] <= src_next[ctx] + seq_t'(1);
          src_queued[ctx] <= src_queued[ctx] - 4'd1;
          fifo_q[w][count[w]] <= new_cell;
          count[w] = count[w] + 3'd1;
          cells_sent <= cells_sent + 1;
        end
      end

      // valid stays up until the beat is taken
      for (int w = 0; w < WR_STREAMS; w++) begin
        if (!rxs_valid[w] || rxs_ready[w]) begin
          rxs_valid[w] <= (count[w] != 0) && ($urandom_range(99) < 85);
        end
      end
      fifo_count <= count;

      if (tvalid && tready) begin
        beats_out <= beats_out + 1;
        if (tlast) begin
          packets_out <= packets_out + 1;
        end
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    $display("cells sent %0d, beats out %0d, packets out %0d", cells_sent, beats_out, packets_out);
    if (packets_out == 0) begin
      $fatal(1, "no packet left the reorder buffer");
    end
    $finish;
  end

endmodule
