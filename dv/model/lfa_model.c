// Lydd-FA transaction-level reference model and scoreboard, called over DPI

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "svdpi.h"

// Verilator builds this file as C++
#ifdef __cplusplus
extern "C" {
#endif

#define MAX_PORTS 4
#define NUM_CLASSES 4
#define MAX_NODES 64
#define MAX_LINKS 8
#define CELL_BYTES 256
#define MAX_PKT_BYTES 65536
#define MAX_SKIPS 64
// Fill words an adapter sends after reset and link-up, ahead of its first cell
#define FILL_WORDS (2 + 2 * CELL_BYTES / 16)
#define FILL_WORD 0xFFFFFFFFFFFFFFFFull

enum {
  CT_DATA = 0,
  CT_VOQ_STATE = 1,
  CT_GRANT = 2,
  CT_LINK_CREDIT = 3,
  CT_LINK_SYNC = 4,
  CT_PARK = 5,
  CT_PARK_ACK = 6,
  CT_UNPARK = 7,
  CT_UNPARK_ACK = 8,
  CT_LINK_INIT = 9,
  CT_LINK_INIT_ACK = 10
};

// Counter indices, as counter_e in the package
enum {
  CNT_ADMIT_DROP = 0,
  CNT_CEILING_ABORT = 1,
  CNT_BAD_KEEP = 2,
  CNT_SHORT_BEAT = 3,
  CNT_FIELD_CHANGE = 4,
  CNT_TOO_LONG = 5,
  CNT_BAD_DEST = 6,
  CNT_TX_RESTART_DROP = 7,
  CNT_CREDIT_RETURN = 8,
  CNT_RESTART_SENT = 9,
  CNT_LINK_INIT = 14,
  CNT_HDR_FAIL = 10,
  CNT_CRC_FAIL = 11,
  CNT_HUNT_WORD = 12,
  CNT_OVERRUN = 13,
  CNT_OUT_OF_WINDOW = 15,
  CNT_NO_CHUNK = 16,
  CNT_DUPLICATE = 17,
  CNT_EPOCH_DROP = 18,
  CNT_RX_RESTART_DROP = 19,
  CNT_LATE_DROP = 20,
  CNT_LOST_CELL = 21,
  CNT_CUT_SHORT = 22,
  CNT_FLUSH_DROP = 23,
  CNT_OWNER_IDLE = 24,
  CNT_ORPHAN_DROP = 25,
  CNT_RESTART_DONE = 26,
  CNT_RESTART_REPEAT = 27,
  CNT_STALE_VS = 28,
  CNT_RESTART_CUT = 55,
  CNT_PKT_IN0 = 32,
  CNT_CELL_IN0 = 36,
  CNT_CELL_OUT0 = 40,
  CNT_PKT_DELIVERED0 = 44,
  CNT_CELL_DELIVERED0 = 48,
  CNT_PARK_DONE = 52,
  CNT_UNPARK_DONE = 53,
  CNT_PARK_RETRY = 54,
  CNT_PKT_OUT0 = 56,
  NUM_COUNTERS = 60
};

enum { PKT_QUEUED, PKT_SENDING, PKT_SENT, PKT_DROPPED, PKT_DELIVERED };
enum { CELL_IN_FLIGHT, CELL_ARRIVED };
enum { LINK_INIT_STATE, LINK_UP_STATE };

typedef struct packet {
  uint8_t *data;
  int length;    // bytes accepted at ingress so far, or the truncated length
  int capacity;
  int complete;  // no more bytes will join
  int truncated; // ends cut short because of a malformed beat
  int ceiling_cut;
  int cut;
  int status;
  int cls;
  int source_port;
  int optional;  // may be lost or cut short (restart of either end)
  long clears;   // link clears of its source port before it was admitted
  long number;
  struct packet *next;
} packet_t;

typedef struct cell {
  int generation;
  long fate;  // index of its record in the flow's fates
  long sent_cycle;
  uint16_t seq;
  int epoch;
  int length;
  int first;
  int last;
  int aborted;
  int state;
  packet_t *packet;
  uint8_t payload[CELL_BYTES];
  struct cell *next;
} cell_t;

// A data cell seen on one link ahead of an earlier cell still on another link waits here, so the
// cells of a flow are matched to host packets in sequence order whatever the spraying did.
typedef struct stash {
  uint16_t seq;
  long cycle;
  long offer;
  long arrive_cycle;
  int count;
  int arrived;
  int dest_port;
  uint64_t words[2 + 2 * 16];
  struct stash *next;
} stash_t;

// What became of one data cell a source sent, in sequence order since the flow last restarted
typedef struct {
  uint16_t seq;
  uint8_t first;
  uint8_t last;
  uint8_t arrived;
  long tx_cycle;
  long rx_cycle;
} fate_t;

typedef struct {
  // packets in host order
  packet_t *head;
  packet_t *tail;
  packet_t *tx_packet;
  int tx_offset;

  // source view
  int synced;
  int epoch;
  uint16_t next_seq;
  uint16_t grant_at_source;
  uint16_t skip_from[MAX_SKIPS];
  uint16_t skip_to[MAX_SKIPS];
  int skip_count;

  // destination view
  int dest_epoch;
  int dest_synced;
  uint16_t grant_issued;

  // cells sent and not yet delivered, in sequence order
  cell_t *cells_head;
  cell_t *cells_tail;

  // credit terms in cells
  long cells_sent;
  long cells_skipped;
  long cells_arrived;
  long cells_delivered;
  int ever_synced;
  int generation;
  uint16_t last_vs_sent;
  uint16_t last_vs_demand;
  // Last credit return sent, so that its repeats are not counted again
  int return_valid;
  int return_epoch;
  uint16_t return_skip;
  uint16_t return_sent;
  long adopt_cycle;
  long restart_cycle;
  stash_t *stash;
  int orphans;  // cells after a gap at the source, up to the next first cell
  fate_t *fates;
  long fate_count;
  long fate_capacity;
} flow_t;

typedef struct {
  int words;
  int total;
  int hunting;
  int misrouted;
  int fill_seen;
  uint64_t buffer[2 + 2 * 16];
  // Cycle in which each of the first two words was first offered on the transmit port
  long offer[2];
} framer_t;

typedef struct {
  framer_t framer[2];
  int adapter_state;
  int switch_state;
  uint16_t adapter_sent[NUM_CLASSES];
  uint16_t adapter_limit[NUM_CLASSES];
  uint16_t switch_sent[NUM_CLASSES];
  uint16_t adapter_advertised[NUM_CLASSES];
  int advertised_valid;
  uint16_t adapter_init_number;
  uint16_t switch_init_number;
} link_t;

typedef struct {
  int open;
  packet_t *packet;
  int dest;
  int tid;
  int user;
  int dead;
  int ghost;
  int ghost_bytes;
} ingress_ctx_t;

typedef struct {
  int open;
  int source;
  int cell_offset;
  cell_t *cell;
  packet_t *packet;
  flow_t *flow;
  int bytes;
} egress_ctx_t;

typedef struct {
  int node;
  uint64_t peer_mask;
  int enabled;
  int alloc[NUM_CLASSES];
  ingress_ctx_t ingress[NUM_CLASSES];
  egress_ctx_t egress[NUM_CLASSES];
  int last_egress_class;
  link_t link[MAX_LINKS];
  long predicted[NUM_COUNTERS];  // counts the model can predict exactly
  long inferred_admit_drop;
  long inferred_optional;
  long inferred_ceiling_abort;
  // Inferred drops when a checkpoint began to read the counters. Later inferences may be ahead of them.
  long snapshot_admit_drop;
  long snapshot_ceiling_abort;
  long loss_cut;
  long loss_missing;
  long egress_packets;
  int answered_epoch[MAX_NODES];
  // Since the last reset: link-up drops, receive framing that a reset cut in mid-cell, the cells
  // and words the receive framer saw, and the park cells each way
  long link_events;
  long link_clears;
  long rx_data_cells;
  long rx_misrouted;
  int node_register;
  long rx_hunts;
  long rx_hunt_words;
  long rx_crc_fail;
  long park_sent;
  long unpark_sent;
  long park_ack_rx;
  long unpark_ack_rx;
} port_t;

static int small_build;
static int beat_bytes;
static int node_bits;
static int rob_chunks;
static int strict_mode = 1;
static int num_ports = 2;
// In a run with fabric loss, a cell still in flight after this many cycles is taken as lost
static long loss_stale;
// Granules of class 0 credit the switch model may take beyond what an adapter advertised
static int switch_overdraw;
static port_t ports[MAX_PORTS];
static flow_t flows[MAX_PORTS][MAX_NODES][NUM_CLASSES];
static long packet_number;
static long model_cycle;
// Epoch carried by the last VOQ_STATE restart, by source and destination
static int restart_request_epoch[MAX_NODES][MAX_NODES];
static long guard_time[MAX_PORTS];
// After a reset that a test armed, no restart message may leave before 2 x GUARD_TIME
static int holdoff_armed[MAX_PORTS];
static long holdoff_until[MAX_PORTS];
// A hold-off breach is reported at once but fails the run only at its end, so the rest of the run
// still shows what the breach led to.
static long holdoff_breaches[MAX_PORTS];
static long max_rob_chunks_seen;
// Arrivals at a destination ahead of an earlier cell of their flow, and the widest spread seen
static long reorder_arrivals;
// An adapter that cleared an UP link, which discards the cells committed to it uncounted
static int cleared_up[MAX_PORTS];
// Counters software cleared since the last reset, which the conservation of cells cannot use
static int counter_cleared[MAX_PORTS][NUM_COUNTERS];
static long max_reorder_spread;
static long insertions;
static char error_text[1024];
// The end-of-run checks of control messages, park handshakes, receive errors and cell fates
static int event_checks;
// The exact loss counters of m_check_fates, for runs without restarts
static int fate_checks;
// Send and arrival cycles of a cell that waited in the stash, for its fate record
static long stash_tx_cycle = -1;
static long stash_rx_cycle = -1;

// Cycle in which the transmit word now moving was first offered, and the same for the first word
// of the cell now handled
static long word_offer_cycle;
static long cell_offer_cycle;

// A block disable or peer clear, by adapter and peer. From quiet_from on, no data cell, VOQ_STATE
// or GRANT built before it may be offered to the peer. The source side stays quiet until it adopts
// a new epoch from the peer, the destination side until it answers a restart of the peer with a
// new epoch. After that, each side still sends nothing of the old epoch until its next restart.
typedef struct {
  long from;
  long write_cycle;
  int source;
  int source_after;
  int source_epoch;
  int dest;
  int dest_after;
  int dest_epoch;
} quiet_t;
static quiet_t quiet[MAX_PORTS][MAX_NODES];

// A ghost node is enabled as a peer but never answers, so its packets only fill the ingress buffer and
// admission, ceilings and cell counts for it follow from the host beats alone.
static int ghost[MAX_NODES];
// STANDING of each adapter, and the STANDING that each source took from the restart_ack it
// adopted from a destination, or -1 before the first adopt
static int standing_chunks[MAX_PORTS];
static int learned_standing[MAX_PORTS][MAX_NODES];
static int ghost_occupancy[MAX_PORTS][NUM_CLASSES];

// Shared-buffer admission: per-class reserves, a class limit and a VOQ limit against the free
// shared slots. Ghost traffic never leaves, so its decisions follow from the host beats alone,
// provided the other traffic of the port stays within its class reserves.
typedef struct {
  long cycle;
  int cls;
  int shared;
} take_t;

static int reserve_slots[MAX_PORTS][NUM_CLASSES];
static int class_shift[MAX_PORTS][NUM_CLASSES];
static int voq_shift[MAX_PORTS][NUM_CLASSES];
static take_t recent_takes[MAX_PORTS][4];
static int ghost_voq_cells[MAX_PORTS][MAX_NODES][NUM_CLASSES];
// First cycle in which the queued cells of a ghost VOQ reached its limit, or -1
static long ghost_voq_over[MAX_PORTS][MAX_NODES][NUM_CLASSES];
static long voq_evaluated[MAX_PORTS];
// Decisions that fell inside the window in which the VOQ check may go either way
static long ambiguous_decisions[MAX_PORTS];

// A clear of one of the source's links discards the cells committed to it uncounted, so a
// packet admitted before a clear may vanish whole without reaching the fabric
static int admit_optional(const port_t *self, const packet_t *packet) {
  return packet->optional || packet->clears != self->link_clears;
}

static int fail(const char *format, ...) {
  va_list args;
  va_start(args, format);
  vsnprintf(error_text, sizeof(error_text), format, args);
  va_end(args);
  return 1;
}

const char *m_error(void) { return error_text; }

static int port_of_node(int node) {
  for (int port = 0; port < num_ports; port++) {
    if (ports[port].node == node) return port;
  }
  return -1;
}

static int chunk_lt(uint16_t a, uint16_t b) { return ((uint16_t)(a - b) & 0x2000) != 0; }
static int count_le(uint16_t a, uint16_t b) { return (int16_t)(uint16_t)(b - a) >= 0; }

static void flow_reset_source(flow_t *flow) {
  while (flow->stash) {
    stash_t *entry = flow->stash;
    flow->stash = entry->next;
    free(entry);
  }
  flow->next_seq = 0;
  flow->grant_at_source = 0;
  flow->skip_count = 0;
  flow->cells_sent = 0;
  flow->cells_skipped = 0;
  flow->cells_arrived = 0;
  flow->cells_delivered = 0;
  flow->orphans = 0;
  flow->fate_count = 0;
  flow->return_valid = 0;
}

static void free_cells(flow_t *flow) {
  cell_t *cell = flow->cells_head;
  while (cell) {
    cell_t *next = cell->next;
    free(cell);
    cell = next;
  }
  flow->cells_head = flow->cells_tail = NULL;
}

// Setup
void m_init(int small, int strict, int port_count) {
  num_ports = port_count;
  loss_stale = 0;
  switch_overdraw = 0;
  small_build = small;
  beat_bytes = small ? 16 : 32;
  node_bits = small ? 4 : 6;
  rob_chunks = small ? 32 : 128;
  strict_mode = strict;
  memset(ports, 0, sizeof(ports));
  memset(flows, 0, sizeof(flows));
  for (int port = 0; port < num_ports; port++) {
    ports[port].node = -1;
    ports[port].last_egress_class = -1;
    for (int cls = 0; cls < NUM_CLASSES; cls++) {
      ports[port].alloc[cls] = 32;
    }
  }
  memset(ghost, 0, sizeof(ghost));
  for (int port = 0; port < MAX_PORTS; port++) {
    standing_chunks[port] = 1;
    for (int node = 0; node < MAX_NODES; node++) learned_standing[port][node] = -1;
  }
  reorder_arrivals = 0;
  memset(cleared_up, 0, sizeof(cleared_up));
  memset(counter_cleared, 0, sizeof(counter_cleared));
  memset(quiet, 0, sizeof(quiet));
  word_offer_cycle = 0;
  cell_offer_cycle = 0;
  max_reorder_spread = 0;
  memset(holdoff_armed, 0, sizeof(holdoff_armed));
  memset(holdoff_until, 0, sizeof(holdoff_until));
  memset(holdoff_breaches, 0, sizeof(holdoff_breaches));
  memset(ghost_occupancy, 0, sizeof(ghost_occupancy));
  memset(recent_takes, 0, sizeof(recent_takes));
  memset(ghost_voq_cells, 0, sizeof(ghost_voq_cells));
  memset(ghost_voq_over, 0xff, sizeof(ghost_voq_over));
  memset(voq_evaluated, 0, sizeof(voq_evaluated));
  memset(ambiguous_decisions, 0, sizeof(ambiguous_decisions));
  for (int port = 0; port < MAX_PORTS; port++) {
    for (int cls = 0; cls < NUM_CLASSES; cls++) {
      reserve_slots[port][cls] = cls == 3 ? (small ? 16 : 64) : (small ? 8 : 32);
      class_shift[port][cls] = 6;
      voq_shift[port][cls] = 5;
    }
    for (int index = 0; index < 4; index++) recent_takes[port][index].cycle = -100;
  }
  error_text[0] = 0;
}

void m_set_strict(int strict) { strict_mode = strict; }

void m_set_event_checks(int on) { event_checks = on; }

void m_config(int port, int node, long long peer_mask, int enabled) {
  ports[port].node = node;
  ports[port].peer_mask = (uint64_t)peer_mask;
  ports[port].enabled = enabled;
}

// A write to NODE_ID in its access cycle. Headers taken in that cycle still see the old value.
void m_node_written(int port, int value) { ports[port].node_register = value & ((1 << node_bits) - 1); }

void m_set_alloc(int port, int cls, int granules) { ports[port].alloc[cls] = granules; }

void m_set_guard(int port, int cycles) { guard_time[port] = cycles; }

void m_set_standing(int port, int chunks) { standing_chunks[port] = chunks & 7; }

void m_arm_holdoff(int port) { holdoff_armed[port] = 1; }

static int holdoff_check(int port, const char *what, int peer) {
  if (model_cycle >= holdoff_until[port]) return 0;
  if (holdoff_breaches[port]++ < 4)
    printf("ERROR: model: node %d sent %s to node %d %ld cycles before its hold-off ended\n", ports[port].node,
           what, peer, holdoff_until[port] - model_cycle);
  return 0;
}

void m_set_ghost(int node) { ghost[node & (MAX_NODES - 1)] = 1; }

void m_set_cycle(long long cycle) { model_cycle = (long)cycle; }

// RESERVE[c] and ADMIT_SHIFT[c] as programmed, a negative value keeping the one before
void m_set_admission(int port, int cls, int reserve, int shift) {
  if (reserve >= 0) reserve_slots[port][cls] = reserve;
  if (shift >= 0) {
    class_shift[port][cls] = shift & 0xf;
    voq_shift[port][cls] = (shift >> 8) & 0xf;
  }
}

static int ibuf_slots(void) { return small_build ? 256 : 1024; }

static int voq_count(void) { return (small_build ? 16 : 64) * NUM_CLASSES; }

static long scale(int shift, long value) { return (value << shift) >> 4; }

// Ghost slots held per class at the start of a cycle
static void occupancy_at(int port, long cycle, int occupancy[NUM_CLASSES]) {
  for (int cls = 0; cls < NUM_CLASSES; cls++) occupancy[cls] = ghost_occupancy[port][cls];
  for (int index = 0; index < 4; index++) {
    if (recent_takes[port][index].cycle >= cycle) occupancy[recent_takes[port][index].cls]--;
  }
}

// Free shared slots at the start of a cycle
static long shared_free_at(int port, long cycle) {
  int occupancy[NUM_CLASSES];
  long held = 0;
  occupancy_at(port, cycle, occupancy);
  for (int cls = 0; cls < NUM_CLASSES; cls++)
    held += occupancy[cls] > reserve_slots[port][cls] ? occupancy[cls] : reserve_slots[port][cls];
  return held >= ibuf_slots() ? 0 : ibuf_slots() - held;
}

// A later cell finds a slot: the class reserve has room, or F of two cycles ago is above the shared
// takes since and the class is within its limit plus the headroom of IBUF_SLOTS / 16
static int slot_room(int port, int cls) {
  int occupancy[NUM_CLASSES];
  int shared_takes = 0;
  if (ghost_occupancy[port][cls] < reserve_slots[port][cls]) return 1;
  for (int index = 0; index < 4; index++) {
    take_t *take = &recent_takes[port][index];
    if (take->shared && take->cycle >= model_cycle - 2 && take->cycle < model_cycle) shared_takes++;
  }
  occupancy_at(port, model_cycle - 2, occupancy);
  long free_slots = shared_free_at(port, model_cycle - 2);
  long use = occupancy[cls] - reserve_slots[port][cls];
  if (use < 0) use = 0;
  return free_slots > shared_takes && use < scale(class_shift[port][cls], free_slots) + ibuf_slots() / 16;
}

static void take_slot(int port, int cls) {
  for (int index = 0; index < 3; index++) recent_takes[port][index] = recent_takes[port][index + 1];
  recent_takes[port][3].cycle = model_cycle;
  recent_takes[port][3].cls = cls;
  recent_takes[port][3].shared = ghost_occupancy[port][cls] >= reserve_slots[port][cls];
  ghost_occupancy[port][cls]++;
}

// First cycle in which each ghost VOQ holds at least its limit, evaluated up to a cycle. Between
// host beats nothing changes but F, which settles three cycles after the last take.
static void voq_limits_until(int port, long cycle) {
  long first = voq_evaluated[port] + 1;
  if (first < cycle - 3) first = cycle - 3;
  for (long at = first; at <= cycle; at++) {
    long free_slots = shared_free_at(port, at - 2);
    for (int node = 0; node < MAX_NODES; node++) {
      if (!ghost[node]) continue;
      for (int cls = 0; cls < NUM_CLASSES; cls++) {
        if (ghost_voq_over[port][node][cls] >= 0 || ghost_voq_cells[port][node][cls] == 0) continue;
        if (ghost_voq_cells[port][node][cls] >= scale(voq_shift[port][cls], free_slots))
          ghost_voq_over[port][node][cls] = at;
      }
    }
  }
  voq_evaluated[port] = cycle;
}

// Decision for the first beat of a ghost packet under the shared-buffer rule
static int shared_admit(int port, int node, int cls) {
  int occupancy[NUM_CLASSES];
  int shared_takes = 0;
  voq_limits_until(port, model_cycle - 1);
  if (ghost_occupancy[port][cls] < reserve_slots[port][cls]) return 1;
  occupancy_at(port, model_cycle - 2, occupancy);
  long free_slots = shared_free_at(port, model_cycle - 2);
  long use = occupancy[cls] - reserve_slots[port][cls];
  if (use < 0) use = 0;
  for (int index = 0; index < 4; index++) {
    take_t *take = &recent_takes[port][index];
    if (take->shared && take->cycle >= model_cycle - 2 && take->cycle < model_cycle) shared_takes++;
  }
  if (use >= scale(class_shift[port][cls], free_slots) || free_slots <= shared_takes) return 0;
  long over = ghost_voq_over[port][node][cls];
  if (over < 0 || model_cycle <= over) return 1;
  if (model_cycle >= over + voq_count() + 16) return 0;
  ambiguous_decisions[port]++;
  printf("model: node %d class %d to ghost %d decided at cycle %ld, %ld cycles after its VOQ reached the limit\n",
         ports[port].node, cls, node, model_cycle, model_cycle - over);
  return 1;
}

void m_adapter_reset(int port) {
  port_t *self = &ports[port];
  if (holdoff_armed[port]) holdoff_until[port] = model_cycle + 2 * guard_time[port];
  standing_chunks[port] = 1;
  for (int node = 0; node < MAX_NODES; node++) learned_standing[port][node] = -1;
  // The switch carries on with a cell it was sending to us, and the receiver, framing afresh, takes
  // its next words as a header. We restart both framers, so a cut cell is hunted past as there.
  for (int link = 0; link < MAX_LINKS; link++) {
    link_t *state = &self->link[link];
    memset(state->framer, 0, sizeof(state->framer));
    state->adapter_state = LINK_INIT_STATE;
    memset(state->adapter_sent, 0, sizeof(state->adapter_sent));
    memset(state->adapter_limit, 0, sizeof(state->adapter_limit));
    memset(state->switch_sent, 0, sizeof(state->switch_sent));
    state->advertised_valid = 0;
  }
  for (int cls = 0; cls < NUM_CLASSES; cls++) {
    ingress_ctx_t *ingress = &self->ingress[cls];
    if (ingress->open && ingress->packet) {
      ingress->packet->complete = 1;
      ingress->packet->optional = 1;
    }
    memset(ingress, 0, sizeof(*ingress));
    memset(&self->egress[cls], 0, sizeof(self->egress[cls]));
  }
  self->last_egress_class = -1;
  memset(self->predicted, 0, sizeof(self->predicted));
  memset(counter_cleared[port], 0, sizeof(counter_cleared[port]));
  memset(quiet[port], 0, sizeof(quiet[port]));
  self->inferred_admit_drop = 0;
  self->inferred_optional = 0;
  self->inferred_ceiling_abort = 0;
  self->loss_cut = 0;
  self->egress_packets = 0;
  memset(self->answered_epoch, 0, sizeof(self->answered_epoch));
  self->link_events = 0;
  self->link_clears = 0;
  self->rx_data_cells = 0;
  self->rx_misrouted = 0;
  self->node_register = 0;
  self->rx_hunts = 0;
  self->rx_hunt_words = 0;
  self->rx_crc_fail = 0;
  self->park_sent = 0;
  self->unpark_sent = 0;
  self->park_ack_rx = 0;
  self->unpark_ack_rx = 0;

  // flows from this adapter and towards it start again
  for (int node = 0; node < MAX_NODES; node++) {
    for (int cls = 0; cls < NUM_CLASSES; cls++) {
      flow_t *flow = &flows[port][node][cls];
      for (packet_t *packet = flow->head; packet; packet = packet->next) {
        packet->optional = 1;
        if (packet->status == PKT_QUEUED || packet->status == PKT_SENDING) packet->status = PKT_DROPPED;
      }
      flow->tx_packet = NULL;
      flow->synced = 0;
      flow->generation++;
      flow_reset_source(flow);
    }
  }
  for (int other = 0; other < num_ports; other++) {
    if (other == port || self->node < 0) continue;
    for (int cls = 0; cls < NUM_CLASSES; cls++) {
      flow_t *flow = &flows[other][self->node][cls];
      for (packet_t *packet = flow->head; packet; packet = packet->next) packet->optional = 1;
      flow->dest_synced = 0;
      free_cells(flow);
    }
  }
}

// The switch restarts its own link logic while link-up stays high
void m_link_restart(int port, int link) {
  link_t *state = &ports[port].link[link];
  ports[port].link_clears++;
  memset(state->switch_sent, 0, sizeof(state->switch_sent));
  state->advertised_valid = 0;
  state->switch_state = LINK_INIT_STATE;
}

void m_link_down(int port, int link) {
  link_t *state = &ports[port].link[link];
  ports[port].link_events++;
  ports[port].link_clears++;
  memset(state->framer, 0, sizeof(state->framer));
  state->adapter_state = LINK_INIT_STATE;
  state->switch_state = LINK_INIT_STATE;
}

// Ingress segmentation
static int keep_bytes(uint32_t keep, int *contiguous) {
  int count = 0;
  while (count < beat_bytes && (keep >> count & 1u)) count++;
  uint32_t mask = beat_bytes == 32 ? 0xFFFFFFFFu : ((1u << beat_bytes) - 1);
  uint32_t expected = count == 32 ? 0xFFFFFFFFu : ((1u << count) - 1);
  *contiguous = (keep & mask) == expected;
  return count;
}

static uint8_t beat_byte(const svBitVecVal *data, int index) {
  return (uint8_t)(data[index / 4] >> (8 * (index % 4)));
}

static void packet_append(packet_t *packet, const svBitVecVal *data, int count) {
  if (packet->length + count > packet->capacity) {
    int capacity = packet->capacity ? packet->capacity : 1024;
    while (capacity < packet->length + count) capacity *= 2;
    packet->data = (uint8_t *)realloc(packet->data, capacity);
    packet->capacity = capacity;
  }
  for (int index = 0; index < count; index++) packet->data[packet->length + index] = beat_byte(data, index);
  packet->length += count;
}

int m_ingress_beat(int port, const svBitVecVal *data, int keep, int last, int tid, int tdest, int tuser) {
  port_t *self = &ports[port];
  int contiguous;
  int count = keep_bytes((uint32_t)keep, &contiguous);
  ingress_ctx_t *ctx = &self->ingress[tid & 3];

  // First beat: a malformed one drops the whole packet
  if (!ctx->open) {
    memset(ctx, 0, sizeof(*ctx));
    ctx->open = !last;
    ctx->dest = tdest;
    ctx->tid = tid;
    ctx->user = tuser;
    int cause = -1;
    if (tid != tuser) cause = CNT_FIELD_CHANGE;
    else if (!contiguous || count == 0) cause = CNT_BAD_KEEP;
    else if (!last && count != beat_bytes) cause = CNT_SHORT_BEAT;
    else if (!((self->peer_mask >> tdest) & 1u)) cause = CNT_BAD_DEST;
    if (cause >= 0) {
      self->predicted[cause]++;
      ctx->dead = 1;
      return 0;
    }
    if (ghost[tdest & (MAX_NODES - 1)]) {
      int node = tdest & (MAX_NODES - 1);
      ctx->ghost = 1;
      if (!shared_admit(port, node, tid & 3)) {
        self->inferred_admit_drop++;
        ctx->dead = 1;
        return 0;
      }
      take_slot(port, tid & 3);
      if (last) ghost_voq_cells[port][node][tid & 3]++;
      voq_limits_until(port, model_cycle);
      self->predicted[CNT_PKT_IN0 + (tid & 3)]++;
      self->predicted[CNT_CELL_IN0 + (tid & 3)]++;
      ctx->ghost_bytes = count;
      return 0;
    }
    flow_t *flow = &flows[port][tdest][tid & 3];
    packet_t *packet = (packet_t *)calloc(1, sizeof(packet_t));
    packet->number = packet_number++;
    packet->status = PKT_QUEUED;
    packet->cls = tid & 3;
    packet->source_port = port;
    packet->clears = self->link_clears;
    self->predicted[CNT_PKT_IN0 + packet->cls]++;
    packet_append(packet, data, count);
    packet->complete = last;
    if (flow->tail) flow->tail->next = packet;
    else flow->head = packet;
    flow->tail = packet;
    ctx->packet = packet;
    return 0;
  }

  // Later beats
  if (last) ctx->open = 0;
  if (ctx->dead) return 0;
  if (ctx->ghost) {
    int cls = tid & 3;
    int node = ctx->dest & (MAX_NODES - 1);
    voq_limits_until(port, model_cycle - 1);
    if (ctx->ghost_bytes % CELL_BYTES == 0) {
      // The held cell joins its queue, aborted when the next cell finds no slot
      ghost_voq_cells[port][node][cls]++;
      if (!slot_room(port, cls)) {
        self->inferred_ceiling_abort++;
        ctx->dead = 1;
        voq_limits_until(port, model_cycle);
        return 0;
      }
      take_slot(port, cls);
      self->predicted[CNT_CELL_IN0 + cls]++;
    }
    if (last) ghost_voq_cells[port][node][cls]++;
    voq_limits_until(port, model_cycle);
    ctx->ghost_bytes += count;
    return 0;
  }
  packet_t *packet = ctx->packet;
  int cause = -1;
  if (tdest != ctx->dest || tuser != tid) cause = CNT_FIELD_CHANGE;
  else if (!contiguous || count == 0) cause = CNT_BAD_KEEP;
  else if (!last && count != beat_bytes) cause = CNT_SHORT_BEAT;
  else if (packet->length + count > MAX_PKT_BYTES) cause = CNT_TOO_LONG;
  if (cause >= 0) {
    self->predicted[cause]++;
    ctx->dead = 1;
    if (!packet->complete) {
      packet->truncated = 1;
      packet->complete = 1;
    }
    return 0;
  }
  if (!packet->complete) {
    packet_append(packet, data, count);
    if (last) packet->complete = 1;
  }
  return 0;
}

// Cell framing and link credit
static uint8_t cell_byte(const uint64_t *words, int index) {
  return (uint8_t)(words[index / 8] >> (8 * (index % 8)));
}

static uint8_t header_check(const uint64_t *words) {
  uint8_t crc = 0xFF;
  for (int index = 0; index < 11; index++) {
    crc ^= cell_byte(words, index);
    for (int bit = 0; bit < 8; bit++) crc = (crc & 0x80) ? (uint8_t)((crc << 1) ^ 0x07) : (uint8_t)(crc << 1);
  }
  return crc;
}

static uint64_t header_bits(const uint64_t *words, int low, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    int position = low + bit;
    uint64_t word = words[position / 64];
    value |= ((word >> (position % 64)) & 1ull) << bit;
  }
  return value;
}

