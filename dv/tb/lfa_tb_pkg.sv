// Lydd-FA top-level testbench classes

// The classes live in include files named after their group, not after each class.
/* verilator lint_off DECLFILENAME */
// Constructor arguments share the names of the members they set.
/* verilator lint_off VARHIDDEN */
// Register addresses and cell type codes are passed around as int.
/* verilator lint_off WIDTHEXPAND */
// Lint does not follow class members that are set and read through handles.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */

`ifndef LFA_TB_PORTS
`define LFA_TB_PORTS 2
`endif

package lfa_tb_pkg;
  import lfa_pkg::*;

  localparam int PORTS = `LFA_TB_PORTS;
  localparam int DPI_BEAT_W = 256;

  // Reference model and scoreboard
  import "DPI-C" function void m_init(
    int small_build,
    int strict,
    int ports
  );
  import "DPI-C" function void m_set_loss_mode(int stale_cycles);
  import "DPI-C" function void m_set_overdraw(int granules);
  import "DPI-C" function longint m_reorder_stat(int kind);
  import "DPI-C" function int m_resolve_gaps();
  import "DPI-C" function void m_snapshot(int port);
  import "DPI-C" function int m_flow_epoch(
    int source_port,
    int dest_port
  );
  import "DPI-C" function longint m_loss_affected(int port);
  import "DPI-C" function longint m_stale_cells(int port);
  import "DPI-C" function int m_check_settled(int port);
  import "DPI-C" function int m_flow_next_seq(
    int source_port,
    int dest_port,
    int cls
  );
  import "DPI-C" function void m_set_strict(int strict);
  import "DPI-C" function void m_set_event_checks(int on);
  import "DPI-C" function void m_config(
    int port,
    int node,
    longint peer_mask,
    int enabled
  );
  import "DPI-C" function void m_set_alloc(
    int port,
    int cls,
    int granules
  );
  import "DPI-C" function void m_adapter_reset(int port);
  import "DPI-C" function void m_node_written(
    int port,
    int value
  );
  import "DPI-C" function void m_link_down(
    int port,
    int link
  );
  import "DPI-C" function void m_link_restart(
    int port,
    int link
  );
  import "DPI-C" function int m_ingress_beat(
    int port,
    bit [DPI_BEAT_W-1:0] data,
    int keep,
    int last,
    int tid,
    int tdest,
    int tuser
  );
  import "DPI-C" function int m_link_word(
    int port,
    int link,
    int direction,
    longint word
  );
  import "DPI-C" function int m_egress_beat(
    int port,
    bit [DPI_BEAT_W-1:0] data,
    int keep,
    int last,
    int tid,
    int tdest,
    int tuser
  );
  import "DPI-C" function int m_check_counters(
    int port,
    input int values[],
    int final_check
  );
  import "DPI-C" function int m_final(int port);
  import "DPI-C" function void m_clear_counter(
    int port,
    int index
  );
  import "DPI-C" function int m_check_link_idle(
    int port,
    int link
  );
  import "DPI-C" function longint m_pending_cells();
  import "DPI-C" function longint m_pending_packets();
  import "DPI-C" function int m_max_rob_chunks();
  import "DPI-C" function int m_held_chunks(int dest_port);
  import "DPI-C" function int m_all_synced();
  import "DPI-C" function longint m_insertions();
  import "DPI-C" function void m_set_guard(
    int port,
    int cycles
  );
  import "DPI-C" function void m_set_standing(
    int port,
    int chunks
  );
  import "DPI-C" function void m_set_cycle(longint cycle);
  import "DPI-C" function void m_set_ghost(int node);
  import "DPI-C" function void m_arm_holdoff(int port);
  import "DPI-C" function void m_set_admission(
    int port,
    int cls,
    int reserve,
    int shift
  );
  import "DPI-C" function longint m_inferred(
    int port,
    int kind
  );
  import "DPI-C" function int m_cell_crc(
    longint word0,
    longint word1,
    int bytes
  );
  import "DPI-C" function void m_peer_disabled(
    int port,
    int node
  );
  import "DPI-C" function void m_quiet(
    int port,
    int node,
    longint cycle
  );
  import "DPI-C" function void m_tx_offer(longint cycle);
  import "DPI-C" function longint m_predicted(
    int port,
    int index
  );
  import "DPI-C" function int m_flow_grant(
    int source_port,
    int dest_port,
    int cls
  );
  import "DPI-C" function void m_set_fate_checks(int on);
  import "DPI-C" function int m_check_fates(
    int port,
    input int values[],
    int loss_timeout
  );
  import "DPI-C" function string m_error();
  import "DPI-C" function void m_dump();

  function automatic void model_check(int status);
    if (status != 0) begin
      m_dump();
      $fatal(1, "model: %s", m_error());
    end
  endfunction

  // Stall rates and other run knobs, in percent
  class lfa_tb_knobs;
    int in_valid_pct = 100;
    int out_ready_pct = 100;
    int link_ready_pct = 100;
    int link_valid_pct = 100;
    int class_switch_pct = 0;
    int switch_latency = 16;
    int switch_alloc = 64;
    int switch_sync_period = 256;
    int switch_init_timeout = 512;
    int switch_init_start = 0;
    int switch_jitter = 0;
    // A switch link picks its next cell while the last word of the one it sends goes out, so a
    // class-3 cell waits only for the cell in transmission. Fabrics with per-cell jitter commit a
    // full cell ahead instead, so that the jitter does not leave their links idle.
    int switch_commit_words = 2;
    int link_valid_spread = 0;
    int link_stall_permille = 0;
    int link_stall_max = 0;
    int drop_one_in = 0;
    int error_one_in = 0;
    // Granules of class 0 credit the switch takes beyond the limit an adapter advertises
    int credit_overdraw = 0;
    bit error_header_only = 1'b0;
    bit class3_first = 1'b0;
    // Packets go out in the order they were queued, whatever their class
    bit in_order = 1'b0;
  endclass

  typedef enum int {
    FAULT_NONE,
    FAULT_KEEP_HOLE,
    FAULT_SHORT_BEAT,
    FAULT_DEST_CHANGE,
    FAULT_USER_MISMATCH
  } fault_e;

  class lfa_packet;
    int dst;
    int cls;
    int length;
    byte unsigned data[];
    fault_e fault = FAULT_NONE;
    int fault_beat;
    int alternate_dst;
    longint first_cycle;
    longint done_cycle;
    bit delivered;
    bit cut;
    int cut_length;

    function new(int dst, int cls, int length);
      this.dst = dst;
      this.cls = cls;
      this.length = length;
      data = new[length];
      foreach (data[index]) data[index] = 8'($urandom);
    endfunction

    function int beats();
      return (length + BEAT_BYTES - 1) / BEAT_BYTES;
    endfunction
  endclass

  `include "lfa_tb_apb.svh"
  `include "lfa_tb_host.svh"
  `include "lfa_tb_switch.svh"
  `include "lfa_tb_env.svh"
  `include "lfa_tb_tests.svh"

endpackage
