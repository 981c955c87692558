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
  a software park mask, and clock gates on the register groups of every unit,
  whose enables come from the groups' own write enables (`doc/power.rst`).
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
| `make mutants` | the deliberate test bugs of `mutants/table.tsv` (29 rows, 15 in control logic), each applied to its own copy of the tree and judged by the test named in its row; a survivor needs an eqy proof next to the table or one of at most two waivers with a reason (`mutants/waivers.tsv`) |
| `make test-long`, `make perf` | longer runs of the top-level tests and the target measurements (`dv/tests_long.list`), outside CI |
| `make coverage` | line and branch coverage of the RTL (Verilator `--coverage-line`) over the unit and top-level tests, merged with verilator_coverage and reported per file, outside CI |
| `make power-idle` | share of flop bits with a running clock per idle cycle, large build, counted as `doc/power.rst` describes, outside CI |
| `make model` | the Murphi models in `model/` (needs the rumur package), outside CI |
| `make formal`, `make formal-sim` | SymbiYosys proofs of lfa_rob and lfa_egrant on the proof-size build, and the same properties in simulation, outside CI |
| `make synth` | synthesis, timing at both corners and power of the large build on ASAP7, outside CI |
| `make pnr` | layout of single units on ASAP7 at 333 MHz through the OpenROAD flow scripts, one run at a time (`PNR_RUNS`, or one unit with `make pnr-run PNR_UNIT=lfa_icred PNR_SIZE=small`), then `make pnr-report`, outside CI |
| `make pnr-report` | fails a run whose reports or figures are missing, with an unrouted net, a router DRC violation, or negative setup or hold slack at WC or BC |
| `make gate-synth`, `make gate-sim`, `make gate-x` | flow synthesis of the whole small build, one top-level test on its netlist in Verilator, and a reset from unknown values in Icarus, outside CI |

`make test` runs the unit and top-level runners side by side. Every
testbench is built in its own copy of the tree under `build/`, with
paths relative to the copy and the same flags, through ccache. `make mutants`
takes the builds of `make test` as its reference builds while their copy
still matches the tree, and a mutant copy recompiles only the C++ files that
its fault changes. The runners print the CPU time of every build, test run
and mutant row, and the top-level tests start longest first.

Tools: Verilator 5.052, slang, Verible, Yosys with read_slang, eqy, ccache and
zlib (`zlib1g-dev`), rumur for `make model`, SymbiYosys for `make formal`, and
the OpenROAD flow scripts for `make synth`, `make pnr` and `make gate-synth`, and
Icarus Verilog for `make gate-x`.

## Results

The top-level figures come from the testbench of two or four adapters joined
through the switch-element model, whose fixed latency is 16 cycles.

