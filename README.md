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
| `make lint` | Verilator `-Wall` and slang on the design with and without its checkers, and slang on the top-level testbench, at the default and smallest parameters; the C header's layout checks; the generated ROM and the interaction vectors against their generators |
| `make test` | every unit test and the top-level tests in the simulator, with assertions on, many from a random initial state; the bandwidth, skewed-traffic, cache and tile targets are measured here |
| `make elab` | the synthesis elaboration check of the whole design at both parameter points (no latch, loop, undriven or multiply driven net) |
| `make test-verilator` | top-level cases of the testbench built once in Verilator with coverage, at the default parameters |
| `make coverage` | line, branch, cover property and covergroup coverage under Verilator at the default and smallest parameters, reusing the same builds |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv` against their catching tests |
| `make formal` | the SymbiYosys proofs of the sequencer, the miss tracker and the tile's feature banks |
| `make test-long` | longer seeds, extreme knobs and the parameter-corner bandwidth runs (not in CI) |
| `make mutants-find`, `make mutants-top` | the search for a new row's catching test, and whether the top-level list alone kills each row (not in CI) |
| `make model` | the Murphi protocol models (needs the `rumur` package; not in CI) |
| `make synth` | synthesis of the whole design at the slow corner with a timing summary and the cells, registers and area of each unit; `TOP_F=rtl/vd_top_macros.f` builds it with the RAM macros (not in CI) |
| `make pnr`, `make pnr-eq`, `make pnr-sim` | layout of one block with the stock OpenROAD flow on ASAP7, the equivalence check of its routed netlist, and a gate-level reset test and four testbench cases (`dv/gate/netlist.list`) on the top netlist from unknown values (not in CI) |

On a clean clone with an empty `HOME`, `.ci/run` took 22.8 minutes (1,370 s)
on eight cores. On two cores its steps added up to about 52 minutes, each
step run under `taskset` on two cores of its own, measured before the latest
cases were added (the eight-core run then took 22.5 minutes). The budgets are
25 and 90 minutes. The
test plan's section Running gives each step's time. No test left CI. The
runs that `dv/tests/coverage.list` repeated from
`dv/tests/tests_verilator.list` were dropped from it, because
`make coverage` now counts the `make test-verilator` runs.

## Measured results

Row port read-data beats busy (RVALID and RREADY), measured by the testbench
on the bus over jobs 2 to 5 of five back-to-back jobs of 208 bags (26 tables,
128-byte rows, uniform random IDs over 1M rows, default parameters), by
`make test`:

| Workload | Target | Cache off | Cache on (256 KB, masks 0xF) |
| --- | --- | --- | --- |
| pooling 20, latency 192 +/- 64 | 88% | 95.2% | 95.2% |
| pooling 32, latency 192 +/- 64 | 88% | 97.0% | not re-run |
| pooling 20, latency 480 +/- 64 | 80% | 95.2% | not re-run |
| pooling 32, latency 480 +/- 64 | 80% | 96.9% | not re-run |

Every case is at the accumulator port's bound of L/(L+1) of the beats (95.2%
and 97.0%). With the pool's registered accumulator requests, `top_bw_p20_l192`
measured 95.3% against the fetcher and cache of that time, but 94.9% after
their latest timing changes were merged, where the design without the pool's
change measures 95.3%. The cause of that drop has not been found. The parameter corners below were measured by the `top_long_bw_s*` runs of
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
| off | 8,852 | 8,837 | 95.1% | 86.2% |
| 64 KB | 8,813 | 8,868 | 95.1% | 80.8% |
| 256 KB | 8,842 | 8,871 | 94.9% | 72.3% |

The targets are a pool busy in at least 88% of cycles and Zipf jobs within
3% of the uniform ones. At pooling 32 the same comparison, by
`make test-long`, gave 13,807, 13,866 and 13,850 Zipf cycles a job against
13,796, 13,790 and 13,802 uniform at 0, 64 and 256 KB, with the pool 96.9 to
97.0% busy.

One hot row in every bag of a 256-bag job (pooling 20, the row twice in every
fourth bag, `top_corner_hot_row`, `make test`): 10,702 cycles at 256 KB, the pool 95.7% busy and the row port 89.7%, with 283 cache hits. With the cache off
(`make test-long`) the job took 10,668 cycles with the pool 96.0% busy.

At 256 KB the Zipf workload hits 20.6% of lookups at pooling 20 and 20.5% at
pooling 32 (`top_cache_zipf_*`, `make test`), and leaves 0.26% and 0.14% of the
misses that could be filled without a line (a row already held in its set);
before the fill record per miss entry the share was 19.7% and 27.2%.

Interaction tile, Zipf workload as above:

| Measure | Pooling 20 | Pooling 32 | Target |
| --- | --- | --- | --- |
| tile stalls the embedding path, Gram alone, 16x16 | 0.00% | 0.00% | under 2% |
| the same with a projection of P = 16 | 0.00% | 0.00% | under 2% |
| 8x8 tile, Gram alone (reported) | 54.0% | 0.00% (`make test-long`) | |
| 8x8 tile, P = 16 (reported) | 78.3% | 66.7% (`make test-long`) | |

The tile took 2,564 cycles a sample with P = 16 (budget 2,660) and 9,224 on
the 8x8 tile (budget 9,316), by `make test`.

Coverage under Verilator (`make coverage`, the test-verilator runs and the
coverage lists, one build at each corner, on a shared machine): 98.6% of
lines and 99.1% of branches at the default parameters, 97.7% and 97.8% at
the smallest corner, against 90%. Of the user cover points (cover properties
of the bound checkers and covergroup bins), 406 of 416 were hit at the
default parameters and 377 of 403 at the smallest corner. The report failed
on five points then missed and not listed. One line has since been
lengthened to hit three of them and the fifth is listed, but the run has not
been repeated (test plan, Coverage). Every other point missed is listed by
name in `dv/tests/known_issues.txt` with its reason. The stall cases and the
memory models' stall runs are described in the test plan. The
abort with every read outstanding is reached by
`top_corner_abort_full_oldest`, whose first bag asks for more distinct rows
than there are miss entries; the older `top_corner_abort_full` stops at 248
outstanding reads and is a known failure.

Abort to idle took 29 to 192 cycles in the abort tests (`make test`), against
the 2,000-cycle bound; with 256 reads outstanding
(`top_corner_abort_full_oldest`) idle came 41 cycles after the last row
response, and 46 with 32 at the smallest corner.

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

Layout (`make pnr`, outside CI) of the whole top at the smallest corner
(`NUM_SLOTS` 16, `NUM_READS` 32, `CACHE_KB` 0, `TILE_DIM` 8) at 480 MHz:

| Measure | Value |
| --- | --- |
| Setup slack at WC | +45.5 ps (flop to flop +191.4 ps) |
| Hold slack at BC | +10.3 ps (final report run again with the fast corner's min delays, see Known issues) |
| Routing DRC, antenna violations | 0, 0 |
| Cells, macros | 449,778 after synthesis (99,606 registers), 164 macros |
| Standard-cell area, core, utilization | 76,993 um2, 413,074 um2, 37.3% |
| Layout time, peak memory | 31 min, 6.4 GB on a shared machine |

`make pnr-sim` ran the reset test and four testbench cases on the routed
netlist from unknown values, and all five passed.
`make pnr-eq` proved the routed netlist equal to the RTL, with its 164
macros compared at their pins (15 minutes, 12.5 GB). Units routed alone
at default parameters: `vd_regs` (+39.8 ps setup at WC, +17.8 ps hold at
BC), `vd_seq` (+232.2 ps, +19.1 ps, 3 macros) and `vd_tile_array`
(-119.4 ps at its ports, +299.1 ps flop to flop, +12.5 ps hold), each with
no routing DRC or antenna violation and proved equal to its RTL by
`make pnr-eq`. The whole top at default parameters (528 macros, 1,088,546 cells placed on
a core of 1.04 mm2) routed with no DRC or antenna violation and met hold at
BC (+5.3 ps), but missed setup at WC by 181.0 ps (flop to flop +89.9 ps),
on the 256-bit port's read data into its register slice and on the
accumulator macros' read enables; its layout took 50 minutes and 11.5 GB.
The architecture note's Layout section has the
details.

## Known issues

Failing tests are listed in `dv/tests/known_issues.txt`, with the cover
points that no top-level run reaches. The rest:

- Layout of the whole top at default parameters misses setup at WC by
  181.0 ps after one complete run (`make pnr`). The worst paths run from the
  256-bit port's read data inputs, which have 0.2 of the period on a core of
  1.04 mm2, to their register slice, and from the accumulator's read enable
  to its 256 register file macros (-157.7 ps). Its clock tree reached the
  flops after 694 to 844 ps at WC and 425 to 521 ps at BC, not the 500 and
  300 ps that the constraints then assumed at the ports, so its port figures
  are off by that much. The constraints now take their insertion figures
  from this run, and the pins are placed by interface; the layout has not
  been run again. It was built with the constraints before the fast
  corner's 200 ps shift and with the run's GDS merge redone after the disk
  filled. The smallest corner meets every target.
- The smallest corner's layout was also built before that shift, and its
  outputs then missed hold at BC by 82.6 ps. Its hold figure comes from the
  final report run again on the routed design with the shifted min delays.
- Timing after two attempts: the synthesis estimate of the whole design
  meets 480 MHz by 7.0 ps against the 100 ps we aim at, and the netlist
  before buffering misses by 127.2 ps, on the pool's output count into the
  requantizer's reciprocal table (`make synth`). That path now starts from
  an address register in the pool, and a later run with that change (before
  the fetcher's and cache's latest timing changes) left it 218 ps to spare
  before buffering, with the whole netlist at -31.9 ps in the fetcher's bag
  check and the layout estimate at +21.8 ps. The re-pipelining of the
  hash unit's set scaling and the pool's forwarding add cleared those two
  paths (+324 ps and +287 ps), and each later run found the worst path in
  another unit.
- The 8x8 tile cannot meet the stall target at pooling 20: its Gram matrix
  alone takes ten passes of 128 cycles per sample, more than the embedding
  path's roughly 1,090 cycles. The target is met on the default 16x16 tile.
- At `NUM_SLOTS` 16 with pooling 20 the row port stays below both targets
  (83.3% and 71.7%): sixteen bags of 20 rows in flight cannot cover the
  latency. The two runs are listed as known failing tests.
- A lookup of a valid row misses while the first beat of a fill of the same
  set is in the fill's compare stage, whichever way the fill takes (the
  architecture note's Hazards section). How many hits this costs has not
  been measured. The cache cut cases hold their reads until every lookup is
  done, so that their exact hit counts do not depend on it.
- The oldest-bag bound's terms for the cache's input (a keep decision of
  70 cycles and 6 tag writes) are derived from the source in the
  specification's Bounds section, not proved. Its hit and walker terms were
  not re-derived.
- The miss tracker's proofs are bounded: depth 16 at four entries, and
  depth 21 at two entries without aborts or error beats, which reaches the
  first watchdog expiries (cycle 20) but not a timeout walk (cycle 23). Two
  unbounded attempts failed (abc pdr proved 8 of its 20 assertions). The
  sequencer's proof is unbounded.
- Mutants: rows 27 and 33 are waived with their reasons. Row 52 survives
  its tests and has neither a test that observes it nor a proof (an
  assertion in the fetcher's checker watches the condition it rests on).
  Rows 81 and 85 are proved equivalent, each with a part of its argument
  read from the source rather than proved, and row 36 is proved equivalent.
  Of the 89 rows (numbered to 94), 73 are killed by the top-level CI list
  alone (`make mutants-top`) and the 10 equivalent rows by none. Rows 53
  and 55 survive the whole top-level list, and rows 27 and 33 (waived), 40
  (proved) and 52 were not run against all of it. Each of the six has a
  reason why no top-level case kills it; see `dv/mutants/README.rst`.
- Coverage: the cover points that no top-level run reaches are listed by
  name in `dv/tests/known_issues.txt`. The writer's queue of two status
  records waiting for B cannot fill, because a record is sent only after the
  previous one's B.
- With the 256-bit port's ARREADY held low for runs of up to 200 cycles, a
  record's `cycles` field counts from before the descriptor read's AR
  handshake, about 100 cycles early, where the specification counts from the
  read's acceptance (`top_stall_desc_ar`, a known failure).
- A counter passing 2^32 is not reached in simulation, so counter wrap is
  not tested. Counters are checked exactly above 2^16.
- The top-level scoreboard checks bags served by randomly failing reads
  against a set of allowed outcomes, which is looser than an exact check;
  poisoned addresses give exact checks. Cache fill and eviction counts are
  exact only in cases with one resident table set and all-way masks, and
  bounded otherwise.
- `ERR_INTER_SAT` counts a status word when it is handed to the writer, so
  after an abort it may include words the writer then drops.
- A mean bag of one or two output words waits 3 to 4 cycles for its
  multiplier, which costs write-port cycles on such bags. With bags much
  shorter than 20 IDs and latency near 544 cycles, the fetcher's queues limit
  how far it runs ahead.
