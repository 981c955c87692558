// Lydd-FA shared parameters, cell formats and unit message types

package lfa_pkg;

  // Build selection; LFA_TINY is a proof-size build that is never shipped
`ifdef LFA_TINY
  localparam int unsigned NUM_LINKS = 2;
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned NUM_NODES = 2;
  localparam int unsigned IBUF_SLOTS = 16;
  localparam int unsigned ROB_CHUNKS = 4;
  localparam logic [3:0] BUILD_CODE = 4'd2;
`elsif LFA_SMALL
  localparam int unsigned NUM_LINKS = 4;
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned NUM_NODES = 16;
  localparam int unsigned IBUF_SLOTS = 256;
  localparam int unsigned ROB_CHUNKS = 32;
  localparam logic [3:0] BUILD_CODE = 4'd1;
`else
  localparam int unsigned NUM_LINKS = 8;
  localparam int unsigned BEAT_BYTES = 32;
  localparam int unsigned NUM_NODES = 64;
  localparam int unsigned IBUF_SLOTS = 1024;
  localparam int unsigned ROB_CHUNKS = 128;
  localparam logic [3:0] BUILD_CODE = 4'd0;
`endif

  // Derived sizes
  localparam int unsigned NUM_CLASSES = 4;
  localparam int unsigned CLASS_W = 2;
  localparam int unsigned HOST_W = BEAT_BYTES * 8;
  localparam int unsigned KEEP_W = BEAT_BYTES;
  localparam int unsigned NODE_W = $clog2(NUM_NODES);
  localparam int unsigned NUM_VOQ = NUM_NODES * NUM_CLASSES;
  localparam int unsigned VOQ_W = $clog2(NUM_VOQ);
  localparam int unsigned NUM_CTX = NUM_VOQ;
  localparam int unsigned CTX_W = VOQ_W;
  localparam int unsigned LINK_IDX_W = $clog2(NUM_LINKS);

  localparam int unsigned CELL_BYTES = 256;
  localparam int unsigned GRANULE_BYTES = 16;
  localparam int unsigned CELL_GRANULES = CELL_BYTES / GRANULE_BYTES;
  localparam int unsigned BEATS_PER_CELL = CELL_BYTES / BEAT_BYTES;
  localparam int unsigned BEAT_IDX_W = $clog2(BEATS_PER_CELL);
  localparam int unsigned IBUF_SLOT_W = $clog2(IBUF_SLOTS);
  localparam int unsigned IBUF_CNT_W = IBUF_SLOT_W + 1;

  localparam int unsigned SLOTS_PER_CHUNK = 4;
  localparam int unsigned CHUNK_BYTES = CELL_BYTES * SLOTS_PER_CHUNK;
  localparam int unsigned ROB_SLOTS = ROB_CHUNKS * SLOTS_PER_CHUNK;
  localparam int unsigned ROB_SLOT_W = $clog2(ROB_SLOTS);
  localparam int unsigned PCHUNK_W = $clog2(ROB_CHUNKS);
  localparam int unsigned PCHUNK_CNT_W = PCHUNK_W + 1;

  // Sequence space: 16-bit cell numbers, 14-bit chunk numbers
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned CHUNK_NO_W = SEQ_W - 2;
  localparam int unsigned WINDOW_CELLS = 1024;

  // Fabric link
  localparam int unsigned LINK_W = 64;
  localparam int unsigned LINK_BYTES = LINK_W / 8;
  localparam int unsigned LCNT_W = 16;
  localparam int unsigned LBUF_BYTES = 2048;
  localparam int unsigned LBUF_GRANULES = LBUF_BYTES / GRANULE_BYTES;

  // Fill ahead of the first LINK_INIT, as many words as the longest cell
  localparam int unsigned FILL_WORDS = 2 + 2 * CELL_GRANULES;
  localparam logic [LINK_W-1:0] FILL_WORD = '1;

  // Packets
  localparam int unsigned MAX_PKT_BYTES = 65536;
  localparam int unsigned LEN_W = 8;

  // Unit plumbing
  localparam int unsigned RD_STREAMS = 2;
  localparam int unsigned WR_STREAMS = 2;
  localparam int unsigned IBUF_DEQ_LAT = 2;

  // Timers and register fields
  localparam int unsigned TIMER_W = 20;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned ADMIT_HEADROOM = IBUF_SLOTS / 16;
  localparam int unsigned QUANTUM_W = 16;
  localparam int unsigned RATE_W = 12;
  localparam int unsigned WEIGHT_W = 8;

  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [NODE_W-1:0] node_t;
  typedef logic [VOQ_W-1:0] voq_t;
  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [CHUNK_NO_W-1:0] chunk_no_t;
  typedef logic [1:0] epoch_t;
  typedef logic [IBUF_SLOT_W-1:0] islot_t;
  typedef logic [PCHUNK_W-1:0] pchunk_t;
  typedef logic [LCNT_W-1:0] lcnt_t;
  typedef logic [TIMER_W-1:0] timer_t;

  // VOQ and context numbering: {node, class}
  // The field extractors read part of their argument by design
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic voq_t voq_of(node_t node, class_t cls);
    return {node, cls};
  endfunction

  function automatic node_t voq_node(voq_t voq);
    return voq[VOQ_W-1:CLASS_W];
  endfunction

  function automatic class_t voq_class(voq_t voq);
    return voq[CLASS_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Serial arithmetic on 16-bit sequence numbers and 14-bit chunk numbers
  function automatic logic seq_lt(seq_t a, seq_t b);
    seq_t diff;
    diff = a - b;
    return diff[SEQ_W-1];
  endfunction

  function automatic logic chunk_lt(chunk_no_t a, chunk_no_t b);
    chunk_no_t diff;
    diff = a - b;
    return diff[CHUNK_NO_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Cell header, 96 bits, byte k of the header is bits [8k+7:8k]
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    CT_DATA          = 4'd0,
    CT_VOQ_STATE     = 4'd1,
    CT_GRANT         = 4'd2,
    CT_LINK_CREDIT   = 4'd3,
    CT_LINK_SYNC     = 4'd4,
    CT_PARK          = 4'd5,
    CT_PARK_ACK      = 4'd6,
    CT_UNPARK        = 4'd7,
    CT_UNPARK_ACK    = 4'd8,
    CT_LINK_INIT     = 4'd9,
    CT_LINK_INIT_ACK = 4'd10
  } ctype_e;

  localparam int unsigned HDR_W = 96;
  localparam int unsigned HDR_CHECK_W = 8;

  typedef struct packed {
    logic [7:0]  check;
    logic [31:0] rsvd_hi;
    logic [4:0]  rsvd_lo;
    logic        aborted;
    logic        last;
    logic        first;
    logic [7:0]  len_m1;
    logic [15:0] seq;
    logic [7:0]  src;
    logic [7:0]  dst;
    logic [1:0]  epoch;
    logic [1:0]  cls;
    ctype_e      ctype;
  } hdr_data_t;

  typedef struct packed {
    logic [7:0]  check;
    logic [14:0] rsvd;
    logic        restart;
    logic [15:0] skip;
    logic [15:0] demand;
    logic [15:0] sent;
    logic [7:0]  src;
    logic [7:0]  dst;
    logic [1:0]  epoch;
    logic [1:0]  cls;
    ctype_e      ctype;
  } hdr_vs_t;

  typedef struct packed {
    logic [7:0]  check;
    logic [31:0] rsvd;
    logic [15:0] sent_edge;
    logic        restart_ack;
    logic        restart;
    logic [13:0] grant_edge;
    logic [7:0]  src;
    logic [7:0]  dst;
    logic [1:0]  epoch;
    logic [1:0]  cls;
    ctype_e      ctype;
  } hdr_grant_t;

  // LINK_CREDIT, LINK_SYNC, park and link-init cells; count[c] is class c
  typedef struct packed {
    logic [7:0]             check;
    logic [3:0][LCNT_W-1:0] count;
    logic [7:0]             rsvd_hi;
    logic [7:0]             link;
    logic [3:0]             rsvd_lo;
    ctype_e                 ctype;
  } hdr_link_t;

  // CRC-8, polynomial 0x07, initial value 0xFF, over header bytes 0 to 10
  function automatic logic [7:0] hdr_check(logic [HDR_W-HDR_CHECK_W-1:0] body);
    logic [7:0] crc;
    crc = 8'hFF;
    for (int byte_idx = 0; byte_idx < 11; byte_idx++) begin
      crc = crc ^ body[8*byte_idx+:8];
      for (int bit_idx = 0; bit_idx < 8; bit_idx++) begin
        crc = crc[7] ? ((crc << 1) ^ 8'h07) : (crc << 1);
      end
    end
    return crc;
  endfunction

  function automatic logic [HDR_W-1:0] hdr_seal(logic [HDR_W-1:0] raw);
    logic [HDR_W-1:0] sealed;
    sealed = raw;
    sealed[HDR_W-1-:HDR_CHECK_W] = hdr_check(raw[HDR_W-HDR_CHECK_W-1:0]);
    return sealed;
  endfunction

  function automatic logic hdr_ok(logic [HDR_W-1:0] hdr);
    return hdr[HDR_W-1-:HDR_CHECK_W] == hdr_check(hdr[HDR_W-HDR_CHECK_W-1:0]);
  endfunction

  // CRC-32, reflected Ethernet polynomial, as zlib crc32 without the final inversion.
  // Start from 32'hFFFFFFFF and invert the result; bytes enter from bit 0 upwards.
  localparam logic [31:0] CRC32_POLY_REFLECTED = 32'hEDB88320;
  localparam logic [31:0] CRC32_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC32_RESIDUE = 32'hDEBB_20E3;

  function automatic logic [31:0] crc32_upd(logic [31:0] crc_in, logic [63:0] data, int nbytes);
    logic [31:0] crc;
    crc = crc_in;
    for (int byte_idx = 0; byte_idx < 8; byte_idx++) begin
      if (byte_idx < nbytes) begin
        for (int bit_idx = 0; bit_idx < 8; bit_idx++) begin
          crc = (crc[0] ^ data[8*byte_idx+bit_idx]) ?
              ((crc >> 1) ^ CRC32_POLY_REFLECTED) : (crc >> 1);
        end
      end
    end
    return crc;
  endfunction

  function automatic logic [31:0] crc32_upd64(logic [31:0] crc_in, logic [63:0] data);
    return crc32_upd(crc_in, data, 8);
  endfunction

  function automatic logic [31:0] crc32_upd32(logic [31:0] crc_in, logic [31:0] data);
    return crc32_upd(crc_in, {32'd0, data}, 4);
  endfunction

  // Payload granules of a data cell
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [4:0] cell_granules(logic [LEN_W-1:0] len_m1);
    return 5'(len_m1[7:4]) + 5'd1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Unit messages
  // ---------------------------------------------------------------------------

  // Cell descriptor kept per ibuf slot
  typedef struct packed {
    islot_t           slot;
    logic [LEN_W-1:0] len_m1;
    logic             first;
    logic             last;
    logic             aborted;
  } cell_desc_t;

  // Data cell handed from icred to ltx
  typedef struct packed {
    islot_t           slot;
    node_t            dst;
    class_t           cls;
    epoch_t           epoch;
    seq_t             seq;
    logic [LEN_W-1:0] len_m1;
    logic             first;
    logic             last;
    logic             aborted;
  } tx_cell_t;

  // Accepted data cell header handed from lrx to rob
  typedef struct packed {
    node_t            src;
    class_t           cls;
    epoch_t           epoch;
    seq_t             seq;
    logic [LEN_W-1:0] len_m1;
    logic             first;
    logic             last;
    logic             aborted;
  } rx_cell_t;

  // VOQ_STATE contents; peer is the destination when sent, the source when received
  typedef struct packed {
    node_t  peer;
    class_t cls;
    epoch_t epoch;
    seq_t   sent;
    seq_t   demand;
    seq_t   skip;
    logic   restart;
  } vs_msg_t;

  // GRANT contents; peer is the source when sent, the destination when received
  typedef struct packed {
    node_t     peer;
    class_t    cls;
    epoch_t    epoch;
    chunk_no_t grant_edge;
    seq_t      sent_edge;
    logic      restart;
    logic      restart_ack;
  } grant_msg_t;

  // Restart messages carry the sender's GUARD_TIME in their edge fields, the low
  // 16 bits in demand or sent_edge and the rest in skip or grant_edge
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic timer_t vs_guard(vs_msg_t msg);
    return timer_t'({msg.skip, msg.demand});
  endfunction

  function automatic timer_t grant_guard(grant_msg_t msg);
    return timer_t'({msg.grant_edge, msg.sent_edge});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The smaller of our own guard time and the peer's
  function automatic timer_t guard_window(timer_t own, timer_t peer);
    return (peer < own) ? peer : own;
  endfunction

  // Link-local cell received on one link, handed from lrx to ltx
  typedef struct packed {
    ctype_e                 ctype;
    logic [3:0][LCNT_W-1:0] count;
  } link_msg_t;

  // egrant to rob: chunk placement
  typedef struct packed {
    ctx_t      ctx;
    chunk_no_t chunk_no;
    pchunk_t   pchunk;
  } chunk_alloc_t;

  // rob to egrant: chunk freed, with the payload bytes it carried
  typedef struct packed {
    ctx_t        ctx;
    pchunk_t     pchunk;
    logic [10:0] used_bytes;
  } chunk_free_t;

  // egrant to rob: sent edge and returned range [skip, sent) from a VOQ_STATE
  typedef struct packed {
    ctx_t ctx;
    seq_t sent;
    seq_t skip;
  } rob_edge_t;

  // ---------------------------------------------------------------------------
  // Configuration from lfa_pwr_csr
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                                     enable;
    node_t                                    node_id;
    logic [NUM_NODES-1:0]                     peer_mask;
    logic [NUM_CLASSES-1:0][IBUF_CNT_W-1:0]   reserve;
    logic [NUM_CLASSES-1:0][SHIFT_W-1:0]      class_shift;
    logic [NUM_CLASSES-1:0][SHIFT_W-1:0]      voq_shift;
    logic [2:0][QUANTUM_W-1:0]                dwrr_quantum;
    logic [2:0][WEIGHT_W-1:0]                 egress_weight;
    timer_t                                   resync_period;
    timer_t                                   loss_timeout;
    timer_t                                   drain_time;
    timer_t                                   guard_time;
    timer_t                                   idle_time;
    timer_t                                   owner_idle_timeout;
    logic [RATE_W-1:0]                        pacer_rate;
    timer_t                                   source_cap;
    logic [2:0]                               standing_credit;
    logic [PCHUNK_CNT_W-1:0]                  owner_reserve;
    logic [NUM_CLASSES-1:0][PCHUNK_CNT_W-1:0] class_pool;
    logic [NUM_CLASSES-1:0][7:0]              link_alloc;
    timer_t                                   link_sync_period;
    timer_t                                   link_init_timeout;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Register map, byte addresses on the APB port
  // ---------------------------------------------------------------------------

  localparam int unsigned APB_ADDR_W = 12;
  localparam logic [31:0] LFA_ID_VALUE = 32'h4C46_4101;

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_NODE_ID = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_PEER_MASK_LO = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_PEER_MASK_HI = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_RESERVE0 = 12'h020;  // 4 registers
  localparam logic [APB_ADDR_W-1:0] REG_ADMIT_SHIFT0 = 12'h030;  // 4 registers
  localparam logic [APB_ADDR_W-1:0] REG_DWRR_QUANTUM0 = 12'h040;  // 3 registers
  localparam logic [APB_ADDR_W-1:0] REG_EGRESS_WEIGHT = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_RESYNC_PERIOD = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_LOSS_TIMEOUT = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_DRAIN_TIME = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_GUARD_TIME = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_IDLE_TIME = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_OWNER_IDLE = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_PACER_RATE = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_SOURCE_CAP = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_STANDING = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_OWNER_RESERVE = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_CLASS_POOL0 = 12'h080;  // 4 registers
  localparam logic [APB_ADDR_W-1:0] REG_LINK_ALLOC = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_SYNC_PERIOD = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_INIT_TIMEOUT = 12'h098;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] REG_PARK_CTRL = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] REG_MIN_LINKS = 12'h0B4;
  localparam logic [APB_ADDR_W-1:0] REG_PARK_LOAD = 12'h0B8;
  localparam logic [APB_ADDR_W-1:0] REG_UNPARK_LOAD = 12'h0BC;
  localparam logic [APB_ADDR_W-1:0] REG_LOAD_SHIFT = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] REG_UNPARK_WAIT = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] REG_PARK_MASK = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] REG_PARK_STATUS = 12'h0CC;
  localparam logic [APB_ADDR_W-1:0] REG_LOAD_AVG = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] REG_LINK_STATUS = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_TX_SYNC_LO = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_TX_SYNC_HI = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] REG_RX_SYNC_LO = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_RX_SYNC_HI = 12'h114;

  // Interrupt causes, bit positions in INT_STATUS and INT_ENABLE
  localparam int unsigned INT_DROP = 0;
  localparam int unsigned INT_LOSS = 1;
  localparam int unsigned INT_RESTART = 2;
  localparam int unsigned INT_LINK = 3;
  localparam int unsigned INT_PARK = 4;

  // Event counters, 32-bit saturating, at REG_COUNTER0 + 4 * index; a write clears
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER0 = 12'h200;
  localparam int unsigned NUM_COUNTERS = 60;

  typedef enum logic [5:0] {
    CNT_ADMIT_DROP      = 6'd0,
    CNT_CEILING_ABORT   = 6'd1,
    CNT_BAD_KEEP        = 6'd2,
    CNT_SHORT_BEAT      = 6'd3,
    CNT_FIELD_CHANGE    = 6'd4,
    CNT_TOO_LONG        = 6'd5,
    CNT_BAD_DEST        = 6'd6,
    CNT_TX_RESTART_DROP = 6'd7,
    CNT_CREDIT_RETURN   = 6'd8,
    CNT_RESTART_SENT    = 6'd9,
    CNT_HDR_FAIL        = 6'd10,
    CNT_CRC_FAIL        = 6'd11,
    CNT_HUNT_WORD       = 6'd12,
    CNT_OVERRUN         = 6'd13,
    CNT_LINK_INIT       = 6'd14,
    CNT_OUT_OF_WINDOW   = 6'd15,
    CNT_NO_CHUNK        = 6'd16,
    CNT_DUPLICATE       = 6'd17,
    CNT_EPOCH_DROP      = 6'd18,
    CNT_RX_RESTART_DROP = 6'd19,
    CNT_LATE_DROP       = 6'd20,
    CNT_LOST_CELL       = 6'd21,
    CNT_CUT_SHORT       = 6'd22,
    CNT_FLUSH_DROP      = 6'd23,
    CNT_OWNER_IDLE      = 6'd24,
    CNT_ORPHAN_DROP     = 6'd25,
    CNT_RESTART_DONE    = 6'd26,
    CNT_RESTART_REPEAT  = 6'd27,
    CNT_STALE_VS        = 6'd28,
    CNT_PKT_IN0         = 6'd32,
    CNT_CELL_IN0        = 6'd36,
    CNT_CELL_OUT0       = 6'd40,
    CNT_PKT_DELIVERED0  = 6'd44,
    CNT_CELL_DELIVERED0 = 6'd48,
    CNT_PARK_DONE       = 6'd52,
    CNT_UNPARK_DONE     = 6'd53,
    CNT_PARK_RETRY      = 6'd54,
    CNT_RESTART_CUT     = 6'd55,
    CNT_PKT_OUT0        = 6'd56
  } counter_e;

  // Park controller settings
  localparam int unsigned LINK_LOAD_W = 12;
  localparam int unsigned LOAD_ACC_W = 32;
  localparam int unsigned LOAD_SHIFT_W = 5;
  localparam int unsigned LOAD_SHIFT_MAX = 20;
  localparam int unsigned LINK_CNT_W = $clog2(NUM_LINKS + 1);
  localparam int unsigned MIN_LINKS_FLOOR = 2;

  typedef logic [LINK_CNT_W-1:0] link_cnt_t;

  typedef struct packed {
    logic                    auto_park;
    link_cnt_t               min_links;
    logic [7:0]              park_load;
    logic [7:0]              unpark_load;
    logic [LOAD_SHIFT_W-1:0] load_shift;
    timer_t                  unpark_wait;
    logic [NUM_LINKS-1:0]    park_mask;
  } park_cfg_t;

  // ---------------------------------------------------------------------------
  // Event pulses for the counters in lfa_pwr_csr
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [NUM_CLASSES-1:0] pkt_in;
    logic [NUM_CLASSES-1:0] cell_in;
    logic admit_drop;
    logic ceiling_abort;
    logic bad_keep;
    logic short_beat;
    logic field_change;
    logic too_long;
    logic bad_dest;
  } seg_evt_t;

  typedef struct packed {
    logic restart_drop;
    logic credit_return;
    logic restart_sent;
  } icred_evt_t;

  typedef struct packed {
    logic [NUM_LINKS-1:0] hdr_fail;
    logic [NUM_LINKS-1:0] crc_fail;
    logic [NUM_LINKS-1:0] hunt_word;
    logic [NUM_LINKS-1:0] overrun;
    logic [NUM_LINKS-1:0] link_init;
  } lrx_evt_t;

  typedef struct packed {
    logic [NUM_CLASSES-1:0] pkt_out;
    logic [NUM_CLASSES-1:0] cell_out;
    logic out_of_window;
    logic no_chunk;
    logic duplicate;
    logic epoch_drop;
    logic restart_drop;
    logic late_drop;
    logic lost_cell;
    logic cut_short;
    logic restart_cut;
    logic flush_drop;
    logic owner_idle;
    logic orphan_drop;
  } rob_evt_t;

  typedef struct packed {
    logic restart_done;
    logic restart_repeat;
    logic stale_vs;
  } egrant_evt_t;

  typedef struct packed {
    logic [NUM_LINKS-1:0] park_done;
    logic [NUM_LINKS-1:0] unpark_done;
    logic [NUM_LINKS-1:0] park_retry;
    // data cells discarded before their first word was offered
    logic [NUM_LINKS-1:0][1:0] restart_drop;
    // first word of a data cell moved, with its class and last flag
    logic [NUM_LINKS-1:0] cell_out;
    logic [NUM_LINKS-1:0] pkt_out;
    class_t [NUM_LINKS-1:0] cell_cls;
  } ltx_evt_t;

endpackage