| figure | target | measured | make target (test) |
|---|---|---|---|
| zero-load latency of a 200-byte class-3 packet, first ingress beat to last egress beat | 90 cycles plus the switch latency | 89 cycles including the 16 of the switch | `make test-top` (`latency`) |
| rise of the class-3 p99 latency (200-byte packets at 48% of line rate) while class 0 carries 4,114-byte packets back to back in both directions | at most 80 cycles | 47 cycles (150 alone, 197 loaded), 47.6% delivered | `make test-top` (`review_r8_class3_vs_class0`) |
| class-3 rate from one source to an idle destination | the whole bandwidth reserved for the top class | 99.4% of line rate | `make test-top` (`case_class3_rate`) |
| one class-0 flow each way, 64 KB packets, two large adapters | | 99.9% of line rate at both egress ports | `make test-top` (`throughput_pair`) |
| throughput, four large adapters, uniform random destinations, 64 B to 64 KB | at least 97% at ingress and egress | missed, 71.5% at ingress (node 3) and 72.3% at egress (node 9) at the weakest adapters | `make perf` (`throughput4_long`) |
| loss, one cell in 10,000 dropped and one in 10,000 corrupted, four large adapters | no hang, every affected packet dropped or marked whole, credit restored within two resync periods | met: every affected packet counted, credit settled 3,072 cycles after the last delivery (resync period 4,096) | `make test-top` (`loss4`, large4) |
| a link parked with class-3 cells in flight | nothing lost, cells in order | met, link parked 123 cycles after the request | `make test-top` (`park_class3`) |
| links active 20 us after a 10% load starts, packets of 64 B to 64 KB, with the park settings of the interface specification | at most 2 | met, 2 on both adapters from 8 cycles after the load started, no unpark | `make test-long` (`park_low_load`) |
| the same after 4,000 cycles of full load on every link | at most 2 | met at seed 114, 2 from 3,502 cycles after the load fell; missed at seed 118, where the longer full-load phase keeps three links for about 9,200 cycles | `make test-long` (`park_after_full_load`) |
| class-3 latency at 10% load with two links active (200-byte commands) | 90 cycles plus the switch latency alone, p99 at most 80 above that | alone 88 cycles (met), p99 179 cycles at seed 114 (met), 195 to 221 cycles at seeds 116, 117 and 119 (missed) | `make test-long` (`park_low_load`) |
| a third link back while two parked-down links are saturated (75% of host rate) | within 10,000 cycles of the load start | 8,675 cycles | `make test-top` (`park_backlog_unpark`) |
| flop bits with a running clock per idle cycle, large build | under 5% | 3.92% | `make power-idle` |
| flop bits of the large build (Yosys count, macros excluded) | under 50,000 | 47,557, of which 46,099 behind 238 clock gates | `make power-idle` |
| synthesis of the large build on ASAP7 (flat, area mapping, library clock-gate cells) | | 457,950 cells, 197 macros, 46,844 flop bits, no latch, 227,176 um2 | `make synth` |
| worst setup slack at 3.0 ns, slow corner (WC) | no negative slack | +41.5 ps, lfa_icred enqueue address to the report register file | `make synth` |
| worst setup slack at 3.0 ns, fast corner (BC) | no negative slack | +746.4 ps | `make synth` |
| worst hold slack before placement, ideal clocks | no negative slack | -2.1 ps at WC (488 endpoints), -51.9 ps at BC (11,798 endpoints), flop to register-file write data | `make synth` |
| OpenSTA power, idle (registers test after synchronisation) | reported | 270.1 mW at WC (3.2 mW in standard cells), 321.0 mW at BC (4.4 mW) | `make synth` |
| OpenSTA power, full load (`throughput_pair`, a beat every cycle at ingress and egress) | reported | 309.3 mW at WC (39.1 mW in standard cells), 391.6 mW at BC (67.9 mW) | `make synth` |
| line and branch coverage of the RTL over the unit tests and the CI list | 90% of lines and of branches | 99.8% of lines (3,792 of 3,798), 98.2% of branches (1,589 of 1,618) | `make coverage` |

## Layout and gate-level checks

The large build synthesizes to 457,950 cells (`make synth`) and the whole
small build to 197,249 cells (`make gate-synth`). Both are far past 40,000
cells, above which a layout may be made unit by unit or at a reduced size, and
one layout takes about an hour for 30,000 cells. The units are therefore laid
out one by one, each from its own flow synthesis. A unit runs
in the small build where it stays under about 40,000 cells, and in the
proof-size build otherwise (`LFA_TINY`: 2 links, 2 nodes, 16 ingress slots, 4
chunks). `make pnr` runs the list below in this order, one layout at a time.

| unit | size | small build after synthesis: cells, macros | why this size |
|---|---|---|---|
| lfa_icred | small | 24,131, 9 register files | the worst setup path of `make synth`, and hold misses into register-file pins before the clock tree |
| lfa_egrant | small | 18,881, 7 register files | fits |
| lfa_ibuf | small | 15,612, 16 single-port RAMs and 10 register files | fits, with the most macros of any unit |
| lfa_pwr_csr | small | 18,763, none | fits |
| lfa_seg | small | 3,412, none | fits |
| lfa_rob | tiny | 40,302, 16 single-port RAMs and 9 register files | at the limit before the flow adds buffers and hold cells |
| lfa_lrx | tiny | 43,714, 12 register files | past the limit |
| lfa_ltx | tiny | 41,933, 8 register files | past the limit |

