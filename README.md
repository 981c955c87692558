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
- Segmentation with admission into a shared ingress buffer: a reserve per
  class, a dynamic limit per class and per VOQ against the free shared slots,
  and an abort for every malformed-packet cause.
- Ingress buffer on single-port macros, lazy free list, linked-list VOQs whose
  tables sit in register files, and a non-empty bitmap. One write and two reads
  per cycle in both builds.
- End-to-end credit in 1 KB chunks: sequence numbers at dequeue, class-3
  standing credit and demand grants, DWRR for classes 0 to 2, VOQ_STATE on
  threshold crossings and resync, repeated at every resync lap until a GRANT
  echoes the sent edge, credit return, restart with epochs, guard time and
  hold-off.
- Spraying over every usable link by least backlog, per-link, per-class link
  credit with LINK_SYNC settlement, and link initialisation with an echoed
  number. Class 3 has its own path from icred to each link, where it starts
  ahead of lower classes at the next cell boundary, and its own descriptor
  queue in each receive link buffer, where it passes buffered lower cells.
- Reorder buffer with a 1,024-cell window per context, in-order cut-through
  release, a loss sweep that acts on evidence only, cut_short termination and
  an owner idle timeout.
- Egress grant scheduler with a pacer, per-source cap, class pools and owner
  reserve.
- Every per-VOQ, per-context and per-slot table in register-file macros, each
  with one owning pipeline stage (`doc/units.rst`).
- Link parking, on from reset, from a load average that rises slowly and
  falls fast, with a backlog unpark that brings back the links of the host
  ingress load, the park handshake, repeats and a software park mask, and
  clock gates on the register groups of every unit, whose enables come from
  the groups' own write enables, and on the clock of every RAM macro, opened
  by its port enables (`doc/power.rst`).
- APB4 register block with 32-bit event counters and one interrupt.

The interface specification is `doc/interface.rst`, the unit connections and
table pipelines are in `doc/units.rst`, the design review is
`doc/design_review.rst`, the protocol models are described in
`doc/models.rst`, the proofs in `doc/formal.rst` and the power measurement in
`doc/power.rst`. Software sees the block through `sw/lfa_regs.h`.

## Running the checks

The test command:

```
make lint test elab coverage formal mutants
```

CI (`.ci/run`) installs the Debian packages it uses after one
`apt-get update`, fails when any other tool it uses is not on the path, runs
these six targets in turn, and prints the wall-clock and CPU seconds of each
and a closing count of targets passed and failed. Every runner sizes its
parallel jobs from `LFA_JOBS`, which defaults to the core count (`nproc`), so
the same CI runs on two cores or on eight.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with reasons in `rtl/lint_waivers.vlt` and next to the code, and Verible formatting of every RTL, testbench and proof source with the flags in `.verible-format` |
| `make test` | unit testbenches of lfa_icred, lfa_rob, lfa_egrant, lfa_ibuf, the link park handshake and the registers (against `sw/lfa_regs.h`) on both builds, lfa_rob and lfa_ibuf on the large build only, and the top-level tests of `dv/tests.list` with two and four adapters, on fixed seeds, assertions on, random initial state, every build with line, branch and cover-point coverage |
| `make elab` | Yosys elaboration of both builds: no latch other than the clock-gate latch, no combinational loop, no undriven or multiply driven net |
| `make coverage` | merges the coverage data that the runs of `make test` left and reports lines and branches per build and the cover points of the RTL against their targets (`doc/coverage.rst`); it runs the tests itself only when no data from a run of the present tree exists |
| `make formal` | every SymbiYosys task of lfa_rob and lfa_egrant on the proof-size build, each with a timeout, and the check that every clock gate has a proved hold check (`doc/formal.rst`) |
| `make mutants` | the deliberate test bugs of `mutants/table.tsv` (30 rows, 15 in control logic), each applied to its own copy of the tree and judged by the test named in its row; a survivor needs an eqy proof next to the table or one of at most two waivers with a reason (`mutants/waivers.tsv`) |
| `make test-long`, `make perf` | the small-build unit testbenches of lfa_rob and lfa_ibuf, and longer runs of the top-level tests and the target measurements (`dv/tests_long.list`), outside CI |
| `make formal-deep`, `make formal-sim` | the bounded proof tasks at greater depth, and the same properties in simulation, outside CI |
| `make power-idle` | share of flop bits with a running clock per idle cycle, large build, counted as `doc/power.rst` describes, outside CI |
| `make model` | the Murphi models in `model/` (needs the rumur package), outside CI |
| `make synth` | synthesis, timing at both corners and power of the large build on ASAP7, outside CI |
| `make pnr` | layout of single units on ASAP7 at 333 MHz through the OpenROAD flow scripts, one run at a time (`PNR_RUNS`, or one unit with `make pnr-run PNR_UNIT=lfa_icred PNR_SIZE=small`), then `make pnr-report`, outside CI |
| `make pnr-report` | fails a run whose reports or figures are missing, with an unrouted net, a router DRC violation, or negative setup or hold slack at WC or BC |
| `make gate-synth`, `make gate-sim`, `make gate-x` | flow synthesis of the whole small build, one top-level test on its netlist in Verilator, and a reset from unknown values in Icarus, outside CI |

`make test` runs the unit and top-level runners side by side. Every
testbench is built in its own copy of the tree under `build/`, with paths
relative to the copy and the same flags, and every run writes its coverage
data next to its log. `make coverage` and `make mutants` take the builds of
`make test` while their copy still matches the tree. A mutant copy starts
from the object files of its reference build: Verilator rewrites every C++
file, so each file whose text did not change gets back the time stamp of the
reference copy, and make recompiles only the files that the fault changed.
The runners print the CPU time of every build, test run and mutant row, and
the top-level tests start longest first. The time limit of a run (the last
column of a test list, 600 s for a unit testbench) is on CPU seconds, with
four times that in wall-clock time for a run that hangs without spinning, so
that a loaded machine or two cores shared by several runs do not cut a run
short.

Tools: Verilator 5.052 with verilator_coverage, slang, Verible, Yosys with
read_slang, SymbiYosys with yices and bitwuzla, eqy, ccache, GNU time and
zlib (`zlib1g-dev`), rumur for `make model`, the OpenROAD flow scripts for
`make synth`, `make pnr` and `make gate-synth`, and Icarus Verilog for
`make gate-x`.

### CI budget

CI must finish within 100 minutes on two cores and aims at 30 minutes on
eight. A full `.ci/run` in a fresh clone with an empty home, build folder and
compiler cache passed all six targets on the present tree in 2,094 s of wall
time and 11,987 CPU seconds on eight cores. That is about 100 minutes of CPU
per core on two, at the limit (Known issues). It has not been timed on two
cores.

