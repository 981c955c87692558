// Link transmit.
//
// The dispatcher commits each data cell, GRANT and VOQ_STATE to the usable
// link with the least backlog, just before that link needs it, and queues the
// slot read on one of the two ibuf read streams. Class 3 has its own input,
// link queue and buffer rows, so it overtakes lower classes at the next cell
// boundary. Each link then builds the cell words from the header and its
// transmit buffer, adds the CRC and multiplexes its own link-local cells in
// front at cell boundaries.

`include "lfa_assert.svh"

module lfa_ltx
  import lfa_pkg::*;
  import lfa_ltx_pkg::*;
(
    input  logic                                                      clk_i,
    // The assertions' disable clause reads the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input  logic                                                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    // ltx reads only enable, node_id, the peer mask and the two link timers of
    // the shared config
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_t                                                      cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // fabric transmit
    input  logic       [  NUM_LINKS-1:0]                              link_up_i,
    output logic       [  NUM_LINKS-1:0]                              tx_valid_o,
    input  logic       [  NUM_LINKS-1:0]                              tx_ready_i,
    output logic       [  NUM_LINKS-1:0][     LINK_W-1:0]             tx_data_o,
    // data cells and VOQ_STATE from icred
    output logic       [NUM_CLASSES-1:0]                              class_ok_o,
    input  logic                                                      cell_valid_i,
    output logic                                                      cell_ready_o,
    input  tx_cell_t                                                  cell_i,
    input  logic                                                      c3_valid_i,
    output logic                                                      c3_ready_o,
    input  tx_cell_t                                                  c3_i,
    input  logic                                                      vs_valid_i,
    output logic                                                      vs_ready_o,
    input  vs_msg_t                                                   vs_i,
    // GRANT from egrant
    input  logic                                                      grant_valid_i,
    output logic                                                      grant_ready_o,
    input  grant_msg_t                                                grant_i,
    // ibuf read streams
    output logic       [ RD_STREAMS-1:0]                              rd_valid_o,
    input  logic       [ RD_STREAMS-1:0]                              rd_ready_i,
    output islot_t     [ RD_STREAMS-1:0]                              rd_slot_o,
    output logic       [ RD_STREAMS-1:0][ BEAT_IDX_W-1:0]             rd_beat_o,
    output logic       [ RD_STREAMS-1:0]                              rd_last_o,
    output class_t     [ RD_STREAMS-1:0]                              rd_class_o,
    input  logic       [ RD_STREAMS-1:0]                              rd_data_valid_i,
    input  logic       [ RD_STREAMS-1:0][     HOST_W-1:0]             rd_data_i,
    // link-local cells and receive credit from lrx
    input  logic       [  NUM_LINKS-1:0]                              link_msg_valid_i,
    input  link_msg_t  [  NUM_LINKS-1:0]                              link_msg_i,
    input  logic       [  NUM_LINKS-1:0][NUM_CLASSES-1:0][LCNT_W-1:0] rx_limit_i,
    output logic       [  NUM_LINKS-1:0]                              link_clear_o,
    output logic       [  NUM_LINKS-1:0]                              link_ready_o,
    // park control from lfa_pwr_csr
    input  logic       [  NUM_LINKS-1:0]                              park_req_i,
    output logic       [  NUM_LINKS-1:0]                              link_parked_o,
    output logic       [  NUM_LINKS-1:0]                              link_usable_o,
    output ltx_evt_t                                                  evt_o
);

  logic [NUM_LINKS-1:0] link_parked;
  timer_t sync_count_q;
  timer_t init_count_q;
  logic sync_tick;
  logic init_tick;

  logic [NUM_LINKS-1:0] usable;
  logic [NUM_LINKS-1:0][KINDS-1:0][BACKLOG_W-1:0] backlog;
  logic [NUM_LINKS-1:0][KINDS-1:0] queue_room;
  logic [NUM_LINKS-1:0][KINDS-1:0][ROW_CNT_W-1:0] rows_free;
  logic [NUM_LINKS-1:0][KINDS-1:0][REGION_W-1:0] tail_row;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0][ROOM_W-1:0] room;
  logic [NUM_LINKS-1:0][NUM_CLASSES-1:0] any_credit;
  logic [NUM_LINKS-1:0] commit;
  commit_t commit_entry;
  logic commit_off;

  logic [RD_STREAMS-1:0][LOAD_W-1:0] stream_load;
  logic [RD_STREAMS-1:0] job_done;
  logic [RD_STREAMS-1:0][LINK_IDX_W-1:0] job_done_link;
  logic [RD_STREAMS-1:0] job_push;
  job_t job;
  logic [RD_STREAMS-1:0] stream_wr_valid;
  logic [RD_STREAMS-1:0][LINK_IDX_W-1:0] stream_wr_link;
  logic [RD_STREAMS-1:0][ROW_W-1:0] stream_wr_row;
  logic [RD_STREAMS-1:0][HOST_W-1:0] stream_wr_data;
  logic [NUM_LINKS-1:0] buf_wr_valid;
  logic [NUM_LINKS-1:0][ROW_W-1:0] buf_wr_row;
  logic [NUM_LINKS-1:0][HOST_W-1:0] buf_wr_data;

  assign link_parked_o = link_parked;
  assign link_usable_o = usable;

  // Shared link timers. A period of 0 runs as 1.
  timer_t sync_last;
  timer_t init_last;

  assign sync_last = (cfg_i.link_sync_period == '0) ? '0 : cfg_i.link_sync_period - timer_t'(1);
  assign init_last = (cfg_i.link_init_timeout == '0) ? '0 : cfg_i.link_init_timeout - timer_t'(1);
  assign sync_tick = sync_count_q >= sync_last;
  assign init_tick = init_count_q >= init_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_count_q <= '0;
      init_count_q <= '0;
    end else begin
      sync_count_q <= sync_tick ? '0 : sync_count_q + timer_t'(1);
      init_count_q <= init_tick ? '0 : init_count_q + timer_t'(1);
    end
  end

  lfa_ltx_dispatch u_dispatch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (cfg_i.enable),
      .peer_mask_i    (cfg_i.peer_mask),
      .node_id_i      (cfg_i.node_id),
      .class_ok_o     (class_ok_o),
      .cell_valid_i   (cell_valid_i),
      .cell_ready_o   (cell_ready_o),
      .cell_i         (cell_i),
      .c3_valid_i     (c3_valid_i),
      .c3_ready_o     (c3_ready_o),
      .c3_i           (c3_i),
      .vs_valid_i     (vs_valid_i),
      .vs_ready_o     (vs_ready_o),
      .vs_i           (vs_i),
      .grant_valid_i  (grant_valid_i),
      .grant_ready_o  (grant_ready_o),
      .grant_i        (grant_i),
      .usable_i       (usable),
      .backlog_i      (backlog),
      .queue_room_i   (queue_room),
      .rows_free_i    (rows_free),
      .tail_row_i     (tail_row),
      .room_i         (room),
      .any_credit_i   (any_credit),
      .commit_o       (commit),
      .commit_entry_o (commit_entry),
      .commit_off_o   (commit_off),
      .stream_load_i  (stream_load),
      .job_done_i     (job_done),
      .job_done_link_i(job_done_link),
      .job_push_o     (job_push),
      .job_o          (job)
  );

  for (genvar stream = 0; stream < RD_STREAMS; stream++) begin : g_stream
    lfa_ltx_stream u_stream (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .push_i         (job_push[stream]),
        .job_i          (job),
        .load_o         (stream_load[stream]),
        .done_o         (job_done[stream]),
        .done_link_o    (job_done_link[stream]),
        .rd_valid_o     (rd_valid_o[stream]),
        .rd_ready_i     (rd_ready_i[stream]),
        .rd_slot_o      (rd_slot_o[stream]),
        .rd_beat_o      (rd_beat_o[stream]),
        .rd_last_o      (rd_last_o[stream]),
        .rd_class_o     (rd_class_o[stream]),
        .rd_data_valid_i(rd_data_valid_i[stream]),
        .rd_data_i      (rd_data_i[stream]),
        .wr_valid_o     (stream_wr_valid[stream]),
        .wr_link_o      (stream_wr_link[stream]),
        .wr_row_o       (stream_wr_row[stream]),
        .wr_data_o      (stream_wr_data[stream])
    );
  end

  // Buffer writes: the cells of one link are read on one stream at a time
  always_comb begin
    buf_wr_valid = '0;
    buf_wr_row   = '0;
    buf_wr_data  = '0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int stream = 0; stream < RD_STREAMS; stream++) begin
        if (stream_wr_valid[stream] && stream_wr_link[stream] == LINK_IDX_W'(link)) begin
          buf_wr_valid[link] = 1'b1;
          buf_wr_row[link]   = stream_wr_row[stream];
          buf_wr_data[link]  = stream_wr_data[stream];
        end
      end
    end
  end

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    lfa_ltx_link #(
        .LINK(link)
    ) u_link (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .enable_i        (cfg_i.enable),
        .peer_mask_i     (cfg_i.peer_mask),
        .link_up_i       (link_up_i[link]),
        .tx_valid_o      (tx_valid_o[link]),
        .tx_ready_i      (tx_ready_i[link]),
        .tx_data_o       (tx_data_o[link]),
        .link_msg_valid_i(link_msg_valid_i[link]),
        .link_msg_i      (link_msg_i[link]),
        .rx_limit_i      (rx_limit_i[link]),
        .link_clear_o    (link_clear_o[link]),
        .link_ready_o    (link_ready_o[link]),
        .sync_tick_i     (sync_tick),
        .init_tick_i     (init_tick),
        .park_req_i      (park_req_i[link]),
        .parked_o        (link_parked[link]),
        .park_done_o     (evt_o.park_done[link]),
        .unpark_done_o   (evt_o.unpark_done[link]),
        .park_retry_o    (evt_o.park_retry[link]),
        .cell_out_o      (evt_o.cell_out[link]),
        .pkt_out_o       (evt_o.pkt_out[link]),
        .cell_cls_o      (evt_o.cell_cls[link]),
        .restart_drop_o  (evt_o.restart_drop[link]),
        .commit_i        (commit[link]),
        .commit_entry_i  (commit_entry),
        .commit_off_i    (commit_off),
        .usable_o        (usable[link]),
        .backlog_o       (backlog[link]),
        .queue_room_o    (queue_room[link]),
        .rows_free_o     (rows_free[link]),
        .tail_row_o      (tail_row[link]),
        .room_o          (room[link]),
        .any_credit_o    (any_credit[link]),
        .wr_valid_i      (buf_wr_valid[link]),
        .wr_row_i        (buf_wr_row[link]),
        .wr_data_i       (buf_wr_data[link])
    );
  end


  // Assertions
  `LFA_ASSERT(a_sync_tick_due, sync_count_q < timer_t'(cfg_i.link_sync_period) || sync_tick, clk_i,
              rst_ni)
  `LFA_ASSERT(a_init_tick_due, init_count_q < timer_t'(cfg_i.link_init_timeout) || init_tick,
              clk_i, rst_ni)
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link_check
    logic [RD_STREAMS-1:0] writers;
    for (genvar stream = 0; stream < RD_STREAMS; stream++) begin : g_writer
      assign writers[stream] = stream_wr_valid[stream] &&
          stream_wr_link[stream] == LINK_IDX_W'(link);
    end
    `LFA_ASSERT(a_one_writer, $onehot0(writers), clk_i, rst_ni)
  end
  `LFA_ASSERT(a_commit_onehot, $onehot0(commit), clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(a_ready_known, {cell_ready_o, c3_ready_o, vs_ready_o, grant_ready_o}, clk_i,
                    rst_ni)
  `LFA_ASSERT(a_disabled_quiet,
              cfg_i.enable || !(cell_ready_o || c3_ready_o || vs_ready_o || grant_ready_o), clk_i,
              rst_ni)

endmodule