The cell counts come from the synthesis step of `make pnr` (flow synthesis,
area mapping as in `make synth`). The sum over the units, 206,748, is 5% above
the flat small build, which optimizes across unit boundaries. lfa_rst_sync
(two flops) is laid out only as part of the top level, which has no layout.

The flow uses `pnr/config.mk` and `pnr/constraints.sdc`. The clock, its
uncertainty and the minimum and maximum delays of every port are those of
`syn/constraints.sdc`, the reset port included, because inside the chip a
unit's reset comes from the flop of the reset synchroniser. The port delays are
taken from the clock pin of one register of the unit rather than from the clock
port. The neighbouring units hang on the same clock tree, so their registers
launch and capture with its insertion delay. In the first lfa_icred run the
delays were taken from the port, and once the tree was built 2,421 endpoints
missed hold, worst by 366 ps on paths from input ports, because the capture
registers sat 370 ps down the tree at WC. The flow repairs timing at the slow corner (WC) and reports both.
Hooks in `pnr/hooks` write the worst setup and hold slack per corner before the
clock tree, after the clock tree and hold repair, and after routing, and
`pnr/report.py` checks them together with the router's DRC count and a count of
signal nets without wires.

Results of the layout runs, as `make pnr-report` prints them (slack in ps,
failing endpoints in parentheses):

| run | stage | cells, macros | WC setup | WC hold | BC setup | BC hold | make target |
|---|---|---|---|---|---|---|---|
| lfa_icred small | placed, ideal clocks | 24,001, 9 | +546.7 | -13.6 (2) | +924.6 | -44.5 (612) | `make pnr` |
| lfa_icred small | clock tree built, hold repaired (530 hold buffers) | 25,031, 9 | +224.1 | +10.4 | +858.5 | +0.0 | `make pnr` |

The hold misses before the clock tree are of the kind that `make synth`
reports: flop outputs into the address and data pins of the register files,
timed with ideal clocks.
After the clock tree was built, 369 endpoints missed hold, and the flow's hold
repair inserted 530 buffers, after which no endpoint missed setup or hold at
either corner. Global routing finished (193,485 um of wire, 35 minutes on a
loaded machine, 1.0 GB at most so far). The run was still in detailed routing
when these figures were written, so its routed figures (unrouted nets, router
DRC violations, slack after routing) do not exist yet, and it is still
running, not passed.

The gate-level checks use the netlist of `make gate-synth`: the whole small
build (lfa_top) through the flow's synthesis step with the settings of
`pnr/config.mk`, 197,249 cells and 87 macros. `make gate-x` runs it in Icarus
with the platform's ASAP7 cell models (`*RVT*.v` and `empty.v`) and the macro
models of `rtl/macros.f`, so every flop, latch and macro word starts unknown.
Every input is idle and known and the links are up. Reset is held for 20
cycles, and from 8 cycles after its release the testbench
(`dv/gate/lfa_gate_x_tb.sv`) checks in each of 3,000 cycles that
s_axis_tready, m_axis_tvalid, link_tx_valid, link_rx_ready, pready, pslverr and
irq are known, that the sideband of a valid egress beat and the word of a valid
link cycle are known, and that four register reads (ID, BUILD, CTRL and an
unmapped address) return known data.

| check | measured | make target |
|---|---|---|
| reset of the small-build netlist from unknown values | passed: 3,012 cycles checked, 16 link words sent, no unknown value (396 s) | `make gate-x` |
| the same testbench in a copy that never asserts reset, 20 idle cycles | failed as it must: 33 unknown values in 32 cycles | the `make gate-x` commands on the copy |
| `smoke` (seed 21) on the small-build netlist, two adapters, in Verilator | not measured: the Verilator build of the netlist testbench had run for over an hour (at low priority on a loaded machine) without finishing | `make gate-sim` |

