// We keep one packet context per class (tid), so classes can interleave at any
// beat. Each beat is checked, written into its slot the next cycle, and a
// finished cell goes through a small FIFO to the VOQ enqueue. A full cell that
// did not end its packet is held until the next beat of its class, so that a
// malformed beat, or a class out of slots, can still close the packet on it
// with abort set. Admission uses only flags that lfa_ibuf registers.

`include "lfa_assert.svh"

// Assertions sample rst_ni as a disable condition while the flops reset on it
/* verilator lint_off SYNCASYNCNET */

module lfa_seg
  import lfa_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  cfg_t                         cfg_i,
    // host ingress
    input  logic                         s_axis_tvalid_i,
    output logic                         s_axis_tready_o,
    input  logic       [     HOST_W-1:0] s_axis_tdata_i,
    input  logic       [     KEEP_W-1:0] s_axis_tkeep_i,
    input  logic                         s_axis_tlast_i,
    input  class_t                       s_axis_tid_i,
    input  node_t                        s_axis_tdest_i,
    input  class_t                       s_axis_tuser_i,
    // free slots
    input  logic                         free_valid_i,
    input  islot_t                       free_slot_i,
    output logic                         free_take_o,
    output class_t                       free_class_o,
    // admission flags
    input  logic       [NUM_CLASSES-1:0] reserve_room_i,
    input  logic                         shared_room_i,
    input  logic       [NUM_CLASSES-1:0] class_over_i,
    input  logic       [NUM_CLASSES-1:0] class_full_i,
    input  logic       [    NUM_VOQ-1:0] voq_over_i,
    // cell memory write
    output logic                         wr_valid_o,
    output islot_t                       wr_slot_o,
    output logic       [ BEAT_IDX_W-1:0] wr_beat_o,
    output logic       [     HOST_W-1:0] wr_data_o,
    // enqueue
    output logic                         enq_valid_o,
    output voq_t                         enq_voq_o,
    output cell_desc_t                   enq_desc_o,
    output seg_evt_t                     evt_o
);

  localparam int unsigned BYTE_IDX_W = $clog2(BEAT_BYTES);
  localparam int unsigned PKT_BEATS_MAX = MAX_PKT_BYTES / BEAT_BYTES;
  localparam int unsigned PKT_BEAT_W = $clog2(PKT_BEATS_MAX) + 1;
  localparam int unsigned ENQ_DEPTH = 8;
  localparam int unsigned ENQ_PTR_W = $clog2(ENQ_DEPTH);

  typedef logic [BEAT_IDX_W-1:0] beat_idx_t;
  typedef logic [PKT_BEAT_W-1:0] pkt_beats_t;
  typedef logic [ENQ_PTR_W-1:0] enq_ptr_t;

  // Class contexts
  logic       [NUM_CLASSES-1:0] open_q;
  logic       [NUM_CLASSES-1:0] discard_q;
  logic       [NUM_CLASSES-1:0] held_q;
  logic       [NUM_CLASSES-1:0] first_cell_q;
  node_t      [NUM_CLASSES-1:0] dst_q;
  islot_t     [NUM_CLASSES-1:0] slot_q;
  beat_idx_t  [NUM_CLASSES-1:0] beat_q;
  pkt_beats_t [NUM_CLASSES-1:0] pkt_beats_q;

  // Beat being accepted
  logic                         fire;
  class_t                       cls;
  logic                         ctx_open;
  logic                         ctx_discard;
  logic                         ctx_held;
  logic                         ctx_first_cell;
  node_t                        ctx_dst;
  islot_t                       ctx_slot;
  beat_idx_t                    ctx_beat;
  pkt_beats_t                   ctx_pkt_beats;
  logic       [ BYTE_IDX_W-1:0] keep_bytes_m1;
  logic                         keep_contiguous;
  logic                         bad_keep;
  logic                         short_beat;
  logic                         field_change;
  logic                         too_long;
  logic                         bad_dest;
  logic                         malformed;
  logic                         admit_ok;
  logic                         more_ok;

  // Decisions
  logic                         take;
  logic                         write;
  islot_t                       write_slot;
  beat_idx_t                    write_beat;
  logic                         close_valid;
  cell_desc_t                   close_desc;
  logic                         done_valid;
  cell_desc_t                   done_desc;
  logic                         open_d;
  logic                         discard_d;
  logic                         held_d;
  logic                         first_cell_d;
  islot_t                       slot_d;
  beat_idx_t                    beat_d;
  seg_evt_t                     evt_d;
  seg_evt_t                     evt_q;

  // Enqueue stage and FIFO
  logic                         close_valid_q;
  voq_t                         close_voq_q;
  cell_desc_t                   close_desc_q;
  logic                         done_valid_q;
  voq_t                         done_voq_q;
  cell_desc_t                   done_desc_q;
  voq_t       [  ENQ_DEPTH-1:0] fifo_voq_q;
  cell_desc_t [  ENQ_DEPTH-1:0] fifo_desc_q;
  enq_ptr_t                     fifo_rd_q;
  enq_ptr_t                     fifo_wr_q;
  logic       [    ENQ_PTR_W:0] fifo_count_q;
  logic       [    ENQ_PTR_W:0] fifo_count_d;
  logic                         fifo_pop;
  logic       [            1:0] fifo_push_count;

  // Only the enable and the peer mask are used here
  logic                         unused_cfg;
  assign unused_cfg = ^cfg_i;

  // Acceptance
  assign s_axis_tready_o = rst_ni && cfg_i.enable && free_valid_i;
  assign fire = s_axis_tvalid_i && s_axis_tready_o;
  assign cls = s_axis_tid_i;

  assign ctx_open = open_q[cls];
  assign ctx_discard = discard_q[cls];
  assign ctx_held = held_q[cls];
  assign ctx_first_cell = first_cell_q[cls];
  assign ctx_dst = dst_q[cls];
  assign ctx_slot = slot_q[cls];
  assign ctx_beat = beat_q[cls];
  assign ctx_pkt_beats = pkt_beats_q[cls];

  // Beat checks
  always_comb begin
    keep_bytes_m1 = '0;
    for (int byte_idx = 0; byte_idx < KEEP_W; byte_idx++) begin
      if (s_axis_tkeep_i[byte_idx]) begin
        keep_bytes_m1 = BYTE_IDX_W'(byte_idx);
      end
    end
  end

  assign keep_contiguous = s_axis_tkeep_i[0] && ((s_axis_tkeep_i & (s_axis_tkeep_i + 1'b1)) == '0);

  // Causes in priority order, so that a beat is counted once
  always_comb begin
    field_change = (s_axis_tuser_i != s_axis_tid_i) || (ctx_open && (s_axis_tdest_i != ctx_dst));
    bad_keep = !field_change && !keep_contiguous;
    short_beat = !field_change && keep_contiguous && !(&s_axis_tkeep_i) && !s_axis_tlast_i;
    too_long = !field_change && !bad_keep && !short_beat && ctx_open &&
        (ctx_pkt_beats == pkt_beats_t'(PKT_BEATS_MAX));
    bad_dest = !field_change && !bad_keep && !short_beat && !too_long && !ctx_open &&
        !cfg_i.peer_mask[s_axis_tdest_i];
    malformed = field_change || bad_keep || short_beat || too_long || bad_dest;
  end

  // A packet in its class reserve skips both dynamic limits
  assign admit_ok = reserve_room_i[cls] ||
      (shared_room_i && !class_over_i[cls] && !voq_over_i[voq_of(
      s_axis_tdest_i, cls
  )]);
  assign more_ok = reserve_room_i[cls] || (shared_room_i && !class_full_i[cls]);

  // Context step
  always_comb begin
    take = 1'b0;
    write = 1'b0;
    write_slot = ctx_slot;
    write_beat = ctx_beat;
    close_valid = 1'b0;
    close_desc = '0;
    done_valid = 1'b0;
    done_desc = '0;
    open_d = ctx_open;
    discard_d = ctx_discard;
    held_d = ctx_held;
    first_cell_d = ctx_first_cell;
    slot_d = ctx_slot;
    beat_d = ctx_beat;
    evt_d = '0;
    evt_d.cell_in[voq_class(enq_voq_o)] = enq_valid_o;

    if (fire) begin
      if (ctx_discard) begin
        discard_d = !s_axis_tlast_i;

      end else if (!ctx_open) begin
        // first beat of a packet
        if (malformed || !admit_ok) begin
          discard_d = !s_axis_tlast_i;
          evt_d.admit_drop = !malformed;
        end else begin
          take = 1'b1;
          write = 1'b1;
          write_slot = free_slot_i;
          write_beat = '0;
          evt_d.pkt_in[cls] = 1'b1;
          slot_d = free_slot_i;
          first_cell_d = 1'b1;
          if (s_axis_tlast_i) begin
            done_valid = 1'b1;
            done_desc = '{
                slot: free_slot_i,
                len_m1: {beat_idx_t'(0), keep_bytes_m1},
                first: 1'b1,
                last: 1'b1,
                aborted: 1'b0
            };
          end else begin
            open_d = 1'b1;
            beat_d = beat_idx_t'(1);
          end
        end

      end else if (malformed) begin
        // the open cell always holds at least one full beat
        close_valid = 1'b1;
        close_desc = '{
            slot: ctx_slot,
            len_m1: ctx_held ? '1 : {ctx_beat - 1'b1, {BYTE_IDX_W{1'b1}}},
            first: ctx_first_cell,
            last: 1'b1,
            aborted: 1'b1
        };
        open_d = 1'b0;
        held_d = 1'b0;
        discard_d = !s_axis_tlast_i;

      end else if (ctx_held) begin
        close_valid = 1'b1;
        close_desc = '{
            slot: ctx_slot,
            len_m1: '1,
            first: ctx_first_cell,
            last: !more_ok,
            aborted: !more_ok
        };
        held_d = 1'b0;
        if (!more_ok) begin
          evt_d.ceiling_abort = 1'b1;
          open_d = 1'b0;
          discard_d = !s_axis_tlast_i;
        end else begin
          take = 1'b1;
          write = 1'b1;
          write_slot = free_slot_i;
          write_beat = '0;
          slot_d = free_slot_i;
          first_cell_d = 1'b0;
          beat_d = beat_idx_t'(1);
          if (s_axis_tlast_i) begin
            done_valid = 1'b1;
            done_desc = '{
                slot: free_slot_i,
                len_m1: {beat_idx_t'(0), keep_bytes_m1},
                first: 1'b0,
                last: 1'b1,
                aborted: 1'b0
            };
            open_d = 1'b0;
          end
        end

      end else begin
        // beat inside an open cell
        write  = 1'b1;
        beat_d = ctx_beat + 1'b1;
        if (s_axis_tlast_i) begin
          done_valid = 1'b1;
          done_desc = '{
              slot: ctx_slot,
              len_m1: {ctx_beat, keep_bytes_m1},
              first: ctx_first_cell,
              last: 1'b1,
              aborted: 1'b0
          };
          open_d = 1'b0;
        end else if (ctx_beat == beat_idx_t'(BEATS_PER_CELL - 1)) begin
          held_d = 1'b1;
        end
      end

      // malformed causes count on every beat that is not being discarded
      if (!ctx_discard) begin
        evt_d.field_change = field_change;
        evt_d.bad_keep = bad_keep;
        evt_d.short_beat = short_beat;
        evt_d.too_long = too_long;
        evt_d.bad_dest = bad_dest;
      end
    end
  end

  // Context registers, clocked only on a beat
  logic ctx_clk;

  lfa_clk_gate u_ctx_gate (
      .clk_i    (clk_i),
      .en_i     (fire || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (ctx_clk)
  );

  always_ff @(posedge ctx_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      discard_q <= '0;
      held_q <= '0;
      first_cell_q <= '0;
      dst_q <= '0;
      slot_q <= '0;
      beat_q <= '0;
      pkt_beats_q <= '0;
    end else if (fire) begin
      open_q[cls] <= open_d;
      discard_q[cls] <= discard_d;
      held_q[cls] <= held_d;
      first_cell_q[cls] <= first_cell_d;
      slot_q[cls] <= slot_d;
      beat_q[cls] <= beat_d;
      if (!ctx_open) begin
        dst_q[cls] <= s_axis_tdest_i;
        pkt_beats_q[cls] <= pkt_beats_t'(write);
      end else if (write) begin
        pkt_beats_q[cls] <= ctx_pkt_beats + 1'b1;
      end
    end
  end

  // Cell memory write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_o <= 1'b0;
      wr_slot_o  <= '0;
      wr_beat_o  <= '0;
    end else begin
      wr_valid_o <= write;
      if (write) begin
        wr_slot_o <= write_slot;
        wr_beat_o <= write_beat;
      end
    end
  end

  // Data is not reset because it is only used under wr_valid_o
  logic [HOST_W-1:0] wr_data_d;
  logic data_en;
  logic data_clk;

  assign wr_data_d = write ? s_axis_tdata_i : wr_data_o;
  assign data_en   = write || !rst_ni;

  lfa_clk_gate u_data_gate (
      .clk_i    (clk_i),
      .en_i     (data_en),
      .test_en_i(1'b0),
      .gclk_o   (data_clk)
  );

  always_ff @(posedge data_clk) begin
    wr_data_o <= wr_data_d;
  end

  assign free_take_o  = take;
  assign free_class_o = cls;

  // Enqueue stage, one cycle behind the write
  logic stage_clk;

  lfa_clk_gate u_stage_gate (
      .clk_i    (clk_i),
      .en_i     (close_valid || done_valid || close_valid_q || done_valid_q || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (stage_clk)
  );

  always_ff @(posedge stage_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      close_valid_q <= 1'b0;
      close_voq_q <= '0;
      close_desc_q <= '0;
      done_valid_q <= 1'b0;
      done_voq_q <= '0;
      done_desc_q <= '0;
    end else begin
      close_valid_q <= close_valid;
      done_valid_q  <= done_valid;
      if (close_valid) begin
        close_voq_q  <= voq_of(ctx_dst, cls);
        close_desc_q <= close_desc;
      end
      if (done_valid) begin
        done_voq_q  <= voq_of(s_axis_tdest_i, cls);
        done_desc_q <= done_desc;
      end
    end
  end

  // Enqueue FIFO: a held cell and a one-beat cell can finish on the same beat
  assign fifo_pop = fifo_count_q != '0;
  assign fifo_push_count = 2'(close_valid_q) + 2'(done_valid_q);
  assign fifo_count_d = fifo_count_q + (ENQ_PTR_W + 1)'(fifo_push_count) -
      (ENQ_PTR_W + 1)'(fifo_pop);

  logic fifo_clk;

  lfa_clk_gate u_fifo_gate (
      .clk_i    (clk_i),
      .en_i     (close_valid_q || done_valid_q || fifo_pop || !rst_ni),
      .test_en_i(1'b0),
      .gclk_o   (fifo_clk)
  );

  always_ff @(posedge fifo_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_voq_q <= '0;
      fifo_desc_q <= '0;
      fifo_rd_q <= '0;
      fifo_wr_q <= '0;
      fifo_count_q <= '0;
    end else begin
      if (close_valid_q) begin
        fifo_voq_q[fifo_wr_q]  <= close_voq_q;
        fifo_desc_q[fifo_wr_q] <= close_desc_q;
      end
      if (done_valid_q) begin
        fifo_voq_q[fifo_wr_q+enq_ptr_t'(close_valid_q)]  <= done_voq_q;
        fifo_desc_q[fifo_wr_q+enq_ptr_t'(close_valid_q)] <= done_desc_q;
      end
      fifo_wr_q <= fifo_wr_q + enq_ptr_t'(fifo_push_count);
      fifo_rd_q <= fifo_rd_q + enq_ptr_t'(fifo_pop);
      fifo_count_q <= fifo_count_d;
    end
  end

  assign enq_valid_o = fifo_pop;
  assign enq_voq_o   = fifo_voq_q[fifo_rd_q];
  assign enq_desc_o  = fifo_desc_q[fifo_rd_q];

  // Events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_d;
    end
  end

  assign evt_o = evt_q;

  // Assertions
  `LFA_ASSERT_HANDSHAKE(axis_in, s_axis_tvalid_i, s_axis_tready_o, {
                        s_axis_tdata_i, s_axis_tkeep_i, s_axis_tlast_i, s_axis_tid_i,
                        s_axis_tdest_i, s_axis_tuser_i}, clk_i, rst_ni)
  `LFA_ASSERT(take_offered, free_take_o |-> free_valid_i, clk_i, rst_ni)
  `LFA_ASSERT(ready_needs_enable, s_axis_tready_o |-> cfg_i.enable, clk_i, rst_ni)
  `LFA_ASSERT(
      a_class3_reserve,
      fire && !ctx_open && !ctx_discard && !malformed && (cls == class_t'(NUM_CLASSES - 1)) && reserve_room_i[cls] |-> take,
      clk_i, rst_ni)
  `LFA_ASSERT(a_take_allowed, take |-> reserve_room_i[cls] || shared_room_i, clk_i, rst_ni)
  `LFA_ASSERT(fifo_no_overflow, fifo_count_d <= (ENQ_PTR_W + 1)'(ENQ_DEPTH), clk_i, rst_ni)
  `LFA_ASSERT(abort_is_last, enq_valid_o && enq_desc_o.aborted |-> enq_desc_o.last, clk_i, rst_ni)
  `LFA_ASSERT(context_exclusive, (open_q & discard_q) == '0, clk_i, rst_ni)
  `LFA_ASSERT(held_only_open, (held_q & ~open_q) == '0, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(wr_valid_known, wr_valid_o, clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(enq_valid_known, enq_valid_o, clk_i, rst_ni)
  `LFA_ASSERT(enq_known, enq_valid_o |-> !$isunknown({enq_voq_o, enq_desc_o}), clk_i, rst_ni)
  `LFA_ASSERT_KNOWN(take_known, free_take_o, clk_i, rst_ni)
  `LFA_COVER(held_and_done, close_valid && done_valid, clk_i, rst_ni)
  `LFA_COVER(ceiling_abort, evt_q.ceiling_abort, clk_i, rst_ni)
  `LFA_COVER(admit_drop, evt_q.admit_drop, clk_i, rst_ni)
  `LFA_COVER(
      c_voq_refused,
      fire && !ctx_open && !ctx_discard && !malformed && !reserve_room_i[cls] && shared_room_i && !class_over_i[cls] && !admit_ok,
      clk_i, rst_ni)
  `LFA_COVER(fifo_three, fifo_count_q >= 3, clk_i, rst_ni)

  `LFA_ASSERT(a_data_gate, !data_en |-> wr_data_d == wr_data_o, clk_i, rst_ni)

endmodule
