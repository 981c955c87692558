// Unit testbench for lfa_ibuf

`timescale 1ns / 1ps

module tb_lfa_ibuf;
  import lfa_pkg::*;

  localparam int BEATS = BEATS_PER_CELL;
  localparam int BANK_SLOTS = 256;
  localparam int DEQ_LAT = IBUF_DEQ_LAT;
  localparam int RD_LAT = 2;
  localparam int OFFER_LIMIT = 2;
  localparam int STARVE_LIMIT = 64;

  typedef logic [HOST_W-1:0] beat_t;
  typedef enum {
    SLOT_FREE,
    SLOT_TAKEN,
    SLOT_QUEUED,
    SLOT_OUT
  } slot_state_e;

  typedef struct {
    islot_t     slot;
    voq_t       voq;
    cell_desc_t desc;
    int         beats;
  } cell_t;

  typedef struct {
    longint due;
    voq_t   voq;
    cell_t  item;
  } deq_expect_t;

  typedef struct {
    longint due;
    beat_t  data;
  } rd_expect_t;

  // One cycle of stimulus
  typedef struct {
    bit         take;
    class_t     take_cls;
    bit         wr;
    islot_t     wr_slot;
    int         wr_beat;
    beat_t      wr_data;
    bit         enq;
    voq_t       enq_voq;
    cell_desc_t enq_desc;
    bit         deq;
    voq_t       deq_voq;
    bit         rel;
    islot_t     rel_slot;
    class_t     rel_cls;
    bit         flush;
    voq_t       flush_voq;
    bit         rd[RD_STREAMS];
    islot_t     rd_slot[RD_STREAMS];
    int         rd_beat[RD_STREAMS];
    bit         rd_last[RD_STREAMS];
    class_t     rd_cls[RD_STREAMS];
  } op_t;

  // Outcome of one cycle
  typedef struct {
    islot_t took;
    bit     granted[RD_STREAMS];
    bit     flushed;
  } res_t;

  logic clk;
  logic rst_n;
  longint cyc;
  int seed;
  int errors;

  // DUT ports
  logic free_valid;
  islot_t free_slot;
  logic free_take;
  class_t free_class;
  logic [NUM_CLASSES-1:0][IBUF_CNT_W-1:0] class_occ;
  logic [NUM_CLASSES-1:0][IBUF_CNT_W-1:0] reserve;
  logic [NUM_CLASSES-1:0][SHIFT_W-1:0] class_shift;
  logic [NUM_CLASSES-1:0][SHIFT_W-1:0] voq_shift;
  logic [NUM_CLASSES-1:0] reserve_room;
  logic shared_room;
  logic [NUM_CLASSES-1:0] class_over;
  logic [NUM_CLASSES-1:0] class_full;
  logic [NUM_VOQ-1:0] voq_over;
  logic wr_valid;
  islot_t wr_slot;
  logic [BEAT_IDX_W-1:0] wr_beat;
  beat_t wr_data;
  logic enq_valid;
  voq_t enq_voq;
  cell_desc_t enq_desc;
  logic [NUM_VOQ-1:0] nonempty;
  logic deq_req_valid;
  voq_t deq_req_voq;
  logic deq_rsp_valid;
  voq_t deq_rsp_voq;
  cell_desc_t deq_rsp_desc;
  logic rel_valid;
  islot_t rel_slot;
  class_t rel_class;
  logic flush_valid;
  voq_t flush_voq;
  logic flush_ready;
  logic [RD_STREAMS-1:0] rd_valid;
  logic [RD_STREAMS-1:0] rd_ready;
  islot_t [RD_STREAMS-1:0] rd_slot;
  logic [RD_STREAMS-1:0][BEAT_IDX_W-1:0] rd_beat;
  logic [RD_STREAMS-1:0] rd_last;
  class_t [RD_STREAMS-1:0] rd_class;
  logic [RD_STREAMS-1:0] rd_data_valid;
  logic [RD_STREAMS-1:0][HOST_W-1:0] rd_data;

  lfa_ibuf u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .free_valid_o   (free_valid),
      .free_slot_o    (free_slot),
      .free_take_i    (free_take),
      .free_class_i   (free_class),
      .reserve_i      (reserve),
      .class_shift_i  (class_shift),
      .voq_shift_i    (voq_shift),
      .reserve_room_o (reserve_room),
      .shared_room_o  (shared_room),
      .class_over_o   (class_over),
      .class_full_o   (class_full),
      .voq_over_o     (voq_over),
      .wr_valid_i     (wr_valid),
      .wr_slot_i      (wr_slot),
      .wr_beat_i      (wr_beat),
      .wr_data_i      (wr_data),
      .enq_valid_i    (enq_valid),
      .enq_voq_i      (enq_voq),
      .enq_desc_i     (enq_desc),
      .nonempty_o     (nonempty),
      .deq_valid_i    (deq_req_valid),
      .deq_voq_i      (deq_req_voq),
      .deq_valid_o    (deq_rsp_valid),
      .deq_voq_o      (deq_rsp_voq),
      .deq_desc_o     (deq_rsp_desc),
      .rel_valid_i    (rel_valid),
      .rel_slot_i     (rel_slot),
      .rel_class_i    (rel_class),
      .flush_valid_i  (flush_valid),
      .flush_voq_i    (flush_voq),
      .flush_ready_o  (flush_ready),
      .flush_done_o   (),
      .flush_count_o  (),
      .rd_valid_i     (rd_valid),
      .rd_ready_o     (rd_ready),
      .rd_slot_i      (rd_slot),
      .rd_beat_i      (rd_beat),
      .rd_last_i      (rd_last),
      .rd_class_i     (rd_class),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_o      (rd_data)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // The class occupancy is no port of its own any more
  assign class_occ = u_dut.occ_q;

  // ---------------------------------------------------------------------------
  // Reference model of the queues, from the unit interfaces
  // ---------------------------------------------------------------------------

  cell_t queue[NUM_VOQ][$];
  slot_state_e slot_state[IBUF_SLOTS];
  beat_t mem[IBUF_SLOTS][BEATS];
  int held[NUM_CLASSES];
  deq_expect_t deq_expect[$];
  rd_expect_t rd_expect[RD_STREAMS][$];
  int wait_cycles[RD_STREAMS];
  // Beats written and class of each slot, for the reader and the release port
  int out_beats[IBUF_SLOTS];
  class_t out_class[IBUF_SLOTS];
  longint last_free_cycle;

  // Counters for the summary
  int n_enq;
  int n_deq;
  int n_flush;
  int n_flushed_cells;
  int n_reads;
  int n_rel;
  int n_same_cycle;
  int n_back_to_back;
  int n_write_clash;
  int n_stream_clash;

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR %s", cyc, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic int bank_of(islot_t slot);
    return int'(slot) / BANK_SLOTS;
  endfunction

  function automatic int col_of(islot_t slot, int beat);
    return (beat + int'(slot)) % BEATS;
  endfunction

  function automatic void model_reset();
    for (int v = 0; v < NUM_VOQ; v++) queue[v].delete();
    for (int s = 0; s < IBUF_SLOTS; s++) slot_state[s] = SLOT_FREE;
    for (int c = 0; c < NUM_CLASSES; c++) held[c] = 0;
    deq_expect.delete();
    for (int s = 0; s < RD_STREAMS; s++) begin
      rd_expect[s].delete();
      wait_cycles[s] = 0;
    end
  endfunction

  function automatic int queued_total();
    int total = 0;
    for (int v = 0; v < NUM_VOQ; v++) total += queue[v].size();
    return total;
  endfunction

  function automatic void free_slot_in_model(islot_t slot, class_t cls, string why);
    if (slot_state[slot] == SLOT_FREE) fail($sformatf("%s frees slot %0d twice", why, slot));
    slot_state[slot] = SLOT_FREE;
    held[cls]--;
    last_free_cycle = cyc;
  endfunction

  // ---------------------------------------------------------------------------
  // Admission reference, from the Admission rules of the interface specification.
  // It follows the occupancy of the queue model, so it is exact only while no
  // flushed slot is on its way back (adm_check is then off).
  // ---------------------------------------------------------------------------

  localparam int HIST = 8;
  localparam int HEADROOM = IBUF_SLOTS / 16;
  localparam int COUNT_MAX = (1 << IBUF_CNT_W) - 1;

  int adm_occ[HIST][NUM_CLASSES];
  int adm_res[HIST][NUM_CLASSES];
  int adm_fval[HIST];
  bit adm_shared_take[HIST];
  int climb_model[NUM_CLASSES];
  int res_now[NUM_CLASSES];
  bit exp_shared_room;
  bit adm_check;
  longint adm_valid_from;
  int adm_checked;
  int adm_climbs;

  function automatic int scale_ref(int k, int x);
    longint wide = longint'(x) * (longint'(1) << k) / 16;
    return (wide > COUNT_MAX) ? COUNT_MAX : int'(wide);
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic void adm_reset();
    for (int c = 0; c < NUM_CLASSES; c++) climb_model[c] = COUNT_MAX;
    for (int h = 0; h < HIST; h++) begin
      adm_shared_take[h] = 0;
      adm_fval[h] = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        adm_occ[h][c] = 0;
        adm_res[h][c] = 0;
      end
    end
    adm_valid_from = cyc + 4;
  endfunction

  // F of cycle t, from the values of cycle t-2
  function automatic int adm_f(longint t);
    int held_sum = 0;
    int idx = int'((t - 2) % HIST);
    for (int c = 0; c < NUM_CLASSES; c++) held_sum += max2(adm_occ[idx][c], adm_res[idx][c]);
    return max2(0, IBUF_SLOTS - held_sum);
  endfunction

  // Snapshot of this cycle and comparison of the flags, with the stimulus applied
  function automatic void adm_begin();
    int idx = int'(cyc % HIST);
    int idx2 = int'((cyc + HIST - 2) % HIST);
    int f;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      res_now[c] = (int'(reserve[c]) < climb_model[c]) ? int'(reserve[c]) : climb_model[c];
      adm_occ[idx][c] = held[c];
      adm_res[idx][c] = res_now[c];
    end
    f = adm_f(cyc);
    adm_fval[idx] = f;
    exp_shared_room = f > int'(adm_shared_take[(cyc+HIST-1)%HIST]) +
        int'(adm_shared_take[(cyc+HIST-2)%HIST]);
    if (!adm_check || cyc < adm_valid_from) return;
    adm_checked++;
    if (shared_room !== exp_shared_room) begin
      fail($sformatf(
           "shared_room %0b, expected %0b (F %0d, takes %0b %0b), occ of t-2 %p, reserves of t-2 %p",
           shared_room,
           exp_shared_room,
           f,
           adm_shared_take[(cyc+HIST-1)%HIST],
           adm_shared_take[(cyc+HIST-2)%HIST],
           adm_occ[idx2],
           adm_res[idx2]
           ));
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int use2 = max2(0, adm_occ[idx2][c] - adm_res[idx2][c]);
      int limit = scale_ref(int'(class_shift[c]), f);
      if (reserve_room[c] !== (held[c] < res_now[c])) begin
        fail($sformatf(
             "reserve_room[%0d] %0b with %0d held and reserve %0d in force",
             c,
             reserve_room[c],
             held[c],
             res_now[c]
             ));
      end
      if (class_over[c] !== (use2 >= limit)) begin
        fail($sformatf(
             "class_over[%0d] %0b, use %0d against limit %0d", c, class_over[c], use2, limit));
      end
      if (class_full[c] !== (use2 >= limit + HEADROOM)) begin
        fail($sformatf(
             "class_full[%0d] %0b, use %0d against limit %0d",
             c,
             class_full[c],
             use2,
             limit + HEADROOM
             ));
      end
    end
  endfunction

  // Shared take and reserve climb of this cycle
  function automatic void adm_end(bit take, class_t cls);
    int idx = int'(cyc % HIST);
    bit shared = take && adm_occ[idx][cls] >= adm_res[idx][cls];
    bit climb = 0;
    int climber = -1;
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      if (int'(reserve[c]) > climb_model[c]) climber = c;
    end
    climb = exp_shared_room && !shared && climber >= 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      climb_model[c] = (climb && c == climber) ? climb_model[c] + 1 : res_now[c];
    end
    adm_climbs += climb;
    adm_shared_take[idx] = shared || climb;
  endfunction

  // ---------------------------------------------------------------------------
  // Registered outputs, checked at the start of each cycle
  // ---------------------------------------------------------------------------

  task automatic check_outputs();
    for (int v = 0; v < NUM_VOQ; v++) begin
      if (nonempty[v] !== (queue[v].size() != 0)) begin
        fail($sformatf("nonempty[%0d] = %0b, model holds %0d cells", v, nonempty[v], queue[v].size()
             ));
      end
    end

    if (deq_expect.size() != 0 && deq_expect[0].due < cyc) begin
      fail($sformatf("dequeue answer due at %0d missing", deq_expect[0].due));
      void'(deq_expect.pop_front());
    end
    if (deq_rsp_valid === 1'b1) begin
      if (deq_expect.size() == 0 || deq_expect[0].due != cyc) begin
        fail("unexpected dequeue answer");
      end else begin
        deq_expect_t exp = deq_expect.pop_front();
        if (deq_rsp_voq !== exp.voq || deq_rsp_desc !== exp.item.desc) begin
          fail($sformatf(
               "dequeue of VOQ %0d: got voq %0d slot %0d desc %h, expected slot %0d desc %h",
               exp.voq,
               deq_rsp_voq,
               deq_rsp_desc.slot,
               deq_rsp_desc,
               exp.item.slot,
               exp.item.desc
               ));
        end
      end
    end else if (deq_rsp_valid !== 1'b0) begin
      fail("deq_valid unknown");
    end

    for (int s = 0; s < RD_STREAMS; s++) begin
      if (rd_expect[s].size() != 0 && rd_expect[s][0].due < cyc) begin
        fail($sformatf("stream %0d read data due at %0d missing", s, rd_expect[s][0].due));
        void'(rd_expect[s].pop_front());
      end
      if (rd_data_valid[s] === 1'b1) begin
        if (rd_expect[s].size() == 0 || rd_expect[s][0].due != cyc) begin
          fail($sformatf("stream %0d: unexpected read data", s));
        end else begin
          rd_expect_t exp = rd_expect[s].pop_front();
          if (rd_data[s] !== exp.data) begin
            fail($sformatf("stream %0d read data %h, expected %h", s, rd_data[s], exp.data));
          end
        end
      end
    end

    // A take shows the cycle after it, a free may show later
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if ($isunknown(class_occ[c]) || int'(class_occ[c]) < held[c]) begin
        fail($sformatf("class_occ[%0d] = %0d below %0d held", c, class_occ[c], held[c]));
      end
    end

    if (free_valid === 1'b1 && slot_state[free_slot] != SLOT_FREE) begin
      fail($sformatf(
           "slot %0d offered while in use (state %s)", free_slot, slot_state[free_slot].name()));
    end
  endtask

  // ---------------------------------------------------------------------------
  // One cycle: drive, sample the combinational readies, update the model
  // ---------------------------------------------------------------------------

  // The Verilator model gets a copy of a task at every call, so the cycle work runs in a
  // process of its own and its checks are compiled once, not at each of the many calls.
  bit   begin_request = 1'b0;
  bit   finish_request = 1'b0;
  op_t  step_op;
  res_t step_res;

  // Stimulus is built after begin_cycle, from the outputs of this cycle
  task automatic begin_cycle();
    begin_request = 1'b1;
    wait (!begin_request);
  endtask

  task automatic cycle(input op_t op, output res_t res);
    begin_cycle();
    finish_cycle(op, res);
  endtask

  task automatic finish_cycle(input op_t op, output res_t res);
    step_op = op;
    finish_request = 1'b1;
    wait (!finish_request);
    res = step_res;
  endtask

  initial begin
    forever begin
      wait (begin_request || finish_request);
      if (begin_request) begin
        @(negedge clk);
        cyc++;
        check_outputs();
        begin_request = 1'b0;
      end else begin
        step(step_op, step_res);
        finish_request = 1'b0;
      end
    end
  end

  task automatic step(input op_t op, output res_t res);
    bit hits_write[RD_STREAMS];
    bit clash;

    res = '{default: '0};
    if (op.take && free_valid !== 1'b1) begin
      fail("take without an offered slot");
      op.take = 0;
    end
    res.took = free_slot;

    free_take = op.take;
    free_class = op.take_cls;
    wr_valid = op.wr;
    wr_slot = op.wr_slot;
    wr_beat = BEAT_IDX_W'(op.wr_beat);
    wr_data = op.wr_data;
    enq_valid = op.enq;
    enq_voq = op.enq_voq;
    enq_desc = op.enq_desc;
    deq_req_valid = op.deq;
    deq_req_voq = op.deq_voq;
    rel_valid = op.rel;
    rel_slot = op.rel_slot;
    rel_class = op.rel_cls;
    flush_valid = op.flush;
    flush_voq = op.flush_voq;
    for (int s = 0; s < RD_STREAMS; s++) begin
      rd_valid[s] = op.rd[s];
      rd_slot[s]  = op.rd_slot[s];
      rd_beat[s]  = BEAT_IDX_W'(op.rd_beat[s]);
      rd_last[s]  = op.rd_last[s];
      rd_class[s] = op.rd_cls[s];
    end
    #0.2;
    adm_begin();

    // Read grants against the macro map: the seg write wins, two streams never share a macro
    for (int s = 0; s < RD_STREAMS; s++) begin
      hits_write[s] = op.rd[s] && op.wr && bank_of(op.rd_slot[s]) == bank_of(op.wr_slot) &&
          col_of(op.rd_slot[s], op.rd_beat[s]) == col_of(op.wr_slot, op.wr_beat);
      res.granted[s] = op.rd[s] && rd_ready[s] === 1'b1;
      if (!op.rd[s] && rd_ready[s] === 1'b1) fail($sformatf("stream %0d ready without valid", s));
      if (hits_write[s] && res.granted[s]) fail($sformatf("stream %0d granted over the write", s));
    end
    clash = op.rd[0] && op.rd[1] && bank_of(op.rd_slot[0]) == bank_of(op.rd_slot[1]) &&
        col_of(op.rd_slot[0], op.rd_beat[0]) == col_of(op.rd_slot[1], op.rd_beat[1]);
    if (clash && res.granted[0] && res.granted[1]) fail("both streams granted one macro");
    if (clash && !hits_write[0] && !hits_write[1] && !res.granted[0] && !res.granted[1]) begin
      fail("clashing streams both refused");
    end
    for (int s = 0; s < RD_STREAMS; s++) begin
      if (op.rd[s] && !hits_write[s] && !clash && !res.granted[s]) begin
        fail($sformatf("stream %0d refused with its macro idle", s));
      end
      wait_cycles[s] = (op.rd[s] && !res.granted[s]) ? wait_cycles[s] + 1 : 0;
      if (wait_cycles[s] > STARVE_LIMIT) fail($sformatf("stream %0d starved", s));
    end
    if (op.wr && (hits_write[0] || hits_write[1])) n_write_clash++;
    if (clash) n_stream_clash++;

    res.flushed = op.flush && flush_ready === 1'b1;
    if (op.flush && op.deq && op.flush_voq == op.deq_voq) fail("testbench: flush with dequeue");
    adm_end(op.take, op.take_cls);

    // Model, in request order: take, write, dequeue, flush, enqueue, returns
    if (op.take) begin
      slot_state[free_slot] = SLOT_TAKEN;
      held[op.take_cls]++;
    end
    if (op.wr) begin
      if (slot_state[op.wr_slot] != SLOT_TAKEN) fail("testbench: write to a slot not taken");
      mem[op.wr_slot][op.wr_beat] = op.wr_data;
    end
    if (op.deq) begin
      if (queue[op.deq_voq].size() == 0) begin
        fail($sformatf("testbench: dequeue of empty VOQ %0d", op.deq_voq));
      end else begin
        cell_t item = queue[op.deq_voq].pop_front();
        slot_state[item.slot] = SLOT_OUT;
        deq_expect.push_back('{due: cyc + DEQ_LAT, voq: op.deq_voq, item: item});
        n_deq++;
      end
    end
    if (res.flushed) begin
      n_flush++;
      while (queue[op.flush_voq].size() != 0) begin
        cell_t item = queue[op.flush_voq].pop_front();
        free_slot_in_model(item.slot, voq_class(op.flush_voq), "flush");
        n_flushed_cells++;
      end
    end
    if (op.enq) begin
      cell_t item;
      if (slot_state[op.enq_desc.slot] != SLOT_TAKEN)
        fail("testbench: enqueue of a slot not taken");
      item.slot = op.enq_desc.slot;
      item.voq = op.enq_voq;
      item.desc = op.enq_desc;
      item.beats = 0;
      slot_state[item.slot] = SLOT_QUEUED;
      queue[op.enq_voq].push_back(item);
      if (op.deq && op.deq_voq == op.enq_voq) n_same_cycle++;
      n_enq++;
    end
    if (op.rel) begin
      if (slot_state[op.rel_slot] != SLOT_OUT) fail("testbench: release of a slot not dequeued");
      free_slot_in_model(op.rel_slot, op.rel_cls, "release");
      n_rel++;
    end
    for (int s = 0; s < RD_STREAMS; s++) begin
      if (res.granted[s]) begin
        rd_expect[s].push_back('{due: cyc + RD_LAT, data: mem[op.rd_slot[s]][op.rd_beat[s]]});
        n_reads++;
        if (op.rd_last[s]) free_slot_in_model(op.rd_slot[s], op.rd_cls[s], "read");
      end
    end
  endtask

  task automatic idle_cycles(int count);
    op_t  op;
    res_t res;
    op = '{default: '0};
    repeat (count) cycle(op, res);
  endtask

  // ---------------------------------------------------------------------------
  // Random agent playing seg, icred and ltx
  // ---------------------------------------------------------------------------

  typedef struct {
    int take_pct;
    int wr_pct;
    int enq_pct;
    int deq_pct;
    int flush_pct;
    int rel_pct;
    int rd_pct;
    int max_beats;
    int voq_span;
  } knobs_t;

  knobs_t knobs;

  // Cell being written
  bit w_busy;
  cell_t w_cell;
  int w_next;
  // Written cells waiting for their enqueue
  cell_t enq_wait[$];
  longint enq_after[$];
  // Pending flush
  bit f_busy;
  voq_t f_voq;
  // Dequeued cells on their way to a stream or the release port
  cell_t out_cells[$];
  longint out_after[$];
  cell_t rel_wait[$];
  // Streams
  bit s_busy[RD_STREAMS];
  cell_t s_cell[RD_STREAMS];
  int s_beat[RD_STREAMS];
  bit s_req[RD_STREAMS];

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic void agent_reset();
    w_busy = 0;
    enq_wait.delete();
    enq_after.delete();
    f_busy = 0;
    out_cells.delete();
    out_after.delete();
    rel_wait.delete();
    for (int s = 0; s < RD_STREAMS; s++) begin
      s_busy[s] = 0;
      s_req[s]  = 0;
    end
  endfunction

  function automatic voq_t pick_voq(class_t cls);
    node_t node = node_t'($urandom % ((knobs.voq_span + NUM_CLASSES - 1) / NUM_CLASSES));
    return voq_of(node, cls);
  endfunction

  function automatic cell_desc_t random_desc(islot_t slot, int beats);
    cell_desc_t desc;
    desc.slot = slot;
    desc.len_m1 = LEN_W'(((beats - 1) * BEAT_BYTES) + ($urandom % BEAT_BYTES));
    desc.first = 1'($urandom);
    desc.aborted = chance(10);
    desc.last = desc.aborted || 1'($urandom);
    return desc;
  endfunction

  function automatic beat_t random_beat();
    beat_t data;
    for (int w = 0; w < HOST_W / 32; w++) data[w*32+:32] = $urandom;
    return data;
  endfunction

  function automatic op_t agent_op();
    op_t op = '{default: '0};
    int candidates[$];

    // seg: take, write, enqueue
    if (w_busy && chance(knobs.wr_pct)) begin
      op.wr = 1;
      op.wr_slot = w_cell.slot;
      op.wr_beat = w_next;
      op.wr_data = random_beat();
      w_next++;
      if (w_next == w_cell.beats) begin
        w_busy = 0;
        enq_wait.push_back(w_cell);
        enq_after.push_back(cyc + 1);
      end
    end
    if (!w_busy && free_valid === 1'b1 && chance(knobs.take_pct)) begin
      class_t cls = class_t'($urandom);
      op.take = 1;
      op.take_cls = cls;
      w_busy = 1;
      w_next = 0;
      w_cell.slot = free_slot;
      w_cell.voq = pick_voq(cls);
      w_cell.beats = 1 + ($urandom % knobs.max_beats);
      w_cell.desc = random_desc(free_slot, w_cell.beats);
    end
    if (enq_wait.size() != 0 && enq_after[0] <= cyc + 1 && chance(
            knobs.enq_pct
        ) && !(f_busy && f_voq == enq_wait[0].voq)) begin
      cell_t item = enq_wait.pop_front();
      void'(enq_after.pop_front());
      op.enq = 1;
      op.enq_voq = item.voq;
      op.enq_desc = item.desc;
      out_beats[item.slot] = item.beats;
    end

    // icred: flush, dequeue, release
    if (!f_busy && chance(knobs.flush_pct)) begin
      f_busy = 1;
      f_voq  = pick_voq(class_t'($urandom));
    end
    if (f_busy) begin
      op.flush = 1;
      op.flush_voq = f_voq;
    end
    if (chance(knobs.deq_pct)) begin
      for (int v = 0; v < NUM_VOQ; v++) begin
        if (queue[v].size() != 0 && !(f_busy && f_voq == voq_t'(v))) candidates.push_back(v);
      end
      if (candidates.size() != 0) begin
        op.deq = 1;
        op.deq_voq = voq_t'(candidates[$urandom%candidates.size()]);
      end
    end
    if (rel_wait.size() != 0) begin
      cell_t item = rel_wait.pop_front();
      op.rel = 1;
      op.rel_slot = item.slot;
      op.rel_cls = voq_class(item.voq);
    end

    // ltx: the streams hold a request until it is granted
    for (int s = 0; s < RD_STREAMS; s++) begin
      if (!s_busy[s] && out_cells.size() != 0 && out_after[0] <= cyc) begin
        s_cell[s] = out_cells.pop_front();
        void'(out_after.pop_front());
        s_busy[s] = 1;
        s_beat[s] = 0;
      end
      if (s_busy[s] && (s_req[s] || chance(knobs.rd_pct))) begin
        s_req[s] = 1;
        op.rd[s] = 1;
        op.rd_slot[s] = s_cell[s].slot;
        op.rd_beat[s] = s_beat[s];
        op.rd_last[s] = s_beat[s] == s_cell[s].beats - 1;
        op.rd_cls[s] = voq_class(s_cell[s].voq);
      end
    end
    return op;
  endfunction

  function automatic void agent_after(op_t op, res_t res);
    if (op.flush && res.flushed) f_busy = 0;
    if (op.deq) begin
      cell_t item = deq_expect[$].item;
      item.beats = out_beats[item.slot];
      if (chance(knobs.rel_pct)) begin
        rel_wait.push_back(item);
      end else begin
        out_cells.push_back(item);
        out_after.push_back(cyc + DEQ_LAT + 1);
      end
    end
    for (int s = 0; s < RD_STREAMS; s++) begin
      if (op.rd[s] && res.granted[s]) begin
        s_req[s] = 0;
        s_beat[s]++;
        if (op.rd_last[s]) s_busy[s] = 0;
      end
    end
  endfunction

  task automatic run_agent(int count);
    op_t  op;
    res_t res;
    repeat (count) begin
      begin_cycle();
      op = agent_op();
      finish_cycle(op, res);
      agent_after(op, res);
    end
  endtask

  function automatic bit agent_idle();
    bit idle = !w_busy && enq_wait.size() == 0 && !f_busy && out_cells.size() == 0 &&
        rel_wait.size() == 0;
    for (int s = 0; s < RD_STREAMS; s++) idle &= !s_busy[s];
    return idle;
  endfunction

  // Stop new cells, dequeue and read everything, then let the free list settle
  task automatic drain(string phase);
    int guard = 0;
    knobs.take_pct = 0;
    knobs.flush_pct = 0;
    knobs.enq_pct = 100;
    knobs.deq_pct = 100;
    knobs.rd_pct = 100;
    knobs.wr_pct = 100;
    while (!(agent_idle() && queued_total() == 0) && guard < 20000) begin
      run_agent(1);
      guard++;
    end
    if (guard >= 20000) fail($sformatf("%s: drain did not finish", phase));
    idle_cycles(IBUF_SLOTS / 2 + 64);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (int'(class_occ[c]) != held[c]) begin
        fail($sformatf(
             "%s: class_occ[%0d] = %0d after drain, expected %0d", phase, c, class_occ[c], held[c]
             ));
      end
    end
  endtask

  // Take every slot, check each is new, then hand them back through enqueue and reads
  task automatic exhaust_and_refill(string phase);
    int taken = 0;
    int low = 0;
    knobs = '{
        take_pct: 100,
        wr_pct: 100,
        enq_pct: 100,
        deq_pct: 0,
        flush_pct: 0,
        rel_pct: 30,
        rd_pct: 100,
        max_beats: 1,
        voq_span: NUM_VOQ
    };
    while (low < 40 && taken <= IBUF_SLOTS) begin
      op_t  op;
      res_t res;
      begin_cycle();
      op = agent_op();
      finish_cycle(op, res);
      agent_after(op, res);
      if (op.take) taken++;
      low = (free_valid === 1'b1) ? 0 : low + 1;
    end
    if (taken != IBUF_SLOTS) begin
      fail($sformatf(
           "%s: %0d slots taken before the free list ran empty, expected %0d",
           phase,
           taken,
           IBUF_SLOTS
           ));
    end
    drain(phase);
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------

  // Take a slot and write its beats, leaving the cell ready for an enqueue
  task automatic prepare_cell(voq_t voq, int beats, output cell_t item);
    op_t  op;
    res_t res;
    op = '{default: '0};
    begin_cycle();
    while (free_valid !== 1'b1) begin
      finish_cycle(op, res);
      begin_cycle();
    end
    op.take = 1;
    op.take_cls = voq_class(voq);
    finish_cycle(op, res);
    item.slot  = res.took;
    item.voq   = voq;
    item.beats = beats;
    item.desc  = random_desc(res.took, beats);
    for (int b = 0; b < beats; b++) begin
      op = '{default: '0};
      op.wr = 1;
      op.wr_slot = item.slot;
      op.wr_beat = b;
      op.wr_data = random_beat();
      cycle(op, res);
    end
    out_beats[item.slot] = beats;
  endtask

  function automatic op_t enq_op(cell_t item);
    op_t op = '{default: '0};
    op.enq = 1;
    op.enq_voq = item.voq;
    op.enq_desc = item.desc;
    return op;
  endfunction

  // Dequeued cells are released so the directed cases leave nothing behind
  task automatic release_all_out();
    op_t  op;
    res_t res;
    idle_cycles(DEQ_LAT + 1);
    for (int s = 0; s < IBUF_SLOTS; s++) begin
      if (slot_state[s] == SLOT_OUT) begin
        op = '{default: '0};
        op.rel = 1;
        op.rel_slot = islot_t'(s);
        op.rel_cls = out_class[s];
        cycle(op, res);
      end
    end
  endtask

  task automatic deq_voq(voq_t voq, ref op_t op);
    op.deq = 1;
    op.deq_voq = voq;
    out_class[queue[voq][0].slot] = voq_class(voq);
  endtask

  // One cell queued, then an enqueue and a dequeue of the same VOQ in one cycle
  task automatic case_enq_deq_same_cycle();
    cell_t a;
    cell_t b;
    op_t   op;
    res_t  res;
    voq_t  voq = voq_of(node_t'(1), class_t'(3));
    for (int gap = 1; gap <= 3; gap++) begin
      prepare_cell(voq, 1, a);
      prepare_cell(voq, 2, b);
      op = enq_op(a);
      cycle(op, res);
      idle_cycles(gap - 1);
      op = enq_op(b);
      deq_voq(voq, op);
      cycle(op, res);
      op = '{default: '0};
      deq_voq(voq, op);
      cycle(op, res);
      idle_cycles(4);
    end
    release_all_out();
  endtask

  // One VOQ dequeued in consecutive cycles, from long and from short queues
  task automatic case_back_to_back();
    cell_t cells[$];
    cell_t item;
    op_t op;
    res_t res;
    voq_t voq = voq_of(node_t'(2), class_t'(0));
    for (int n = 0; n < 6; n++) begin
      prepare_cell(voq, 1, item);
      cells.push_back(item);
    end
    for (int n = 0; n < 6; n++) begin
      op = enq_op(cells[n]);
      cycle(op, res);
    end
    for (int n = 0; n < 6; n++) begin
      op = '{default: '0};
      deq_voq(voq, op);
      cycle(op, res);
      n_back_to_back++;
    end
    idle_cycles(4);

    // Queue held at one or two cells while enqueues and dequeues run every cycle
    cells.delete();
    for (int n = 0; n < 8; n++) begin
      prepare_cell(voq, 1, item);
      cells.push_back(item);
    end
    op = enq_op(cells[0]);
    cycle(op, res);
    op = enq_op(cells[1]);
    cycle(op, res);
    for (int n = 2; n < 8; n++) begin
      op = enq_op(cells[n]);
      deq_voq(voq, op);
      cycle(op, res);
    end
    while (queue[voq].size() != 0) begin
      op = '{default: '0};
      deq_voq(voq, op);
      cycle(op, res);
    end
    idle_cycles(4);
    release_all_out();
  endtask

  // Flush in the cycle after an enqueue, then reuse of the VOQ
  task automatic case_flush_after_enq();
    cell_t cells[$];
    cell_t item;
    op_t op;
    res_t res;
    voq_t voq = voq_of(node_t'(3), class_t'(1));
    for (int rounds = 0; rounds < 3; rounds++) begin
      cells.delete();
      for (int n = 0; n <= rounds; n++) begin
        prepare_cell(voq, 1 + n, item);
        cells.push_back(item);
      end
      foreach (cells[n]) begin
        op = enq_op(cells[n]);
        cycle(op, res);
      end
      op = '{default: '0};
      op.flush = 1;
      op.flush_voq = voq;
      cycle(op, res);
      if (!res.flushed) fail("flush after enqueue not accepted at once");
      while (!res.flushed) cycle(op, res);

      // An enqueue right after the flush must survive it
      prepare_cell(voq, 1, item);
      op = enq_op(item);
      cycle(op, res);
      op = '{default: '0};
      deq_voq(voq, op);
      cycle(op, res);
      idle_cycles(4);
    end
    release_all_out();
    idle_cycles(IBUF_SLOTS / 4);
  endtask

  // Both read streams end a cell and a dequeued cell is released in every cycle of a long
  // flush walk, so four slot returns meet at the free list in one cycle. The pairs read
  // together never share a macro, so that both streams are granted.
  task automatic case_returns_in_walk();
    localparam int LONG_CELLS = 24;
    localparam int TRIPLES = 6;
    cell_t item;
    cell_t out[$];
    cell_t pair[$];
    op_t op;
    res_t res;
    voq_t long_voq = voq_of(node_t'(11), class_t'(0));
    voq_t out_voq = voq_of(node_t'(12), class_t'(2));

    for (int n = 0; n < 3 * TRIPLES; n++) begin
      prepare_cell(out_voq, 1, item);
      op = enq_op(item);
      cycle(op, res);
      out.push_back(item);
    end
    foreach (out[n]) begin
      op = '{default: '0};
      deq_voq(out_voq, op);
      cycle(op, res);
    end
    for (int n = 0; n < LONG_CELLS; n++) begin
      prepare_cell(long_voq, 1, item);
      op = enq_op(item);
      cycle(op, res);
    end
    idle_cycles(DEQ_LAT + 1);

    op = '{default: '0};
    op.flush = 1;
    op.flush_voq = long_voq;
    cycle(op, res);
    if (!res.flushed) fail("returns case: flush of the long VOQ not accepted");
    for (int waited = 0; u_dut.walk_valid !== 1'b1; waited++) begin
      if (waited > 50) fail("returns case: the walk of the long VOQ never started");
      idle_cycles(1);
    end

    for (int n = 0; n < TRIPLES; n++) begin
      cell_t first = out.pop_front();
      int other = -1;
      foreach (out[k]) begin
        bit apart = bank_of(out[k].slot) != bank_of(first.slot);
        apart |= col_of(out[k].slot, 0) != col_of(first.slot, 0);
        if (apart) begin
          other = k;
          break;
        end
      end
      if (other < 0) begin
        fail("returns case: no two dequeued cells in different macro columns");
        break;
      end
      pair = '{first, out[other]};
      out.delete(other);
      item = out.pop_front();
      op   = '{default: '0};
      foreach (pair[s]) begin
        op.rd[s] = 1;
        op.rd_slot[s] = pair[s].slot;
        op.rd_beat[s] = 0;
        op.rd_last[s] = 1;
        op.rd_cls[s] = voq_class(out_voq);
      end
      op.rel = 1;
      op.rel_slot = item.slot;
      op.rel_cls = voq_class(out_voq);
      cycle(op, res);
      if (!res.granted[0] || !res.granted[1]) fail("returns case: a read stream was not granted");
    end
    idle_cycles(LONG_CELLS + 8);
    release_all_out();
  endtask

  // Three chains queued behind a long walk, then a flush offered while D1 holds a dequeue.
  // The long chain keeps the walker busy, one slot a cycle at most, for the whole case.
  task automatic case_flush_chain_full();
    localparam int LONG_CELLS = 24;
    localparam int CHAIN_ENTRIES = 4;
    cell_t item;
    op_t op;
    res_t res;
    voq_t long_voq = voq_of(node_t'(4), class_t'(0));
    voq_t held_voq[3];
    voq_t deq_voq_id = voq_of(node_t'(8), class_t'(1));
    voq_t late_voq = voq_of(node_t'(9), class_t'(2));
    voq_t last_voq = voq_of(node_t'(10), class_t'(3));
    int chains;
    int guard;

    for (int n = 0; n < 3; n++) held_voq[n] = voq_of(node_t'(5 + n), class_t'(n + 1));
    for (int n = 0; n < LONG_CELLS; n++) begin
      prepare_cell(long_voq, 1, item);
      op = enq_op(item);
      cycle(op, res);
    end
    foreach (held_voq[n]) begin
      prepare_cell(held_voq[n], 1, item);
      op = enq_op(item);
      cycle(op, res);
    end
    prepare_cell(deq_voq_id, 1, item);
    op = enq_op(item);
    cycle(op, res);
    prepare_cell(late_voq, 1, item);
    op = enq_op(item);
    cycle(op, res);
    prepare_cell(last_voq, 1, item);
    op = enq_op(item);
    cycle(op, res);
    idle_cycles(4);

    // Long chain first, taken by the idle walker
    op = '{default: '0};
    op.flush = 1;
    op.flush_voq = long_voq;
    cycle(op, res);
    if (!res.flushed) fail("chain case: flush of the long VOQ not accepted");

    // By now the idle walker has taken the long chain off the FIFO
    idle_cycles(4);

    // Chains held, queued or in D1, from the flushes of non-empty VOQs since the long one.
    // The rule gives ready exactly when fewer than CHAIN_ENTRIES are held.
    chains = 0;
    foreach (held_voq[n]) begin
      op = '{default: '0};
      op.flush = 1;
      op.flush_voq = held_voq[n];
      cycle(op, res);
      if (res.flushed != (chains < CHAIN_ENTRIES)) begin
        fail($sformatf("chain case: flush with %0d chains held, accepted %0b", chains, res.flushed
             ));
      end
      chains += res.flushed;
    end

    // Dequeue, then a flush while that dequeue is in D1
    op = '{default: '0};
    deq_voq(deq_voq_id, op);
    cycle(op, res);
    op = '{default: '0};
    op.flush = 1;
    op.flush_voq = late_voq;
    cycle(op, res);
    if (res.flushed != (chains < CHAIN_ENTRIES)) begin
      fail($sformatf(
           "chain case: flush with %0d chains held and a dequeue in D1, accepted %0b",
           chains,
           res.flushed
           ));
    end
    guard = 0;
    while (!res.flushed && guard < IBUF_SLOTS) begin
      cycle(op, res);
      guard++;
    end
    chains++;

    // The next flush in the cycle after counts the one in D1
    op.flush_voq = last_voq;
    cycle(op, res);
    if (res.flushed != (chains < CHAIN_ENTRIES)) begin
      fail($sformatf(
           "chain case: flush with %0d chains held, one in D1, accepted %0b", chains, res.flushed));
    end
    guard = 0;
    while (!res.flushed && guard < IBUF_SLOTS) begin
      cycle(op, res);
      guard++;
    end
    if (!res.flushed) fail("chain case: flush never accepted once the walker drained");

    idle_cycles(IBUF_SLOTS / 4);
    release_all_out();
  endtask

  // Both read streams meet the seg write in one macro, then each other
  task automatic case_column_meeting();
    cell_t r0;
    cell_t r1;
    cell_t w;
    op_t   op;
    res_t  res;
    int    col;
    int    granted_first;
    voq_t  voq = voq_of(node_t'(0), class_t'(2));
    prepare_cell(voq, BEATS, r0);
    prepare_cell(voq, BEATS, r1);
    for (int n = 0; n < 2; n++) begin
      op = enq_op(n == 0 ? r0 : r1);
      cycle(op, res);
    end
    for (int n = 0; n < 2; n++) begin
      op = '{default: '0};
      deq_voq(voq, op);
      cycle(op, res);
    end
    idle_cycles(DEQ_LAT + 1);
    op = '{default: '0};
    begin_cycle();
    while (free_valid !== 1'b1) begin
      finish_cycle(op, res);
      begin_cycle();
    end
    op.take = 1;
    op.take_cls = class_t'(2);
    finish_cycle(op, res);
    w.slot = res.took;
    if (bank_of(w.slot) != bank_of(r0.slot) || bank_of(w.slot) != bank_of(r1.slot)) begin
      fail("testbench: column meeting needs one bank");
    end

    // Beat 0 of w is written while both streams ask for beats in its column
    col = col_of(w.slot, 0);
    op = '{default: '0};
    op.wr = 1;
    op.wr_slot = w.slot;
    op.wr_beat = 0;
    op.wr_data = random_beat();
    op.rd[0] = 1;
    op.rd_slot[0] = r0.slot;
    op.rd_beat[0] = (col - int'(r0.slot) % BEATS + BEATS) % BEATS;
    op.rd_last[0] = 1;
    op.rd_cls[0] = class_t'(2);
    op.rd[1] = 1;
    op.rd_slot[1] = r1.slot;
    op.rd_beat[1] = (col - int'(r1.slot) % BEATS + BEATS) % BEATS;
    op.rd_last[1] = 1;
    op.rd_cls[1] = class_t'(2);
    cycle(op, res);
    if (res.granted[0] || res.granted[1]) fail("read granted in the column of the write");
    n_write_clash++;

    op.wr = 0;
    cycle(op, res);
    if (res.granted[0] == res.granted[1]) fail("clashing streams not split");
    granted_first = res.granted[0] ? 0 : 1;
    op.rd[granted_first] = 0;
    cycle(op, res);
    if (!res.granted[1-granted_first]) fail("waiting stream not granted once alone");

    // The slot taken for the write goes back through an enqueue and a release
    op = '{default: '0};
    w.voq = voq;
    w.beats = 1;
    w.desc = random_desc(w.slot, 1);
    out_beats[w.slot] = 1;
    op = enq_op(w);
    cycle(op, res);
    op = '{default: '0};
    deq_voq(voq, op);
    cycle(op, res);
    release_all_out();
  endtask

  // One-beat cells written, queued, dequeued and read at full rate
  task automatic case_one_beat_rate(string phase);
    int reads_before;
    int cycles = 2000;
    knobs = '{
        take_pct: 100,
        wr_pct: 100,
        enq_pct: 100,
        deq_pct: 100,
        flush_pct: 0,
        rel_pct: 0,
        rd_pct: 100,
        max_beats: 1,
        voq_span: NUM_VOQ
    };
    run_agent(200);
    reads_before = n_reads;
    run_agent(cycles);
    $display("%s: one-beat cells read at %0d per 100 cycles", phase,
             (n_reads - reads_before) * 100 / cycles);
    if ((n_reads - reads_before) * 100 < cycles * 95) begin
      fail($sformatf(
           "%s: one-beat cells read at %0d per 100 cycles, below 95",
           phase,
           (n_reads - reads_before) * 100 / cycles
           ));
    end
    drain(phase);
  endtask

  // ---------------------------------------------------------------------------
  // Reset and sequence
  // ---------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Admission cases: the testbench plays seg and takes a slot only where the
  // flags allow it (the reserve has room, or a shared slot is free)
  // ---------------------------------------------------------------------------

  localparam int RES_LOW = IBUF_SLOTS / 32;
  localparam int RES_TOP = IBUF_SLOTS / 16;

  // Cells written and waiting for their enqueue, one a cycle behind the take
  cell_t adm_pending[$];

  function automatic bit adm_allowed(class_t cls);
    return reserve_room[cls] === 1'b1 || shared_room === 1'b1;
  endfunction

  // One cycle: enqueue the oldest written cell, and take and write a new one for voq if asked
  // and allowed. Returns whether a cell was taken.
  task automatic adm_step(bit want, voq_t voq, output bit took);
    op_t  op;
    res_t res;
    op   = '{default: '0};
    took = 0;
    begin_cycle();
    if (adm_pending.size() != 0) begin
      cell_t item = adm_pending.pop_front();
      op.enq = 1;
      op.enq_voq = item.voq;
      op.enq_desc = item.desc;
    end
    if (want && free_valid === 1'b1 && adm_allowed(voq_class(voq))) begin
      cell_t item;
      op.take = 1;
      op.take_cls = voq_class(voq);
      op.wr = 1;
      op.wr_slot = free_slot;
      op.wr_beat = 0;
      op.wr_data = random_beat();
      item.slot = free_slot;
      item.voq = voq;
      item.beats = 1;
      item.desc = random_desc(free_slot, 1);
      out_beats[free_slot] = 1;
      adm_pending.push_back(item);
      took = 1;
    end
    finish_cycle(op, res);
  endtask

  // Take up to count cells for voq, stopping at the first refusal
  task automatic adm_fill(voq_t voq, int count, output int taken);
    bit took;
    taken = 0;
    for (int n = 0; n < count; n++) begin
      adm_step(1, voq, took);
      if (!took) break;
      taken++;
    end
    adm_step(0, voq, took);
  endtask

  // Dequeue count cells of voq and release them
  task automatic adm_free(voq_t voq, int count);
    op_t  op;
    res_t res;
    for (int n = 0; n < count && queue[voq].size() != 0; n++) begin
      op = '{default: '0};
      deq_voq(voq, op);
      cycle(op, res);
    end
    release_all_out();
  endtask

  task automatic adm_free_all();
    for (int v = 0; v < NUM_VOQ; v++) adm_free(voq_t'(v), queue[v].size());
    idle_cycles(16);
  endtask

  // A register write lands with the stimulus of a cycle, where the reference sees it too
  task automatic set_reserve(int cls, int value);
    op_t  op;
    res_t res;
    op = '{default: '0};
    begin_cycle();
    reserve[cls] = IBUF_CNT_W'(value);
    finish_cycle(op, res);
  endtask

  task automatic adm_setup(int res0, int res1, int res2, int res3);
    set_reserve(0, res0);
    set_reserve(1, res1);
    set_reserve(2, res2);
    set_reserve(3, res3);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_shift[c] = SHIFT_W'(5);
      voq_shift[c]   = SHIFT_W'(4);
    end
    // A raised reserve climbs one slot a cycle through the empty buffer
    idle_cycles(IBUF_SLOTS + 8);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (res_now[c] != int'(reserve[c])) fail($sformatf("reserve %0d never climbed", c));
    end
    adm_check = 1;
  endtask

  // Classes 0 to 2 take every shared slot, class 0 only its reserve when asked
  task automatic adm_fill_shared(bit class0_shared, output int filled);
    int taken;
    filled = 0;
    adm_fill(voq_of(node_t'(1), class_t'(0)), class0_shared ? IBUF_SLOTS : int'(reserve[0]), taken);
    filled += taken;
    adm_fill(voq_of(node_t'(2), class_t'(1)), IBUF_SLOTS, taken);
    filled += taken;
    adm_fill(voq_of(node_t'(3), class_t'(2)), IBUF_SLOTS, taken);
    filled += taken;
    idle_cycles(4);
    if (shared_room !== 1'b0) fail("shared room left after classes 0 to 2 filled the buffer");
  endtask

  // Class 3 gets its whole reserve with every shared slot taken, and a slot it gives back to a
  // full buffer is offered again within four cycles
  task automatic case_adm_class3_reserve();
    int   filled;
    int   taken;
    int   waited;
    voq_t cmd = voq_of(node_t'(4), class_t'(3));
    adm_setup(RES_LOW, RES_LOW, RES_LOW, RES_TOP);
    adm_fill_shared(1, filled);
    if (filled != IBUF_SLOTS - RES_TOP) begin
      fail($sformatf(
           "class-3 reserve: classes 0 to 2 took %0d slots, expected %0d",
           filled,
           IBUF_SLOTS - RES_TOP
           ));
    end
    for (int n = 0; n < RES_TOP; n++) begin
      bit took;
      adm_step(1, cmd, took);
      if (!took) fail($sformatf("class-3 reserve: command %0d refused", n));
    end
    adm_fill(cmd, 1, taken);
    if (taken != 0) fail("class-3 reserve: class 3 took a slot beyond its reserve");
    idle_cycles(4);
    if (free_valid !== 1'b0) fail("class-3 reserve: a slot is offered with the buffer full");

    // One class-3 cell leaves
    adm_free(cmd, 1);
    waited = 0;
    while (free_valid !== 1'b1 && waited < 8) begin
      idle_cycles(1);
      waited++;
    end
    if (waited > 4)
      fail($sformatf("class-3 reserve: given-back slot offered after %0d cycles", waited));
    if (reserve_room[3] !== 1'b1)
      fail("class-3 reserve: no reserve room after a class-3 cell left");
    adm_fill(cmd, 1, taken);
    if (taken != 1) fail("class-3 reserve: the given-back slot was not taken");
    adm_free_all();
    $display(
        "admission class-3 reserve: %0d shared slots held, %0d commands, slot back after %0d cycles",
        filled, RES_TOP, waited);
  endtask

  // The class limit follows F: it closes as class 0 grows, opens as class 0 drains, and closes
  // again when another class takes the free shared slots
  task automatic case_adm_dynamic_limit();
    int   taken;
    int   toggles_up = 0;
    int   toggles_down = 0;
    int   other = 0;
    bit   last;
    voq_t hot = voq_of(node_t'(5), class_t'(0));
    voq_t side = voq_of(node_t'(6), class_t'(1));
    adm_setup(RES_LOW, RES_LOW, RES_LOW, RES_TOP);
    last = class_over[0];
    while (class_over[0] !== 1'b1 && taken < IBUF_SLOTS) begin
      adm_fill(hot, 1, taken);
      if (taken == 0) break;
    end
    idle_cycles(4);
    if (class_over[0] !== 1'b1) fail("dynamic limit: class 0 never reached its limit");
    toggles_up += class_over[0] && !last;
    while (class_over[0] === 1'b1 && queue[hot].size() != 0) adm_free(hot, 8);
    idle_cycles(4);
    if (class_over[0] !== 1'b0) fail("dynamic limit: the limit did not open as class 0 drained");
    toggles_down++;
    while (class_over[0] === 1'b0 && other < IBUF_SLOTS) begin
      adm_fill(side, 1, taken);
      if (taken == 0) break;
      other++;
    end
    idle_cycles(4);
    if (class_over[0] !== 1'b1) begin
      fail("dynamic limit: class 1 filled the buffer without closing the class 0 limit");
    end
    toggles_up++;
    adm_free_all();
    $display(
        "admission dynamic limit: %0d closings, %0d openings, class 1 closed it with %0d cells",
        toggles_up, toggles_down, other);
  endtask

  // One hot destination: its bit follows its count against the VOQ limit at every enqueue and
  // dequeue, the sweep follows a new factor, and no other VOQ is ever marked
  task automatic case_adm_hot_voq();
    int   count = 0;
    int   f;
    int   swept;
    bit   took;
    voq_t hot = voq_of(node_t'(7), class_t'(0));
    voq_t idle = voq_of(node_t'(8), class_t'(0));
    adm_setup(RES_LOW, RES_LOW, RES_LOW, RES_TOP);
    forever begin
      bit expect_over;
      adm_step(1, hot, took);
      if (!took) break;
      // enqueue in the next cycle, E1 one cycle later, the bit the cycle after that
      adm_step(0, hot, took);
      // E1 runs in the next cycle with F of that cycle, and the bit shows the cycle after
      idle_cycles(1);
      count++;
      f = adm_fval[int'(cyc%HIST)];
      expect_over = count >= scale_ref(int'(voq_shift[0]), f);
      idle_cycles(1);
      if (voq_over[hot] !== expect_over) begin
        fail($sformatf("hot VOQ: over %0b with %0d cells and F %0d", voq_over[hot], count, f));
      end
      if ((voq_over & ~(NUM_VOQ'(1) << hot)) != '0) fail("hot VOQ: another VOQ marked over");
      if (expect_over) break;
    end
    if (voq_over[hot] !== 1'b1) fail($sformatf("hot VOQ: never over, %0d cells", count));
    if (voq_over[idle] !== 1'b0 || shared_room !== 1'b1 || class_over[0] !== 1'b0) begin
      fail("hot VOQ: a packet to an idle destination of the class would be refused");
    end

    // A larger factor clears the bit on the next sweep visit, a smaller one sets it again
    voq_shift[0] = SHIFT_W'(5);
    swept = 0;
    while (voq_over[hot] === 1'b1 && swept < NUM_VOQ + 8) begin
      idle_cycles(1);
      swept++;
    end
    if (voq_over[hot] !== 1'b0) fail("hot VOQ: the sweep did not clear the bit");
    voq_shift[0] = SHIFT_W'(4);
    while (voq_over[hot] === 1'b0 && swept < 2 * NUM_VOQ + 16) begin
      idle_cycles(1);
      swept++;
    end
    if (voq_over[hot] !== 1'b1) fail("hot VOQ: the sweep did not set the bit again");

    // Dequeues re-evaluate the bit at once
    while (queue[hot].size() != 0) begin
      op_t  op;
      res_t res;
      bit   expect_over;
      op = '{default: '0};
      deq_voq(hot, op);
      cycle(op, res);
      // D1 runs in the next cycle, and the bit shows the cycle after
      idle_cycles(1);
      count = queue[hot].size();
      f = adm_fval[int'(cyc%HIST)];
      expect_over = count >= 1 && count >= scale_ref(int'(voq_shift[0]), f);
      idle_cycles(1);
      if (voq_over[hot] !== expect_over) begin
        fail($sformatf(
             "hot VOQ: over %0b after a dequeue, %0d cells and F %0d", voq_over[hot], count, f));
      end
    end
    release_all_out();
    adm_free_all();
    if (voq_over != '0) fail("hot VOQ: bits left with nothing queued");
    $display("admission hot VOQ: over at %0d cells, sweep followed the factor in %0d cycles",
             scale_ref(4, adm_fval[int'(cyc%HIST)]), swept);
  endtask

  // A reserve raised with no free shared slot waits, and climbs one slot a cycle once
  // slots come back; class 3 keeps its reserve meanwhile
  task automatic case_adm_reserve_raised();
    int   filled;
    int   taken;
    int   climbs;
    voq_t cmd = voq_of(node_t'(9), class_t'(3));
    adm_setup(RES_LOW, RES_LOW, RES_LOW, RES_TOP);
    adm_fill_shared(0, filled);
    set_reserve(0, 3 * RES_LOW);
    climbs = adm_climbs;
    idle_cycles(16);
    if (adm_climbs != climbs || reserve_room[0] !== 1'b0) begin
      fail("reserve raised: class 0 gained reserve with no free shared slot");
    end
    adm_fill(cmd, RES_TOP, taken);
    if (taken != RES_TOP) begin
      fail($sformatf("reserve raised: class 3 got %0d of its %0d slots", taken, RES_TOP));
    end
    adm_free(voq_of(node_t'(2), class_t'(1)), 4);
    idle_cycles(8);
    if (adm_climbs - climbs != 4 || reserve_room[0] !== 1'b1) begin
      fail($sformatf(
           "reserve raised: %0d climbs after 4 shared slots came back", adm_climbs - climbs));
    end
    set_reserve(0, RES_LOW);
    idle_cycles(4);
    adm_free_all();
    $display("admission reserve raised: %0d climbs", adm_climbs - climbs);
  endtask

  // A flush of a class below its reserve keeps the slots in the class until the walker frees
  // them, so class 0 cannot take its reserve back from class 3's slots in the meantime
  task automatic case_adm_flush_below_reserve();
    int   filled;
    int   taken;
    int   longest = 0;
    int   low = 0;
    voq_t flushed = voq_of(node_t'(1), class_t'(0));
    voq_t cmd = voq_of(node_t'(10), class_t'(3));
    op_t  op;
    res_t res;
    adm_setup(RES_LOW, RES_LOW, RES_LOW, RES_TOP);
    adm_fill(flushed, 3 * RES_LOW, taken);
    adm_fill(voq_of(node_t'(2), class_t'(1)), IBUF_SLOTS, taken);
    adm_fill(voq_of(node_t'(3), class_t'(2)), IBUF_SLOTS, taken);
    idle_cycles(4);
    adm_check = 0;
    op = '{default: '0};
    op.flush = 1;
    op.flush_voq = flushed;
    begin_cycle();
    while (1) begin
      finish_cycle(op, res);
      if (res.flushed) break;
      begin_cycle();
    end
    // Class 0 asks for its reserve and class 3 for its own, one slot a cycle each
    for (int n = 0; n < 2 * RES_TOP; n++) begin
      bit took;
      adm_step(1, (n % 2 != 0) ? cmd : voq_of(node_t'(11), class_t'(0)), took);
      low = (free_valid === 1'b1 || reserve_room[3] !== 1'b1) ? 0 : low + 1;
      longest = (low > longest) ? low : longest;
    end
    adm_fill(cmd, RES_TOP, taken);
    idle_cycles(2 * IBUF_SLOTS / 8);
    if (queue[cmd].size() < RES_TOP) begin
      fail($sformatf(
           "flush below reserve: class 3 holds %0d of its %0d slots", queue[cmd].size(), RES_TOP));
    end
    if (longest > 4)
      fail($sformatf("flush below reserve: no slot offered for %0d cycles", longest));
    adm_free_all();
    adm_valid_from = cyc + 4;
    adm_check = 1;
    idle_cycles(8);
    $display("admission flush below reserve: class 3 got its %0d slots", RES_TOP);
  endtask

  task automatic admission_cases();
    case_adm_class3_reserve();
    case_adm_dynamic_limit();
    case_adm_hot_voq();
    case_adm_reserve_raised();
    case_adm_flush_below_reserve();
    adm_check = 0;
    reserve   = '0;
    idle_cycles(8);
    $display("admission cases: done at cycle %0d, %0d cycles checked against the reference", cyc,
             adm_checked);
    if (adm_checked == 0) fail("admission flags were never checked");
  endtask

  task automatic apply_reset(int cycles);
    int waited = 0;
    rst_n = 1'b0;
    free_take = 0;
    wr_valid = 0;
    enq_valid = 0;
    deq_req_valid = 0;
    rel_valid = 0;
    flush_valid = 0;
    rd_valid = '0;
    repeat (cycles) @(negedge clk);
    model_reset();
    agent_reset();
    adm_reset();
    rst_n = 1'b1;
    while (free_valid !== 1'b1 && waited < OFFER_LIMIT) begin
      idle_cycles(1);
      waited++;
    end
    if (waited >= OFFER_LIMIT) fail("no free slot offered after reset");
  endtask

  task automatic random_phase(string name, int cycles, knobs_t k);
    knobs = k;
    run_agent(cycles);
    drain(name);
    $display("%s: done at cycle %0d, %0d enqueued, %0d dequeued, %0d flushed", name, cyc, n_enq,
             n_deq, n_flushed_cells);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cyc = 0;
    rst_n = 1'b0;
    free_take = 0;
    free_class = '0;
    // Reserves stay 0 while the random agent takes slots without asking admission
    reserve = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_shift[c] = SHIFT_W'(5);
      voq_shift[c]   = SHIFT_W'(4);
    end
    adm_check = 0;
    adm_checked = 0;
    adm_climbs = 0;
    wr_valid = 0;
    wr_slot = '0;
    wr_beat = '0;
    wr_data = '0;
    enq_valid = 0;
    enq_voq = '0;
    enq_desc = '0;
    deq_req_valid = 0;
    deq_req_voq = '0;
    rel_valid = 0;
    rel_slot = '0;
    rel_class = '0;
    flush_valid = 0;
    flush_voq = '0;
    rd_valid = '0;
    rd_slot = '0;
    rd_beat = '0;
    rd_last = '0;
    rd_class = '0;
    knobs = '{
        take_pct: 0,
        wr_pct: 100,
        enq_pct: 100,
        deq_pct: 0,
        flush_pct: 0,
        rel_pct: 0,
        rd_pct: 100,
        max_beats: BEATS,
        voq_span: NUM_VOQ
    };
    apply_reset(5);

    case_enq_deq_same_cycle();
    case_back_to_back();
    case_flush_after_enq();
    case_flush_chain_full();
    case_column_meeting();
    case_returns_in_walk();
    $display("directed cases: done at cycle %0d", cyc);
    admission_cases();

    exhaust_and_refill("exhaust 1");
    exhaust_and_refill("exhaust 2");

    random_phase("random busy", 6000,
                 '{
                     take_pct: 90,
                     wr_pct: 90,
                     enq_pct: 80,
                     deq_pct: 70,
                     flush_pct: 0,
                     rel_pct: 10,
                     rd_pct: 80,
                     max_beats: BEATS,
                     voq_span: 8
                 });
    random_phase("random few VOQs", 6000,
                 '{
                     take_pct: 95,
                     wr_pct: 100,
                     enq_pct: 90,
                     deq_pct: 90,
                     flush_pct: 1,
                     rel_pct: 5,
                     rd_pct: 90,
                     max_beats: 2,
                     voq_span: 2
                 });
    random_phase("random flush", 6000,
                 '{
                     take_pct: 80,
                     wr_pct: 80,
                     enq_pct: 70,
                     deq_pct: 40,
                     flush_pct: 3,
                     rel_pct: 20,
                     rd_pct: 60,
                     max_beats: BEATS,
                     voq_span: 16
                 });
    random_phase("random backlog", 6000,
                 '{
                     take_pct: 100,
                     wr_pct: 100,
                     enq_pct: 100,
                     deq_pct: 20,
                     flush_pct: 1,
                     rel_pct: 0,
                     rd_pct: 50,
                     max_beats: 3,
                     voq_span: NUM_VOQ
                 });
    exhaust_and_refill("exhaust 3");
    case_one_beat_rate("one-beat rate");

    // Reset in mid-traffic, then everything again from a clean start
    knobs = '{
        take_pct: 90,
        wr_pct: 90,
        enq_pct: 80,
        deq_pct: 60,
        flush_pct: 2,
        rel_pct: 10,
        rd_pct: 80,
        max_beats: BEATS,
        voq_span: 16
    };
    run_agent(1000 + $urandom % 500);
    apply_reset(3);
    case_enq_deq_same_cycle();
    random_phase("after reset", 4000,
                 '{
                     take_pct: 90,
                     wr_pct: 90,
                     enq_pct: 80,
                     deq_pct: 70,
                     flush_pct: 2,
                     rel_pct: 10,
                     rd_pct: 80,
                     max_beats: BEATS,
                     voq_span: 8
                 });
    exhaust_and_refill("exhaust after reset");

    $display(
        "summary: %0d enqueued, %0d dequeued, %0d flushes (%0d cells), %0d reads, %0d released",
        n_enq, n_deq, n_flush, n_flushed_cells, n_reads, n_rel);
    $display("summary: %0d same-cycle enqueue and dequeue, %0d write clashes, %0d stream clashes",
             n_same_cycle, n_write_clash, n_stream_clash);
    if (n_same_cycle == 0 || n_write_clash == 0 || n_stream_clash == 0 || n_flushed_cells == 0) begin
      fail("a hazard was never exercised");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "ibuf unit test failed");
    end
  end

  initial begin
    #4000000;
    $display("TEST FAILED: time-out at cycle %0d", cyc);
    $fatal(1, "time-out");
  end

endmodule
