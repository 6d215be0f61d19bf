# Valdivia-EMB

Valdivia-EMB is an INT8 embedding-bag engine for recommendation inference. A
host driver posts jobs in a ring in memory. For each job the engine reads the
table set, the bag offsets, 64-bit categorical IDs and optional per-ID weights,
gathers rows from a 512-bit AXI4 read port with up to 256 reads in flight,
pools them in INT32 lanes, requantizes to INT8 and writes one embedding and
one status word per bag and a status record per job. Interaction jobs also
get the Gram matrix of each sample's dense vector and embeddings, with an
optional projection. Malformed bags, bad
tables and memory errors are contained to the bag or job that caused them.

The RTL is Verilog-2005 for one clock at 480 MHz on ASAP7. The testbench is
class-based SystemVerilog.

```
   s_axil --> vd_regs <--> vd_cmd ---- tables, feature map ---+--------------+
                 |            | job                            |              |
                irq           v                                v              v
                          vd_fetch --- bags, IDs ---> vd_seq -----------> vd_hash
                             |                        ^   ^   |              | row reads
   m_axi AR/R <-- vd_axi_mux-+                        |   |   |              v
                                                      |   |   |  vd_mshr <--> vd_axi_rd <--> m_axi_row
                                                      |   |   |     | fan-out beats
                                                      |   |   |     v
                                                      +---+---+-- vd_pool
                                                              | retire, readout
                                                              v
                                                         vd_requant
                                   dense, weights             | beats
                       vd_axi_mux <-------------------- vd_inter <--> vd_tile
                                                              | beats, interaction output
   m_axi AW/W/B <------------------------------------- vd_writer --> records via vd_cmd
```

## Features

- AXI4-Lite register file: ring, doorbell, consumer index, abort, interrupt
  with coalescing by count and timer, watchdog, performance and error
  counters. The C register header is `include/vd_regs.h`.
- Two jobs in flight with double-banked table copies, so the row port does
  not idle between jobs.
- Offset validation (monotone, length up to 1,024, inside the ID array,
  table, row size) that marks bad bags without stalling good ones; ID and
  weight reads by address range.
- splitmix64 hashed or direct indexing with zero-row, clamp and error
  policies, in a fixed-latency pipeline of four-stage 64x64 multipliers.
- Out-of-order sequencer with in-order retirement of up to 64 bags, abort
  generations and a credit reserve for the oldest bag.
- Miss tracker with 256 entries, a two-stage key CAM, merging of duplicate
  row requests across bags (up to 32 per read), a fan-out walker, a per-read
  watchdog and abort staleness.
- Sum, weighted sum, mean and max pooling into a 1R1W accumulator with
  read-modify-write forwarding; gemmlowp-style requantization with a
  generated reciprocal table and saturation counts.
- Per-bag status words, per-job status records, and write bursts issued only
  with their data buffered.
- Feature interaction per sample: the Gram triangle of the dense vector and
  the sample's embeddings, in INT32 or requantized INT8, and an optional
  INT32 projection, on a tile that takes the retired embeddings as they are
  written; dense vectors and projection weights on two more read streams.

Not built yet: the hot-row cache. Its parameter is accepted and reported,
and the specification already states its rules.

## Documents

- `doc/interface.rst`: the specification (ports, registers, formats,
  arithmetic, errors, ordering, bounds, targets).
- `doc/architecture.rst`: the microarchitecture.
- `doc/design_review.rst`: design review findings and their covering tests.
- `doc/verification.rst`: the test plan.
- `tools/README.rst`: the tools behind each make target and their versions.

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make lint test test-verilator elab
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the design with and without its checkers, at the default and smallest parameters; the C header's layout checks; the generated ROM against its generator |
| `make test` | every unit test and the top-level tests in the simulator, with assertions on, many from a random initial state; the bandwidth targets are measured here |
| `make elab` | the synthesis elaboration check of the whole design at both parameter points (no latch, loop, undriven or multiply driven net) |
| `make test-verilator` | the top-level testbench built and run in Verilator |
| `make test-long` | longer seeds of the top-level tests |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv` against their catching tests |
| `make model` | the Murphi protocol models (needs the `rumur` package; not in CI) |
| `make synth` | synthesis of the whole design at the slow corner with a timing summary (not in CI) |
| `make formal` | the bounded SymbiYosys proof of the sequencer (not in CI) |

## Measured results

Row port read-data beats busy (RVALID and RREADY), measured by the testbench
on the bus over jobs 2 to 5 of five back-to-back jobs of 208 bags (26 tables,
128-byte rows, uniform random IDs over 1M rows, cache not built), by
`make test`:

| Workload | Target | Measured |
| --- | --- | --- |
| pooling 20, latency 192 +/- 64 | 88% | 95.0% |
| pooling 32, latency 192 +/- 64 | 88% | 97.0% |
| pooling 20, latency 480 +/- 64 | 80% | 95.2% |
| pooling 32, latency 480 +/- 64 | 80% | 96.9% |

Abort to idle took 36 to 180 cycles in the abort tests (`make test`), against
the 2,000-cycle bound.

Synthesis of the whole design at the ASAP7 slow corner, 480 MHz, RAMs as
black boxes (`make synth`, see `tools/README.rst`):

| Measure | Value |
| --- | --- |
| Cells | about 397,000 (86,600 registers) |
| Standard-cell area | about 58,200 um2, RAMs not counted |
| Worst setup slack, layout estimate | +18.7 ps |
| Worst setup slack, netlist before buffering | -162 ps |
| Latches, combinational loops | none |

Placement and routing have not been run.

## Known issues

Failing tests are listed in `dv/tests/known_issues.txt` (none at present).
The rest:

- The hot-row cache is not built, and its tests of the test plan do not
  exist yet. The interaction stall target (under 2% of cycles) is not yet
  measured at the top level.
- The design has not been placed and routed, hold is not timed, and RAM
  pins are timed by an assumed budget. The synthesis estimate meets 480 MHz
  by only 18.7 ps, and the netlist before buffering misses by up to 162 ps on
  the 16x16 multiplies of the requantizer and the hash reduction and on the
  fetcher's sample address; these need finer pipelining before layout.
- The fan-out node RAM (512 x 28 bits) and the miss entry RAM (256 x 68
  bits) are deeper than the kit's 1R1W macros, so the RAM wrapper must
  combine several before synthesis maps them.
- The hash unit holds about 10,000 flops, mostly side pipelines beside its
  four multipliers.
- A mean bag of one or two output words waits 3 to 4 cycles for its
  multiplier, which costs write-port cycles on such bags.
- With bags much shorter than 20 IDs and latency near 544 cycles, the
  fetcher's 32-entry run queues and 64-entry bag queue limit how far it runs
  ahead; only bags of 20 IDs and more were measured.
- The sequencer's SymbiYosys proof is bounded (depth 11 at four slots), and
  the miss merge has no SymbiYosys proof yet. Line and branch coverage and
  cover groups are not done. The top-level cover
  points are directed and reported in the logs.
- The top-level scoreboard checks bags served by randomly failing reads
  against a set of allowed outcomes, which is looser than an exact check;
  poisoned addresses give exact checks.
- Not exercised at the top level: ring index wrap at 2^16, counter wrap,
  `CLR_COUNTERS` or clearing `ENABLE` while jobs run, B = 65,535, and the
  read-once behaviour of the stream arrays.
- Mutant 27 (a reset value the hash unit never exposes) is waived, and
  mutant 16 was proved equivalent; see `dv/mutants/README.rst`.