typedef struct {
  int type;
  int cls;
  int epoch;
  int dst;
  int src;
  uint16_t seq;
  int length;
  int first;
  int last;
  int aborted;
  uint16_t sent;
  uint16_t demand;
  uint16_t skip;
  int restart;
  int restart_ack;
  uint16_t grant_edge;
  uint16_t sent_edge;
  int link;
  uint16_t count[NUM_CLASSES];
} header_t;

static void decode_header(const uint64_t *words, header_t *header) {
  memset(header, 0, sizeof(*header));
  header->type = (int)header_bits(words, 0, 4);
  header->cls = (int)header_bits(words, 4, 2);
  header->epoch = (int)header_bits(words, 6, 2);
  header->dst = (int)header_bits(words, 8, 8);
  header->src = (int)header_bits(words, 16, 8);
  header->seq = (uint16_t)header_bits(words, 24, 16);
  header->length = (int)header_bits(words, 40, 8) + 1;
  header->first = (int)header_bits(words, 48, 1);
  header->last = (int)header_bits(words, 49, 1);
  header->aborted = (int)header_bits(words, 50, 1);
  header->sent = (uint16_t)header_bits(words, 24, 16);
  header->demand = (uint16_t)header_bits(words, 40, 16);
  header->skip = (uint16_t)header_bits(words, 56, 16);
  header->restart = (int)header_bits(words, 72, 1);
  header->grant_edge = (uint16_t)header_bits(words, 24, 14);
  header->sent_edge = (uint16_t)header_bits(words, 40, 16);
  header->restart = header->type == CT_GRANT ? (int)header_bits(words, 38, 1) : header->restart;
  header->restart_ack = (int)header_bits(words, 39, 1);
  header->link = (int)header_bits(words, 8, 8);
  for (int cls = 0; cls < NUM_CLASSES; cls++) header->count[cls] = (uint16_t)header_bits(words, 24 + 16 * cls, 16);
}

