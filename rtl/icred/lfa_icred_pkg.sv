// Types shared by the lfa_icred submodules

package lfa_icred_pkg;

  import lfa_pkg::*;

  localparam int unsigned NOW_W = TIMER_W + 1;
  localparam int unsigned STAMP_W = NOW_W - VOQ_W;
  localparam int unsigned FLIGHT_W = 4;

  typedef logic [IBUF_CNT_W-1:0] total_t;
  typedef logic [NOW_W-1:0] now_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [1:0] sat_t;
  typedef logic [FLIGHT_W-1:0] flight_t;

  // Pick word: next sequence number and cells dequeued
  typedef struct packed {
    seq_t   dseq;
    total_t deq;
  } pick_word_t;

  // Report word: last demand reported, start of the last returned range, a lap
  // repeat deferred through vs_pend, and when the queue was last seen empty
  typedef struct packed {
    seq_t   ldem;
    seq_t   ret_skip;
    logic   repeat_pend;
    stamp_t stamp;
  } report_word_t;

  // Operations of the pick stage, one a cycle
  typedef enum logic [1:0] {
    OP_PICK   = 2'd0,
    OP_RETURN = 2'd1,
    OP_FLUSH  = 2'd2
  } pick_op_e;

  // Destination-wide changes
  typedef enum logic [1:0] {
    APPLY_RESTART = 2'd0,
    APPLY_ADOPT   = 2'd1,
    APPLY_DISABLE = 2'd2
  } apply_e;

  // Cells of credit left, saturating at 3
  function automatic sat_t credit_left(seq_t next_seq, chunk_no_t edge_no);
    seq_t room;
    room = {edge_no, 2'b00} - next_seq;
    if (!chunk_lt(chunk_no_t'(next_seq >> 2), edge_no)) begin
      return '0;
    end
    return (room > seq_t'(3)) ? 2'd3 : sat_t'(room);
  endfunction

  function automatic sat_t saturate(total_t count);
    return (count > total_t'(3)) ? 2'd3 : sat_t'(count);
  endfunction

  function automatic seq_t round_up(seq_t value);
    return (value[1:0] == 2'd0) ? value : {value[SEQ_W-1:2] + chunk_no_t'(1), 2'b00};
  endfunction

  function automatic chunk_no_t chunk_up(seq_t value);
    return chunk_no_t'((value + seq_t'(3)) >> 2);
  endfunction

endpackage