| target | wall on eight cores | CPU seconds |
|---|---|---|
| `make lint` | 51 s | 52 |
| `make test` | 1,160 s | 7,946 |
| `make elab` | 40 s | 67 |
| `make coverage` | 17 s | 17 |
| `make formal` | 75 s | 282 |
| `make mutants` | 744 s | 3,617 |

Of `make test`, the four top-level builds took 3,439 CPU seconds in the same
run (small 565, large 833, small4 837, large4 1,204), the unit builds 1,197
and the runs about 3,310. The small4 build runs in
CI because the owner tests and `egress_c3_wait` need four adapters in the
small build. Verilator copies a task into every place that calls it, so the
work of a cycle of the lfa_ibuf and lfa_rob unit testbenches (drive, checks,
model update) runs in one process of its own, and the tests hand each cycle
to it. That cut their builds from 1,242 and 728 CPU seconds to about 160 and
130.

Other choices that keep the budget:

- The small-build testbenches of lfa_rob and lfa_ibuf run in `make
  test-long`, and so do `spray4`, `loss4`, `restart4` and `link_flap4` on
  `small4` and the long variant `loss4_long`, while the same tests run on
  the large builds in CI. Since the small4 build now runs in CI, the four
  could join it at the cost of their runs alone.
- Coverage counts the RTL only (`scripts/lfa_coverage.vlt`), so the
  testbench classes and the bound checkers carry no counters.
- A mutant build starts from the objects of its reference build and
  compiles only the C++ files whose text changed.
- Seven mutant rows are judged by cheaper tests that were seen to kill them:
  M01, M14, M24 and M30 by the link park unit testbench, M16 by the register
  unit testbench, and M26 and M28 by `smoke` instead of `mixed_classes`.
- The top-level builds are mostly the RTL itself. Keeping loops of more than
  eight passes as loops (`--unroll-count 8`) cut the C++ of the large build
  from 133.3 MB to 103.7 MB, mainly the header CRC unrolled at each call of
  `hdr_seal` and `hdr_ok`, but it adds line and branch points in package
  functions that run only during elaboration, which changes the coverage
  figures, so the option is not used.

## Results

The top-level figures come from the testbench of two or four adapters joined
through the switch-element model, whose fixed latency is 16 cycles.

