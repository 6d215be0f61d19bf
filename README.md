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
  with waiting hits from eviction, a fill-in-progress table, and keep-cache
  across jobs whose tables are unchanged.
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

## Documents

- `doc/interface.rst`: the specification (ports, registers, formats,
  arithmetic, errors, ordering, bounds, targets).
- `doc/architecture.rst`: the microarchitecture, with the RAM macro plan.
- `doc/design_review.rst`: design review findings and their covering tests.
- `doc/verification.rst`: the test plan.
- `tools/README.rst`: the tools behind each make target and their versions.

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make lint test test-verilator elab
```

and CI then runs `make mutants`, `make formal` and `make coverage`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the design with and without its checkers, at the default and smallest parameters; the C header's layout checks; the generated ROM and the interaction vectors against their generators |
| `make test` | every unit test and the top-level tests in the simulator, with assertions on, many from a random initial state; the bandwidth, cache and tile targets are measured here |
| `make elab` | the synthesis elaboration check of the whole design at both parameter points (no latch, loop, undriven or multiply driven net) |
| `make test-verilator` | top-level cases of the testbench built and run in Verilator |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv` against their catching tests |
| `make formal` | the SymbiYosys proofs of the sequencer, the miss tracker and the tile's feature banks |
| `make coverage` | line, branch and cover points of the RTL under Verilator, against 90% |
| `make test-long` | longer seeds, extreme knobs and the parameter-corner bandwidth runs (not in CI) |
| `make model` | the Murphi protocol models (needs the `rumur` package; not in CI) |
| `make synth` | synthesis of the whole design at the slow corner with a timing summary and the cells, registers and area of each unit (not in CI) |

## Measured results

Row port read-data beats busy (RVALID and RREADY), measured by the testbench
on the bus over jobs 2 to 5 of five back-to-back jobs of 208 bags (26 tables,
128-byte rows, uniform random IDs over 1M rows, default parameters), by
`make test`:

| Workload | Target | Cache off | Cache on (256 KB, masks 0xF) |
| --- | --- | --- | --- |
| pooling 20, latency 192 +/- 64 | 88% | 95.2% | 95.2% |
| pooling 32, latency 192 +/- 64 | 88% | 97.0% | 97.0% (`make test-long`) |
| pooling 20, latency 480 +/- 64 | 80% | 95.2% | 95.2% (`make test-long`) |
| pooling 32, latency 480 +/- 64 | 80% | 96.9% | 96.9% (`make test-long`) |

The same workload at other parameter corners, by `make test-long`. A read
holds its ID for at least its latency and its two beats, so by Little's law
`NUM_READS` IDs carry at most `NUM_READS * 2 / (L + 2)` beats a cycle at mean
latency L (the bound column). Configurations with 32 or 64 reads therefore
cannot reach either target, and 128 reads cannot reach the one at 480
cycles.

| `NUM_SLOTS` | `NUM_READS` | Latency | Bound | Pooling 20 | Pooling 32 |
| --- | --- | --- | --- | --- | --- |
| 16 | 32 | 192 +/- 64 | 33% | 24.2% | 24.9% |
| 16 | 32 | 480 +/- 64 | 13% | 9.9% | 11.6% |
| 32 | 64 | 192 +/- 64 | 66% | 56.2% | 56.2% |
| 32 | 64 | 480 +/- 64 | 27% | 23.0% | 23.0% |
| 32 | 128 | 192 +/- 64 | 100% | 95.2% | 97.0% |
| 32 | 128 | 480 +/- 64 | 53% | 49.3% | 49.2% |
| 64 | 128 | 192 +/- 64 | 100% | 95.2% | 97.0% |
| 64 | 128 | 480 +/- 64 | 53% | 49.2% | 49.2% |
| 16 | 256 | 192 +/- 64 | 100% | 83.3% | 90.3% |
| 16 | 256 | 480 +/- 64 | 100% | 71.7% | 96.9% |

Zipf workload (alpha 1.05 over 1M rows, 26 tables, 128-byte rows, cache
256 KB, latency 192 +/- 64), by `make test`:

| Measure | Pooling 20 | Pooling 32 | Target |
| --- | --- | --- | --- |
| cache hit rate | 22.2% | 20.0% | |
| row port busy | 71.4% | 73.2% | |
| tile stalls the embedding path, Gram alone, 16x16 | 0.00% | 0.00% | under 2% |
| the same with a projection of P = 16 | 0.00% | 0.00% | under 2% |
| 8x8 tile, Gram alone (reported) | 52.5% | 0.00% (`make test-long`) | |
| 8x8 tile, P = 16 (reported) | 78.2% | 66.7% (`make test-long`) | |