static int cell_words(const header_t *header) {
  return header->type == CT_DATA ? 2 + 2 * ((header->length + 15) / 16) : 2;
}

static int cell_cost(const header_t *header, int *cls) {
  if (header->type == CT_DATA) {
    *cls = header->cls;
    return 1 + (header->length + 15) / 16;
  }
  if (header->type == CT_VOQ_STATE || header->type == CT_GRANT) {
    *cls = 3;
    return 1;
  }
  *cls = -1;
  return 0;
}

static int skip_ranges(flow_t *flow) {
  int moved = 1;
  while (moved) {
    moved = 0;
    for (int index = 0; index < flow->skip_count; index++) {
      if (flow->skip_from[index] == flow->next_seq) {
        flow->cells_skipped += (uint16_t)(flow->skip_to[index] - flow->skip_from[index]);
        flow->next_seq = flow->skip_to[index];
        flow->skip_from[index] = flow->skip_from[--flow->skip_count];
        flow->skip_to[index] = flow->skip_to[flow->skip_count];
        moved = 1;
        break;
      }
    }
  }
  return 0;
}

// Invariant 2: issued = outstanding + in flight + consumed, per flow in cells. Issued and the next
// sequence number wrap, so outstanding is taken in serial arithmetic.
static int check_credit(flow_t *flow, int port, int dest, int cls) {
  int outstanding = (int16_t)(uint16_t)((uint16_t)(flow->grant_at_source << 2) - flow->next_seq);
  long in_flight = flow->cells_sent - flow->cells_arrived;
  if (outstanding < 0)
    return fail("credit: source %d to node %d class %d sent seq %u beyond grant edge %u", ports[port].node, dest,
                cls, (unsigned)(uint16_t)(flow->next_seq - 1), flow->grant_at_source);
  if (in_flight < 0) return fail("credit: node %d class %d flow has more arrivals than sends", dest, cls);
  return 0;
}

// Invariant 3: reorder occupancy within granted chunks, per destination
static int check_occupancy(int dest_port) {
  int dest_node = ports[dest_port].node;
  // Across a restart the flushed chunks are not visible here, so only the per-cell grant check applies
  if (!strict_mode) return 0;
  long held_chunks = 0;
  long occupancy_cells = 0;
  for (int source_port = 0; source_port < num_ports; source_port++) {
    for (int cls = 0; cls < NUM_CLASSES; cls++) {
      flow_t *flow = &flows[source_port][dest_node][cls];
      if (!flow->dest_synced) continue;
      uint16_t edge = flow->cells_head ? flow->cells_head->seq : flow->next_seq;
      uint16_t released = (uint16_t)(edge >> 2) & 0x3FFF;
      long held = (uint16_t)(flow->grant_issued - released) & 0x3FFF;
      long waiting = flow->cells_arrived - flow->cells_delivered;
      if (waiting > 4 * held + 4)
        return fail("occupancy: node %d class %d holds %ld cells in %ld granted chunks", dest_node, cls, waiting,
                    held);
      held_chunks += held;
      occupancy_cells += waiting;
    }
  }
  if (held_chunks > max_rob_chunks_seen) max_rob_chunks_seen = held_chunks;
  // The egress pipeline holds up to two chunks that the reorder buffer has already freed.
  if (held_chunks > rob_chunks + 2)
    return fail("occupancy: node %d has %ld chunks granted and not released (buffer %d)", dest_node, held_chunks,
                rob_chunks);
  if (occupancy_cells > 4 * (held_chunks + 2))
    return fail("occupancy: node %d holds %ld cells beyond granted bytes", dest_node, occupancy_cells);
  return 0;
}

static long add_fate(flow_t *flow, const header_t *header) {
  if (flow->fate_count == flow->fate_capacity) {
    flow->fate_capacity = flow->fate_capacity ? 2 * flow->fate_capacity : 256;
    flow->fates = (fate_t *)realloc(flow->fates, flow->fate_capacity * sizeof(fate_t));
  }
  fate_t *fate = &flow->fates[flow->fate_count];
  memset(fate, 0, sizeof(*fate));
  fate->seq = header->seq;
  fate->first = (uint8_t)header->first;
  fate->last = (uint8_t)header->last;
  fate->tx_cycle = stash_tx_cycle >= 0 ? stash_tx_cycle : model_cycle;
  return flow->fate_count++;
}

// A cell first offered before a quiet began had started, so it may leave whenever its link takes it
static int started_before_quiet(int port, const header_t *header) {
  const quiet_t *state = &quiet[port][header->dst & (MAX_NODES - 1)];
  return state->from && cell_offer_cycle < state->from && header->epoch == state->source_epoch;
}