| figure | target | measured | make target (test) |
|---|---|---|---|
| zero-load latency of a 200-byte class-3 packet, first ingress beat to last egress beat | 90 cycles plus the switch latency | 88 cycles including the 16 of the switch | `make test-top` (`latency`) |
| rise of the class-3 p99 latency (200-byte packets at 48% of line rate) while class 0 carries 4,114-byte packets back to back in both directions | at most 80 cycles | 35 cycles (145 alone, 180 loaded), 47.6% delivered | `make test-top` (`review_r8_class3_vs_class0`) |
| the same rise with links 2 and up parked through `PARK_MASK` (class 3 at 24% of the two links) | at most 80 cycles | met, 76 cycles at large seed 150 (137 alone, 213 loaded) and 50 cycles at small seed 151 (155 alone, 205 loaded) | `make test-top` (`review_r8_two_links`) |
| class-3 rate from one source to an idle destination | the whole bandwidth reserved for the top class | 99.5% of line rate | `make test-top` (`case_class3_rate`) |
| class-3 rate with one flow at full rate each way at once | none is promised | not measured, no test runs it | none |
| a class-3 command at egress while a 64 KB class-0 packet drains there, from its arrival to its last egress beat | the idle figure plus one lower cell and the four beats of the output FIFO | met, 32 cycles against 25 alone and a bound of 36 (large, seed 180), 50 against 37 and 56 (small, seed 181) | `make test-top` (`c3_egress_overtake`) |
| lower beats at egress between the idle-port time of a class-3 command and its first beat, two peers sending 64 KB class 0 to 2 packets | at most 11 (large), 19 (small) | met, 6 (large4, seed 274) and 15 (small4, seed 275), the idle-port time of each command taken from a probe of its own length | `make test-top` (`egress_c3_wait`) |
| egress cycles with a beat, one peer sending 2,000 one-cell packets of 64 and then 65 bytes at reset values | at least 97%, and no idle cycle while the next cell in order is inside the adapter | met, 98.7% with 64-byte packets and 100.0% with 65-byte packets (large, seed 276), no idle cycle while the next cell in order was inside the adapter | `make test-top` (`egress_small_cells`) |
| links `UP` again after one adapter is reset in the middle of a full cell, links joined directly with `link_up_i` held high | within two `LINK_INIT_TIMEOUT` (1,024 cycles) | 120 cycles (large, seed 270), 90 cycles (small, seed 271) | `make test-top` (`link_reset_cell`) |
| one class-0 flow each way, 64 KB packets, two large adapters | | 99.8% of line rate at both egress ports | `make test-top` (`throughput_pair`) |
| throughput, four large adapters, uniform random destinations, 64 B to 64 KB, each host sending in the order generated | at least 97% at ingress and egress | missed, 99.9% or more admitted at every ingress, 97.1% to 97.4% at the egress of nodes 3, 12 and 5 and 52.8% at node 9, to which the hosts offered 69.6% of line rate in the window of 13,304 cycles, seed 44 | `make test-top` (`throughput4`) |
| the same over a window of 397,095 cycles, 400 packets a host, seed 113 | at least 97% at ingress and egress | missed, 91.1% to 97.6% at ingress, 85.3% to 97.5% at egress, lowest at node 3's egress (per node under Known issues), tree of commit e290123 | `make perf` (`throughput4_long`) |
| throughput of the small build | none, the target covers four large adapters only | not measured | none |
| one class-0 flow on a single link at the reset `LINK_ALLOC` (32 granules a class) | | not measured. A class then has one full cell in flight per link, so it fills a link only while the link's credit round trip is at most 34 cycles, and carries the full host rate spread over all links only while it is at most 64 (worked out in the interface specification, section Link credit). `throughput_pair` above runs at this allocation on every link | none |
| one source of single-cell packets of 64 bytes to one destination, at reset pools, small build | none, the target covers four large adapters only | 35% of egress cycles (seed 276, `egress_small_cells` run outside the list, in the middle 80% of the 850 packets that arrived before the test stopped on too few arrivals). Such a source never owns its egress class, so it holds at most `CLASS_POOL[c] - OWNER_RESERVE` chunks per credit round trip, 2 in the small build (32 beats) against 12 in the large one (96 beats), and the pools already fill the reorder buffer with the standing credit of every peer (interface specification, section Destination side) | `make test-top` (`egress_small_cells`, small build) |
| loss, four large adapters, the switch dropping one cell in 1,000 and corrupting one in 1,000 (ten times the rate of the requirement), `RESYNC_PERIOD` 1,024, seed 41 | no hang, every affected packet dropped or marked whole, credit restored within two resync periods | met: 10 cells dropped and 11 corrupted, the 7 packets affected each counted in `LOST_CELL` and ended cut short, and the credit balances settled at cycle 16,184, 1,424 cycles before the last delivery (cycle 17,608), against a bound of 3,072 cycles after it (two resync periods and the 1,024 cycles of `IDLE_TIME`, after which an idle VOQ returns its credit) | `make test-top` (`loss4`, large4) |
| a link parked with class-3 cells in flight | nothing lost, cells in order | met, link parked 159 cycles after the request (large build, seed 74) | `make test-top` (`park_class3`) |
| links active 20 us after a 10% load starts, packets of 64 B to 64 KB, at reset values | at most 2 | met at seeds 114 and 119, 2 on both adapters from the load start (parked before it), no unpark | `make test-long` (`park_low_load`) |
| the same after 4,000 cycles of full load on every link | at most 2 | at reset values the full-load phase runs on two parked-down links and leaves a backlog. Met at seeds 114 and 117 on both adapters, two links throughout and no unpark. Missed at seed 118, where the backlog report came during a burst, 2,054 to 3,078 cycles after the fall, and brought back four links until 13,318 to 14,342 cycles after it. With the park settings written when the load falls (`+park_settings`, older tree, not rerun) met at seeds 114 and 118 | `make test-long` (`park_after_full_load`) |
| class-3 latency at 10% load with two links active (200-byte commands) | 90 cycles plus the switch latency alone, p99 at most 80 above that | with the class 3 egress queue of rob and the present park reset values: alone 88 to 91 cycles; p99 at the worse node 136, 165, 140, 167 and 142 cycles at seeds 114, 115, 116, 118 and 119 (met), 225 at seed 117 (node 3) and 192 at seed 120 (node 12) (missed), the same two figures as on the same tree without the class 3 egress queue | `make test-long` (`park_low_load`; seeds 115 to 118 and 120 run with the same build and arguments outside the list) |
| a third link back while two parked-down links are saturated (75% of host rate) | within 10,000 cycles of the load start | 8,667 cycles (large build, seed 130), and 8,869 cycles, three of four links back (small build, seed 130, run outside the list on an earlier tree) | `make test-top` (`park_backlog_unpark`) |
| flop bits with a running clock per idle cycle, large build | under 5% | 3.92% on an earlier tree, not rerun since the write stream queues of rob were added | `make power-idle` |
| flop bits of the large build (Yosys count, macros excluded) | under 50,000 | missed, 53,499, of which 51,788 behind clock gates; 52,195 on the tree just before the class 3 descriptor queues of lrx, and 50,296 before the write stream queues of rob (flop count step of `make power-idle` only) | `make power-idle` |
| synthesis of the large build on ASAP7 (flat, area mapping, library clock-gate cells) | | 481,461 cells, 199 macros, 49,253 flop bits, no latch, 230,580 um2 (RTL before the class 3 egress queue, the host-load unpark, the admission factors and the icred split) | `make synth` |
| worst setup slack at 3.0 ns, slow corner (WC) | no negative slack | missed, -30.8 ps on 157 endpoints (TNS -2,634.7 ps), from the input port `link_up_i` through link ready, the ltx dispatcher and the icred commit into `vs_pend_q` of lfa_icred (same RTL) | `make synth` |
| worst setup slack at 3.0 ns, fast corner (BC) | no negative slack | +760.5 ps (same RTL) | `make synth` |
| worst hold slack before placement, ideal clocks | no negative slack | -2.1 ps at WC (488 endpoints), -51.9 ps at BC (11,590 endpoints), flop to register-file write data (same RTL) | `make synth` |
| OpenSTA power, idle (registers test after synchronisation) | reported | 34.9 mW at WC, of which 31.1 mW in the macros (25.7 mW of it leakage) and 3.8 mW in standard cells; 35.9 mW at BC (31.1 mW in the macros, 4.8 mW in standard cells) (same RTL) | `make synth` |
| OpenSTA power, full load (`throughput_pair`, a beat every cycle at ingress and egress) | reported | 108.1 mW at WC, of which 67.3 mW in the macros and 40.8 mW in standard cells; BC not finished (same RTL) | `make synth` |
| line and branch coverage of the RTL over the unit tests and the CI list | 90% of lines and of branches in each build | met, large build 99.8% of lines (4,652 of 4,661) and 98.5% of branches (1,868 of 1,897), small build 99.5% (4,608 of 4,629) and 98.3% (1,861 of 1,893), 114 of 114 cover points hit | `make coverage` |

## Layout and gate-level checks

The large build synthesizes to 481,461 cells (`make synth`) and the whole
small build to 209,251 cells (`make gate-synth`, 58 minutes on a loaded
machine). Both are far past 40,000
cells, above which a layout may be made unit by unit or at a reduced size, and
one layout takes about an hour for 30,000 cells. The units are therefore laid
out one by one, each from its own flow synthesis. A unit runs
in the small build where it stays under about 40,000 cells, and in the
proof-size build otherwise (`LFA_TINY`: 2 links, 2 nodes, 16 ingress slots, 4
chunks). `make pnr` runs the list below in this order, one layout at a time.

| unit | size | small build after synthesis: cells, macros | why this size |
|---|---|---|---|
| lfa_icred | small | 26,937, 9 register files | the worst setup path of `make synth`, and hold misses into register-file pins before the clock tree |
| lfa_egrant | small | 18,881, 7 register files, from RTL no later than commit 0fe7524 (before the GRANT drop at a disable and the per-node `STANDING` copy) | fits |
| lfa_ibuf | small | 18,858, 16 single-port RAMs and 10 register files | fits, with the most macros of any unit |
| lfa_pwr_csr | small | 18,763, none | fits |
| lfa_seg | small | 3,334, none | fits |
| lfa_rob | tiny | 40,302, 16 single-port RAMs and 9 register files | at the limit before the flow adds buffers and hold cells |
| lfa_lrx | tiny | 43,714, 12 register files, before the class 3 descriptor queue of each link, which adds one register file a link | past the limit |
| lfa_ltx | tiny | 41,933, 8 register files | past the limit |