The tile took 1,533 cycles a sample for a tile-bound Gram matrix of 32 rows
of 512 bytes (budget 1,636), 2,564 with P = 16 (budget 2,660), and 9,222 with
P = 16 on the 8x8 tile (budget 9,316), by `make test` and `make test-long`.
Every line length from 1 to 8 beats fills all 4 x floor(W / L) lines of the
cache (`top_cache_lines`, `make test`).

Coverage of the RTL under Verilator on 60 top-level cases (`make coverage`):
98.3% of lines and 99.0% of branches, against 90%.

Abort to idle took 29 to 135 cycles in the abort tests (`make test`), against
the 2,000-cycle bound.

Synthesis of the whole design at the ASAP7 slow corner, 480 MHz, RAMs as
black boxes (`make synth`, see `tools/README.rst`; per-unit figures are in its
summary):

| Measure | Value |
| --- | --- |
| Cells | about 682,000 (151,000 registers) |
| Standard-cell area | about 100,500 um2, RAMs not counted |
| Worst setup slack, layout estimate | +53.5 ps (target +100 ps) |
| Worst setup slack, netlist before buffering | -46 ps |
| Latches, combinational loops | none |

Placement and routing have not been run.

## Known issues

Failing tests are listed in `dv/tests/known_issues.txt`. The rest:

- At `NUM_SLOTS` 16 with pooling 20 the row port stays below both targets
  (83.3% and 71.7%), although 256 reads could carry it: sixteen bags of 20
  rows in flight cannot cover the latency. Pooling 32 meets them at the same
  corner, and 24 slots meet both (89% and 95%). The two runs are listed as
  known failing tests.
- The 8x8 tile cannot meet the stall target at pooling 20: its Gram matrix
  alone takes ten passes of 128 cycles per sample, more than the embedding
  path's roughly 1,090 cycles. The target is met on the default 16x16 tile.
- Timing after two rounds of fixes: the layout estimate meets 480 MHz by
  53.5 ps against the 100 ps we aimed at, and the netlist before buffering
  misses by 46 ps on the hash unit's set scaling and by 8 ps on the pool's
  forwarding add. The design has not been placed and routed, hold is not
  timed, and RAM pins are timed by an assumed budget.
- The RAM wrappers are not yet mapped to macros. The plan, with the RAMs
  that take a grid of register files, is in the architecture note.
- The cache does not shorten Zipf jobs: with 22% hits the row port carries
  17% fewer beats, but jobs take as long as with the cache off, about 25%
  longer than uniform jobs of the same size. The limit has not been
  identified. A miss is not filled while 32 fills are in progress (about a
  quarter of Zipf misses), a row can sit in two ways at once, hits and misses
  are counted at the tag compare (so a lookup dropped by an abort may be
  counted), and some lookups miss conservatively when a first fill beat of
  their set arrives in the compare cycle.
- Whether an invalid table with a nonzero mask takes part in the keep-cache
  comparison is not stated by the specification and not tested.
- With the cache, a hit adds to the oldest bag's completion path, and the
  specification's oldest-bag bound has not been re-derived or checked for it.
  The bound of five queued 256-bit reads at an abort was not re-derived for
  the dense and weight streams.
- Interaction INT8 saturation is counted in the interaction status words
  only, not in `ERR_SAT`. `CNT_TILE_STALL` is checked against bounds, not
  exactly, and the rule that dense reads run at most two samples ahead is
  not checked directly.
- Coverage runs at the default parameters only. The only cover properties
  are the six of the tile's checker, and one of them (the result ring full)
  is hit in the tile's unit tests but not at the top level, so the coverage
  target is listed as a known issue. There are no covergroups; the test
  plan's cover points are directed cases.
- CI takes about 45 minutes on 8 cores against the half hour we aim at,
  mostly in the two Verilator builds of the testbench (about 14 minutes
  each).
- The sequencer's proof is unbounded, but the miss tracker's, fill tap
  included, is bounded at depth 16 (four entries), and no watchdog expiry
  is reached within that depth.
- A counter passing 2^32 is not reached in simulation, so counter wrap is
  not tested. Counters are checked exactly above 2^16.
- The top-level scoreboard checks bags served by randomly failing reads
  against a set of allowed outcomes, which is looser than an exact check;
  poisoned addresses give exact checks.
- A mean bag of one or two output words waits 3 to 4 cycles for its
  multiplier, which costs write-port cycles on such bags. With bags much
  shorter than 20 IDs and latency near 544 cycles, the fetcher's queues limit
  how far it runs ahead.
- Three architecture changes made while the cache and tile were built (the
  cache's valid-bit flops and resident table set, the four feature banks,
  the split accumulators) have had no independent review; see the design
  review's last section.
- Mutants 27 and 33 are waived with their reasons, the two we allow
  ourselves. Mutants 16, 36 and 40 were proved equivalent. Five rows whose
  lines were rewritten for timing were retired and replaced by new draws;
  see `dv/mutants/README.rst`.