static int source_data_cell_ordered(int port, const header_t *header, const uint64_t *words) {
  port_t *self = &ports[port];
  if (header->src != self->node) return fail("data cell from node %d carries src %d", self->node, header->src);
  if (header->dst >= MAX_NODES || port_of_node(header->dst) < 0 || !((self->peer_mask >> header->dst) & 1u))
    return fail("data cell to node %d that is not an enabled peer", header->dst);
  flow_t *flow = &flows[port][header->dst][header->cls];
  // A cell handed to the link transmitter before the restart may still leave after it, behind a full
  // cell and the link-local cells of its link. The destination drops it by its old epoch.
  int in_pipeline = flow->ever_synced && model_cycle - flow->restart_cycle < 256;
  int started = started_before_quiet(port, header);
  // The source has already adopted a new epoch, and the packet of this old cell was dropped then
  if (started && header->epoch != flow->epoch) return 0;
  if (!flow->synced && !in_pipeline && !started)
    return fail("data cell to node %d class %d seq %u epoch %d before restart was answered (%ld cycles after the restart began)",
                header->dst, header->cls, header->seq, header->epoch, model_cycle - flow->restart_cycle);
  if (header->epoch != flow->epoch)
    return fail("data cell epoch %d, flow epoch %d (node %d class %d)", header->epoch, flow->epoch, header->dst,
                header->cls);
  skip_ranges(flow);
  if (header->seq != flow->next_seq)
    return fail("data cell to node %d class %d seq %u, expected %u", header->dst, header->cls, header->seq,
                flow->next_seq);
  uint16_t chunk = (header->seq >> 2) & 0x3FFF;
  if (!chunk_lt(chunk, flow->grant_at_source))
    return fail("data cell to node %d class %d seq %u outside grant edge %u", header->dst, header->cls, header->seq,
                flow->grant_at_source);

  // Cells after a cell abandoned at the source belong to a broken packet and cannot be placed
  if (flow->orphans && header->first) flow->orphans = 0;
  if (flow->orphans) {
    flow->next_seq++;
    flow->cells_sent++;
    self->predicted[CNT_CELL_IN0 + header->cls]++;
    return 0;
  }

  // Find the packet this cell belongs to; packets passed over were dropped at admission
  uint8_t payload[CELL_BYTES];
  for (int index = 0; index < header->length; index++) payload[index] = cell_byte(words, 12 + index);
  for (int index = header->length; index < 16 * ((header->length + 15) / 16); index++) {
    if (cell_byte(words, 12 + index) != 0) return fail("data cell padding byte %d not zero", index);
  }
  packet_t *packet = flow->tx_packet;
  if (!header->first && !packet) return fail("data cell class %d seq %u continues no packet", header->cls, header->seq);
  if (header->first && packet)
    return fail("data cell class %d seq %u starts a packet inside packet %ld", header->cls, header->seq, packet->number);
  if (header->first) {
    packet_t *candidate = flow->head;
    while (candidate && candidate->status != PKT_QUEUED) candidate = candidate->next;
    packet_t *match = NULL;
    for (packet_t *search = candidate; search; search = search->next) {
      if (search->status != PKT_QUEUED) continue;
      if (search->length >= header->length && memcmp(search->data, payload, header->length) == 0) {
        match = search;
        break;
      }
    }
    if (!match) return fail("data cell to node %d class %d seq %u matches no packet", header->dst, header->cls, header->seq);
    for (packet_t *search = candidate; search != match; search = search->next) {
      if (search->status == PKT_QUEUED) {
        search->status = PKT_DROPPED;
        self->inferred_admit_drop++;
        self->inferred_optional += admit_optional(self, search);
        self->predicted[CNT_PKT_IN0 + search->cls]--;
      }
    }
    packet = match;
    packet->status = PKT_SENDING;
    flow->tx_packet = packet;
    flow->tx_offset = 0;
  }

  // Payload and flags against the segmentation rules
  int offset = flow->tx_offset;
  int remaining = packet->length - offset;
  if (header->length > remaining)
    return fail("cell of packet %ld carries bytes %d..%d, only %d accepted", packet->number, offset,
                offset + header->length - 1, packet->length);
  if (memcmp(packet->data + offset, payload, header->length) != 0)
    return fail("cell payload differs from packet %ld at offset %d", packet->number, offset);
  int ends = offset + header->length == packet->length && packet->complete;
  if (header->aborted) {
    if (!header->last) return fail("aborted cell without last");
    if (packet->truncated) {
      if (!ends) return fail("aborted cell of malformed packet %ld ends at %d, expected %d", packet->number,
                             offset + header->length, packet->length);
    } else {
      if (header->length != CELL_BYTES) return fail("ceiling abort on a cell of %d bytes", header->length);
      packet->ceiling_cut = 1;
      packet->length = offset + header->length;
      packet->complete = 1;
      self->inferred_ceiling_abort++;
    }
  } else {
    if (packet->truncated && ends) return fail("malformed packet %ld ends without abort", packet->number);
    if (header->last != ends)
      return fail("cell of packet %ld at offset %d: last=%d, expected %d (len %d of %d)", packet->number, offset,
                  header->last, ends, header->length, packet->length);
    if (!header->last && header->length != CELL_BYTES) return fail("short cell inside packet %ld", packet->number);
  }
  flow->tx_offset += header->length;
  if (header->last) {
    // A packet the destination cut short while it was still being sent stays dropped, so it is
    // not counted a second time as missing
    if (packet->status == PKT_SENDING) packet->status = PKT_SENT;
    flow->tx_packet = NULL;
  }

  // Into flight
  cell_t *cell = (cell_t *)calloc(1, sizeof(cell_t));
  cell->seq = header->seq;
  cell->epoch = header->epoch;
  cell->length = header->length;
  cell->first = header->first;
  cell->last = header->last;
  cell->aborted = header->aborted;
  cell->state = CELL_IN_FLIGHT;
  cell->generation = flow->generation;
  cell->sent_cycle = model_cycle;
  cell->packet = packet;
  cell->fate = add_fate(flow, header);
  memcpy(cell->payload, payload, header->length);
  if (flow->cells_tail) flow->cells_tail->next = cell;
  else flow->cells_head = cell;
  flow->cells_tail = cell;
  flow->next_seq++;
  flow->cells_sent++;
  self->predicted[CNT_CELL_IN0 + header->cls]++;
  return check_credit(flow, port, header->dst, header->cls);
}

static void remove_cell(flow_t *flow, cell_t *cell) {
  cell_t **link = &flow->cells_head;
  cell_t *previous = NULL;
  while (*link && *link != cell) {
    previous = *link;
    link = &(*link)->next;
  }
  if (!*link) return;
  *link = cell->next;
  if (flow->cells_tail == cell) flow->cells_tail = previous;
  free(cell);
}

static int dest_data_cell(int port, const header_t *header, const uint64_t *words) {
  port_t *self = &ports[port];
  if (header->dst != self->node) return fail("switch delivered a cell for node %d to node %d", header->dst, self->node);
  int source_port = port_of_node(header->src);
  if (source_port < 0) return fail("data cell from unknown node %d", header->src);
  flow_t *flow = &flows[source_port][self->node][header->cls];
  cell_t *cell = NULL;
  for (cell_t *search = flow->cells_head; search; search = search->next)
    if (search->seq == header->seq && search->epoch == header->epoch && search->state == CELL_IN_FLIGHT) cell = search;
  if (!cell) {
    for (stash_t *entry = flow->stash; entry; entry = entry->next) {
      if (entry->seq != header->seq || entry->arrived) continue;
      header_t sent;
      decode_header(entry->words, &sent);
      if (sent.epoch != header->epoch) continue;
      for (int index = 0; index < header->length; index++) {
        if (cell_byte(words, 12 + index) != cell_byte(entry->words, 12 + index))
          return fail("data cell seq %u corrupted in fabric", header->seq);
      }
      entry->arrived = 1;
      entry->arrive_cycle = model_cycle;
      entry->dest_port = port;
      return 0;
    }
    if (!strict_mode) return 0;
    return fail("data cell src %d class %d seq %u arrived but was never in flight", header->src, header->cls,
                header->seq);
  }
  if (cell->state != CELL_IN_FLIGHT) return fail("data cell seq %u delivered twice by the fabric", header->seq);
  for (int index = 0; index < header->length; index++) {
    if (cell_byte(words, 12 + index) != cell->payload[index]) return fail("data cell seq %u corrupted in fabric", header->seq);
  }
  // The destination drops a cell of another epoch or from an unsynchronised source
  if (!flow->dest_synced || header->epoch != flow->dest_epoch) {
    if (strict_mode) return fail("data cell src %d class %d seq %u epoch %d reached a destination that drops it",
                                 header->src, header->cls, header->seq, header->epoch);
    remove_cell(flow, cell);
    return 0;
  }
  uint16_t chunk = (header->seq >> 2) & 0x3FFF;
  if (!chunk_lt(chunk, flow->grant_issued))
    return fail("occupancy: node %d holds seq %u of src %d class %d beyond its grant %u", self->node, header->seq,
                header->src, header->cls, flow->grant_issued);
  if (flow->cells_head && flow->cells_head != cell) {
    long spread = (uint16_t)(cell->seq - flow->cells_head->seq);
    for (cell_t *search = flow->cells_head; search != cell; search = search->next) {
      if (search->state == CELL_IN_FLIGHT) {
        reorder_arrivals++;
        break;
      }
    }
    if (spread > max_reorder_spread) max_reorder_spread = spread;
  }
  cell->state = CELL_ARRIVED;
  if (cell->generation != flow->generation) return 0;
  if (cell->fate >= 0 && cell->fate < flow->fate_count) {
    flow->fates[cell->fate].arrived = 1;
    flow->fates[cell->fate].rx_cycle = stash_rx_cycle >= 0 ? stash_rx_cycle : model_cycle;
  }
  flow->cells_arrived++;
  int status = check_credit(flow, source_port, self->node, header->cls);
  return status ? status : check_occupancy(port);
}

static int drain_stash(int port, flow_t *flow) {
  for (;;) {
    skip_ranges(flow);
    stash_t **link = &flow->stash;
    while (*link && (*link)->seq != flow->next_seq) link = &(*link)->next;
    if (!*link) return 0;
    stash_t *entry = *link;
    *link = entry->next;
    header_t header;
    decode_header(entry->words, &header);
    long offer = cell_offer_cycle;
    stash_tx_cycle = entry->cycle;
    cell_offer_cycle = entry->offer;
    int status = source_data_cell_ordered(port, &header, entry->words);
    cell_offer_cycle = offer;
    stash_tx_cycle = -1;
    stash_rx_cycle = entry->arrive_cycle;
    if (!status && entry->arrived) status = dest_data_cell(entry->dest_port, &header, entry->words);
    stash_rx_cycle = -1;
    free(entry);
    if (status) return status;
  }
}

// A cell the source abandoned when a link went down leaves a gap that never fills. Once the gap has
// stood long enough, the flow moves past it, and its packet can only arrive cut short or not at all.
static int resolve_gap(int port, flow_t *flow) {
  if (!loss_stale || !flow->stash) return 0;
  stash_t *oldest = flow->stash;
  for (stash_t *entry = flow->stash; entry; entry = entry->next) {
    if ((uint16_t)(entry->seq - flow->next_seq) < (uint16_t)(oldest->seq - flow->next_seq)) oldest = entry;
  }
  long waited = model_cycle;
  for (stash_t *entry = flow->stash; entry; entry = entry->next)
    if (entry->cycle < waited) waited = entry->cycle;
  // Cells of one flow leave on different links, so a gap at the ports lasts only as long as the
  // longest link stall. A cell the adapter abandoned leaves one for good.
  if (model_cycle - waited < 1000) return 0;
  uint16_t gap = (uint16_t)(oldest->seq - flow->next_seq);
  flow->cells_sent += gap;
  flow->next_seq = oldest->seq;
  if (flow->tx_packet) {
    if (flow->tx_packet->status == PKT_SENDING) flow->tx_packet->status = PKT_SENT;
    flow->tx_packet = NULL;
  }
  flow->orphans = 1;
  return drain_stash(port, flow);
}

int m_resolve_gaps(void) {
  for (int port = 0; port < num_ports; port++)
    for (int node = 0; node < MAX_NODES; node++)
      for (int cls = 0; cls < NUM_CLASSES; cls++)
        if (flows[port][node][cls].stash && resolve_gap(port, &flows[port][node][cls])) return 1;
  return 0;
}

static int source_data_cell(int port, const header_t *header, const uint64_t *words, int count) {
  if (header->dst < MAX_NODES && port_of_node(header->dst) >= 0) {
    flow_t *flow = &flows[port][header->dst][header->cls];
    skip_ranges(flow);
    uint16_t ahead = (uint16_t)(header->seq - flow->next_seq);
    // Cells that had started at a disable may leave out of order and past cells that were discarded.
    // So may the old cells still in the link transmitter just after a restart, of which two can end
    // in one cycle on two links.
    int in_pipeline = flow->ever_synced && model_cycle - flow->restart_cycle < 256;
    int may_wait = flow->synced || in_pipeline || started_before_quiet(port, header);
    if (ahead != 0 && ahead < 1024 && may_wait && header->epoch == flow->epoch) {
      uint16_t chunk = (header->seq >> 2) & 0x3FFF;
      if (!chunk_lt(chunk, flow->grant_at_source))
        return fail("data cell to node %d class %d seq %u outside grant edge %u", header->dst, header->cls,
                    header->seq, flow->grant_at_source);
      stash_t *entry = (stash_t *)calloc(1, sizeof(stash_t));
      entry->seq = header->seq;
      entry->cycle = model_cycle;
      entry->offer = cell_offer_cycle;
      entry->count = count;
      memcpy(entry->words, words, sizeof(uint64_t) * count);
      entry->next = flow->stash;
      flow->stash = entry;
      return 0;
    }
    int status = source_data_cell_ordered(port, header, words);
    return status ? status : drain_stash(port, flow);
  }
  return source_data_cell_ordered(port, header, words);
}

static void source_restart(int port, int dest_node, int epoch, uint16_t edge) {
  for (int cls = 0; cls < NUM_CLASSES; cls++) {
    flow_t *flow = &flows[port][dest_node][cls];
    if (flow->ever_synced) {
      for (packet_t *packet = flow->head; packet; packet = packet->next) packet->optional = 1;
      if (flow->tx_packet) {
        flow->tx_packet->status = PKT_DROPPED;
        flow->tx_packet = NULL;
      }
    }
    flow->synced = 1;
    flow->ever_synced = 1;
    flow->adopt_cycle = model_cycle;
    flow->epoch = epoch;
    flow->generation++;
    flow_reset_source(flow);
    flow->grant_at_source = cls == 3 ? edge : 0;
  }
}

static void describe_cell(const header_t *header, char *text, size_t size) {
  if (header->type == CT_DATA)
    snprintf(text, size, "DATA class %d epoch %d seq %04x", header->cls, header->epoch, header->seq);
  else if (header->type == CT_VOQ_STATE)
    snprintf(text, size, "VOQ_STATE class %d epoch %d sent %04x demand %04x", header->cls, header->epoch,
             header->sent, header->demand);
  else
    snprintf(text, size, "GRANT class %d epoch %d grant_edge %04x%s", header->cls, header->epoch,
             header->grant_edge, header->restart_ack ? " restart_ack" : "");
}

