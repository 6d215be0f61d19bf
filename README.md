# Valdivia-EMB

Valdivia-EMB is an INT8 embedding-bag and feature-interaction engine for
recommendation inference. A host driver posts jobs in a ring in memory. For
each job the engine reads the table set, the bag offsets, 64-bit categorical
IDs and optional per-ID weights, gathers rows from a 512-bit AXI4 read port
with up to 256 reads in flight and a 256 KB hot-row cache, pools them in
INT32 lanes, requantizes to INT8 and writes one embedding and one status word
per bag and a status record per job. Interaction jobs also get the Gram
matrix of each sample's dense vector and embeddings on a 16x16 INT8 tile,
with an optional projection. Malformed bags, bad tables and memory errors
are contained to the bag or job that caused them.

The RTL is Verilog-2005 for one clock at 480 MHz on ASAP7. The testbench is
class-based SystemVerilog.

```
   s_axil --> vd_regs <--> vd_cmd ---- tables, feature map ---+---------------+
                 |            | job                            |               |
                irq           v                                v               v
                          vd_fetch --- bags, IDs ---> vd_seq -----------> vd_hash
                             |                        ^   ^   |               | row requests
   m_axi AR/R <-- vd_axi_mux-+                        |   |   |               v
        ^                                             |   |   |   hits     vd_cache
        |                                             |   |   |  +-------- (4-way) -- misses --+
        |                                             |   |   |  |            ^ fill           v
        |                                             |   |   |  |            +----------- vd_mshr <--> vd_axi_rd <--> m_axi_row
        |                                             |   |   |  v                             | fan-out beats
        |                                             |   |   | vd_beat_arb <------------------+
        |                                             |   |   |  |
        |                                             +---+---+-- vd_pool
        |                                                     | retire, readout
        |                                                     v
        |                                                vd_requant
        |                          dense, weights             | beats
        +-------------------------------------------- vd_inter <--> vd_tile
                                                              | beats, interaction output
   m_axi AW/W/B <------------------------------------- vd_writer --> records via vd_cmd
```

## Features

- AXI4-Lite register file: ring, doorbell, consumer index, abort, interrupt
  with coalescing by count and timer, watchdog, performance, cache, tile and
  error counters. The C register header is `include/vd_regs.h`.
- Every output port driven from a flop. Every channel of the row port and
  the 256-bit port passes a full-rate register slice with a skid register at
  the pins, and the register slave's handshakes and read address are
  registered.
- Two jobs in flight with double-banked table copies, so the row port does
  not idle between jobs.
- Offset validation (monotone, length up to 1,024, inside the ID array,
  table, row size) that marks bad bags without stalling good ones; ID and
  weight reads by address range.
- splitmix64 hashed or direct indexing with zero-row, clamp and error
  policies, in a fixed-latency pipeline of four-stage 64x64 multipliers.
- Hot-row cache of 64 or 256 KB (or none), 4-way set-associative over
  one-port SRAMs, lines of one row with a hashed set index that fills the
  array for every line length, per-table way masks, pins that keep a line
  with waiting hits from eviction, a fill record per miss entry, one way at
  most per row, and keep-cache across jobs whose tables are unchanged.
- Out-of-order sequencer with in-order retirement of up to 64 bags, abort
  generations and a credit reserve for the oldest bag.
- Miss tracker with 256 entries, a two-stage key CAM, merging of duplicate
  row requests across bags (up to 32 per read), a fan-out walker, a per-read
  watchdog and abort staleness.
- Sum, weighted sum, mean and max pooling into a 1R1W accumulator with
  read-modify-write forwarding; gemmlowp-style requantization with a
  generated reciprocal table and saturation counts.
- Feature interaction per sample: the Gram triangle of the dense vector and
  the sample's embeddings (up to 32 rows), in INT32 or requantized INT8, and
  an optional INT32 projection from a 64 KB weight scratchpad, on a 16x16
  (or 8x8) output-stationary tile that takes the retired embeddings into
  four feature banks as they are written.
- Per-bag status words, per-sample interaction status words, per-job status
  records, and write bursts issued only with their data buffered.
- RAM wrappers that build every array over 4,096 bits from a grid of the
  ASAP7 kit's fakeram7 and fakeregfile macros for layout, with our own
  simulation models of the macros. Each group of up to 16 macros takes its
  request from its own copy of the request flops, and each grid holds its
  last read word, so no unit relies on a macro keeping its read data.