The cell counts come from the synthesis step of `make pnr` (flow synthesis,
area mapping as in `make synth`). Those of lfa_seg, lfa_ibuf and lfa_icred are
from the RTL of commit 0f00e92, and the others from an earlier tree, on which the sum over the units
was 5% above the flat small build (197,249 cells then), because the flat
synthesis optimizes across unit boundaries. lfa_rst_sync
(two flops) is laid out only as part of the top level, which has no layout.

The flow uses `pnr/config.mk` and `pnr/constraints.sdc`. The platform, file
list, macros, corners and floorplan settings are shared with `make synth`
through `syn/asap7.mk`. The clock, its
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

Results of the layout runs, as `make pnr-report` prints them from the hook
reports (slack in ps, failing endpoints in parentheses). The first lfa_icred run is from an earlier tree.

| run | stage | cells, macros | WC setup | WC hold | BC setup | BC hold | make target |
|---|---|---|---|---|---|---|---|
| lfa_icred small, earlier tree | placed, ideal clocks | 24,001, 9 | +546.7 | -13.6 (2) | +924.6 | -44.5 (612) | `make pnr` |
| lfa_icred small, earlier tree | clock tree built, hold repaired (530 hold buffers) | 25,031, 9 | +224.1 | +10.4 | +858.5 | +0.0 | `make pnr` |
| lfa_seg small | placed, ideal clocks | 3,609, 0 | +473.9 | +3.9 | +820.2 | -13.4 (152) | `make pnr-run PNR_UNIT=lfa_seg PNR_SIZE=small` |
| lfa_seg small | clock tree built, hold repaired (146 hold buffers) | 3,861, 0 | +315.5 | +6.2 | +752.0 | +0.1 | `make pnr-run PNR_UNIT=lfa_seg PNR_SIZE=small` |
| lfa_seg small | routed: 12,013 um of wire, no unrouted net, 0 router DRC violations | 3,861, 0 | +322.5 | +7.9 | +779.2 | -2.0 (37) | `make pnr-run PNR_UNIT=lfa_seg PNR_SIZE=small`, `make pnr-report PNR_RUNS=lfa_seg:small` |
| lfa_egrant small, RTL from before commit 3be8d91 (chunk pass) | placed, ideal clocks | 17,401 after synthesis, 8 | +874.8 | -13.6 (8) | +1,481.2 | -46.5 (795) | `make pnr-run PNR_UNIT=lfa_egrant PNR_SIZE=small` |
| lfa_egrant small, same tree | clock tree built, hold repaired | | +505.5 | +1.6 | +1,276.6 | +0.0 | the same |
| lfa_egrant small, same tree | routed: no unrouted net, 0 router DRC violations | 18,114, 8 | +510.9 | +2.0 | +1,335.8 | -8.9 (363) | the same, `make pnr-report PNR_RUNS=lfa_egrant:small` |
| lfa_pwr_csr small, tree before the class 3 credit return | placed, ideal clocks | 20,931 after synthesis, 0 | +318.0 | +6.6 | +757.2 | -13.0 (106) | `make pnr-run PNR_UNIT=lfa_pwr_csr PNR_SIZE=small` |
| lfa_pwr_csr small, same tree | clock tree built, hold repaired | | +71.1 | +18.7 | +634.9 | +0.1 | the same |
| lfa_pwr_csr small, same tree | routed: no unrouted net, 0 router DRC violations | 21,484, 0 | +62.9 | +22.8 | +657.3 | -12.5 (24) | the same, `make pnr-report PNR_RUNS=lfa_pwr_csr:small` |
| lfa_pwr_csr small, RTL of commit 0f00e92, hold margin 15 ps | clock tree built, hold repaired (1,176 hold buffers) | | +71.1 | +41.0 | +634.9 | +15.0 | `make pnr-run PNR_UNIT=lfa_pwr_csr PNR_SIZE=small HOLD_SLACK_MARGIN=15` |
| lfa_pwr_csr small, RTL of commit 0f00e92, hold margin 15 ps | routed: no unrouted net, 0 router DRC violations, `make pnr-report` passes | 22,612, 0 | +64.7 | +45.1 | +657.1 | +6.3 | the same, `make pnr-report PNR_RUNS=lfa_pwr_csr:small` |
| lfa_seg small, RTL of commit 0f00e92, hold margin 10 ps | clock tree built, hold repaired (419 hold buffers) | | +315.5 | +12.4 | +752.0 | +10.1 | `make pnr-run PNR_UNIT=lfa_seg PNR_SIZE=small HOLD_SLACK_MARGIN=10` |
| lfa_seg small, RTL of commit 0f00e92, hold margin 10 ps | routed: no unrouted net, 0 router DRC violations, `make pnr-report` passes | 4,144, 0 | +320.2 | +14.9 | +779.4 | +4.8 | the same, `make pnr-report PNR_RUNS=lfa_seg:small` |
| lfa_ibuf small, RTL of commit 0f00e92, hold margin 15 ps | placed, ideal clocks | 20,980, 26 | +539.3 | -19.9 (169) | +855.9 | -47.9 (728) | `make pnr-run PNR_UNIT=lfa_ibuf PNR_SIZE=small HOLD_SLACK_MARGIN=15` |
| lfa_ibuf small, RTL of commit 0f00e92, hold margin 15 ps | clock tree built, hold repaired (2,098 hold buffers) | 23,404, 26 | +360.2 | +30.6 | +772.3 | +15.0 | the same; detailed routing did not finish (Known issues) |
| lfa_icred small, RTL of commit 0f00e92, hold margin 15 ps | placed, ideal clocks | 26,718 (26,937 after synthesis), 9 | +419.1 | -19.0 (3) | +798.5 | -45.1 (683) | `make pnr-run PNR_UNIT=lfa_icred PNR_SIZE=small HOLD_SLACK_MARGIN=15` |
| lfa_icred small, RTL of commit 0f00e92, hold margin 15 ps | clock tree built, hold repaired (3,027 hold buffers) | 30,277, 9 | +170.1 | +18.1 | +721.9 | +15.0 | the same; detailed routing stopped unfinished (Known issues) |