// After a block disable or peer clear, nothing built before it is offered to the peer from the
// fifth cycle after the access cycle of the write on, and nothing of the old epoch after that
static int quiet_check(int port, int link, const header_t *header) {
  if (header->dst >= MAX_NODES) return 0;
  const quiet_t *state = &quiet[port][header->dst];
  if (!state->from || cell_offer_cycle < state->from) return 0;
  const char *what = NULL;
  if (header->type == CT_DATA || (header->type == CT_VOQ_STATE && !header->restart)) {
    if (state->source) what = "before the source adopted a new epoch";
    else if (state->source_after && header->epoch == state->source_epoch) what = "in the epoch before the disable";
  } else if (header->type == CT_GRANT && header->restart_ack) {
    if ((state->dest || state->dest_after) && header->epoch == state->dest_epoch)
      what = "answering with the epoch before the disable";
  } else if (header->type == CT_GRANT && !header->restart) {
    if (state->dest) what = "before the destination answered a restart with a new epoch";
    else if (state->dest_after && header->epoch == state->dest_epoch) what = "in the epoch before the disable";
  }
  if (!what) return 0;
  char text[128];
  describe_cell(header, text, sizeof(text));
  return fail("node %d link %d: %s to node %d first offered %ld cycles after the access cycle of the write that "
              "disabled that peer, %s",
              ports[port].node, link, text, header->dst, cell_offer_cycle - state->write_cycle, what);
}

static int handle_cell(int port, int link, int direction, const uint64_t *words, int count) {
  port_t *self = &ports[port];
  link_t *state = &self->link[link];
  header_t header;
  decode_header(words, &header);

  // CRC-32 over header and padded payload, appended little-endian
  uint8_t bytes[16 + 16 * 16];
  int length = 8 * count;
  for (int index = 0; index < length; index++) bytes[index] = cell_byte(words, index);
  uint32_t expected = (uint32_t)crc32(0L, bytes, length - 4);
  uint32_t carried = bytes[length - 4] | bytes[length - 3] << 8 | bytes[length - 2] << 16 | (uint32_t)bytes[length - 1] << 24;
  const char *side = direction ? "to" : "from";
  if (expected != carried && !strict_mode) {
    if (direction) self->rx_crc_fail++;
    return 0;
  }
  if (expected != carried)
    return fail("CRC mismatch on cell type %d %s node %d link %d: carried %08x, expected %08x", header.type, side,
                self->node, link, carried, expected);
  if (header.type > CT_LINK_INIT_ACK) return fail("unknown cell type %d %s node %d", header.type, side, self->node);

  // The switch routes by the node the test gave, so a cell names another node only while NODE_ID
  // holds another value. It counts in HDR_FAIL once its link is initialised, below.
  int misrouted = direction && state->framer[1].misrouted;
  if (misrouted && header.dst != self->node)
    return fail("switch delivered a cell for node %d to node %d", header.dst, self->node);

  int cls;
  int cost = cell_cost(&header, &cls);
  if (direction == 0) {
    // adapter transmit
    if (header.type == CT_LINK_INIT) {
      memset(state->switch_sent, 0, sizeof(state->switch_sent));
      state->advertised_valid = 0;
      state->adapter_init_number = header.count[0];
      return 0;
    }
    if (header.type == CT_LINK_INIT_ACK) {
      uint16_t behind = (uint16_t)(state->switch_init_number - header.count[0]);
      // An end that is UP takes its cleared counts with the answer, so a LINK_CREDIT it started
      // before the answer still carries the old limits. The far end sent LINK_INIT from INIT and
      // sends nothing that costs credit until it is UP again.
      if (state->adapter_state == LINK_UP_STATE) {
        memset(state->adapter_sent, 0, sizeof(state->adapter_sent));
        memset(state->adapter_limit, 0, sizeof(state->adapter_limit));
        memset(state->switch_sent, 0, sizeof(state->switch_sent));
        state->advertised_valid = 0;
        cleared_up[port] = 1;
      }
      if (behind > 1)
        return fail("LINK_INIT_ACK from node %d link %d echoes %u, last LINK_INIT was %u", self->node, link,
                    header.count[0], state->switch_init_number);
      if (state->switch_state == LINK_INIT_STATE && behind == 0) {
        memset(state->switch_sent, 0, sizeof(state->switch_sent));
        state->advertised_valid = 0;
        state->switch_state = LINK_UP_STATE;
      }
      return 0;
    }
    if (state->adapter_state != LINK_UP_STATE)
      return fail("node %d link %d sent cell type %d before link initialisation finished", self->node, link, header.type);
    if (cost) {
      state->adapter_sent[cls] += cost;
      if (!count_le(state->adapter_sent[cls], state->adapter_limit[cls]))
        return fail("node %d link %d class %d sent %u granules against limit %u", self->node, link, cls,
                    state->adapter_sent[cls], state->adapter_limit[cls]);
      if (quiet_check(port, link, &header)) return 1;
    }
    switch (header.type) {
      case CT_LINK_SYNC:
        for (int index = 0; index < NUM_CLASSES; index++) {
          if (header.count[index] != state->adapter_sent[index])
            return fail("LINK_SYNC from node %d link %d class %d says %u sent, seen %u", self->node, link, index,
                        header.count[index], state->adapter_sent[index]);
        }
        return 0;
      case CT_LINK_CREDIT:
        for (int index = 0; index < NUM_CLASSES; index++) {
          if (state->advertised_valid && !count_le(state->adapter_advertised[index], header.count[index]))
            return fail("LINK_CREDIT from node %d class %d went back from %u to %u", self->node, index,
                        state->adapter_advertised[index], header.count[index]);
          uint16_t space = (uint16_t)(header.count[index] - state->switch_sent[index]);
          // With fabric loss the switch model checks this against its own send counts
          if (strict_mode && (int16_t)space > self->alloc[index])
            return fail("LINK_CREDIT from node %d class %d offers %d granules, allocation %d", self->node, index,
                        (int16_t)space, self->alloc[index]);
          state->adapter_advertised[index] = header.count[index];
        }
        state->advertised_valid = 1;
        return 0;
      case CT_DATA:
        return source_data_cell(port, &header, words, count);
      case CT_PARK:
        self->park_sent++;
        return 0;
      case CT_UNPARK:
        self->unpark_sent++;
        return 0;
      case CT_VOQ_STATE: {
        if (header.src != self->node) return fail("VOQ_STATE from node %d carries src %d", self->node, header.src);
        if (header.dst >= MAX_NODES) return fail("VOQ_STATE to node %d", header.dst);
        flow_t *flow = &flows[port][header.dst][header.cls];
        // A credit return that no GRANT confirmed is repeated with the same range, and each repeat counts
        if (header.restart) self->predicted[CNT_RESTART_SENT]++;
        else if (header.skip != header.sent) {
          self->predicted[CNT_CREDIT_RETURN]++;
          flow->return_valid = 1;
          flow->return_epoch = header.epoch;
          flow->return_skip = header.skip;
          flow->return_sent = header.sent;
        }
        if (header.restart) {
          restart_request_epoch[self->node][header.dst] = header.epoch;
          return holdoff_check(port, "VOQ_STATE restart", header.dst);
        }
        if (!flow->synced || header.epoch != flow->epoch) return 0;
        flow->last_vs_sent = header.sent;
        flow->last_vs_demand = header.demand;
        skip_ranges(flow);
        // Cells sprayed on other links may reach the port ahead of a VOQ_STATE issued before them
        if ((int16_t)(uint16_t)(header.sent - flow->next_seq) < -1024)
          return fail("VOQ_STATE node %d class %d sent edge %u behind cells already sent (%u)", header.dst,
                      header.cls, header.sent, flow->next_seq);
        if ((int16_t)(uint16_t)(4 * flow->grant_at_source - header.sent) < 0)
          return fail("VOQ_STATE node %d class %d sent edge %u beyond grant %u", header.dst, header.cls, header.sent,
                      flow->grant_at_source);
        if ((int16_t)(uint16_t)(header.demand - header.sent) < 0)
          return fail("VOQ_STATE node %d class %d demand %u below sent %u", header.dst, header.cls, header.demand,
                      header.sent);
        if (header.skip != header.sent) {
          // Class 3 returns credit only to a destination whose restart_ack gave STANDING 0
          if (header.cls == 3 && learned_standing[port][header.dst] != 0)
            return fail("class 3 credit return skip %04x sent %04x from node %d to node %d, whose adopted restart_ack gave STANDING %d",
                        header.skip, header.sent, self->node, header.dst, learned_standing[port][header.dst]);
          if ((header.skip & 3) == 0 || header.sent != (uint16_t)((header.skip + 3) & ~3))
            return fail("credit return node %d class %d skip %04x sent %04x, expected sent at the next multiple of 4",
                        header.dst, header.cls, header.skip, header.sent);
          if (flow->skip_count < MAX_SKIPS) {
            int known = 0;
            for (int index = 0; index < flow->skip_count; index++) known |= flow->skip_from[index] == header.skip;
            if (!known && (int16_t)(uint16_t)(header.skip - flow->next_seq) >= 0) {
              flow->skip_from[flow->skip_count] = header.skip;
              flow->skip_to[flow->skip_count++] = header.sent;
            }
          }
          skip_ranges(flow);
        }
        return 0;
      }
      case CT_GRANT: {
        if (header.src != self->node) return fail("GRANT from node %d carries src %d", self->node, header.src);
        if (header.dst < MAX_NODES && ghost[header.dst]) return 0;
        int source_port = port_of_node(header.dst);
        if (source_port < 0) return fail("GRANT to unknown node %d", header.dst);
        if (header.restart_ack) {
          if (holdoff_check(port, "GRANT restart_ack", header.dst)) return 1;
          if (header.cls != 3) return fail("RESTART_ACK grant with class %d", header.cls);
          // A new epoch steps past the one the source reported in its restart request
          int previous = self->answered_epoch[header.dst];
          int next = (previous + 1) & 3;
          if (next == restart_request_epoch[header.dst][self->node]) next = (next + 1) & 3;
          if (header.epoch != previous && header.epoch != next)
            return fail("node %d answered a restart of node %d with epoch %d after epoch %d", self->node, header.dst,
                        header.epoch, previous);
          // The answer names the destination's STANDING. A new restart grants at most the standing
          // credit, less while the spare rule holds standing chunks back.
          if (header.sent_edge != standing_chunks[port])
            return fail("node %d answered a restart of node %d with sent_edge %u, STANDING is %d", self->node,
                        header.dst, header.sent_edge, standing_chunks[port]);
          if (header.epoch != previous && chunk_lt((uint16_t)standing_chunks[port], header.grant_edge))
            return fail("node %d answered a new restart of node %d with class 3 edge %u, above STANDING %d",
                        self->node, header.dst, header.grant_edge, standing_chunks[port]);
          // A repeat is answered with the epoch of the last answer, a new restart never is
          self->predicted[header.epoch == previous ? CNT_RESTART_REPEAT : CNT_RESTART_DONE]++;
          if (header.epoch != previous) {
            quiet_t *after = &quiet[port][header.dst];
            after->dest_after = after->dest;
            after->dest = 0;
          }
          self->answered_epoch[header.dst] = header.epoch;
          for (int index = 0; index < NUM_CLASSES; index++) {
            flow_t *flow = &flows[source_port][self->node][index];
            if (flow->dest_synced && flow->dest_epoch != header.epoch && strict_mode)
              return fail("restart answered in a run without restarts");
            flow->dest_synced = 1;
            flow->dest_epoch = header.epoch;
            flow->grant_issued = index == 3 ? header.grant_edge : 0;
          }
          return 0;
        }
        flow_t *flow = &flows[source_port][self->node][header.cls];
        if (header.restart) {
          flow->dest_synced = 0;
          return holdoff_check(port, "GRANT restart", header.dst);
        }
        if (!flow->dest_synced || header.epoch != flow->dest_epoch) return 0;
        // GRANTs sprayed on different links may pass each other, so only a newer edge counts
        if (chunk_lt(header.grant_edge, flow->grant_issued)) return 0;
        flow->grant_issued = header.grant_edge;
        return check_occupancy(port);
      }
      default:
        return 0;
    }
  }

  // adapter receive; an adapter in initialisation discards everything else. An adapter that is UP
  // clears its transmit counts a few cycles later, and its LINK_INIT_ACK is the first cell after that.
  if (header.type == CT_LINK_INIT) {
    if (state->adapter_state != LINK_UP_STATE) {
      memset(state->adapter_sent, 0, sizeof(state->adapter_sent));
      memset(state->adapter_limit, 0, sizeof(state->adapter_limit));
    }
    state->advertised_valid = 0;
    state->switch_init_number = header.count[0];
    self->predicted[CNT_LINK_INIT]++;
    return 0;
  }
  if (header.type == CT_LINK_INIT_ACK) {
    if (state->adapter_state == LINK_INIT_STATE && header.count[0] == state->adapter_init_number) {
      memset(state->adapter_sent, 0, sizeof(state->adapter_sent));
      memset(state->adapter_limit, 0, sizeof(state->adapter_limit));
      state->advertised_valid = 0;
      state->adapter_state = LINK_UP_STATE;
    }
    return 0;
  }
  if (state->adapter_state != LINK_UP_STATE) return 0;
  if (misrouted) self->rx_misrouted++;
  if (cost) {
    state->switch_sent[cls] += cost;
    uint16_t allowed = (uint16_t)(state->adapter_advertised[cls] + (cls == 0 ? switch_overdraw : 0));
    if (state->advertised_valid && !count_le(state->switch_sent[cls], allowed))
      return fail("switch model overran node %d link %d class %d credit", self->node, link, cls);
  }
  switch (header.type) {
    case CT_LINK_CREDIT:
      for (int index = 0; index < NUM_CLASSES; index++) state->adapter_limit[index] = header.count[index];
      return 0;
    case CT_DATA:
      if (!misrouted) self->rx_data_cells++;
      return dest_data_cell(port, &header, words);
    case CT_PARK_ACK:
      self->park_ack_rx++;
      return 0;
    // A synchronised destination drops a VOQ_STATE of another epoch
    case CT_VOQ_STATE: {
      int source_port = port_of_node(header.src);
      if (misrouted || header.restart || header.dst != self->node || source_port < 0) return 0;
      flow_t *flow = &flows[source_port][self->node][header.cls];
      if (flow->dest_synced && header.epoch != flow->dest_epoch) self->predicted[CNT_STALE_VS]++;
      return 0;
    }
    case CT_UNPARK_ACK:
      self->unpark_ack_rx++;
      return 0;
    case CT_GRANT: {
      if (header.dst != self->node) return fail("GRANT for node %d delivered to node %d", header.dst, self->node);
      if (misrouted || port_of_node(header.src) < 0) return 0;
      if (header.restart_ack) {
        flow_t *flow = &flows[port][header.src][3];
        if (!flow->synced || flow->epoch != header.epoch) {
          quiet_t *after = &quiet[port][header.src];
          source_restart(port, header.src, header.epoch, header.grant_edge);
          learned_standing[port][header.src] = header.sent_edge;
          after->source_after = after->source;
          after->source = 0;
        }
        return 0;
      }
      flow_t *flow = &flows[port][header.src][header.cls];
      if (header.restart) {
        // A source restarts on this unless it took an epoch from that destination within the guard time;
        // the margin covers the cycles the adapter takes to act on either cell.
        for (int index = 0; index < NUM_CLASSES; index++) {
          flow_t *pair = &flows[port][header.src][index];
          if (pair->synced && model_cycle - pair->adopt_cycle > guard_time[port] + 64) {
            pair->synced = 0;
            pair->restart_cycle = model_cycle;
          }
        }
        return 0;
      }
      if (flow->synced && flow->epoch == header.epoch && chunk_lt(flow->grant_at_source, header.grant_edge))
        flow->grant_at_source = header.grant_edge;
      return 0;
    }
    default:
      return 0;
  }
}