`make gate-sim` builds the top-level testbench of `make test` around two copies
of the same netlist, with the same cell and macro models, in Verilator. The
formal checkers are left out, because they bind to RTL modules that the flat
netlist no longer has.

## Known issues

Each line names the issue and its reason.

- A test that fails and stays in the suite is listed with its reason in
  `dv/known_issues.list`, and the top-level runner reports it as KNOWN
  without failing.
- Throughput with four large adapters misses the 97% target: the weakest
  adapters reach 71.5% at ingress and 72.3% at egress over 142,815 cycles
  (`make perf`, `throughput4_long`, with the switch-element model that picks
  each link's next cell at the cell boundary; 73.0% and 77.2% with the
  earlier model, which committed a whole cell ahead). The loss comes from the test traffic
  rather than the grant path. Each host sends all packets of one class before
  the next class, so its burst has only that class's ceiling of 335 slots
  (about 84 KB). While two or three hosts send 64 KB packets to the same
  destination, their ceilings fill and the following packets are dropped at
  admission, whatever their destination. Egress delivers what was admitted
  for it, and in the measured window node 9 is offered only 93.3% of line
  rate by the hosts, so no design can deliver 97% there. This is the second
  attempt at the figure, and the miss stands.
- The idle enable figure (3.92%, `make power-idle`) is measured with every
  link unparked and without the switch-element model, so the gating of parked
  links is not part of it.
- Parking meets the link count only with the settings that the interface
  specification gives (`UNPARK_WAIT` 2,048). At reset values no link can park
  within 20 us, because `UNPARK_WAIT` (8,192 cycles) is longer. After a long
  period of full load the average needs about 60,000 cycles to allow two
  links, a figure worked out in the interface specification and not run.
- With two links active at 10% load, the class-3 p99 latency misses its
  target on some seeds: 221 cycles against 186 at seed 119, while seed 114
  gives 179 (`park_low_load`, `make test-long`). A class-3 cell waits in
  icred behind a class 0 to 2 cell that icred has already presented to ltx
  and that waits up to one cell time for one of the two links. A command
  alone meets the target (88 cycles).
- A backlog unpark brings every link back, not one more, and the links stay
  up until the backlog score has run down to 0.
- lrx discards a cell that names another node without counting it, where
  the interface specification counts it in `HDR_FAIL`. Counting it made
  `reset_ports` fail, because the reference model does not yet allow for the
  control cells that name a node before its `NODE_ID` is written after a
  reset, so the count waits for the model.
- A lost last data cell of a flow is found through the resync repeat: a
  resync lap reports a VOQ once more after its sent edge moved, also when the
  queue is empty (`lost_last_cell_alone`). When the lost report was itself
  built at a lap visit, or the repeat is lost as well, no further report
  follows, so the destination has no evidence of the missing cell until the
  flow sends again. The packet is then not counted and its chunk stays held
  (`lost_last_cell`, a known issue). The emptying report can also carry a
  sent edge one cell short, when it is built while the last cell still waits
  in the icred output stage; the lap repeat corrects it up to one lap later.
- The end-of-run cell accounting of the reference model is off in
  `case_reset_first_cycle` and `case_link_reset_alone`. The model decides
  whether a received cell names the node at its last word, and the receiver
  decides it at the header, so a cell whose header arrives just before
  `NODE_ID` is written is counted by the model and not by the design.
- The synthesis, timing and power figures (`make synth`) come from the RTL
  before the last changes to lfa_icred (the resync repeat fields of the
  report register file), lfa_pwr_csr (the backlog score and the flush count
  of `TX_RESTART_DROP`) and lfa_lrx (the allocation check). A flat run takes
  about 40 minutes of synthesis and 30 minutes of simulation and OpenSTA, and
  it was not repeated on the present RTL.
