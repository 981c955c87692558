// Link transmit sizes and internal message types

package lfa_ltx_pkg;

  import lfa_pkg::*;

  // Transmit buffer, one beat per row, in two regions of two cells each:
  // classes 0 to 2 in the lower half and class 3 in the upper half
  localparam int unsigned LANES = BEAT_BYTES / LINK_BYTES;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned REGION_ROWS = 2 * BEATS_PER_CELL;
  localparam int unsigned REGION_W = $clog2(REGION_ROWS);
  localparam int unsigned BUF_ROWS = 2 * REGION_ROWS;
  localparam int unsigned ROW_W = REGION_W + 1;

  // The buffer table is at least 32 rows deep so that the RAM wrapper puts it
  // in register-file macros. Rows past BUF_ROWS are never addressed.
  localparam int unsigned RF_MIN_ROWS = 32;
  localparam int unsigned RAM_ROWS = (BUF_ROWS > RF_MIN_ROWS) ? BUF_ROWS : RF_MIN_ROWS;
  localparam int unsigned RAM_ROW_W = $clog2(RAM_ROWS);
  localparam int unsigned ROW_CNT_W = REGION_W + 1;
  localparam int unsigned BEAT_CNT_W = BEAT_IDX_W + 1;

  // Commit rule: a link takes a new cell only while fewer than COMMIT_THRESHOLD
  // words wait ahead of it and its queue has room. Class 3 and the lower
  // classes have a queue each, and only class 3 words count ahead of class 3.
  // One class 3 cell queued behind the one in transmission keeps a link busy,
  // because class 3 is committed only when fewer than 8 words wait ahead.
  localparam int unsigned LINK_QUEUE = 2;
  localparam int unsigned UPPER_QUEUE = 1;
  localparam int unsigned KINDS = 2;
  localparam int unsigned LOWER = 0;
  localparam int unsigned UPPER = 1;
  localparam int unsigned COMMIT_THRESHOLD = 8;
  localparam int unsigned BACKLOG_W = 7;
  localparam int unsigned WORD_W = 6;
  localparam int unsigned COST_W = 5;
  localparam int unsigned ROOM_W = $clog2(CELL_GRANULES + 1);

  // Words between the sequencer and the gasket, and the queue cells among
  // them whose first word has not been on offer
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned PENDING = 2;
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_CNT_W = OUT_PTR_W + 1;

  // Read jobs: a region holds the rows of at most two data cells, so each job
  // queue of a stream has at most two jobs per link
  localparam int unsigned JOB_BOUND = NUM_LINKS * LINK_QUEUE;
  localparam int unsigned JOB_DEPTH = 2 ** $clog2(JOB_BOUND);
  localparam int unsigned JOB_PTR_W = $clog2(JOB_DEPTH);
  localparam int unsigned JOB_CNT_W = JOB_PTR_W + 1;
  localparam int unsigned LOAD_W = $clog2(2 * JOB_BOUND * BEATS_PER_CELL + 1);
  localparam int unsigned STREAM_W = $clog2(RD_STREAMS);

  // CRC-32 of one link word in parallel form. Column k of a mask table is the
  // update of unit vector k of {data, crc}. The update is linear, so each
  // output bit is the parity of the inputs its mask selects.
  function automatic logic [31:0][95:0] crc_masks(int nbytes);
    logic [31:0][95:0] masks;
    logic [31:0] column;
    logic [95:0] unit;
    masks = '0;
    for (int in_bit = 0; in_bit < 96; in_bit++) begin
      unit   = 96'(1) << in_bit;
      column = crc32_upd(unit[31:0], unit[95:32], nbytes);
      for (int out_bit = 0; out_bit < 32; out_bit++) begin
        masks[out_bit][in_bit] = column[out_bit];
      end
    end
    return masks;
  endfunction

  localparam logic [31:0][95:0] CRC_MASK64 = crc_masks(8);
  localparam logic [31:0][95:0] CRC_MASK32 = crc_masks(4);

  function automatic logic [31:0] crc_apply(logic [31:0][95:0] masks, logic [31:0] crc,
                                            logic [63:0] data);
    logic [31:0] result;
    for (int out_bit = 0; out_bit < 32; out_bit++) begin
      result[out_bit] = ^({data, crc} & masks[out_bit]);
    end
    return result;
  endfunction

  localparam int unsigned FILL_W = $clog2(FILL_WORDS + 1);

  typedef enum logic {
    LS_INIT = 1'b0,
    LS_UP   = 1'b1
  } link_state_e;

  typedef enum logic [2:0] {
    START_NONE,
    START_DRAIN,
    START_ACK,
    START_INIT,
    START_PARK,
    START_CREDIT,
    START_SYNC,
    START_QUEUE
  } start_e;

  // Park handshake of one link
  typedef enum logic [2:0] {
    PS_ACTIVE,
    PS_DRAIN,
    PS_PARK_WAIT,
    PS_PARKED,
    PS_UNPARK_WAIT
  } park_state_e;

  // Cell committed to a link: data (payload from ibuf) or end-to-end control
  typedef struct packed {
    logic                  data;
    logic [HDR_W-1:0]      hdr;
    class_t                cls;
    logic [COST_W-1:0]     cost;
    logic [LEN_W-1:0]      len_m1;
    logic [BEAT_CNT_W-1:0] beats;
    logic [WORD_W-1:0]     words;
  } commit_t;

  // Slot read for one data cell on one stream, into rows of the region of its class
  typedef struct packed {
    islot_t                slot;
    class_t                cls;
    logic [BEAT_IDX_W-1:0] beats_m1;
    logic [LINK_IDX_W-1:0] link;
    logic [REGION_W-1:0]   row;
  } job_t;

  // Peer of a committed cell: the destination of a data cell or VOQ_STATE and
  // the source named in a GRANT all sit in the dst field of the header
  // verilator lint_off UNUSEDSIGNAL
  function automatic node_t hdr_peer(logic [HDR_W-1:0] sealed);
    hdr_data_t hdr;
    hdr = hdr_data_t'(sealed);
    return node_t'(hdr.dst);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // One link word asked of the framer. A cell taken from a transmit queue
  // stays pending, under its tag, until its first word is on offer.
  typedef struct packed {
    logic              word0;
    logic              data_first;
    logic              lead;
    logic              pend;
    logic              tag;
    logic              word1;
    logic              last;
    logic              read;
    logic [LANE_W-1:0] lane;
    logic [7:0]        keep;
    logic [63:0]       hdr;
  } word_req_t;

endpackage