The hold misses before the clock tree are of the kind that `make synth`
reports: flop outputs into the address and data pins of the register files,
timed with ideal clocks. lfa_seg has no register file, and its worst miss
is at the data pin of a flop of its beat count (`pkt_beats_q`).
In the first lfa_icred run, 369 endpoints missed hold after the clock tree
was built, and the flow's hold repair inserted 530 buffers, after which no
endpoint missed setup or hold at either corner. Global routing finished
(193,485 um of wire, 35 minutes on a loaded machine, 1.0 GB at most). The run
then stopped in the pin access step of detailed routing without writing a
result or an error. lfa_seg was routed without overflow in global routing, and detailed routing
went from 676 violations after its first pass to none after the fourth (89
minutes on a machine loaded about four times over, 2.0 GB at most). The whole
run took 7,429 s. After routing, 37 endpoints miss hold at BC by at most
2.0 ps (worst at `slot_q[11]`), because hold is repaired once, at the slow
corner, before routing. `make pnr-report` therefore fails lfa_seg.
lfa_pwr_csr with a hold margin of 15 ps and lfa_seg with one of 10 ps pass
it (Known issues).

The gate-level checks use the netlist of `make gate-synth`: the whole small
build (lfa_top) through the flow's synthesis step with the settings of
`pnr/config.mk`, 209,251 cells and 88 macros on an earlier tree (197,249
cells and 87 macros on the earlier tree of the `make gate-x` figures below).
`make gate-x` runs it in Icarus
with the platform's ASAP7 cell models (`*RVT*.v` and `empty.v`) and the macro
models of `rtl/macros.f`, so every flop, latch and macro word starts unknown.
Every input is idle and known and the links are up. Reset is held for 20
cycles, and from 8 cycles after its release the testbench
(`dv/gate/lfa_gate_x_tb.sv`) checks in each of 3,000 cycles that
s_axis_tready, m_axis_tvalid, link_tx_valid, link_rx_ready, pready, pslverr and
irq are known, that the sideband of a valid egress beat and the word of a valid
link cycle are known, and that four register reads (ID, BUILD, CTRL and an
unmapped address) return known data.

`make gate-sim` builds the top-level testbench of `make test` around two
adapters of the netlist in Verilator. With the PDK model of every cell the
Verilator build had run for over an hour without finishing, so the netlist is
prepared in Yosys first. Each of the 169 combinational cells of the RVT
libraries is proven equal to its PDK Verilog model (`dv/gate/lfa_gate_cells.tcl`),
and a flat copy of the netlist then takes the Liberty function of each
combinational cell in its place (`dv/gate/lfa_gate_flat.tcl`). The flops,
latches and clock gates keep the PDK models, and the macros the models of
`rtl/macros.f`. The flat netlist is one hierarchical block in Verilator
(`dv/gate/lfa_gate.vlt`), so the two adapters share one build of it, and the
C++ is compiled without optimization. The formal checkers are left out,
because they bind to RTL modules that the flat netlist no longer has.

| check | measured | make target |
|---|---|---|
| reset of the small-build netlist from unknown values, earlier tree | passed: 3,012 cycles checked, 16 link words sent, no unknown value (396 s) | `make gate-x` |
| the same testbench in a copy that never asserts reset, 20 idle cycles | failed as it must: 33 unknown values in 32 cycles | the `make gate-x` commands on the copy |
| Liberty function against PDK model, combinational RVT cells | 169 of 169 equal | `make gate-sim` |
| the same check with AND2x2 made an OR gate in a copy of the models | failed as it must, at AND2x2_ASAP7_75t_R | `make gate-sim GATE_CELLS=` on the copy |
| flat netlist of the small build | 504,048 two-input and inverter gates, 23,253 flops, 334 clock gates, 88 macros (667 s) | `make gate-sim` |
| `smoke` (seed 21) on the small-build netlist, two adapters, in Verilator | failed: in cycle 88 the reference model found that the first link header sent by node 3 on link 0 fails its header check (verilation of the netlist block 34 minutes, C++ build 1,376 s, run 3 s) | the commands of `make gate-sim`, run in two steps after an interrupted build |

## Known issues

Each line names the issue and its reason.

- A top-level run that fails and stays in the suite is listed in
  `dv/known_issues.list` by test, build and seed, with the line it fails
  with and the reason (the format is at the top of the file). The runner
  reports it as KNOWN only when it fails with exactly its listed lines. A
  test that misses a target prints the target line, runs its end-of-run
  checks (counters against the model, link credit back, nothing left
  undelivered) and only then fails, so a listed miss cannot hide a data
  error. A listed run that passes, or no longer prints one of its lines, is
  reported at the end of the runner's output so that its line can be taken
  off, and does not fail the runner.
- The loss timeout rests on evidence that a cell was sent, and a VOQ_STATE
  with the sent edge travels in class 3, so it overtakes class 0 data. Under
  strict priority a class 0 cell can wait in a saturated fabric far longer
  than the reset `LOSS_TIMEOUT` of 2,048 cycles: the switch model held one
  for 7,161 cycles in `park_backlog_unpark` (seed 130) and for 2,139 to
  2,574 cycles in `backpressure` (seeds 8 to 13), where it was then marked
  lost and its packet cut. The software rules ask for a `LOSS_TIMEOUT`
  longer than the fabric delay, which such traffic has no bound for, so
  these tests and `long_backpressure` program 32,768. A loss timeout that
  counts only while cells of the flow's own class arrive would remove the
  dependence, and has not been reviewed.
- CI took 11,987 CPU seconds in its last fresh-clone run, about 100
  minutes on two cores, which leaves no margin. The egrant unit testbench
  takes about 480 CPU seconds a seed on the large build, most of it in its
  `guard_wrap` phase (1.05 million cycles), and each egrant mutant row that
  survives runs it whole (M18 and M32, about 500 seconds each). Running that
  phase on one build, or judging the two waived rows by a shorter run, are
  the first cuts to make.
- The discard at a block disable or peer clear adds logic that has not been
  through `make synth`: ltx looks up the peer of each of its four inputs in
  `PEER_MASK` (a 64-to-1 select in the large build) in front of its ready
  outputs, and each link queue entry looks up its peer every cycle. egrant
  keeps a 3-bit `STANDING` copy per node, and ltx a pending tag per word
  of its output queues. None of these flops is in the flop counts below.
- `disable_ready_low` and `peer_disable_ready_low` run on one link with the
  host backed up at the write. On the RTL before the discard they failed at
  every listed seed, but `disable_ready_low` at large seed 291 sent nothing
  late there, so a seed can miss the fault. `peer_clear_open_packet` has
  never made icred's `a_apply_quiet_p2` fire, in 18 seeds on the RTL before
  the change, so the flush meeting a peer's disable in P2 is shown by the
  icred unit case "flush meeting the disable of its peer" alone.
- The lrx picker compares sequence numbers, sources and classes of every
  link head ahead of its round robin, and the class 3 descriptor queue adds
  flops (53,499 flop bits in the large build by the flop step of
  `make power-idle`, before the picker order was added, against the aim of
  50,000). Neither has been through `make synth` yet.
