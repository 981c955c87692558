// AXI4-Stream host driver, egress sink and their monitors

class lfa_ingress_driver;
  virtual lfa_host_if vif;
  lfa_tb_knobs knobs;
  lfa_packet pending[NUM_CLASSES][$];
  int beat_index[NUM_CLASSES];
  int current_class = -1;
  bit holding;
  bit paused;
  bit class_paused[NUM_CLASSES];
  int pause_at[NUM_CLASSES];
  lfa_packet accepted[NUM_CLASSES][$];
  longint beats_accepted;
  longint bytes_to[int];
  longint first_beat_cycle;
  longint last_beat_cycle;
  lfa_packet order[$];

  // Cell starts and ends of every packet, for the buffer and idle-egress reports
  bit log_cells;
  longint cell_start_cycle[$];
  lfa_packet cell_start_packet[$];
  int cell_start_index[$];
  longint cell_end_cycle[$];
  lfa_packet cell_end_packet[$];
  int cell_end_index[$];

  function new(virtual lfa_host_if vif, lfa_tb_knobs knobs);
    this.vif   = vif;
    this.knobs = knobs;
    foreach (pause_at[cls]) pause_at[cls] = -1;
  endfunction

  function void push(lfa_packet packet);
    pending[packet.cls].push_back(packet);
    if (knobs.in_order) order.push_back(packet);
  endfunction

  function bit idle();
    foreach (pending[cls]) if (pending[cls].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  function void clear();
    foreach (pending[cls]) pending[cls].delete();
    order.delete();
    foreach (beat_index[cls]) beat_index[cls] = 0;
    holding = 1'b0;
    current_class = -1;
    vif.in_tvalid = 1'b0;
  endfunction

  // Beat of a packet, with its injected fault
  function void present(lfa_packet packet, int beat);
    int base = beat * BEAT_BYTES;
    int count = packet.length - base;
    logic [HOST_W-1:0] data = '0;
    logic [KEEP_W-1:0] keep;
    if (count > BEAT_BYTES) count = BEAT_BYTES;
    for (int index = 0; index < count; index++) data[8*index+:8] = packet.data[base+index];
    keep = count == BEAT_BYTES ? '1 : KEEP_W'((1 << count) - 1);
    vif.in_tid = CLASS_W'(packet.cls);
    vif.in_tuser = CLASS_W'(packet.cls);
    vif.in_tdest = NODE_W'(packet.dst);
    vif.in_tlast = base + count == packet.length;
    if (beat == packet.fault_beat) begin
      case (packet.fault)
        FAULT_KEEP_HOLE: keep[1] = 1'b0;
        FAULT_SHORT_BEAT: keep = KEEP_W'((1 << (BEAT_BYTES / 2)) - 1);
        FAULT_DEST_CHANGE: vif.in_tdest = NODE_W'(packet.alternate_dst);
        FAULT_USER_MISMATCH: vif.in_tuser = CLASS_W'(packet.cls ^ 1);
        default: ;
      endcase
    end
    vif.in_tdata = data;
    vif.in_tkeep = keep;
  endfunction

  function void drive();
    int candidates[$];
    int cls;
    if (holding) return;
    vif.in_tvalid = 1'b0;
    if (paused) return;

    // Host pause of one class before a given beat of its open packet
    foreach (pause_at[index])
    if (pause_at[index] >= 0 && pending[index].size() != 0 && beat_index[index] == pause_at[index]) begin
      class_paused[index] = 1'b1;
      pause_at[index] = -1;
    end
    foreach (pending[index])
    if (pending[index].size() != 0 && !class_paused[index]) candidates.push_back(index);
    if (candidates.size() == 0 || $urandom_range(99) >= knobs.in_valid_pct) return;

    // Oldest packet first in order mode
    if (knobs.in_order) begin
      if (order.size() == 0) return;
      cls = order[0].cls;
      if (class_paused[cls] || pending[cls].size() == 0 || pending[cls][0] != order[0]) return;
      current_class = cls;
      present(pending[cls][0], beat_index[cls]);
      vif.in_tvalid = 1'b1;
      holding = 1'b1;
      return;
    end

    // Stay on the open class unless the test asks for interleaving
    cls = candidates[$urandom_range(candidates.size()-1)];
    if (current_class >= 0 && pending[current_class].size() != 0 && !class_paused[current_class] &&
        $urandom_range(
            99
        ) >= knobs.class_switch_pct)
      cls = current_class;
    if (knobs.class3_first && pending[3].size() != 0 && !class_paused[3]) cls = 3;
    current_class = cls;
    present(pending[cls][0], beat_index[cls]);
    vif.in_tvalid = 1'b1;
    holding = 1'b1;
  endfunction

  function void sample (longint cycle);
    int cls;
    if (!(holding && vif.in_tvalid && vif.in_tready)) return;
    cls = current_class;
    holding = 1'b0;
    if (beats_accepted == 0) first_beat_cycle = cycle;
    beats_accepted++;
    bytes_to[pending[cls][0].dst] += pending[cls][0].length - beat_index[cls] * BEAT_BYTES >
        BEAT_BYTES ? BEAT_BYTES : pending[cls][0].length - beat_index[cls] * BEAT_BYTES;
    last_beat_cycle = cycle;
    if (beat_index[cls] == 0) begin
      pending[cls][0].first_cycle = cycle;
      accepted[cls].push_back(pending[cls][0]);
    end
    if (log_cells && beat_index[cls] % BEATS_PER_CELL == 0) begin
      cell_start_cycle.push_back(cycle);
      cell_start_packet.push_back(pending[cls][0]);
      cell_start_index.push_back(beat_index[cls] / BEATS_PER_CELL);
    end
    if (log_cells && ((beat_index[cls] + 1) % BEATS_PER_CELL == 0 ||
                      beat_index[cls] + 1 == pending[cls][0].beats())) begin
      cell_end_cycle.push_back(cycle);
      cell_end_packet.push_back(pending[cls][0]);
      cell_end_index.push_back(beat_index[cls] / BEATS_PER_CELL);
    end
    if (++beat_index[cls] == pending[cls][0].beats()) begin
      pending[cls][0].done_cycle = cycle;
      if (knobs.in_order) void'(order.pop_front());
      void'(pending[cls].pop_front());
      beat_index[cls] = 0;
    end
  endfunction
endclass

class lfa_egress_sink;
  virtual lfa_host_if vif;
  lfa_tb_knobs knobs;
  int port;
  bit stall;
  bit held;
  logic [HOST_W-1:0] held_data;
  logic [KEEP_W-1:0] held_keep;
  logic held_last;
  logic [CLASS_W+NODE_W-1:0] held_tid;
  logic [CLASS_W:0] held_user;
  longint beats;
  longint packets;
  longint last_beat_cycle;
  bit trace;

  // Per-class egress view for the tid, interleaving and whole-packet checks
  int own_node = -1;
  int source_node = -1;
  int open_beats[NUM_CLASSES];
  int open_source[NUM_CLASSES] = '{default: -1};
  byte unsigned open_bytes[NUM_CLASSES][$];
  int last_class = -1;
  longint insertions;
  longint class_bytes[NUM_CLASSES];
  longint class_packets[NUM_CLASSES];
  longint cut_packets;
  longint class_first_cycle[NUM_CLASSES];
  longint class_last_cycle[NUM_CLASSES];
  // Every beat that left, for the egress timing checks
  bit log_beats;
  longint beat_log_cycle[$];
  int beat_log_class[$];
  int beat_log_source[$];
  bit beat_log_first[$];
  bit packet_done;
  int done_class;
  int done_source;
  bit done_cut;
  byte unsigned done_bytes[$];

  function new(virtual lfa_host_if vif, lfa_tb_knobs knobs, int port);
    this.vif = vif;
    this.knobs = knobs;
    this.port = port;
    trace = $test$plusargs("trace_egress");
  endfunction

  function void drive();
    vif.out_tready = !stall && $urandom_range(99) < knobs.out_ready_pct;
  endfunction

  function void sample (longint cycle, bit in_reset);
    packet_done = 1'b0;
    if (in_reset) begin
      if (vif.out_tvalid !== 1'b0) $fatal(1, "egress %0d: tvalid high in reset", port);
      held = 1'b0;
      foreach (open_beats[cls]) begin
        open_beats[cls]  = 0;
        open_source[cls] = -1;
        open_bytes[cls].delete();
      end
      last_class = -1;
      return;
    end
    if ($isunknown(vif.out_tvalid)) $fatal(1, "egress %0d: tvalid unknown", port);

    // Valid held and payload stable until accepted
    if (held) begin
      if (!vif.out_tvalid) $fatal(1, "egress %0d: tvalid dropped before tready", port);
      if (vif.out_tdata !== held_data || vif.out_tkeep !== held_keep || vif.out_tlast !== held_last ||
          vif.out_tid !== held_tid || vif.out_tuser !== held_user)
        $fatal(1, "egress %0d: beat changed while stalled", port);
    end
    held = vif.out_tvalid && !vif.out_tready;
    held_data = vif.out_tdata;
    held_keep = vif.out_tkeep;
    held_last = vif.out_tlast;
    held_tid = vif.out_tid;
    held_user = vif.out_tuser;

    if (vif.out_tvalid && vif.out_tready) begin
      for (int index = 0; index < KEEP_W; index++)
      if (!vif.out_tkeep[index] && vif.out_tdata[8*index+:8] !== 8'h00)
        $fatal(1, "egress %0d: byte %0d past tkeep is not zero", port, index);
      if ($isunknown(
              {
                vif.out_tdata,
                vif.out_tkeep,
                vif.out_tlast,
                vif.out_tid,
                vif.out_tdest,
                vif.out_tuser
              }
          ))
        $fatal(1, "egress %0d: unknown bits in an accepted beat", port);
      model_check(m_egress_beat(
                  port,
                  DPI_BEAT_W'(vif.out_tdata),
                  int'(vif.out_tkeep),
                  int'(vif.out_tlast),
                  int'(vif.out_tid),
                  int'(vif.out_tdest),
                  int'(vif.out_tuser)
                  ));
      if (trace && vif.out_tlast)
        $display(
            "%0d egress %0d tlast tid %03x tuser %0x tkeep %08x",
            cycle,
            port,
            vif.out_tid,
            vif.out_tuser,
            vif.out_tkeep
        );
      beats++;
      last_beat_cycle = cycle;
      if (vif.out_tlast) packets++;
      beat_checks(cycle);
    end
  endfunction

  // Every beat: tid is {class, source}, and another class cuts in only at a cell boundary
  function void beat_checks(longint cycle);
    int cls = int'(vif.out_tuser[CLASS_W-1:0]);
    int tid_class = int'(vif.out_tid[CLASS_W+NODE_W-1:NODE_W]);
    int tid_source = int'(vif.out_tid[NODE_W-1:0]);
    int count = 0;
    if (tid_class != cls)
      $fatal(1, "egress %0d: tid class %0d, tuser class %0d", port, tid_class, cls);
    if (source_node >= 0 && tid_source != source_node)
      $fatal(1, "egress %0d: tid source %0d, expected %0d", port, tid_source, source_node);
    if (own_node >= 0 && int'(vif.out_tdest) != own_node)
      $fatal(1, "egress %0d: tdest %0d, own node %0d", port, vif.out_tdest, own_node);
    if (last_class >= 0 && last_class != cls && open_beats[last_class] != 0) begin
      if (open_beats[last_class] % BEATS_PER_CELL != 0)
        $fatal(
            1,
            "egress %0d: class %0d cut into class %0d after %0d beats, not at a cell boundary",
            port,
            cls,
            last_class,
            open_beats[last_class]
        );
      insertions++;
    end
    last_class = cls;
    if (log_beats) begin
      beat_log_cycle.push_back(cycle);
      beat_log_class.push_back(cls);
      beat_log_source.push_back(tid_source);
      beat_log_first.push_back(open_beats[cls] == 0);
    end

    while (count < KEEP_W && vif.out_tkeep[count]) begin
      open_bytes[cls].push_back(vif.out_tdata[8*count+:8]);
      count++;
    end
    if (open_beats[cls] == 0) class_packets[cls]++;
    if (class_bytes[cls] == 0) class_first_cycle[cls] = cycle;
    class_bytes[cls] += count;
    class_last_cycle[cls] = cycle;
    open_beats[cls]++;
    open_source[cls] = vif.out_tlast ? -1 : tid_source;
    if (vif.out_tlast) begin
      packet_done = 1'b1;
      done_class = cls;
      done_source = tid_source;
      done_cut = vif.out_tuser[CLASS_W];
      if (done_cut) cut_packets++;
      done_bytes = open_bytes[cls];
      open_bytes[cls].delete();
      open_beats[cls] = 0;
    end
  endfunction
endclass

// Passive ingress monitor: every accepted beat goes to the model
class lfa_ingress_monitor;
  virtual lfa_host_if vif;
  int port;
  bit held;

  function new(virtual lfa_host_if vif, int port);
    this.vif  = vif;
    this.port = port;
  endfunction

  function void sample (bit in_reset);
    if (in_reset) begin
      if (vif.in_tready !== 1'b0) $fatal(1, "ingress %0d: tready high in reset", port);
      return;
    end
    if ($isunknown(vif.in_tready)) $fatal(1, "ingress %0d: tready unknown", port);
    if (vif.in_tvalid && vif.in_tready)
      model_check(m_ingress_beat(
                  port,
                  DPI_BEAT_W'(vif.in_tdata),
                  int'(vif.in_tkeep),
                  int'(vif.in_tlast),
                  int'(vif.in_tid),
                  int'(vif.in_tdest),
                  int'(vif.in_tuser)
                  ));
  endfunction
endclass