## Documents

- `doc/interface.rst`: the specification (ports, port timing, registers,
  formats, arithmetic, errors, ordering, bounds, targets).
- `doc/architecture.rst`: the microarchitecture, the RAM macro plan and the
  layout.
- `doc/design_review.rst`: design review findings and their covering tests.
- `doc/verification.rst`: the test plan, with the covergroups, cover points,
  proofs and which list runs each case.
- `dv/mutants/README.rst`: the deliberate test bugs and their catching tests.
- `tools/README.rst`: the tools behind each make target and their versions.

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make lint test elab
```

and CI then runs `make mutants`, `make formal` and `make test-verilator coverage`.
`.ci/run` runs every step even after one fails, and fails at the end if any did.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the design with and without its checkers, and slang on the top-level testbench, at the default and smallest parameters; the C header's layout checks and the specification's register map against the header and the RTL defines; a check that every output of the top comes from a flop or a constant; the generated ROM and the interaction vectors against their generators |
| `make test` | every unit test and the top-level tests in the simulator, with assertions on, many from a random initial state; the bandwidth, skewed-traffic, cache and tile targets are measured here |
| `make elab` | the synthesis elaboration check of the whole design at both parameter points (no latch, loop, undriven or multiply driven net) |
| `make test-verilator` | top-level cases of the testbench built once in Verilator with coverage, at the default parameters |
| `make coverage` | line, branch, cover property and covergroup coverage under Verilator at the default and smallest parameters, reusing the same builds |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv` against their catching tests |
| `make formal` | the SymbiYosys proofs of the sequencer, the miss tracker (with a short watchdog in a job of its own) and the tile's feature banks, and the cover jobs that show the miss tracker's expiries and stale returns within the proofs' depths |
| `make test-long` | longer seeds, extreme knobs and the parameter-corner bandwidth runs (not in CI) |
| `make mutants-find`, `make mutants-top` | the search for a new row's catching test, and whether the top-level list alone kills each row (not in CI) |
| `make model` | the Murphi protocol models (needs the `rumur` package; not in CI) |
| `make synth` | synthesis of the whole design at the slow corner with a timing summary and the cells, registers and area of each unit; `TOP_F=rtl/vd_top_macros.f` builds it with the RAM macros (not in CI) |
| `make pnr`, `make pnr-eq`, `make pnr-sim` | layout of one block with the stock OpenROAD flow on ASAP7, the equivalence check of its routed netlist, and a gate-level reset test and four testbench cases (`dv/gate/netlist.list`) on the top netlist from unknown values (not in CI) |

The last `.ci/run`, on a clean clone with an empty `HOME`, passed in 31.8
minutes on eight cores of a machine shared with two layouts and an
equivalence check (load average 8 to 40). The budgets are 25 minutes on
eight cores and 90 on two. The run before the latest cases, on an idle
machine, took 22.5 minutes on eight cores and about 52 minutes on two (the
test plan's section Running gives each step's time); neither figure was
measured again on an idle machine for the current design. No test left CI.

## Measured results

Row port read-data beats busy (RVALID and RREADY), measured by the testbench
on the bus over jobs 2 to 5 of five back-to-back jobs of 208 bags (26 tables,
128-byte rows, uniform random IDs over 1M rows, default parameters), by
`make test`:

| Workload | Target | Cache off | Cache on (256 KB, masks 0xF) |
| --- | --- | --- | --- |
| pooling 20, latency 192 +/- 64 | 88% | 95.2% | 95.1% |
| pooling 32, latency 192 +/- 64 | 88% | 96.9% | not run |
| pooling 20, latency 480 +/- 64 | 80% | 95.2% | not run |
| pooling 32, latency 480 +/- 64 | 80% | 96.9% | not run |

Every case is at the accumulator port's bound of L/(L+1) of the beats (95.2%
and 97.0%) within 0.1%. The parameter corners below were measured by the `top_long_bw_s*` runs of
`make test-long` on the current design. A read holds its ID for at least its latency and its
two beats, so by Little's law `NUM_READS` IDs carry at most
`NUM_READS * 2 / (L + 2)` beats a cycle at mean latency L (the bound column).