- In the small build, runs outside the list on this tree and the one before
  the write stream change gave a zero-load latency of 107 cycles for the
  200-byte class-3 packet (`latency`, seed 17) against 106 (90 plus the
  switch latency of 16), and 86.9% for `throughput_pair` (seed 75). Both
  tests run on the large build in CI.
- The reference model adopts a GRANT `restart_ack` that carries the source's
  own epoch while the source is restarting, and keeps a source's old epoch
  after its reset, where the interface specification ignores such an answer
  and starts from epoch 0. The restart tests check delivery, `RESTART_DONE`
  and the epochs of the messages directly instead.
- Throughput with four large adapters misses the 97% target.
  `throughput4_long` (`make perf`, seed 113, 400 packets a host, a window of
  401,731 cycles) gave these figures on an earlier tree, at the reset
  admission factors (`ADMIT_SHIFT` 0x0506). Offered is the load the hosts
  sent to the node in the window, and the last column counts egress cycles
  without a beat while a complete cell for the node waited at a source.

  | node | offered | admitted ingress | delivered egress | refused | cut short | idle egress cycles with cells waiting |
  |---|---|---|---|---|---|---|
  | 3 | 98.8% | 96.9% | 93.4% | 9 | 3 | 13,969 |
  | 12 | 101.2% | 92.1% | 95.2% | 33 | 12 | 10,846 |
  | 5 | 99.6% | 95.7% | 91.9% | 6 | 14 | 13,382 |
  | 9 | 100.2% | 94.3% | 94.5% | 14 | 12 | 13,351 |

  On the tree of commit e290123 the same run (a window of 397,095 cycles, 90.2% to
  107.8% offered per node) admits 91.1% to 97.6% and delivers 85.3% to
  97.5%, lowest at node 3, with 8 to 32 packets refused and 3 to 16 cut
  short at each node. With `OWNER_RESERVE` at 8 instead of its reset value
  of 4 (a build with that reset value, run outside the list) node 3
  delivers 86.3%, so the smaller reserve costs the owners about a point
  here.
  The same run at the earlier factors (0x0405) gave 92.9% to 96.5% at
  ingress and 91.8% to 95.2% at egress, with 12 to 28 packets refused and 3
  to 9 cut short at each node, and at 0x0607 it gave 91.8% to 98.3% and
  92.0% to 95.8%, with 7 to 22 refused and 0 to 23 cut short. Higher factors
  refuse less but end more packets part way, and the lowest rate stays near
  92% at every setting. The refusals happen with 79 to 379 of the 1,024
  slots free, so little space is left unused. The ingress loss follows from
  the egress loss. Each egress idles in 2.7% to 3.5% of the window while
  cells for it wait, so the source buffers fill and admission must refuse.
- The idle egress cycles are a loss of the design, not of the measure, and
  they come from the sources. On an earlier tree `throughput4`
  (`make test-top`, seed 44, window of 13,375 cycles) refused nothing. Its
  egress rates were 73.5% to 99.1% with 87.1% to 108.5% offered. Node 5 was
  low mostly because of the traffic itself, since in 3,257 of its 3,543 idle
  cycles no cell for it was queued or on the way anywhere. A trace of the
  links and of the egress beats of that run puts each idle cycle of an
  egress in one class by the state of the open packets' flows.

  | node | idle cycles | nothing for it anywhere | next cell of an open packet on the fabric | open packet's cells queued at its source with credit | the same without credit | no packet open, cells queued at a source |
  |---|---|---|---|---|---|---|
  | 3 | 1,494 | 605 | 456 | 286 | 10 | 137 |
  | 12 | 118 | 0 | 118 | 0 | 0 | 0 |
  | 5 | 3,543 | 3,257 | 147 | 0 | 1 | 138 |
  | 9 | 565 | 0 | 399 | 162 | 4 | 0 |

  Packets of one class never interleave at the egress, so while a packet
  is open, complete cells of other sources in its class must wait however
  old they are. The egress then runs at the rate at which the open packet's
  own source delivers. In the cycles with the open packet's cells queued
  and in credit, all eight links of that source were busy in 274 of 286
  cycles at node 3 and 136 of 162 at node 9, mostly with cells for other
  destinations. A source shares its links among its VOQs by class and
  round robin without knowing that a destination's egress waits for one of
  them, and eight links carry about 1.9 times the host rate after the cell
  headers, so two flows at full host rate already fill them. In the cycles
  with the next cell on the fabric, the source's links carried that
  packet's own cells in about half to four fifths of their cycles, so the
  egress had caught up with a stream still being sent. A cell is released
  only when it has arrived whole, 34 link cycles after its first word plus
  the switch latency, so the egress runs dry whenever such a stream falls
  behind for a while. The destination's credit is not the cause. The open
  packet's source lacked credit in 10 idle cycles at node 3 and 4 at node 9,
  and a pacer rate an eighth above the line rate changed the egress rates
  by under one point. A
  fix needs the source to favour a flow whose destination waits for it,
  for example from a mark in the GRANT, which changes the source scheduler
  and the protocol.
- The idle enable figure (3.92%, `make power-idle`) is measured with every
  link unparked and without the switch-element model, so the gating of parked
  links is not part of it.
- Parking is on after reset, and the reset values meet the link count at
  10% load (`park_low_load`). A phase of full load that starts from idle
  runs on the two links left up, because the load average rises over about
  32,768 cycles, and leaves a backlog in the ingress buffer. When the
  backlog score passes its limit, the links of the host ingress load come
  back, once. After the load has fallen to 10% that is two links, so the
  backlog drains on them (`park_after_full_load` at seeds 114 and 117). The
  host load follows a burst within about 1,024 cycles, so a report that
  starts during a 64 KB packet brings back links that the load after it
  does not need (four at seed 118). They park again only after no cell has
  waited for `UNPARK_WAIT` cycles, which took about 11,000 cycles there.
  Draining the backlog on two links also delays the class-3 commands that
  come meanwhile (p99 217 at node 12 with seed 114 and 329 at node 3 with
  seed 117, against 186). The testbench writes `PARK_CTRL` 0 in every test
  that does not measure parking.