- Hold before placement: 11,798 endpoints at the fast corner (worst
  -51.9 ps) and 488 at the slow corner (worst -2.1 ps) miss hold, all of them
  flop outputs into register-file write pins, timed with ideal clocks. They
  are left to the hold repair of the flow after clock-tree synthesis. No
  layout of the large build exists. The unit layouts of `make pnr` run that
  repair, and in lfa_icred (small build) the 614 misses before the clock tree
  (612 at BC, 2 at WC) were gone after it (see the layout results above).
- Layout: of the eight runs of `make pnr`, only lfa_icred (small build) has
  been run. The other seven units have been through the synthesis step only,
  for the cell counts of the split. The proof-size synthesis of lfa_rob was
  stopped after 25 minutes in ABC on a loaded machine, so the cell counts of
  lfa_rob, lfa_lrx and lfa_ltx in the proof-size build, and whether they stay
  under 40,000 cells, are not known. In that build every table under 32
  entries is held in flops (`lfa_ram_1r1w`), so those runs will not place the
  register files of the three units.
- The unit layouts time each port against a register of the unit, with the
  900 ps and 50 ps port delays of `syn/constraints.sdc`. Whether the paths
  between units fit these budgets is checked only by the flat timing of
  `make synth`, before placement.
- Timing before placement relies on two written exceptions in the timing
  script: paths from the reset synchroniser are not timed, and the load pins
  of its unbuffered tree are given the library's maximum transition of
  320 ps. Without the second one, the 18 ns slew of the unbuffered reset net
  reached the clock-gate enables, which hold the clock open during reset,
  and setup missed by 1,271 ps at the slow corner (`make synth`).
- The power figures are dominated by the register-file and RAM macros,
  whose library models charge a fixed energy on every clock edge whether
  the macro is enabled or not (267 of 270 mW at idle, WC). The standard
  cells alone take 3.2 mW at idle and 39.1 mW at full load.
- Mutants: M20, M25 and M29 left the table because their lines are gone, and a
  later draw added M31 and M32, so it holds 29 rows. M32 (the reset value of
  `cur_drop_q` in lfa_egrant_restart) is waived: the register is read only
  outside the idle state and written on the way out of it, but the eqy proof
  did not finish. M18 is the other waiver (equivalent).
- Proofs (`make formal`): the lfa_rob egress hold and four of its release,
  drop and loss properties, the lfa_egrant reorder space and class pools, and
  the hold of every clock gate in both units are unbounded proofs by
  k-induction. The other lfa_rob properties (release order, chunk table,
  frees) are bounded checks to depth 10, which reaches a drop, a release and
  a loss mark but no packet end and no chunk free, and the other lfa_egrant
  properties to depth 19 (pick bounds 26). The depths are one to eight lower
  than before, because the runs at the old depths took over 30 minutes. The
  rob checks leave out the restart flush. The last full run of `make formal`
  passed on sources that differ from the present ones only in testbench
  switches the proofs never define, two size guards, and the macro that
  turns a checker off in simulation when the registers leave its contract
  (in the proofs those contracts stay assumptions). Five of the eleven tasks
  (rob local and gates, egrant space, pool and gates) were rerun on the
  present sources and passed.
- The hold proofs of the two forwarding registers in lfa_rob_check and
  lfa_rob_edge cover only what a read can see, because the proof model loads
  their payload while the valid bit is low. That every read checks the valid
  bit first was found by reading the sources, not proved.
- The proof checkers run in the rob and egrant unit testbenches and the
  top-level tests, with the properties whose assumptions a testbench breaks
  switched off there (listed in `doc/formal.rst`). Two checks that grow with
  the square of the chunk count run only up to 32 chunks, so not in the large
  build.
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
- Coverage counts lines and branches only (no toggle or expression
  coverage), over the unit tests and the CI list, not the long list. The
  figures come from the builds and runs that `make coverage` makes, driven in
  two streams on a loaded machine; the target itself has not been run end to
  end in one command. The largest unreached groups are listed in
  `doc/coverage.rst`.