| `NUM_SLOTS` | `NUM_READS` | Latency | Bound | Pooling 20 | Pooling 32 |
| --- | --- | --- | --- | --- | --- |
| 16 | 32 | 192 +/- 64 | 33% | 23.9% | 24.6% |
| 16 | 32 | 480 +/- 64 | 13% | 9.8% | 11.5% |
| 32 | 64 | 192 +/- 64 | 66% | 55.6% | 55.6% |
| 32 | 64 | 480 +/- 64 | 27% | 23.0% | 22.9% |
| 32 | 128 | 192 +/- 64 | 100% | 95.2% | 97.0% |
| 32 | 128 | 480 +/- 64 | 53% | 49.0% | 49.1% |
| 64 | 128 | 192 +/- 64 | 100% | 95.2% | 97.0% |
| 64 | 128 | 480 +/- 64 | 53% | 49.1% | 49.0% |
| 16 | 256 | 192 +/- 64 | 100% | 84.0% | 90.6% |
| 16 | 256 | 480 +/- 64 | 100% | 73.3% | 97.0% |

Skewed traffic: five uniform jobs and then five Zipf jobs (alpha 1.05 over
1M rows) of the same shape in one run (26 tables, pooling 20, 128-byte rows,
latency 192 +/- 64), each group measured over its jobs 2 to 5, by `make test`
(`top_zipf_rate_p20*`). The pool counts a cycle busy when it takes a hit or
returned beat. Its only idle cause of any size is the accumulator's read
port, which readout shares (the architecture note's section Skewed traffic has
the cycle breakdown).

| Cache | Uniform cycles a job | Zipf cycles a job | Zipf pool busy | Zipf row port busy |
| --- | --- | --- | --- | --- |
| off | 8,821 | 8,866 | 94.7% | 85.8% |
| 64 KB | 8,832 | 8,900 | 94.9% | 80.3% |
| 256 KB | 8,823 | 8,892 | 94.9% | 71.3% |

The targets are a pool busy in at least 88% of cycles and Zipf jobs within
3% of the uniform ones. The pooling 32 comparison of `make test-long` was
not run on the current design.

One hot row in every bag of a 256-bag job (pooling 20, the row twice in every
fourth bag, `top_corner_hot_row`, `make test`): 10,719 cycles at 256 KB, the
pool 95.5% busy and the row port 89.5%, with 298 cache hits. The cache-off run
of `make test-long` was not run on the current design.

At 256 KB the Zipf workload hits 21.0% of lookups at pooling 20 and 19.8% at
pooling 32 (`top_cache_zipf_*`, `make test`), and leaves 0.34% and 0.16% of the
misses that could be filled without a line (a row already held in its set).
A lookup that misses on a valid row because the first beat of a fill of its
set is in the fill's compare stage cost 4 of 41,600 lookups (0.01%) in
`top_zipf_rate_p20`, so the fill is not forwarded into the compare.

Interaction tile, Zipf workload as above:

| Measure | Pooling 20 | Pooling 32 | Target |
| --- | --- | --- | --- |
| tile stalls the embedding path, Gram alone, 16x16 | 0.00% | 0.00% | under 2% |
| the same with a projection of P = 16 | 0.00% | 0.00% | under 2% |
| 8x8 tile, Gram alone (reported) | 51.5% | not run | |
| 8x8 tile, P = 16 (reported) | 78.9% | not run | |

The tile took 2,563 cycles a sample with P = 16 (budget 2,660) and 9,221 on
the 8x8 tile (budget 9,316), by `make test`. The pooling 32 runs of the 8x8
tile are in `make test-long`, which was not run on the current design but
for its parameter corners.

Coverage under Verilator (`make coverage`, the test-verilator runs and the
coverage lists, one build at each corner, in the last `.ci/run`): 98.6% of
lines and 99.1% of branches at the default parameters, 97.8% and 97.9% at
the smallest corner, against 90%. Of the user cover points (cover properties
of the bound checkers and covergroup bins), 409 of 417 were hit at the
default parameters and 384 of 404 at the smallest corner. Every point missed
is listed by name in `dv/tests/known_issues.txt` with its reason drawn from
the design. The stall cases and the memory models' stall runs are described
in the test plan. The abort with every read outstanding is reached by
`top_corner_abort_full_oldest` and `top_corner_abort_full`.

In the last `.ci/run`, `make mutants` killed all 75 enabled rows of the
deliberate test bugs with their catching tests, and the six jobs of
`make formal` passed (the miss tracker's proofs are bounded, see the known
issues).