- With two links active at 10% load, the class-3 p99 latency still misses
  its target of 186 cycles on some seeds (`park_low_load`, `make test-long`,
  with the class 3 egress queue of rob and the present park reset values).
  Seed 117 gives 225 cycles at node 3 and seed 120 gives 192 at node 12,
  while seeds 114 to 116, 118 and 119 meet it. Without the class 3 egress
  queue the two seeds give the same figures. Only 60 to 76 commands reach a
  node, so the p99 is the worst command or the one after it. In a trace of
  seed 120 (`+trace_links +trace_egress`), every command took 25 to 33
  cycles from its last link word at the destination to its last egress
  beat, so the outliers do not arise at egress. The worst command left the
  source 99 cycles after the one before it, which had waited in the
  testbench host behind a bulk packet, so the two entered close together.
  The first took the last sequence number of its class-3 chunk, and the
  second waited about 70 cycles for a class-3 GRANT (VOQ_STATE out, GRANT
  back) before it left the source, then 15 more cycles at the switch behind
  a lower cell on the output link. The class-3 standing credit therefore
  does not cover two commands across a chunk boundary, which is a matter of
  the class-3 grant edge in icred and egrant, not of rob.
- The class 3 transmit path lets a class-3 cell overtake each lower cell
  at most once, so a class-3 cell that finds an overtaken lower cell at the
  head of every usable link waits for one of them (up to 34 link words).
  The rules that rows R33 to R35 of
  the design review added are checked by assertions in every top-level test
  and by the directed tests `c3_overtake_presented`, `c3_stream_lower`,
  `c3_park_queued`, `c3_down_queued`, `c3_control_mix` and `c3_voq_order`
  (`make test-top`, both builds), all of which pass. In `c3_down_queued` the commands did not
  land in the queue of the link that goes down on the seeds run, so only
  lower cells were discarded there.
- With links 2 and up parked, `review_r8_two_links` (`make test-top`) meets
  the 80-cycle rise at large seed 150 (76) with little margin. The slow
  packets are mostly the first cells of chunks, which wait for the GRANT
  that renews the standing credit of one chunk (`STANDING` at its reset
  value 1), and under load that GRANT shares the far link and the switch
  with class-0 cells. A copy of the test that wrote `STANDING` 2 on an
  earlier tree gave a rise of 44. The reset values cannot simply change,
  because with every peer enabled the large build already spends all 128
  reorder chunks on the class pools (64) and one standing chunk per peer
  (64).
- `review_r8_class3_vs_class0` runs in the large build only. Run on the
  small build at seed 33, where its class 3 is offered 96.2% of the four
  links, it gives 174 cycles alone and 274 loaded, a rise of 100.
- `review_r2_ceiling`, `admit_drop` and `restart_counters` program reserves
  that add up to the whole buffer, a static partition, so the shared part of
  admission is exercised at the top level only by the `admit_*` tests and
  the throughput tests.
- The flop count of the large build with the class 3 path and without the
  admission and report changes was 49,011 bits by the Yosys count of
  `scripts/power_flops.sh` (under the 50,000 aim). The figure in the results
  table is older, and neither the count nor `make power-idle` has been run
  on the present tree.
- A backlog unpark acts once, in the first cycle of the report, on the host
  load of that moment. A load that keeps rising while the backlog lasts gets
  further links only from the load average, or from a new report after a
  quiet unpark wait.
- lrx counts a cell that names another node in `HDR_FAIL`, in the cycle
  after its last word when its CRC passes, and the reference model follows
  the `NODE_ID` writes it sees at the APB port (`reset_ports` passes on both
  builds). The receiver compares one cycle after the header's second word,
  so a write in that word's cycle applies to the header, as the interface
  specification states, while the model compares such a header with the old
  value. An exact `HDR_FAIL` count can therefore differ by one in a run where
  a header's second word meets the access cycle of a `NODE_ID` write.
- A VOQ whose sent edge the destination has not confirmed in a GRANT is
  reported again at every resync lap, however many of its reports are lost.
  A credit return that is lost and followed by a new cell of its VOQ before
  the next lap is not repeated, because the repeat carries the returned
  range only while no cell has been numbered since. The destination then
  marks the returned numbers lost one loss timeout after the next cell
  arrives and counts them in `LOST_CELL`, and when the return fell inside a
  packet that packet ends cut short.
- The end-of-run cell accounting of the reference model is off in
  `case_reset_first_cycle` and `case_link_reset_alone`. The model decides
  whether a received cell names the node at its last word, and the receiver
  decides it at the header, so a cell whose header arrives just before
  `NODE_ID` is written is counted by the model and not by the design.
- The synthesis, timing and power figures (`make synth`) come from the RTL
  before the class 3 egress queue of rob, the host-load backlog unpark, the
  admission reset factors and the lfa_icred split with its held-report
  marks. A flat run took 8,604 s of synthesis on the loaded machine and
  about 30 minutes of simulation and OpenSTA. Setup misses at WC by 30.8 ps
  on 157 endpoints. The ten worst, which the report lists, are all paths
  from the input port `link_up_i` (900 ps of input delay) through the link ready of ltx, the dispatcher and the commit
  stage of lfa_icred into its `vs_pend_q` bits. The fix is in the RTL (a
  link ready that does not depend on the port in the same cycle, or a
  register on the way into icred) and has not been made. The flop and
  idle-enable figures of `make power-idle` were not measured again.
- Hold before placement: 11,590 endpoints at the fast corner (worst
  -51.9 ps) and 488 at the slow corner (worst -2.1 ps) miss hold, all of them
  flop outputs into register-file write pins, timed with ideal clocks. They
  are left to the hold repair of the flow after clock-tree synthesis. No
  layout of the large build exists. The unit layouts of `make pnr` run that
  repair, and in lfa_icred (small build) the 614 misses before the clock tree
  (612 at BC, 2 at WC) were gone after it (see the layout results above).
