// Link receive types shared by the lfa_lrx submodules

package lfa_lrx_pkg;
  import lfa_pkg::*;

  // Receive buffer geometry, one ring of host-beat rows per link
  localparam int unsigned RING_ROWS = LBUF_BYTES / BEAT_BYTES;
  localparam int unsigned RING_AW = $clog2(RING_ROWS);
  localparam int unsigned WORDS_PER_ROW = HOST_W / LINK_W;
  localparam int unsigned ROW_SLOT_W = $clog2(WORDS_PER_ROW);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);

  // At most one descriptor per granule of buffer
  localparam int unsigned DESC_DEPTH = LBUF_GRANULES;
  localparam int unsigned DESC_CNT_W = $clog2(DESC_DEPTH) + 1;

  // Class 3 data cells of a link. The software rules leave class 3 at most
  // 77 granules of a link, and a data cell costs at least two.
  localparam int unsigned C3_DESC_DEPTH = 64;
  localparam int unsigned C3_CNT_W = $clog2(C3_DESC_DEPTH) + 1;

  // A class 0 to 2 cell longer than this starts only while the other write stream
  // has at most this many beats left, so class 3 never waits long for a stream
  localparam int unsigned NEAR_BEATS = 3;
  localparam int unsigned COST_W = 5;

  typedef logic [RING_AW-1:0] ring_row_t;
  typedef logic [RING_AW:0] ring_ptr_t;

  typedef struct packed {
    ring_ptr_t start;
    rx_cell_t  hdr;
  } data_desc_t;

  localparam int unsigned DATA_DESC_W = $bits(data_desc_t);
  localparam int unsigned VS_W = $bits(vs_msg_t);
  localparam int unsigned GRANT_W = $bits(grant_msg_t);
  localparam int unsigned DESC_BODY_W =
      (VS_W > DATA_DESC_W) ? ((VS_W > GRANT_W) ? VS_W : GRANT_W) :
      ((DATA_DESC_W > GRANT_W) ? DATA_DESC_W : GRANT_W);

  typedef enum logic [1:0] {
    DK_DATA  = 2'd0,
    DK_VS    = 2'd1,
    DK_GRANT = 2'd2
  } desc_kind_e;

  typedef struct packed {
    desc_kind_e             kind;
    logic [DESC_BODY_W-1:0] body;
  } lrx_desc_t;

  localparam int unsigned DESC_W = $bits(lrx_desc_t);

  // What happens to a framed cell once its CRC has passed
  typedef enum logic [2:0] {
    DISP_SILENT  = 3'd0,
    DISP_OVERRUN = 3'd1,
    DISP_RETURN  = 3'd2,
    DISP_BUFFER  = 3'd3,
    DISP_LOCAL   = 3'd4,
    DISP_INIT    = 3'd5
  } disp_e;

  // Link credit cost of a data cell in granules, header granule included
  function automatic logic [COST_W-1:0] data_cost(logic [3:0] granules_m1);
    return COST_W'(granules_m1) + COST_W'(2);
  endfunction

  function automatic ring_ptr_t data_rows(logic [LEN_W-1:0] len_m1);
    return ring_ptr_t'(len_m1 >> BEAT_SHIFT) + ring_ptr_t'(1);
  endfunction

  // CRC-32 over one link word as a constant XOR matrix. Row j selects the bits
  // of {data, crc} that feed bit j of the next CRC, so synthesis builds one
  // balanced XOR tree per bit instead of 64 chained shift steps.
  localparam int unsigned CRC_IN_W = LINK_W + 32;

  function automatic logic [31:0][CRC_IN_W-1:0] crc64_matrix();
    logic [31:0][CRC_IN_W-1:0] matrix;
    matrix = '0;
    for (int unsigned bit_idx = 0; bit_idx < CRC_IN_W; bit_idx++) begin
      logic [CRC_IN_W-1:0] unit;
      logic [31:0] column;
      unit   = CRC_IN_W'(1) << bit_idx;
      column = crc32_upd64(unit[31:0], unit[CRC_IN_W-1:32]);
      for (int unsigned row = 0; row < 32; row++) begin
        matrix[row][bit_idx] = column[row];
      end
    end
    return matrix;
  endfunction

  localparam logic [31:0][CRC_IN_W-1:0] CRC64_MATRIX = crc64_matrix();

  function automatic logic [31:0] crc64_step(logic [31:0] crc, logic [LINK_W-1:0] data);
    logic [31:0] next;
    for (int unsigned row = 0; row < 32; row++) begin
      next[row] = ^({data, crc} & CRC64_MATRIX[row]);
    end
    return next;
  endfunction

  // Header check byte the same way, with the constant from the 0xFF start
  localparam int unsigned HDR_BODY_W = HDR_W - HDR_CHECK_W;
  localparam logic [7:0] HDR_CHECK_ZERO = hdr_check('0);

  function automatic logic [7:0][HDR_BODY_W-1:0] hdr_check_matrix();
    logic [7:0][HDR_BODY_W-1:0] matrix;
    matrix = '0;
    for (int unsigned bit_idx = 0; bit_idx < HDR_BODY_W; bit_idx++) begin
      logic [7:0] column;
      column = hdr_check(HDR_BODY_W'(1) << bit_idx) ^ HDR_CHECK_ZERO;
      for (int unsigned row = 0; row < 8; row++) begin
        matrix[row][bit_idx] = column[row];
      end
    end
    return matrix;
  endfunction

  localparam logic [7:0][HDR_BODY_W-1:0] HDR_CHECK_MATRIX = hdr_check_matrix();

  function automatic logic hdr_check_ok(logic [HDR_W-1:0] hdr);
    logic [7:0] check;
    for (int unsigned row = 0; row < 8; row++) begin
      check[row] = ^(hdr[HDR_BODY_W-1:0] & HDR_CHECK_MATRIX[row]) ^ HDR_CHECK_ZERO[row];
    end
    return check == hdr[HDR_W-1-:HDR_CHECK_W];
  endfunction

endpackage