Abort to idle took 21 to 187 cycles in the 42 abort runs of `make test`,
against the 2,000-cycle bound; with every read outstanding
(`top_corner_abort_full_oldest`) idle came 45 cycles after the last row
response, and 46 at the smallest corner.

Synthesis of the whole design at the ASAP7 slow corner, 480 MHz (see
`tools/README.rst`; per-unit figures are in its summary), with the RAMs as
black boxes (`make synth`) and with the RAM macros
(`make synth TOP_F=rtl/vd_top_macros.f`):

| Measure | RAMs as black boxes | With the RAM macros |
| --- | --- | --- |
| Cells | 714,732 (164,130 registers) | 781,232 (177,893 registers), 528 macros |
| Area | 106,577 um2 of cells | 367,777 um2 of cells and macros |
| Worst setup slack, layout estimate (aim +100 ps) | +0.5 ps (cache fill's candidate way to its set) | +8.7 ps (command processor's consumer index to the record data) |
| Worst setup slack, netlist before buffering (aim 0 ps) | -18.2 ps (fetcher's emitter, next sample end to the sample base, 30 levels) | -340.2 ps (the result ring's lane mask flops to the mask pins of their register files, one level, fan-out 64 macro pins) |
| Latches, combinational loops | none | none |

The netlist before buffering with the macros has every macro pin's load on
an unbuffered net, which layout buffers. The misses against both aims are
listed as known issues.

Layout (`make pnr`, outside CI) of the whole top at 480 MHz, at the smallest
corner (`NUM_SLOTS` 16, `NUM_READS` 32, `CACHE_KB` 0, `TILE_DIM` 8) and at
default parameters, from the shipped `syn/config.mk` and `syn/vd_top.sdc`,
on a machine shared with other runs:

| Measure | Smallest corner | Default parameters |
| --- | --- | --- |
| Setup slack at WC | -51.5 ps (flop to flop +126.9 ps) | -133.1 ps (-153.4 ps at BC; flop to flop +41.1 ps) |
| Hold slack at BC | -9.2 ps | -1.6 ps |
| Routing DRC, antenna violations | 0, 0 | 0, 0 |
| Cells after synthesis, macros | 480,870 (110,500 registers), 164 | 781,232 (177,893 registers), 528 |
| Standard-cell area, core, utilization | 82,321 um2, 426,967 um2, 37.3% | 137,828 um2, 1,063,840 um2, 37.1% |
| Clock insertion at WC, at BC (constraints) | 428 to 511 ps, 260 to 317 ps (542, 332) | 711 to 840 ps, 436 to 532 ps (769, 473) |
| Synthesis, layout, peak memory | 9 min, 43 min, 6.8 GB | 10 min, about 90 min |

At the smallest corner `make pnr-sim` ran the reset test (224 cycles with
every control output known) and four testbench cases on the routed netlist
from unknown values, and all five passed (120 s). `make pnr-eq` proved its routed netlist equal to the RTL, with the 164 macros compared at their pins (20 min, 12.2 GB).
At default parameters the worst setup paths run from the row port's read data pins into their slice, and the worst hold path to a result ring macro's address pin at BC. Flop to flop the layout meets the clock with 41.1 ps to spare. `make pnr-eq` and `make pnr-sim` were not run on it. The architecture note's Layout section has the details.

## Known issues

Every known issue stands in one list, `dv/tests/known_issues.txt`, a line
and a reason each: failing tests, cover points that are unreachable or not
reached with their reasons, missed targets with their best figures, waived
and surviving mutants, bounded proofs with their depths, and weaknesses
found by reasoning. The test runner and the coverage report read it by name.

No known issue corrupts data or hangs the engine in simulation. The main
misses are in timing:

- The layout of the top at the smallest corner (`make pnr`) misses setup at
  WC by 51.5 ps and hold at BC by 9.2 ps, both at the 256-bit port's R
  channel pins, because its clock tree came out 30 to 110 ps earlier than the
  insertion figures that the constraints take from the layout before. Flop
  to flop it has +126.9 ps.
- The second layout of the top at default parameters misses setup by
  133.1 ps at WC (153.4 ps at BC) from the row port's read data pins into
  their slice, and hold by 1.6 ps at a result ring macro. Flop to flop it
  meets the clock with 41.1 ps to spare, with 0 DRC and antenna violations.
- Synthesis meets the clock by 0.5 ps in the layout estimate against the
  100 ps we aim at, and misses by 18.2 ps before buffering (`make synth`).