- Layout: of the eight runs of `make pnr`, only lfa_icred, lfa_seg,
  lfa_egrant, lfa_pwr_csr and lfa_ibuf (small build) have been run. With the flow's
  settings, lfa_seg, lfa_egrant and lfa_pwr_csr are routed with no DRC
  violation but miss hold at BC after routing, by up to 2.0 ps on 37
  endpoints, 8.9 ps on 363 (register-file write data) and 12.5 ps on 24,
  because hold is repaired at WC only, before routing, with no margin. With
  a hold margin of 15 ps given on the command line (`HOLD_SLACK_MARGIN=15`),
  lfa_pwr_csr passes `make pnr-report` (+6.3 ps at BC after routing, 1,176
  hold buffers, 4,895 s on a machine at load 5 to 10), and lfa_seg with a
  margin of 10 ps passes it too (+4.8 ps at BC after routing, 419 hold
  buffers after the clock tree and 10 after global routing, 3,118 s on a
  machine at load 6 to 17). The lfa_ibuf run with a margin of 15 ps met
  setup and hold at both corners after the clock tree (2,098 hold buffers),
  but its detailed routing was stopped by the kernel (signal 9) at 17.3 GB,
  40% through the first pass with 1,626 violations, on a 24 GB machine that
  also ran `make synth` and simulations, so it has no routed figures. The
  margin is not in `pnr/config.mk`, because no unit with register files
  has been routed with it. A copy of the flow settings
  with a hold margin of 20 ps (`HOLD_SLACK_MARGIN`) was tried on lfa_seg:
  the hold repair after the clock tree inserted 890 buffers, reached the
  flow's buffer limit (RSZ-0060) and stopped the run, so the setting is not
  taken. The lfa_egrant run (6,662 s on
  a machine loaded about four times over) used the tree before the chunk
  pass and the restart window changes of lfa_egrant. A later
  lfa_icred run was stopped before placement finished. On a machine loaded about four times over, the
  floorplan step of lfa_icred took 17 minutes and its global placement 42. lfa_rob, lfa_lrx and
  lfa_ltx have been through the synthesis step only, for the cell counts of the
  split. The proof-size synthesis of lfa_rob was
  stopped after 25 minutes in ABC on a loaded machine, so the cell counts of
  lfa_rob, lfa_lrx and lfa_ltx in the proof-size build, and whether they stay
  under 40,000 cells, are not known. In that build every table under 32
  entries is held in flops (`lfa_ram_1r1w`), so those runs will not place the
  register files of the three units.
- Gate level: `smoke` fails on the netlist of the small build (`make
  gate-sim`, see the gate-level results above) at the first link header,
  whose check fails. Whether the netlist or its simulation is at fault (the
  clock gates are latch-based cells, which a two-state simulator evaluates in
  its own order, or the bit order of a flattened port) is not yet known. Verilator is a
  two-state simulator, so unknown values are checked only by `make gate-x`,
  which has not been run on the netlist of the present tree. The
  combinational cells of `make gate-sim` are their Liberty functions, proven
  equal to the PDK models, rather than the PDK models themselves.
- The lfa_icred layout with a hold margin of 15 ps (RTL of commit 0f00e92)
  met setup and hold at both corners after the clock tree, but its detailed
  routing did not finish: the first pass ended with 7,783 violations after
  about an hour at 9.3 GB, and the run was stopped 60% into the second pass
  (4,152 violations), to free memory for the simulations. The lfa_icred RTL
  has changed since.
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
  whose library models charge a fixed energy on every clock edge. With the
  RAM wrappers gating the macro clocks, idle power at WC fell from 270.1 mW
  to 34.9 mW (`make synth`), of which 25.7 mW is macro leakage.
- Mutants: M13, M20, M25 and M29 left the table because their lines are
  gone (M13's line gave way to the chunk pass of lfa_egrant), and later draws
  added M31 to M34, so it holds 30 rows. M34 was drawn when M13 left and
  committed before its first run. M32 (the reset value of `cur_drop_q` in
  lfa_egrant_restart) is waived: the register is read only outside the idle
  state and written on the way out of it, but the eqy proof did not finish.
  M18 is the other waiver (equivalent). The table's test column names the
  cheaper tests that were seen to kill M01, M14, M16, M24, M26, M28 and M30.
- Proofs (`make formal`): the lfa_rob egress hold and four of its release,
  drop and loss properties, the lfa_egrant reorder space and class pools, and
  the hold of every clock gate in both units are unbounded proofs by
  k-induction. The other lfa_rob properties (release order, chunk table,
  frees) are bounded checks to depth 10, which reaches a drop, a release and
  a loss mark but no packet end and no chunk free, and the other lfa_egrant
  properties to depth 19 (pick bounds 26). `make formal-deep` runs them to
  depths 12, 21 and 32 outside CI. The rob checks leave out the restart
  flush. The RAM clock gates lie outside the proofs, whose RAM models are
  abstract. In the two-core timing run of `.ci/run` all eleven tasks and the
  gate check (18 of 18 gates in rob, 17 of 17 in egrant) passed in 166 s,
  the longest lfa_rob `core` at 83 s of wall time. The CPU seconds that sby
  and GNU time report for a task leave out the solver processes, so the
  wall times are the better measure.
- The hold proofs of the two forwarding registers in lfa_rob_check and
  lfa_rob_edge cover only what a read can see, because the proof model loads
  their payload while the valid bit is low. That every read checks the valid
  bit first was found by reading the sources, not proved.
- The proof checkers run in the rob and egrant unit testbenches and the
  top-level tests, with the properties whose assumptions a testbench breaks
  switched off there (listed in `doc/formal.rst`). A property that rests on
  a register rule is off only in the cycles in which software has broken the
  rule, and a rule still broken at the end fails the run. Two checks that
  grow with the square of the chunk count run only up to 32 chunks, so not
  in the large build.
- lfa_ibuf: a VOQ flush waits while dequeues run in every cycle, and a
  dequeue of a long VOQ reads the link RAM in every cycle.
- lfa_lrx: a GRANT or VOQ_STATE held at the head of a link's main queue
  (icred or egrant not ready) also holds back that link's later class 0 to 2
  data cells.
- lfa_rob: a restart flush waits until the host has taken the beats already
  committed to egress. One-beat cells of one class get a decision every
  second cycle.
- lfa_egrant restarts peers one at a time, so 64 peers restarting together
  take about 64 times the flush and drain time.
- lfa_ltx: the LINK_SYNC and LINK_INIT timers are shared by all links.
- Per-destination restart times (lfa_icred guard stamps, lfa_egrant answer
  times) are still in flops.
- Coverage counts lines, branches and the cover points of the RTL (no
  toggle or expression coverage), over the unit tests and the CI list, not
  the long list. Every cover point must be hit in some run, and
  `dv/cover_misses.list` may exclude only a point that no stimulus can
  reach, with the reason (it excludes none). The five points that the runs
  of `make test` left unhit now have directed tests, each seen to hit its
  point in a run of its own: `c_cap_ram` and `c_owner_fetch_dropped` in the
  egrant unit testbench (three sources under a long `SOURCE_CAP`, and egress
  owners that change in consecutive cycles), `three_returns` in the ibuf
  unit testbench (both read streams and a release during a flush walk),
  `fifo_three` in `class_interleave_cells` and `c_overrun` in
  `link_overrun`. The whole target has not been run on the present tree,
  because it needs the data of every run of `make test`, so the line and
  branch figures per build are not measured yet (`doc/coverage.rst`).
