# Lydd-FA

Lydd-FA is a low-power cell-fabric adapter for 85 Gb/s of packet traffic on
one 333 MHz clock. It cuts host packets into cells of up to 256 bytes, queues
them in 256 virtual output queues (64 destinations by four classes), sends them
only against credit granted by the destination, sprays them over the fabric
links, and puts the cells from up to 64 peers back in order before handing
whole packets to the host.

```
            +---------+   +----------+   +-----------+   +---------+
 AXIS in -->| lfa_seg |-->| lfa_ibuf |-->| lfa_icred |-->| lfa_ltx |--> links out
            +---------+   +----------+   +-----------+   +---------+
                               ^  cell reads    ^ GRANT     ^  ^ GRANT
                               +----------------|-----------+  |
                                                |              |
            +---------+                  +-----------+   +------------+
AXIS out <--| lfa_rob |<-----------------| lfa_lrx   |<--| links in   |
            +---------+                  +-----------+   +------------+
                 ^  chunks, owners              | VOQ_STATE
                 +------------------------ lfa_egrant
            +-------------+
 APB, irq <>| lfa_pwr_csr |--> configuration to every unit, event counters
            +-------------+
```

## Features

- Two builds from one source: large (8 links, 256-bit host port, 64 nodes,
  256 KB ingress and 128 KB egress buffer) and small (4 links, 128-bit host
  port, 16 nodes, 64 KB and 32 KB), selected by `+define+LFA_SMALL`.
- AXI4-Stream host ports with class interleaving at ingress (tid carries the
  class) and class insertion at cell boundaries at egress; tuser flags a packet
  cut short.
- Cells with a 12-byte header, a header check and a CRC-32 bit-exact with zlib
  crc32, payload in 16-byte granules.
- Segmentation with per-class admission thresholds and hard ceilings, and an
  abort for every malformed-packet cause.
- Ingress buffer on single-port macros, lazy free list, linked-list VOQs whose
  tables sit in register files, and a non-empty bitmap. One write and two reads
  per cycle in both builds.
- End-to-end credit in 1 KB chunks: sequence numbers at dequeue, class-3
  standing credit and demand grants, DWRR for classes 0 to 2, VOQ_STATE on
  threshold crossings and resync, credit return, restart with epochs, guard
  time and hold-off.
- Spraying over every usable link by least backlog, per-link, per-class link
  credit with LINK_SYNC settlement, and link initialisation with an echoed
  number.
- Reorder buffer with a 1,024-cell window per context, in-order cut-through
  release, a loss sweep that acts on evidence only, cut_short termination and
  an owner idle timeout.
- Egress grant scheduler with a pacer, per-source cap, class pools and owner
  reserve.
- Every per-VOQ, per-context and per-slot table in register-file macros, each
  with one owning pipeline stage (`doc/units.rst`).
- Link parking from a long load average, with the park handshake, repeats and
  a software park mask, and clock gates on parked links and on the data paths
  of most units (`doc/power.rst`).
- APB4 register block with 32-bit event counters and one interrupt.

The interface specification is `doc/interface.rst`, the unit connections and
table pipelines are in `doc/units.rst`, the design review is
`doc/design_review.rst`, the protocol models are described in
`doc/models.rst`, the proofs in `doc/formal.rst` and the power measurement in
`doc/power.rst`. Software sees the block through `sw/lfa_regs.h`.

## Running the checks

The test command:

```
make lint test elab mutants
```

