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
- Ingress buffer on single-port macros, lazy free list, linked-list VOQs and a
  non-empty bitmap.
- End-to-end credit in 1 KB chunks: sequence numbers at dequeue, class-3
  standing credit and demand grants, DWRR for classes 0 to 2, VOQ_STATE on
  threshold crossings and resync, credit return, restart with epochs, guard
  time and hold-off.
- Per-link, per-class link credit with LINK_SYNC settlement and link
  initialisation with an echoed number.
- Reorder buffer with a 1,024-cell window per context, in-order cut-through
  release, a loss sweep that acts on evidence only, cut_short termination and
  an owner idle timeout.
- Egress grant scheduler with a pacer, per-source cap, class pools and owner
  reserve.
- APB4 register block with 32-bit event counters and one interrupt.

The interface specification is `doc/interface.rst`, the unit connections are
in `doc/units.rst`, the design review is `doc/design_review.rst`, the protocol
models are described in `doc/models.rst` and the proofs in `doc/formal.rst`.
Software sees the block through `sw/lfa_regs.h`.

## Running the checks

The test command, as CI runs it:

```
make lint test elab mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds; waivers with reasons in `rtl/lint_waivers.vlt` and next to the code |
| `make test` | unit testbenches of lfa_icred, lfa_rob, lfa_egrant and lfa_pwr_csr (registers against `sw/lfa_regs.h`), and the two-adapter tests of `dv/tests.list`, on fixed seeds, assertions on, random initial state |
| `make elab` | Yosys elaboration of both builds: no latch, no combinational loop, no undriven or multiply driven net |
| `make mutants` | the deliberate test bugs of `mutants/table.tsv` for lfa_icred, lfa_rob and lfa_egrant |
| `make power-idle` | share of flop bits with a running clock per idle cycle, large build, counted as `doc/power.rst` describes, outside CI |
| `make test-long` | longer runs of the top-level tests (`dv/tests_long.list`), outside CI |
| `make model` | the Murphi models in `model/` (needs the rumur package), outside CI |
| `make formal`, `make formal-sim` | SymbiYosys proofs of lfa_rob and lfa_egrant on the proof-size build, and the same properties in simulation, outside CI |
| `make synth` | synthesis, timing at both corners and power of the large build on ASAP7, outside CI (it does not finish yet, see below) |

Tools: Verilator 5.052, slang, Yosys with read_slang, zlib (`zlib1g-dev`),
rumur for `make model`, SymbiYosys for `make formal`, and the OpenROAD flow
scripts for `make synth`.

## Results

These figures come from the two-adapter testbench over one link, with a switch
model of fixed latency 16 cycles.

| figure | target | measured | make target (test) |
|---|---|---|---|
| zero-load latency of a 200-byte class-3 packet, first ingress beat to last egress beat | 90 cycles plus the switch latency | 88 cycles including the 16 of the switch | `make test-top` (`latency`) |
| class-3 rate from one source to an idle destination | the whole bandwidth reserved for the top class | 99.3% of line rate | `make test-top` (`case_class3_rate`) |
| class 3 at 48% of line rate against two class-0 flows: delivered, rise of its p99 latency | all of it delivered; the requirements' bound of 80 cycles applies to class 0 with 4,114-byte packets at 95% of line rate, which this test does not run | 47.6% delivered, p99 rises by 42 cycles | `make test-top` (`review_r8_class3_vs_class0`) |

The idle enable figure comes from two adapters connected link to link, with
no traffic, after synchronisation.

| figure | target | measured | make target |
|---|---|---|---|
| flop bits with a running clock per idle cycle, large build | under 5% | 98.2% (only lfa_pwr_csr gates its flops) | `make power-idle` |

The throughput, loss and parking targets of the requirements need the
four-adapter and multi-link tests, which are not written yet, so no figure is
claimed for them.

## Known issues

Each line names the issue and its reason.

- A test that fails and stays in the suite is listed with its reason in
  `dv/known_issues.list`, and `make test-top` reports it as KNOWN without
  failing. At present it holds only the idle enable figure.
- The idle enable target is missed: 98.2% of flop bits run their clock in an
  idle cycle against the 5% target (`make power-idle`), because only
  lfa_pwr_csr has clock gates so far. `doc/power.rst` lists the largest
  ungated groups per unit.
- `make synth` does not finish. The large build holds about 129,000 flop bits
  (per-context tables of lfa_icred, lfa_rob, lfa_egrant and the ibuf VOQ table
  sit in flops, and each ltx link's transmit buffer maps to flops), and the
  flow's mapping step ran for over 37 minutes without an end. No cell count,
  area, slack or power figure exists yet. The remedy is to move those tables
  behind the RAM wrappers.
- The mutants of lfa_seg, lfa_ibuf, lfa_ltx, lfa_lrx and lfa_pwr_csr (13 of the
  30 rows) are judged by two-adapter tests, and each needs a full rebuild of
  the testbench (4 to 10 minutes), which does not fit the CI budget. They are
  in the table but `make mutants` runs only the rows of lfa_icred, lfa_rob and
  lfa_egrant.
- Two mutants are waived in `mutants/waivers.tsv` (M18, M25), each with its
  reason.
- The proofs are bounded (lfa_rob to depth 12, lfa_egrant to depth 20) except
  the egress hold property, and the lfa_rob proofs leave out restart; see
  `doc/formal.rst`.
- Small build: the ingress buffer has a single bank per column, so a read of
  column 0 loses to the segmentation write, and one-beat cells cannot be
  sustained at one per cycle. No make target measures this yet.
- lfa_ibuf: a VOQ flush can wait while four flushed chains are pending and a
  dequeue of a long VOQ uses the link RAM read port in every cycle.
- lfa_lrx: a GRANT or VOQ_STATE held at the head of a link's queue (icred or
  egrant not ready) also holds back that link's later data cells.
- lfa_rob: a restart flush waits until the host has taken the beats already
  committed to egress, so a host that never takes beats stalls the restart.
- lfa_egrant restarts peers one at a time, so 64 peers restarting together
  take about 64 times the flush and drain time.
- lfa_ltx: the LINK_SYNC and LINK_INIT timers are shared by all links, so
  LINK_SYNC leaves every link at the same tick.
- Not built yet: link parking, the load monitor, the clock gating of parked
  links and the idle-enable monitor. The two-adapter tests use one link; the
  multi-link spraying tests, loss and bit-error injection in the switch model,
  the four-adapter throughput test, coverage and the loss target are not
  written yet.