int m_link_word(int port, int link, int direction, long long word) {
  link_t *state = &ports[port].link[link];
  framer_t *framer = &state->framer[direction];
  // A cleared framer stands at a reset or link-up, so the fill comes first
  if (!direction && framer->fill_seen < FILL_WORDS) {
    if ((uint64_t)word != FILL_WORD)
      return fail("node %d link %d: transmit word %d after reset or link-up is %016llx, not a fill word",
                  ports[port].node, link, framer->fill_seen, (unsigned long long)word);
    framer->fill_seen++;
    return 0;
  }
  if (framer->words < 2) framer->offer[framer->words] = word_offer_cycle;
  framer->buffer[framer->words++] = (uint64_t)word;
  // CELL_OUT and PKT_OUT count a data cell once its first word has moved, also when the link then
  // drops it. The first word holds ctype, class and last.
  if (!direction && framer->words == 1 && !framer->hunting && ((uint64_t)word & 0xF) == CT_DATA) {
    int cls = (int)(((uint64_t)word >> 4) & 3);
    ports[port].predicted[CNT_CELL_OUT0 + cls]++;
    if (((uint64_t)word >> 49) & 1) ports[port].predicted[CNT_PKT_OUT0 + cls]++;
  }
  // A receiver drops a failed header that starts with a fill word without counting it. Every such
  // header fails, because its ctype is 15.
  if (direction && framer->words == 2 && framer->buffer[0] == FILL_WORD) {
    framer->buffer[0] = framer->buffer[1];
    framer->offer[0] = framer->offer[1];
    framer->words = 1;
    return 0;
  }
  if (framer->words == 2) {
    if (header_check(framer->buffer) != (uint8_t)(framer->buffer[1] >> 24)) {
      // After a reset in mid-cell the receiver hunts for the next header, and so do we
      if (!strict_mode) {
        if (direction && !framer->hunting) ports[port].rx_hunts++;
        if (direction) ports[port].rx_hunt_words++;
        framer->hunting = 1;
        framer->buffer[0] = framer->buffer[1];
        framer->offer[0] = framer->offer[1];
        framer->words = 1;
        return 0;
      }
      framer->words = 0;
      return fail("header check failed on node %d link %d %s: %016llx %016llx", ports[port].node, link,
                  direction ? "receive" : "transmit", (unsigned long long)framer->buffer[0],
                  (unsigned long long)framer->buffer[1]);
    }
    header_t header;
    decode_header(framer->buffer, &header);
    if (header.type > CT_LINK_INIT_ACK && !strict_mode) {
      if (direction && !framer->hunting) ports[port].rx_hunts++;
      if (direction) ports[port].rx_hunt_words++;
      framer->hunting = 1;
      framer->buffer[0] = framer->buffer[1];
      framer->offer[0] = framer->offer[1];
      framer->words = 1;
      return 0;
    }
    framer->hunting = 0;
    framer->total = cell_words(&header);
    // The receiver compares dst with NODE_ID when it takes the header
    framer->misrouted = direction && header.type <= CT_GRANT && header.dst != ports[port].node_register;
  }
  if (framer->words >= 2 && framer->words == framer->total) {
    framer->words = 0;
    cell_offer_cycle = framer->offer[0];
    return handle_cell(port, link, direction, framer->buffer, framer->total);
  }
  return 0;
}

// Egress reassembly, cell by cell against what the source sent
static int finish_packet(int port, flow_t *flow, packet_t *packet) {
  packet->status = PKT_DELIVERED;
  while (flow->head && flow->head != packet) {
    packet_t *lost = flow->head;
    if (lost->status != PKT_DROPPED && !lost->optional && !loss_stale)
      return fail("packet %ld (%d bytes) of node %d lost before packet %ld", lost->number, lost->length,
                  ports[port].node, packet->number);
    if (lost->status != PKT_DROPPED && loss_stale && (lost->status == PKT_SENT || lost->status == PKT_SENDING))
      ports[port].loss_missing++;
    if (lost->status != PKT_DROPPED) lost->status = PKT_DROPPED;
    flow->head = lost->next;
  }
  if (flow->head == packet) {
    flow->head = packet->next;
    if (flow->tail == packet) flow->tail = NULL;
  }
  return 0;
}

int m_egress_beat(int port, const svBitVecVal *data, int keep, int last, int tid, int tdest, int tuser) {
  port_t *self = &ports[port];
  int cls = (tid >> node_bits) & 3;
  int source = tid & ((1 << node_bits) - 1);
  int cut_short = (tuser >> 2) & 1;
  int contiguous;
  int count = keep_bytes((uint32_t)keep, &contiguous);
  if ((tuser & 3) != cls) return fail("egress tuser class %d, tid class %d", tuser & 3, cls);
  if (tdest != self->node) return fail("egress tdest %d on node %d", tdest, self->node);
  if (!contiguous) return fail("egress tkeep %08x not contiguous", keep);
  if (!last && count != beat_bytes) return fail("egress beat with %d bytes before tlast", count);
  egress_ctx_t *ctx = &self->egress[cls];

  // Insertion only at a cell boundary
  int previous = self->last_egress_class;
  if (previous >= 0 && previous != cls && self->egress[previous].open && self->egress[previous].cell_offset != 0)
    return fail("egress class %d inserted inside a cell of class %d", cls, previous);
  if (previous >= 0 && previous != cls && self->egress[previous].open) insertions++;
  self->last_egress_class = cls;

  if (!ctx->open) {
    int source_port = port_of_node(source);
    if (source_port < 0) return fail("egress packet from unknown node %d", source);
    memset(ctx, 0, sizeof(*ctx));
    ctx->open = 1;
    ctx->source = source;
    ctx->flow = &flows[source_port][self->node][cls];
  } else if (source != ctx->source) {
    return fail("egress class %d packet from node %d continues with tid node %d", cls, ctx->source, source);
  }
  flow_t *flow = ctx->flow;

  int ended = 0;
  for (int index = 0; index < count; index++) {
    if (ended) return fail("egress beat carries bytes past the end of its packet");
    if (!ctx->cell && !strict_mode) {
      // A restart may have flushed or dropped cells ahead of this one, and a cut packet leaves orphans
      cell_t *search = flow->cells_head;
      while (search && !(search->state == CELL_ARRIVED && search->first == (ctx->bytes == 0) &&
                         search->payload[0] == beat_byte(data, index)))
        search = search->next;
      while (search && flow->cells_head != search) {
        cell_t *dropped = flow->cells_head;
        flow->cells_head = dropped->next;
        if (dropped->generation == flow->generation && dropped->state == CELL_ARRIVED) flow->cells_delivered++;
        free(dropped);
      }
      if (!flow->cells_head) flow->cells_tail = NULL;
    }
    if (!ctx->cell) {
      cell_t *cell = flow->cells_head;
      if (!cell) return fail("egress delivers byte %d of a class %d packet from node %d that was never sent", ctx->bytes, cls, source);
      if (cell->state != CELL_ARRIVED)
        return fail("egress delivers seq %u from node %d class %d before it arrived", cell->seq, source, cls);
      if (cell->first != (ctx->bytes == 0))
        return fail("egress from node %d class %d: cell seq %u first=%d at packet byte %d", source, cls, cell->seq,
                    cell->first, ctx->bytes);
      ctx->cell = cell;
      ctx->cell_offset = 0;
      ctx->packet = cell->packet;
    }
    cell_t *cell = ctx->cell;
    if (beat_byte(data, index) != cell->payload[ctx->cell_offset])
      return fail("egress byte %d of packet %ld from node %d class %d: %02x, expected %02x", ctx->bytes,
                  cell->packet->number, source, cls, beat_byte(data, index), cell->payload[ctx->cell_offset]);
    ctx->cell_offset++;
    ctx->bytes++;
    if (ctx->cell_offset == cell->length) {
      flow->cells_head = cell->next;
      if (!flow->cells_head) flow->cells_tail = NULL;
      if (cell->generation == flow->generation) flow->cells_delivered++;
      self->predicted[CNT_CELL_DELIVERED0 + cls]++;
      ctx->cell = NULL;
      ctx->cell_offset = 0;
      if (cell->last) {
        ended = 1;
        if (!last) return fail("egress packet %ld from node %d class %d: no tlast on its final byte", cell->packet->number, source, cls);
        if (cut_short != cell->aborted)
          return fail("egress packet %ld from node %d class %d: cut_short=%d, expected %d", cell->packet->number,
                      source, cls, cut_short, cell->aborted);
        int status = finish_packet(port, flow, cell->packet);
        free(cell);
        if (status) return status;
        continue;
      }
      free(cell);
    }
  }

  if (last && !ended) {
    if (!cut_short) return fail("egress packet from node %d class %d ends at byte %d without its last cell", source, cls, ctx->bytes);
    self->loss_cut++;
    if (ctx->packet && ctx->packet->status != PKT_DELIVERED) {
      ctx->packet->status = PKT_DROPPED;
      ctx->packet->cut = 1;
    }
    if (strict_mode) return fail("egress packet from node %d class %d cut short at byte %d without a loss", source, cls, ctx->bytes);
  }
  if (last) {
    if (cut_short) self->predicted[CNT_CUT_SHORT]++;
    self->egress_packets++;
    self->predicted[CNT_PKT_DELIVERED0 + cls]++;
    ctx->open = 0;
    ctx->cell = NULL;
  }
  return check_occupancy(port);
}