CI runs these four targets in turn and prints the time each took.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint_waivers.vlt` and next to the code, and Verible formatting of every RTL, testbench and proof source with the flags in `.verible-format` |
| `make test` | unit testbenches of lfa_icred, lfa_rob, lfa_egrant, lfa_ibuf, the link park handshake and the registers (against `sw/lfa_regs.h`), and the top-level tests of `dv/tests.list` with two and four adapters, on fixed seeds, assertions on, random initial state |
| `make elab` | Yosys elaboration of both builds: no latch other than the clock-gate latch, no combinational loop, no undriven or multiply driven net |
| `make mutants` | the deliberate test bugs of `mutants/table.tsv`, every unit, each in a copy of the tree and judged by its named test |
| `make test-long`, `make perf` | longer runs of the top-level tests and the target measurements (`dv/tests_long.list`), outside CI |
| `make power-idle` | share of flop bits with a running clock per idle cycle, large build, counted as `doc/power.rst` describes, outside CI |
| `make model` | the Murphi models in `model/` (needs the rumur package), outside CI |
| `make formal`, `make formal-sim` | SymbiYosys proofs of lfa_rob and lfa_egrant on the proof-size build, and the same properties in simulation, outside CI |
| `make synth` | synthesis, timing at both corners and power of the large build on ASAP7, outside CI |

Tools: Verilator 5.052, slang, Verible, Yosys with read_slang, eqy, ccache and
zlib (`zlib1g-dev`), rumur for `make model`, SymbiYosys for `make formal`, and
the OpenROAD flow scripts for `make synth`.

## Results

The top-level figures come from the testbench of two or four adapters joined
through the switch-element model, whose fixed latency is 16 cycles.

| figure | target | measured | make target (test) |
|---|---|---|---|
| zero-load latency of a 200-byte class-3 packet, first ingress beat to last egress beat | 90 cycles plus the switch latency | 89 cycles including the 16 of the switch | `make test-top` (`latency`) |
| rise of the class-3 p99 latency (200-byte packets at 48% of line rate) while class 0 carries 4,114-byte packets back to back in both directions | at most 80 cycles | 45 cycles (150 alone, 195 loaded), 47.6% delivered | `make test-top` (`review_r8_class3_vs_class0`) |
| class-3 rate from one source to an idle destination | the whole bandwidth reserved for the top class | 99.4% of line rate | `make test-top` (`case_class3_rate`) |
| one class-0 flow each way, 64 KB packets, two large adapters | | 99.9% of line rate at both egress ports | `make test-top` (`throughput_pair`) |
| throughput, four large adapters, uniform random destinations, 64 B to 64 KB | at least 97% at ingress and egress | missed, 73.0% at ingress and 77.2% at egress at the weakest adapters | `make perf` (`throughput4_long`) |
| loss, one cell in 10,000 dropped and one in 10,000 corrupted, four large adapters | no hang, every affected packet dropped or marked whole, credit restored within two resync periods | met: every affected packet counted, credit settled 3,072 cycles after the last delivery (resync period 4,096) | `make test-top` (`loss4`, large4) |
| a link parked with class-3 cells in flight | nothing lost, cells in order | met, link parked 123 cycles after the request | `make test-top` (`park_class3`) |
| links active 20 us after a 10% load starts | at most 2 | missed, 8 | `make test-long` (`park_low_load`) |
| flop bits with a running clock per idle cycle, large build | under 5% | missed, 46.8% | `make power-idle` |
| flop bits of the large build (Yosys count, macros excluded) | under 50,000 | 47,350, of which 27,911 behind 135 clock gates | `make power-idle` |

## Known issues

Each line names the issue and its reason.

- A test that fails and stays in the suite is listed with its reason in
  `dv/known_issues.list`, and the top-level runner reports it as KNOWN
  without failing.
- Throughput with four large adapters misses the 97% target: the weakest
  adapters reach 73.0% at ingress and 77.2% at egress over 142,815 cycles
  (`make perf`, `throughput4_long`). The loss comes from the test traffic
  rather than the grant path. Each host sends all packets of one class before
  the next class, so its burst has only that class's ceiling of 335 slots
  (about 84 KB). While two or three hosts send 64 KB packets to the same
  destination, their ceilings fill and the following packets are dropped at
  admission, whatever their destination. Egress delivers what was admitted
  for it, and in the measured window node 9 is offered only 94.8% of line
  rate by the hosts, so no design can deliver 97% there.
- The idle enable target is missed: 46.8% of flop bits run their clock in an
  idle cycle against 5% (`make power-idle`). lfa_icred, lfa_rob and parts of
  lfa_egrant, lfa_seg and lfa_ibuf are not gated yet, and the measurement runs
  with every link unparked.
- The parking target is missed: `park_low_load` finds 8 links still usable
  20 us after a 10% load starts. Not analysed yet.
- Small build: a packet lost in the fabric or at a link-down is sometimes not
  covered by `LOST_CELL` or `OWNER_IDLE` (`loss4` and `loss4_long` on
  small4).
- After a link-up drop one class-3 granule of link credit is not restored on
  one link (`link_drop`). The design and the test model are not yet told
  apart.
- `make synth` has not finished on the final storage. Its earlier run on
  flop tables ran over 37 minutes in mapping, and a rerun on the register-file
  design did not finish within the time it was given, so no cell count, area,
  slack or power figure exists yet.
- Mutants: rows M25 and M29 left the table because their lines are gone, so
  it holds 28 rows until a later draw adds two. M27 is waived without a
  killing test (`mutants/waivers.tsv`), next to M18, which is equivalent.
  CI is estimated at over 30 minutes, most of it in `make mutants`.
- Proofs: lfa_rob holds to depth 11 with a register-file stand-in that starts
  at zero, its egress hold proof is open (abc pdr did not close in 600 s), and
  lfa_egrant holds to depth 20 (`doc/formal.rst`).
- Counters: restart-flushed packets have no counter of their own (they count
  as `CUT_SHORT`), and there is no per-class count of packets sent. A park
  change raises the `LINK` interrupt cause.
- lfa_ibuf: a VOQ flush waits while dequeues run in every cycle, and a
  dequeue of a long VOQ reads the link RAM in every cycle.
- lfa_lrx: a GRANT or VOQ_STATE held at the head of a link's queue (icred or
  egrant not ready) also holds back that link's later data cells.
- lfa_rob: a restart flush waits until the host has taken the beats already
  committed to egress. One-beat cells of one class get a decision every
  second cycle.
- lfa_egrant restarts peers one at a time, so 64 peers restarting together
  take about 64 times the flush and drain time.
- lfa_ltx: the LINK_SYNC and LINK_INIT timers are shared by all links.
- Per-destination restart times (lfa_icred guard stamps, lfa_egrant answer
  times) are still in flops.
- Coverage is not measured yet.
