# Lydd-FA

Lydd-FA is a low-power cell-fabric adapter for 85 Gb/s of packet traffic on
one 333 MHz clock. It cuts host packets into cells of up to 256 bytes, queues
them in 256 virtual output queues (64 destinations by four classes), sends them
only against credit granted by the destination, sprays them over eight fabric
links, and puts the cells from up to 64 peers back in order before handing
whole packets to the host.

```
            +---------+   +----------+   +-----------+   +---------+
 AXIS in -->| lfa_seg |-->| lfa_ibuf |-->| lfa_icred |-->| lfa_ltx |--> 8 links out
            +---------+   +----------+   +-----------+   +---------+
                               ^ cell reads      ^ GRANT    ^ GRANT, VOQ_STATE,
                               +------------------|----------+ LINK_CREDIT, LINK_SYNC
                                                  |          |
            +---------+   +----------+   +-----------+   +---------+
AXIS out <--| lfa_rob |<--------------------------| lfa_lrx |<-- 8 links in
            +---------+                  +-----------+   +---------+
                 ^  chunks, owners       |lfa_egrant |<-- VOQ_STATE
                 +---------------------->+-----------+
            +-------------+
 APB, irq <>| lfa_pwr_csr |--> configuration to every unit, counters
            +-------------+
```

## Features

- Two builds from one source: large (8 links, 256-bit host port, 64 nodes,
  256 KB ingress and 128 KB egress buffer) and small (4 links, 128-bit host
  port, 16 nodes, 64 KB and 32 KB).
- Host ports: AXI4-Stream ingress and egress with class interleaving at
  ingress (tid carries the class) and class insertion at cell boundaries on
  egress; tuser flags a packet cut short by loss.
- Cell format with a 12-byte header, header check and CRC-32 (bit-exact with
  zlib crc32), 16-byte granules.
- End-to-end credit in 1 KB chunks, class-3 standing credit, VOQ_STATE on
  threshold crossings and resync, credit return, restart with epochs.
- Per-link, per-class link credit with LINK_SYNC settlement and link
  initialisation.
- Reorder buffer with a 1,024-cell window per context, in-order cut-through
  release, evidence-based loss sweep and cut_short termination.
- APB4 register block with event counters and one interrupt.

The interface specification is in `doc/interface.rst`, the unit connections in
`doc/units.rst`, the design review in `doc/design_review.rst`, and the
protocol models in `doc/models.rst`.

## Running the checks

The test command, as run by CI:

```
make lint test elab mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds; waivers with reasons in `rtl/lint_waivers.vlt` |
| `make test` | unit testbenches of lfa_icred, lfa_rob and lfa_egrant, and the two-adapter tests of `dv/tests.list`, on fixed seeds, assertions on, random initial state |
| `make elab` | Yosys elaboration of both builds: no latch outside the clock gate, no combinational loop, no undriven or multiply driven net |
| `make mutants` | the planted-fault table in `mutants/table.tsv` for the units whose tests pass |
| `make model` | the Murphi models in `model/` (needs the rumur package; not run in CI) |

Tools: Verilator 5.052, slang, Yosys with read_slang, zlib (`zlib1g-dev`),
and rumur for `make model`.

## Results

Measured results are listed here with the make target that measured them.

## Known issues