// End of run, quiet: control messages, park handshakes, receive errors and the fate of every cell.
// A link-up drop abandons cells and discards buffered ones uncounted, so those runs skip the exact
// checks.
static int check_event_counters(int port, const long *counter) {
  port_t *self = &ports[port];
  if (self->link_events) return 0;
  static const int sent[] = {CNT_CREDIT_RETURN, CNT_RESTART_SENT, CNT_RESTART_DONE, CNT_RESTART_REPEAT};
  for (unsigned index = 0; index < sizeof(sent) / sizeof(sent[0]); index++) {
    int id = sent[index];
    if (counter[id] != self->predicted[id])
      return fail("node %d counter %d is %ld, control cells seen %ld", self->node, id, counter[id], self->predicted[id]);
  }

  // Every PARK or UNPARK sent opens a wait that ends with its answer, or is a repeat; at most one
  // wait per link may still be open
  long handshakes = counter[CNT_PARK_DONE] + counter[CNT_UNPARK_DONE] + counter[CNT_PARK_RETRY];
  long park_cells = self->park_sent + self->unpark_sent;
  if (handshakes > park_cells || park_cells - handshakes > MAX_LINKS)
    return fail("node %d PARK_DONE %ld, UNPARK_DONE %ld, PARK_RETRY %ld against %ld PARK and %ld UNPARK sent",
                self->node, counter[CNT_PARK_DONE], counter[CNT_UNPARK_DONE], counter[CNT_PARK_RETRY],
                self->park_sent, self->unpark_sent);
  if (counter[CNT_PARK_DONE] > self->park_ack_rx || counter[CNT_UNPARK_DONE] > self->unpark_ack_rx ||
      (counter[CNT_PARK_RETRY] == 0 &&
       (counter[CNT_PARK_DONE] != self->park_ack_rx || counter[CNT_UNPARK_DONE] != self->unpark_ack_rx)))
    return fail("node %d PARK_DONE %ld and UNPARK_DONE %ld (PARK_RETRY %ld), answers received %ld and %ld",
                self->node, counter[CNT_PARK_DONE], counter[CNT_UNPARK_DONE], counter[CNT_PARK_RETRY],
                self->park_ack_rx, self->unpark_ack_rx);

  // Receive errors as the framing of the specification finds them. Whether the first word of a
  // failed header counts as hunted is not stated, so HUNT_WORD may be short by one per hunt.
  if (!strict_mode) {
    if (counter[CNT_CRC_FAIL] != self->rx_crc_fail)
      return fail("node %d CRC_FAIL %ld, cells failing CRC seen %ld", self->node, counter[CNT_CRC_FAIL],
                  self->rx_crc_fail);
    if (counter[CNT_HDR_FAIL] != self->rx_hunts + self->rx_misrouted)
      return fail("node %d HDR_FAIL %ld, hunts seen %ld, cells naming another node %ld", self->node,
                  counter[CNT_HDR_FAIL], self->rx_hunts, self->rx_misrouted);
    if (counter[CNT_HUNT_WORD] < self->rx_hunt_words - self->rx_hunts || counter[CNT_HUNT_WORD] > self->rx_hunt_words)
      return fail("node %d HUNT_WORD %ld, words hunted %ld in %ld hunts", self->node, counter[CNT_HUNT_WORD],
                  self->rx_hunt_words, self->rx_hunts);
  }

  // Every data cell that reached us whole is released or dropped for one counted cause
  static const int dest_drops[] = {CNT_OUT_OF_WINDOW, CNT_NO_CHUNK,    CNT_DUPLICATE,   CNT_EPOCH_DROP, CNT_RX_RESTART_DROP,
                                   CNT_LATE_DROP,     CNT_FLUSH_DROP,  CNT_ORPHAN_DROP, CNT_OVERRUN};
  long accounted = 0;
  for (unsigned index = 0; index < sizeof(dest_drops) / sizeof(dest_drops[0]); index++) accounted += counter[dest_drops[index]];
  for (int cls = 0; cls < NUM_CLASSES; cls++) accounted += counter[CNT_CELL_DELIVERED0 + cls];
  if (accounted != self->rx_data_cells)
    return fail("node %d released and dropped %ld data cells, %ld arrived (%ld cells naming another node)",
                self->node, accounted, self->rx_data_cells, self->rx_misrouted);

  return 0;
}

// At the end of a run every cell queued has moved on a link, as the model saw the links, or was
// dropped at the source. A ghost peer keeps its cells until it is disabled, and a link that goes
// down or is cleared discards the cells committed to it without a count.
static int check_conservation(int port, const long *counter) {
  port_t *self = &ports[port];
  for (int cls = 0; cls < NUM_CLASSES; cls++)
    if (ghost_occupancy[port][cls]) return 0;
  if (self->link_clears || cleared_up[port] || counter_cleared[port][CNT_TX_RESTART_DROP]) return 0;
  long queued = 0;
  long moved = 0;
  for (int cls = 0; cls < NUM_CLASSES; cls++) {
    if (counter_cleared[port][CNT_CELL_IN0 + cls] || counter_cleared[port][CNT_CELL_OUT0 + cls]) return 0;
    queued += counter[CNT_CELL_IN0 + cls];
    moved += self->predicted[CNT_CELL_OUT0 + cls];
  }
  if (queued != moved + counter[CNT_TX_RESTART_DROP])
    return fail("node %d queued %ld cells (CELL_IN), %ld data cells moved on its links and TX_RESTART_DROP is %ld",
                self->node, queued, moved, counter[CNT_TX_RESTART_DROP]);
  return 0;
}

// Counter checks: at a checkpoint the inferred losses may lag, at the end they must agree
int m_check_counters(int port, const svOpenArrayHandle values, int final) {
  port_t *self = &ports[port];
  long counter[NUM_COUNTERS];
  for (int index = 0; index < NUM_COUNTERS; index++) counter[index] = *(const int *)svGetArrElemPtr1(values, index) & 0xFFFFFFFFL;
  static const int exact[] = {CNT_BAD_KEEP, CNT_SHORT_BEAT, CNT_FIELD_CHANGE, CNT_TOO_LONG, CNT_BAD_DEST};
  for (unsigned index = 0; index < sizeof(exact) / sizeof(exact[0]); index++) {
    int id = exact[index];
    if (final ? counter[id] != self->predicted[id] : counter[id] > self->predicted[id])
      return fail("node %d counter %d is %ld, model %ld", self->node, id, counter[id], self->predicted[id]);
  }
  // A restart may also drop a packet the source had started but not yet sent a cell of
  long admit_low = (final ? self->inferred_admit_drop : self->snapshot_admit_drop) -
                   (strict_mode ? 0 : self->inferred_optional);
  if (final ? counter[CNT_ADMIT_DROP] < admit_low || counter[CNT_ADMIT_DROP] > self->inferred_admit_drop
            : counter[CNT_ADMIT_DROP] < admit_low)
    return fail("node %d admit_drop counter %ld, packets missing %ld", self->node, counter[CNT_ADMIT_DROP], self->inferred_admit_drop);
  if (final ? counter[CNT_CEILING_ABORT] != self->inferred_ceiling_abort
            : counter[CNT_CEILING_ABORT] < self->snapshot_ceiling_abort)
    return fail("node %d ceiling_abort counter %ld, aborted cells seen %ld", self->node, counter[CNT_CEILING_ABORT], self->inferred_ceiling_abort);
  if (strict_mode) {
    static const int zero[] = {CNT_HDR_FAIL, CNT_CRC_FAIL, CNT_HUNT_WORD, CNT_OVERRUN, CNT_OUT_OF_WINDOW, CNT_NO_CHUNK,
                               CNT_DUPLICATE, CNT_EPOCH_DROP, CNT_LATE_DROP, CNT_LOST_CELL, CNT_OWNER_IDLE, CNT_ORPHAN_DROP,
                               CNT_RX_RESTART_DROP, CNT_FLUSH_DROP, CNT_RESTART_CUT};
    for (unsigned index = 0; index < sizeof(zero) / sizeof(zero[0]); index++) {
      if (counter[zero[index]] != 0) return fail("node %d error counter %d is %ld in a run without faults", self->node, zero[index], counter[zero[index]]);
    }
    // Without faults only a ghost peer disabled in PEER_MASK drops cells at the source, and the
    // cells queued for it are all known
    long flushed = self->predicted[CNT_TX_RESTART_DROP];
    if (final ? counter[CNT_TX_RESTART_DROP] != flushed : counter[CNT_TX_RESTART_DROP] > flushed)
      return fail("node %d TX_RESTART_DROP %ld, cells flushed for disabled ghost peers %ld", self->node,
                  counter[CNT_TX_RESTART_DROP], flushed);
  }
  if (final) {
    if (counter[CNT_CUT_SHORT] != self->predicted[CNT_CUT_SHORT])
      return fail("node %d CUT_SHORT counter %ld, cut-short packets seen %ld", self->node, counter[CNT_CUT_SHORT],
                  self->predicted[CNT_CUT_SHORT]);
    if (strict_mode && counter[CNT_LINK_INIT] != self->predicted[CNT_LINK_INIT])
      return fail("node %d LINK_INITS counter %ld, LINK_INIT cells delivered %ld", self->node, counter[CNT_LINK_INIT],
                  self->predicted[CNT_LINK_INIT]);
    int status = check_conservation(port, counter);
    if (status) return status;
    for (int cls = 0; cls < NUM_CLASSES; cls++) {
      static const int per_class[] = {CNT_CELL_OUT0, CNT_PKT_OUT0, CNT_PKT_DELIVERED0, CNT_CELL_DELIVERED0, CNT_PKT_IN0,
                                      CNT_CELL_IN0};
      for (int kind = 0; kind < (strict_mode ? 6 : 3); kind++) {
        int id = per_class[kind] + cls;
        if (counter[id] != self->predicted[id])
          return fail("node %d counter %d (class %d) is %ld, model %ld", self->node, id, cls, counter[id], self->predicted[id]);
      }
    }
    status = event_checks ? check_event_counters(port, counter) : 0;
    if (status) return status;
  }
  return 0;
}

// Pending packets, for failure reports
void m_dump(void) {
  static const char *status_name[] = {"queued", "sending", "sent", "dropped", "delivered"};
  for (int port = 0; port < num_ports; port++) {
    printf("model: node %d inferred admit_drop %ld ceiling_abort %ld loss_cut %ld egress packets %ld\n", ports[port].node,
           ports[port].inferred_admit_drop, ports[port].inferred_ceiling_abort, ports[port].loss_cut,
           ports[port].egress_packets);
    link_t *state = &ports[port].link[0];
    printf("model:   link 0 %s/%s, adapter sent/limit", state->adapter_state ? "UP" : "INIT",
           state->switch_state ? "UP" : "INIT");
    for (int cls = 0; cls < NUM_CLASSES; cls++) printf(" %u/%u", state->adapter_sent[cls], state->adapter_limit[cls]);
    printf(", switch sent/advertised");
    for (int cls = 0; cls < NUM_CLASSES; cls++) printf(" %u/%u", state->switch_sent[cls], state->adapter_advertised[cls]);
    printf("\n");
    for (int node = 0; node < MAX_NODES; node++) {
      for (int cls = 0; cls < NUM_CLASSES; cls++) {
        flow_t *flow = &flows[port][node][cls];
        int shown = 0;
        for (packet_t *packet = flow->head; packet && shown < 8; packet = packet->next) {
          if (packet->status == PKT_DROPPED || packet->status == PKT_DELIVERED) continue;
          printf("model:   packet %ld node %d to %d class %d: %d bytes%s%s, %s, %d bytes sent\n", packet->number,
                 ports[port].node, node, cls, packet->length, packet->complete ? "" : " (open)",
                 packet->truncated ? " (malformed)" : "", status_name[packet->status],
                 flow->tx_packet == packet ? flow->tx_offset : 0);
          shown++;
        }
        int cells = 0;
        for (cell_t *cell = flow->cells_head; cell; cell = cell->next) cells++;
        if (shown)
          printf("model:   flow node %d to %d class %d: synced %d epoch %d next seq %u, grant at source %u, "
                 "grant issued %u, last VOQ_STATE sent %u demand %u\n",
                 ports[port].node, node, cls, flow->synced, flow->epoch, flow->next_seq, flow->grant_at_source,
                 flow->grant_issued, flow->last_vs_sent, flow->last_vs_demand);
        if (cells)
          printf("model:   flow node %d to %d class %d: %d cells undelivered, head seq %u %s, next seq %u, grant %u/%u\n",
                 ports[port].node, node, cls, cells, flow->cells_head->seq,
                 flow->cells_head->state == CELL_ARRIVED ? "arrived" : "in flight", flow->next_seq,
                 flow->grant_at_source, flow->grant_issued);
      }
    }
  }
  fflush(stdout);
}

// A write cleared CTRL.enable or a peer's bit in PEER_MASK in its access cycle
void m_quiet(int port, int node, long long cycle) {
  quiet_t *state = &quiet[port][node & (MAX_NODES - 1)];
  state->write_cycle = (long)cycle;
  state->from = (long)cycle + 5;
  state->source = 1;
  state->source_after = 0;
  state->source_epoch = flows[port][node & (MAX_NODES - 1)][0].epoch;
  state->dest = 1;
  state->dest_after = 0;
  state->dest_epoch = ports[port].answered_epoch[node & (MAX_NODES - 1)];
}

// Cycle in which the transmit word about to be passed to m_link_word was first offered
void m_tx_offer(long long cycle) { word_offer_cycle = (long)cycle; }

// Software cleared a peer's bit in PEER_MASK, or CTRL.enable. Cells queued for a ghost peer are all
// known, so they add exactly to TX_RESTART_DROP. For a real peer the cells queued are not known
// here, so its packets become optional, and both directions of the pair are unsynchronised. The
// packet in transmission stays open until the source restarts, because the cells that had started
// at the disable still leave and continue it.
void m_peer_disabled(int port, int node) {
  port_t *self = &ports[port];
  if (ghost[node & (MAX_NODES - 1)]) {
    // Only the cells queued for this ghost go, and their slots leave their class as they are freed
    for (int cls = 0; cls < NUM_CLASSES; cls++) {
      self->predicted[CNT_TX_RESTART_DROP] += ghost_voq_cells[port][node & (MAX_NODES - 1)][cls];
      ghost_occupancy[port][cls] -= ghost_voq_cells[port][node & (MAX_NODES - 1)][cls];
      ghost_voq_cells[port][node & (MAX_NODES - 1)][cls] = 0;
      ghost_voq_over[port][node & (MAX_NODES - 1)][cls] = -1;
    }
    return;
  }
  int peer = port_of_node(node);
  if (peer < 0) return;
  for (int cls = 0; cls < NUM_CLASSES; cls++) {
    flow_t *out = &flows[port][node][cls];
    for (packet_t *packet = out->head; packet; packet = packet->next) packet->optional = 1;
    if (out->synced) {
      out->synced = 0;
      out->restart_cycle = model_cycle;
    }
    flow_t *in = &flows[peer][self->node][cls];
    for (packet_t *packet = in->head; packet; packet = packet->next) packet->optional = 1;
    in->dest_synced = 0;
  }
}

long long m_predicted(int port, int index) { return ports[port].predicted[index]; }

// Grant edge the destination has sent for a flow, as seen on its links
int m_flow_grant(int source_port, int dest_port, int cls) {
  return flows[source_port][ports[dest_port].node][cls].grant_issued;
}

void m_set_fate_checks(int on) { fate_checks = on; }

// Loss counters of a destination in a run with fabric loss and no restart. Every cell sent that never
// arrived whole is lost, and every cell that arrived after a lost cell of its packet, or in a packet
// whose first cell was lost, is an orphan. A cell that arrives later than the loss timeout after it
// was sent may have been marked lost already and then counts as lost and as a late drop instead.
// Evidence of a loss can reach the destination before the cell leaves its source's transmit
// buffer, so cells within FATE_MARGIN cycles of the timeout are treated as possibly late.
#define FATE_MARGIN 512
int m_check_fates(int port, const svOpenArrayHandle values, int loss_timeout) {
  port_t *self = &ports[port];
  long counter[NUM_COUNTERS];
  for (int index = 0; index < NUM_COUNTERS; index++) counter[index] = *(const int *)svGetArrElemPtr1(values, index) & 0xFFFFFFFFL;
  if (!fate_checks) return 0;
  long lost = 0, orphans = 0, arrived = 0, late = 0, longest = 0;
  for (int source = 0; source < num_ports; source++) {
    if (source == port) continue;
    for (int cls = 0; cls < NUM_CLASSES; cls++) {
      flow_t *flow = &flows[source][self->node][cls];
      int broken = 0;
      for (long index = 0; index < flow->fate_count; index++) {
        fate_t *fate = &flow->fates[index];
        if (fate->first) broken = 0;
        if (!fate->arrived) {
          lost++;
          broken = 1;
          continue;
        }
        arrived++;
        long transit = fate->rx_cycle - fate->tx_cycle;
        if (transit > longest) longest = transit;
        if (transit + FATE_MARGIN >= loss_timeout) late++;
        orphans += broken;
      }
    }
  }
  printf("model: node %d: %ld cells arrived, %ld lost, %ld orphans, %ld possibly late, longest transit %ld cycles\n",
         self->node, arrived, lost, orphans, late, longest);

  // No restart, link drop or owner timeout in these runs, and every cell that arrives is inside its window
  static const int zero[] = {CNT_OUT_OF_WINDOW, CNT_NO_CHUNK,  CNT_DUPLICATE,       CNT_EPOCH_DROP,   CNT_RX_RESTART_DROP,
                             CNT_FLUSH_DROP,    CNT_OVERRUN,   CNT_TX_RESTART_DROP, CNT_RESTART_CUT,  CNT_OWNER_IDLE,
                             CNT_STALE_VS};
  for (unsigned index = 0; index < sizeof(zero) / sizeof(zero[0]); index++) {
    if (counter[zero[index]] != 0)
      return fail("node %d counter %d is %ld, expected 0 with loss alone", self->node, zero[index], counter[zero[index]]);
  }
  if (counter[CNT_LATE_DROP] > late)
    return fail("node %d LATE_DROP %ld, but only %ld cells arrived near the loss timeout", self->node,
                counter[CNT_LATE_DROP], late);
  if (counter[CNT_LOST_CELL] < lost || counter[CNT_LOST_CELL] > lost + late)
    return fail("node %d LOST_CELL %ld, cells lost %ld (possibly late %ld)", self->node, counter[CNT_LOST_CELL], lost, late);
  if (late == 0 && counter[CNT_ORPHAN_DROP] != orphans)
    return fail("node %d ORPHAN_DROP %ld, cells after a loss %ld", self->node, counter[CNT_ORPHAN_DROP], orphans);
  if (late != 0 && counter[CNT_ORPHAN_DROP] > arrived)
    return fail("node %d ORPHAN_DROP %ld, more than the %ld cells that arrived", self->node, counter[CNT_ORPHAN_DROP],
                arrived);
  return 0;
}

// Software cleared a counter
void m_clear_counter(int port, int index) {
  ports[port].predicted[index] = 0;
  counter_cleared[port][index] = 1;
}

// End of test: everything accepted is delivered or accounted for
int m_final(int port) {
  port_t *self = &ports[port];
  if (holdoff_breaches[port])
    return fail("node %d sent %ld restart messages inside its hold-off after a reset", self->node,
                holdoff_breaches[port]);
  for (int node = 0; node < MAX_NODES; node++) {
    for (int cls = 0; cls < NUM_CLASSES; cls++) {
      flow_t *flow = &flows[port][node][cls];
      if (flow->tx_packet && !flow->tx_packet->optional)
        return fail("node %d class %d: packet %ld to node %d only partly sent", self->node, cls, flow->tx_packet->number, node);
      for (packet_t *packet = flow->head; packet; packet = packet->next) {
        if (packet->status == PKT_QUEUED && packet->complete) {
          packet->status = PKT_DROPPED;
          self->inferred_admit_drop++;
          self->inferred_optional += admit_optional(self, packet);
          self->predicted[CNT_PKT_IN0 + packet->cls]--;
        } else if (packet->status != PKT_DROPPED && loss_stale && packet->status != PKT_QUEUED) {
          int dest_port = port_of_node(node);
          if (dest_port >= 0) ports[dest_port].loss_missing++;
          packet->status = PKT_DROPPED;
        } else if (packet->status != PKT_DROPPED && !packet->optional) {
          return fail("node %d class %d: packet %ld to node %d (%d bytes) never delivered", self->node, cls,
                      packet->number, node, packet->length);
        }
      }
      for (cell_t *cell = flow->cells_head; cell; cell = cell->next) {
        if (strict_mode) return fail("node %d class %d: cell seq %u to node %d still undelivered", self->node, cls, cell->seq, node);
      }
      if (flow->stash && strict_mode)
        return fail("node %d class %d: cell seq %u to node %d sent past a gap at seq %u that never filled", self->node,
                    cls, flow->stash->seq, node, flow->next_seq);
    }
  }
  for (int cls = 0; cls < NUM_CLASSES; cls++) {
    if (self->ingress[cls].open) return fail("node %d class %d: ingress packet still open", self->node, cls);
    if (self->egress[cls].open) return fail("node %d class %d: egress packet still open", self->node, cls);
  }
  return 0;
}

// Quiescent link credit: everything sent has been returned
int m_check_link_idle(int port, int link) {
  port_t *self = &ports[port];
  link_t *state = &self->link[link];
  if (state->adapter_state != LINK_UP_STATE) return fail("node %d link %d never came up", self->node, link);
  if (!state->advertised_valid) return fail("node %d link %d sent no LINK_CREDIT", self->node, link);
  for (int cls = 0; cls < NUM_CLASSES; cls++) {
    uint16_t expected = (uint16_t)(state->switch_sent[cls] + self->alloc[cls]);
    if (state->adapter_advertised[cls] != expected)
      return fail("node %d link %d class %d: idle LINK_CREDIT %u, expected allocation plus received %u", self->node, link,
                  cls, state->adapter_advertised[cls], expected);
  }
  return 0;
}

long long m_pending_cells(void) {
  long long total = 0;
  for (int port = 0; port < num_ports; port++)
    for (int node = 0; node < MAX_NODES; node++)
      for (int cls = 0; cls < NUM_CLASSES; cls++)
        for (cell_t *cell = flows[port][node][cls].cells_head; cell; cell = cell->next)
          total += cell->generation == flows[port][node][cls].generation &&
                   !(loss_stale && model_cycle - cell->sent_cycle > loss_stale);
  for (int port = 0; port < num_ports; port++)
    for (int node = 0; node < MAX_NODES; node++)
      for (int cls = 0; cls < NUM_CLASSES; cls++)
        for (stash_t *entry = flows[port][node][cls].stash; entry; entry = entry->next) total++;
  return total;
}

// Packets accepted at ingress that have not been delivered or found dropped
long long m_pending_packets(void) {
  long long total = 0;
  for (int port = 0; port < num_ports; port++)
    for (int node = 0; node < MAX_NODES; node++)
      for (int cls = 0; cls < NUM_CLASSES; cls++)
        for (packet_t *packet = flows[port][node][cls].head; packet; packet = packet->next)
          if (packet->status != PKT_DROPPED && packet->status != PKT_DELIVERED) total++;
  return total;
}

int m_max_rob_chunks(void) { return (int)max_rob_chunks_seen; }

// Chunks a destination holds or still has to deliver at the port, as seen from its links and
// egress port: granted edge less the chunk of the next cell to leave, over the synchronised flows
int m_held_chunks(int dest_port) {
  int dest_node = ports[dest_port].node;
  int total = 0;
  for (int source_port = 0; source_port < num_ports; source_port++) {
    for (int cls = 0; cls < NUM_CLASSES; cls++) {
      flow_t *flow = &flows[source_port][dest_node][cls];
      if (!flow->dest_synced) continue;
      skip_ranges(flow);
      uint16_t edge = flow->cells_head ? flow->cells_head->seq : flow->next_seq;
      total += (uint16_t)(flow->grant_issued - ((edge >> 2) & 0x3FFF)) & 0x3FFF;
    }
  }
  return total;
}

long long m_insertions(void) { return insertions; }

void m_snapshot(int port) {
  ports[port].snapshot_admit_drop = ports[port].inferred_admit_drop;
  ports[port].snapshot_ceiling_abort = ports[port].inferred_ceiling_abort;
}

long long m_reorder_stat(int kind) { return kind == 0 ? reorder_arrivals : max_reorder_spread; }

// Every adapter has taken a restart answer from every other, in every class
int m_all_synced(void) {
  for (int port = 0; port < num_ports; port++) {
    for (int peer = 0; peer < num_ports; peer++) {
      int other = ports[peer].node;
      if (peer == port) continue;
      if (other < 0) return 0;
      for (int cls = 0; cls < NUM_CLASSES; cls++)
        if (!flows[port][other][cls].synced || !flows[port][other][cls].dest_synced) return 0;
    }
  }
  return 1;
}

void m_set_loss_mode(int stale_cycles) { loss_stale = stale_cycles; }
void m_set_overdraw(int granules) { switch_overdraw = granules; }

// Packets towards this adapter that were cut short or never delivered in a run with fabric loss
long long m_loss_affected(int port) { return ports[port].loss_cut + ports[port].loss_missing; }

// Cells towards this adapter that left their source and never arrived intact
long long m_stale_cells(int port) {
  long long total = 0;
  for (int source = 0; source < num_ports; source++)
    for (int cls = 0; cls < NUM_CLASSES; cls++)
      for (cell_t *cell = flows[source][ports[port].node][cls].cells_head; cell; cell = cell->next)
        total += cell->state == CELL_IN_FLIGHT;
  return total;
}

int m_flow_epoch(int source_port, int dest_port) { return flows[source_port][ports[dest_port].node][0].epoch; }

int m_flow_next_seq(int source_port, int dest_port, int cls) {
  return flows[source_port][ports[dest_port].node][cls].next_seq;
}

// Credit after traffic has stopped, from the GRANT, VOQ_STATE and data cells seen on the links.
// Classes 0 to 2 have used or returned every chunk granted, and the source holds the edge issued.
// Class 3 holds at most the destination's STANDING beyond the cells sent, and settles like the
// other classes towards a destination without standing credit.
int m_check_settled(int port) {
  for (int peer = 0; peer < num_ports; peer++) {
    if (peer == port) continue;
    int dest = ports[peer].node;
    for (int cls = 0; cls < NUM_CLASSES; cls++) {
      flow_t *flow = &flows[port][dest][cls];
      if (!flow->synced || !flow->dest_synced || flow->epoch != flow->dest_epoch) continue;
      skip_ranges(flow);
      uint16_t issued = flow->grant_issued & 0x3FFF;
      uint16_t at_source = flow->grant_at_source & 0x3FFF;
      uint16_t used = (uint16_t)(((flow->next_seq + 3) >> 2) & 0x3FFF);
      int kept = standing_chunks[peer];
      int returns = cls != 3 || kept == 0;
      if (chunk_lt(issued, at_source))
        return fail("settled: node %d to %d class %d holds grant edge %u, only %u issued", ports[port].node, dest, cls,
                    at_source, issued);
      if (returns && at_source != issued)
        return fail("settled: node %d to %d class %d holds grant edge %u, destination issued %u", ports[port].node,
                    dest, cls, at_source, issued);
      if (returns && (uint16_t)(4 * issued) != flow->next_seq)
        return fail("settled: node %d to %d class %d stopped at seq %u inside granted edge %u (chunks not returned)",
                    ports[port].node, dest, cls, flow->next_seq, issued);
      if (cls == 3 && (int)((uint16_t)(issued - used) & 0x3FFF) > kept)
        return fail("settled: node %d to %d class 3 granted %u chunks with %u used, standing credit %d",
                    ports[port].node, dest, issued, used, kept);
    }
  }
  return 0;
}

long long m_inferred(int port, int kind) {
  if (kind == 3) return ambiguous_decisions[port];
  return kind == 0 ? ports[port].inferred_admit_drop : kind == 1 ? ports[port].inferred_ceiling_abort : ports[port].loss_cut;
}

// CRC-32 of the first bytes of a cell given as words, for cells the testbench builds
int m_cell_crc(long long word0, long long word1, int bytes) {
  uint8_t buffer[16];
  for (int index = 0; index < 8; index++) buffer[index] = (uint8_t)((uint64_t)word0 >> (8 * index));
  for (int index = 0; index < 8; index++) buffer[8 + index] = (uint8_t)((uint64_t)word1 >> (8 * index));
  return (int)crc32(0L, buffer, bytes);
}

#ifdef __cplusplus
}
#endif
