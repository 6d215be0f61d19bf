# Valdivia-EMB

Valdivia-EMB is an INT8 embedding-bag and feature-interaction engine for
recommendation inference. A host driver posts jobs in a ring in memory. For
each job the engine reads the table set, the bag offsets, 64-bit categorical
IDs (as an array or as a stream of delta varints) and optional per-ID
weights, gathers rows from one or two 512-bit AXI4 read ports
with up to 256 reads in flight and a 256 KB hot-row cache, pools them in
INT32 lanes, requantizes to INT8 and writes one embedding and one status word
per bag and a status record per job. Tables hold INT8 or INT4 rows, either
plain or with an FP16 scale and bias per row. Interaction jobs also get the Gram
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
                 (varint     |                        ^   ^   |               | row requests
                  decoder)   |                        |   |   |               |
   m_axi AR/R <-- vd_axi_mux-+                        |   |   |               v
        ^                                             |   |   |   hits     vd_cache
        |                                             |   |   |  +-------- (4-way) -- misses --+
        |                                             |   |   |  |            ^ fill           v
        |                                             |   |   |  |            +----------- vd_mshr <--> vd_axi_rd <--+--> m_axi_row0
        |                                             |   |   |  |                             |    (AR queues,  |
        |                                             |   |   |  |                             |  port arbiter)  +--> m_axi_row1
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
- A registered reset with one copy for each unit and each large region of
  the die, every copy two flops from the pin. The ports' ready and valid
  flops go low with the pin and stay low until the core has left reset.
- Every output port driven from a flop. Every channel of the row port and
  the 256-bit port passes a full-rate register slice with a skid register at
  the pins, and the register slave's handshakes and read address are
  registered.
- Two jobs in flight with double-banked table copies, so the row port does
  not idle between jobs.
- Two row ports (`ROW_PORTS` 2, or 1 for a one-memory system). A table
  places its rows on port 0, on port 1 or striped by the row's low bit, and
  a job's port-1 offset in 4 KB units is added to every port-1 address. Each
  port has its own AR queue, 4 KB split, register slices and reset hold,
  reads leave in allocation order, and a round-robin arbiter merges the two
  ports' beats into one beat path, so the engine still takes one row beat a
  cycle. An abort withdraws the reads still queued, the watchdog pauses only
  while the engine itself holds both ports, and keep-cache compares the
  placement and the offset. A one-port build has no port-1 logic and treats
  port-1 and striped tables as bad tables.
- Offset validation (monotone, length up to 1,024, inside the ID array,
  table, row size) that marks bad bags without stalling good ones; ID and
  weight reads by address range.
- Packed ID streams: a job can give each bag's IDs as zigzag delta varints
  (LEB128, 1 to 10 bytes an ID) in a byte range of its own, with offset
  pairs that bound both the IDs and the bytes. Validation adds a byte-length
  rule, and a decoder in the fetcher forms one varint a cycle whatever its
  length. A malformed varint, a cut-off range or leftover bytes flag the bag
  BAD_IDS from the first such event in byte order, so the status word
  depends on the bytes alone. Runs of adjacent ranges read each beat once.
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
- Four row formats per table: INT8, INT4 (each beat pooled in two passes),
  and INT8 or INT4 row-wise with an FP16 scale and bias at the front of the
  row. The pool converts the scale and bias of each row to fixed point with
  a per-table fraction, so every term is an integer and the sum does not
  depend on the order in which rows return. A per-feature element count
  zeroes the padding past the row's data, a NaN or infinite scale or bias
  flags only the bags that used the row (ROW_QPARAM), and clamped terms are
  counted.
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

and CI then runs `make mutants`, `make formal` and `make test-verilator coverage`
(the Verilator builds start beside the test command, and the proofs run
beside the mutants).
`.ci/run` runs every step even after one fails, and fails at the end if any did.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the design with and without its checkers, and slang on the top-level testbench, at the default and smallest parameters and in the one-port build; the C header's layout checks and the specification's register map against the header and the RTL defines; a check that every output of the top comes from a flop or a constant; the generated ROM, the interaction vectors, the row format vectors and the varint vectors against their generators |
| `make test` | every unit test and the top-level tests in the simulator (with the one-port build's own list, `dv/tests/top_one_port.list`), with assertions on, many from a random initial state; the bandwidth, skewed-traffic, cache and tile targets are measured here |
| `make elab` | the synthesis elaboration check of the whole design at the default and smallest parameters and in the one-port build (no latch, loop, undriven or multiply driven net) |
| `make test-verilator` | top-level cases of the testbench built once in Verilator with coverage, at the default parameters |
| `make coverage` | line, branch, cover property and covergroup coverage under Verilator at the default and smallest parameters, reusing the same builds |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv` against their catching tests |
| `make formal` | the SymbiYosys proofs of the sequencer, the miss tracker (with a short watchdog in a job of its own), the tile's feature banks, the packed ID decoder's item count and pointer bound and the row port arbiter's exactly-once, in-order delivery, and the cover jobs that show the miss tracker's expiries and stale returns within the proofs' depths |
| `make test-long` | longer seeds, extreme knobs and the parameter-corner bandwidth runs (not in CI) |
| `make mutants-find`, `make mutants-top` | the search for a new row's catching test, and whether the top-level list alone kills each row (not in CI) |
| `make model` | the Murphi protocol models (needs the `rumur` package; not in CI) |
| `make synth` | synthesis of the whole design at the slow corner with a timing summary and the cells, registers and area of each unit; `TOP_F=rtl/vd_top_macros.f` builds it with the RAM macros (not in CI) |
| `make pnr`, `make pnr-eq`, `make pnr-sim` | layout of one block with the stock OpenROAD flow on ASAP7, the equivalence check of its routed netlist, and a gate-level reset test and four testbench cases (`dv/gate/netlist.list`) on the top netlist from unknown values (not in CI) |

We ran `.ci/run` on release 1.3 on a clean clone with an empty `HOME`. It
passed every step in 17.4 minutes on the eight-core machine while an
equivalence check of a layout ran beside it: lint at three parameter points, 506 tests,
elaboration, 127 of 127 enabled deliberate test bugs killed, nine formal
jobs and coverage at three corners. A later run of the same RTL and tests,
on a clean clone on an otherwise idle eight-core machine, passed every step
in 34.9 minutes, over the 25 minutes that CI is held to; there `make test`
alone took 20.6 minutes and 154 minutes of CPU (known issues). We did not
time `.ci/run` on two cores (release 1.0's run took 73.0 minutes there).

## Measured results

Every figure below comes from a run by the make target named with it. The
figures of the two row ports come from runs of the current RTL (release
1.3). The other `make test` figures come from the test logs of a `make test`
of release 1.2, and the figures marked `make test-long` are those of release
1.0 or 1.1, as each says. `make test` and `make test-long` passed every
case on release 1.3 but the listed misses, and where we compared its own
figures with the older ones they are within a point (`top_bw_p20_l192`
gave 95.15% against 94.8%, the `NUM_SLOTS` 16 runs 82.0% and 71.9% against
82.7% and 71.8%).

Two row ports (`make test`, `top_stripe_bw_*` and `top_port1_bw_*`, and
`make test-long`, `top_long_stripe_bw_*` and `top_long_port1_bw_*`): the
bandwidth workload above (26 tables, 128-byte rows, uniform random IDs over
1M rows, cache off) with every table striped or every table on port 1.
Busy counts the read-data beats of both ports together over the window.
Under the half-rate cap each port's memory gives at most one R beat every
two cycles, so one port alone can carry half the engine's rate. Port 1's
share of the beats is in brackets.

| Workload | Target | Pooling 20, 192 +/- 64 | Pooling 20, 480 +/- 64 | Pooling 32, 192 +/- 64 | Pooling 32, 480 +/- 64 |
| --- | --- | --- | --- | --- | --- |
| striped, both ports capped | 88% / 80% | 94.1% (49.1%) | 94.5% (50.1%) | 95.7% (49.9%) | 95.5% (50.1%) |
| every table on port 0, capped (reported) | | 49.9% | 50.0% | 50.0% | 50.0% |
| striped, no cap | 88% / 80% | 95.1% (49.8%) | 95.2% (50.5%) | 96.8% (50.3%) | 96.9% (49.5%) |
| every table on port 1, no cap | 88% / 80% | 95.2% | 95.1% | 97.0% | 96.9% |

The columns at pooling 20 and 192 cycles, and the capped column at pooling
32 and 480 cycles, come from `make test` in the CI run of release 1.3, the
others from `make test-long` on the same RTL. Without the cap, striped and
port-1 tables keep release 1.2's figures (95.2% and 97.0%, within 0.3 of a
point), at the accumulator port's bound.

With port 1 stalled for 4,000 cycles while port-0 tables flow
(`top_ports_stall_ar`, `top_ports_stall_r`), port 0 kept 0.36 beats a
cycle with port 1's ARREADY low, until in-order issue reached a port-1
read, and 0.60 with its RVALID withheld. The error workload with striped,
port-0 and port-1 tables and 1% of the reads on each port answered with an
error (`top_ports_error_workload`) and the one-port build's
(`top_one_port_error_workload`) kept every good bag bit-exact and every bad
bag's cause right, and the aborts after them, and every abort case of the two
ports, reached idle 42 to 56 cycles after the last response, with at most two
ARs leaving a port after the abort (limit three).

Row port read-data beats busy (RVALID and RREADY), measured by the testbench
on the bus over jobs 2 to 5 of five back-to-back jobs of 208 bags (26 tables,
128-byte rows, uniform random IDs over 1M rows, default parameters):

| Workload | Target | Cache off (`make test`) | Cache on, 256 KB, masks 0xF |
| --- | --- | --- | --- |
| pooling 20, latency 192 +/- 64 | 88% | 94.8% | 95.1% (`make test`) |
| pooling 32, latency 192 +/- 64 | 88% | 96.9% | 97.0% (`make test-long`) |
| pooling 20, latency 480 +/- 64 | 80% | 95.2% | 95.2% (`make test-long`) |
| pooling 32, latency 480 +/- 64 | 80% | 96.9% | 96.9% (`make test-long`) |

Every case but one is at the accumulator port's bound of L/(L+1) of the beats
(95.2% and 97.0%) within 0.1%. The cache-off figure at pooling 20 and 192
cycles is 94.8% (`top_bw_p20_l192`), where release 1.1 reached 95.2%, and the
same run with the cache on gives 95.1% against 95.3%; both moved with the
pool's two added stages (known issues). Bags of one row reach 40.3% against that port's
bound of one half (`top_bw_p1_l192`), where release 1.0 reached 41.1%: the
pool's five dequantization stages keep each of the 64 slots five cycles
longer (known issues).

The same workload with row-wise tables (`top_bw_rw8_*` and `top_bw_rw4_*`,
`make test`, cache off): for INT8 row-wise rows of 128 bytes the share of
row port beats busy, and for INT4 row-wise rows of 64 bytes the share of
cycles in which the pool takes a pass, since an INT4 beat takes two passes
and the row port is then at most half busy (47.5% to 48.5% here):

| Workload | Target | INT8 row-wise, row port | INT4 row-wise, pool passes |
| --- | --- | --- | --- |
| pooling 20, latency 192 +/- 64 | 88% | 95.2% | 94.4% |
| pooling 32, latency 192 +/- 64 | 88% | 97.0% | 97.0% |
| pooling 20, latency 480 +/- 64 | 80% | 95.2% | 95.3% |
| pooling 32, latency 480 +/- 64 | 80% | 96.9% | 97.0% |

Packed ID streams (`make test`): the same workload with packed IDs
(`top_bw_packed_*`, cache off). Uniform random IDs over 1M rows give
deltas that code in three bytes, against eight bytes an ID in the raw
array:

| Workload | Target | Row port busy | ID stream bytes read per ID |
| --- | --- | --- | --- |
| pooling 20, latency 192 +/- 64 | 88% | 95.2% | 2.99 |
| pooling 32, latency 192 +/- 64 | 88% | 97.0% | 2.99 |
| pooling 20, latency 480 +/- 64 | 80% | 95.2% | 2.99 |
| pooling 32, latency 480 +/- 64 | 80% | 96.9% | 2.99 |

With 64-byte rows at pooling 20 and 192 +/- 64 cycles, five raw jobs and
then five packed jobs in one run (`top_packed_rate_v3`,
`top_packed_rate_v10`), packed jobs whose IDs all code in 3-byte varints keep
the row port busy 94.90% against 94.93% with raw IDs, and in 10-byte varints
94.88% against 94.92%, within the one percentage point aimed at. Their ID
streams read 3.01 and 10.01 bytes an ID, against 8.01 for the raw array. The
fetcher's unit test (`fetch_packed_perf`, `make test`) issues 0.950 to 0.957
items a cycle for each varint length from 1 to 10 bytes in bags of about 20
IDs, where each bag's header takes one more cycle (0.952 at 20 IDs), and
0.998 in bags of 1,024 ten-byte varints.

The parameter corners below come from
the `top_long_bw_s*` runs of `make test-long`. A read holds its ID for at
least its latency and its two beats, so by Little's law `NUM_READS` IDs carry
at most `NUM_READS * 2 / (L + 2)` beats a cycle at mean latency L (the bound
column).

| `NUM_SLOTS` | `NUM_READS` | Latency | Bound | Pooling 20 | Pooling 32 |
| --- | --- | --- | --- | --- | --- |
| 16 | 32 | 192 +/- 64 | 33% | 24.0% | 24.6% |
| 16 | 32 | 480 +/- 64 | 13% | 9.8% | 11.6% |
| 32 | 64 | 192 +/- 64 | 66% | 55.6% | 55.6% |
| 32 | 64 | 480 +/- 64 | 27% | 23.0% | 22.9% |
| 32 | 128 | 192 +/- 64 | 100% | 95.2% | 97.0% |
| 32 | 128 | 480 +/- 64 | 53% | 49.0% | 49.0% |
| 64 | 128 | 192 +/- 64 | 100% | 95.2% | 97.0% |
| 64 | 128 | 480 +/- 64 | 53% | 49.0% | 49.1% |
| 16 | 256 | 192 +/- 64 | 100% | 82.7% | 91.2% |
| 16 | 256 | 480 +/- 64 | 100% | 71.8% | 96.9% |

Sixteen bags of 20 rows in flight cannot cover the latency, so the two
pooling-20 runs at `NUM_SLOTS` 16 and 256 reads miss the targets (known
issues).

For skewed traffic we ran five uniform jobs and then five Zipf jobs (alpha 1.05 over
1M rows) of the same shape in one run (26 tables, latency 192 +/- 64), and measured each
group over its jobs 2 to 5, by `make test` at pooling 20
(`top_zipf_rate_p20*`) and `make test-long` at pooling 32
(`top_long_zipf_rate_p32*`). The pool counts a cycle busy when it takes a hit
or returned beat. Its only idle cause of any size is the accumulator's read
port, which readout shares (the architecture note's section Skewed traffic
has the cycle breakdown).

| Pooling | Cache | Uniform cycles a job | Zipf cycles a job | Zipf pool busy | Zipf row port busy |
| --- | --- | --- | --- | --- | --- |
| 20 | off | 8,811 | 8,852 | 94.8% | 85.9% |
| 20 | 64 KB | 8,815 | 8,873 | 95.0% | 80.3% |
| 20 | 256 KB | 8,794 | 8,876 | 95.1% | 71.4% |
| 32 | off | 13,800 | 13,813 | 96.9% | 85.1% |
| 32 | 64 KB | 13,787 | 13,843 | 97.0% | 81.7% |
| 32 | 256 KB | 13,801 | 13,867 | 96.9% | 72.6% |

The targets are a pool busy in at least 88% of cycles and Zipf jobs within
3% of the uniform ones. The pooling 32 rows are release 1.0's
`make test-long` figures.

One hot row in every bag of a 256-bag job (pooling 20, the row twice in every
fourth bag): 10,687 cycles at 256 KB, the pool 95.8% busy and the row port
89.7% (`top_corner_hot_row`, `make test`; release 1.0 took 10,719 cycles),
and 10,777
cycles with the cache off, the pool 95.0% busy and the row port 89.5%
(`top_long_corner_hot_row_kb0`, `make test-long`, release 1.0).

At 256 KB the Zipf workload hits 21.0% of lookups at pooling 20 and 20.2% at
pooling 32 (`top_cache_zipf_*`, `make test`). A lookup that misses on a
valid row because the first beat of a fill of its set is in the fill's
compare stage is rare (5 of about 41,600 lookups in `top_zipf_rate_p20`), so
the fill is not forwarded into the compare.

Interaction tile, Zipf workload as above, share of cycles in which the tile
stalls the embedding path:

| Tile, projection | Pooling 20 (`make test`) | Pooling 32 | Target |
| --- | --- | --- | --- |
| 16x16, Gram alone | 0.00% | 0.00% (`make test`) | under 2% |
| 16x16, P = 16 | 0.00% | 0.00% (`make test`) | under 2% |
| 8x8, Gram alone (reported) | 51.5% | 0.00% (`make test-long`, release 1.0) | |
| 8x8, P = 16 (reported) | 77.6% | 65.1% (`make test-long`, release 1.0) | |

The tile took 2,563 cycles a sample with P = 16 (budget 2,660) and 9,221 on
the 8x8 tile (budget 9,316), by `make test` (`top_inter_budget_*`). The 8x8
tile misses the stall target at pooling 20 (known issue).

With 1% malformed bags and 1% of row reads answered with an error
(`top_error_workload`, `top_error_workload_2`, `make test`), every good bag
was bit-exact and every bad bag carried its cause (115,044 and 108,480
checks, none failed), and the aborts that end both runs reached idle in 40
and 49 cycles (39 and 40 in release 1.0). The same workload on mixed row
formats with 1% of row-wise rows holding a NaN or infinite scale or bias
(`top_format_error_workload`) passed 136,017 checks and reached idle in 55
cycles, and with packed IDs, 1% of the bags malformed in their offsets or
varints (`top_packed_error_workload`), 98,940 checks and 50 cycles. Abort to
idle took 21 to 252 cycles in the 44 abort runs of `make test`, against the
2,000-cycle bound (25 to 193 in release 1.1; the longest is
`top_min_abort_write`, whose write port is held). With every read outstanding
(`top_corner_abort_full_oldest`), idle came 45 cycles after the last row
response, and 55 at the smallest corner (45 and 46 in release 1.0).

Coverage under Verilator (`make test-verilator coverage`, the test-verilator
runs and the coverage lists, one build at each corner, in the CI run of
release 1.3 above): 98.6% of lines and 99.0% of branches at the default
parameters, 98.0% and 98.1% at the smallest corner and 98.4% and 98.8% in
the one-port build, against 90% at every corner. Of the user cover points
(cover properties of the bound checkers and covergroup bins), 631 of 643
were hit at the default parameters, 605 of 630 at the smallest corner and
620 of 635 in the one-port build. Every point
missed is listed by name in `dv/tests/known_issues.txt` with its reason. The
two-port points (each `place` value, a nonzero and a near-top `row1_offset`,
both ports starting a burst in one cycle, each port held by the arbiter,
port 0's AR queue full and a full queue holding back a read for the other
port, withdrawal at an abort, a split on port 1) are hit at the default
parameters. Port 1's AR queue full and a withdrawal from both queues at one
abort are not, because the cases that reach them fail under Verilator
(known issues). In the same CI run `make mutants` killed
all 127 enabled rows of the deliberate test bugs with their catching tests,
18 rows are proved equivalent and 2 waived, and the nine jobs of
`make formal` passed, among them the row port arbiter's exactly-once,
in-order delivery, proved by k-induction of depth 12 at four entries (the
miss tracker's proofs are bounded, see the known issues).

Synthesis of the whole design at the ASAP7 slow corner, 480 MHz (see
`tools/README.rst`; per-unit figures are in its summary), with the RAMs as
black boxes (`make synth`) and with the RAM macros
(`make synth TOP_F=rtl/vd_top_macros.f`), each run twice on release 1.3's
RTL with the same netlist and figures both times:

| Measure | RAMs as black boxes | With the RAM macros |
| --- | --- | --- |
| Cells | 899,147 (194,698 registers) | 954,214 (208,996 registers), 532 macros |
| Area | 132,345 um2 of cells | 394,194 um2 of cells and macros |
| Worst setup slack, layout estimate (aim +100 ps) | +34.3 ps (the sequencer's launch pointer into its header RAM's read enable) | +28.6 ps (the miss tracker's request buffer pointer into its key match) |
| Worst setup slack, netlist before buffering (aim 0 ps) | -3.2 ps (the miss tracker's expiry walk into its timeout queue, from a walk pointer bit of fan-out 145) | -203.6 ps (the fetcher's emitter, `u_fetch.u_emit.next_sample_end_reg` to `sample_base_reg`, 15 adders in one cycle) |
| Latches, combinational loops | none | none |

Release 1.2 gave +8.7 ps and -161.4 ps with the RAMs as black boxes, and
+7.2 ps and -213.4 ps with the macros. Its two worst paths are mended: the
command processor's status record now takes each bank's own cycle count, with
no subtract (its worst endpoint is now +268 ps in a unit run), and the packed
ID decoder's pointer has kept copies for each half of the continuation bits
and for the error checks, so no pointer bit drives the whole loop. Neither the
port arbiter nor the address stage is among the worst ten of any list in
these runs. Synthesis builds a long add between two registers as one ripple
chain, so the port-1 offset add and a split row's next page are each done in
sections over two stages. The netlist before buffering leaves every high
fan-out net unbuffered, which layout buffers. The misses against both aims
are listed as known issues.

Layout (`make pnr`, outside CI) of the whole top at 480 MHz, at the smallest
corner (`NUM_SLOTS` 16, `NUM_READS` 32, `CACHE_KB` 0, `TILE_DIM` 8, two row
ports) and at default parameters, one run each from release 1.3's RTL with
the shipped `syn/config.mk` and `syn/vd_top.sdc`, on the eight-core machine
with `PNR_CORES=8`. The setup and hold figures are the verdicts of the
layout report (`make pnr-report`), which fails on a negative slack at
either corner:

| Measure | Smallest corner | Default parameters |
| --- | --- | --- |
| Setup slack at WC, at BC | +214.45 ps, +297.15 ps | +107.35 ps, +210.04 ps |
| Hold slack at WC, at BC | +39.50 ps, -7.81 ps (missed) | +48.35 ps, +10.18 ps |
| Setup slack at WC, flop to flop | +240.09 ps | +227.15 ps |
| Routing DRC, antenna violations | 0, 0 | 0, 0 |
| Cells after synthesis, macros | 661,338 (142,599 registers), 164 | 954,214 (208,996 registers), 532 |
| Standard-cell area, core, utilization | 115,922 um2, 501,294 um2, 38.5% | 173,675 um2, 1,139,320 um2, 37.9% |
| Clock insertion at WC, at BC | 499 to 610 ps, 304 to 390 ps | 740 to 848 ps, 455 to 544 ps |
| Synthesis, layout, peak memory | 67 s, 8.5 min, 9.1 GB | 95 s, 18.7 min, 14.0 GB |
| `make pnr-eq` | equivalent, 164 macros at their pins (3.4 min, 14.9 GB) | equivalent, 532 macros at their pins (5.4 min, 20.4 GB) |
| `make pnr-sim`, from unknown values | 5 of 5 passed (81 s) | 5 of 5 passed (190 s) |

The default-size layout meets setup and hold at both corners with no
routing DRC. Its worst setup endpoints are data flops of port 1's R slice,
and its worst hold endpoint a write address pin of a register file macro in
the cache's fill unit. The smallest-corner layout meets setup at both corners and
hold at the slow one, but misses hold at the fast corner by 7.81 ps and
1.26 ps on two write data pins of the tile's weight buffer macros (known
issues). Both layouts use the RAM macros' 40 ps of extra hold repair margin
(architecture note, Layout). A smallest-corner run with 70 ps missed by
10.55 ps on the same pin. The first equivalence check of the default-size
layout, started beside the netlist runs, was short of memory and ended
undecided after 41 minutes, which the target reports as a failure. Run
alone it proved the netlist equal.

## Release 1.3

Release 1.3 adds striping across two memory ports to release 1.2. The row
port becomes `m_axi_row0_*` and a second, identical port `m_axi_row1_*`
joins it (parameter `ROW_PORTS`, read in `CONFIG2`). Table descriptor byte
31 bits 6:5 (`place`) put a table on port 0, on port 1 or striped over both
by the row's low bit, and job descriptor word 0x7C (`row1_offset`) gives
each job its port-1 offset in 4 KB units. `CNT_ROW1_AR`, `CNT_ROW1_BEATS`
and `CNT_ROW1_HOLD` count port 1. The release also mends release 1.2's two
worst synthesis paths, in the command processor's status record and the
packed ID decoder's pointer loop. `VERSION` reads 0x00010300, which
`top_regs` reads through the register slave. A 1.x descriptor places every
table on port 0 and runs as before. Its figures are those of Measured
results:

- The two-port targets are met: striped tables under the half-rate cap on
  each port keep read-data beats busy 94.1% to 95.7% of cycles against 88%
  and 80%, with each port carrying 49% to 51% of the beats, and without the
  cap striped and port-1 tables keep release 1.2's figures (95.1% to 97.0%).
  The error workload on both ports is bit-exact with every cause right.
- Every earlier target is still met. `make test-long` passed on the
  release's RTL: 103 cases, and the two listed `NUM_SLOTS` 16 misses.
- Synthesis gives +34.3 ps in the layout estimate (+8.7 ps in release 1.2)
  and -3.2 ps before buffering (-161.4 ps), against aims of +100 ps and
  0 ps, which stay listed.
- The default-size layout meets 480 MHz setup and hold at both corners
  with 0 routing DRC. The smallest-corner layout meets setup at both
  corners and hold at the slow one with 0 routing DRC, but misses hold at
  the fast corner by 7.81 ps on the tile's weight buffer macros (known
  issues). Both are proved equal to the RTL and pass the netlist runs
  (`make pnr`, `make pnr-eq`, `make pnr-sim`).
- `.ci/run` passed on a clean clone in 17.4 minutes: lint,
  506 tests, elaboration, the 127 enabled deliberate test bugs killed, nine
  formal jobs and coverage at three corners.

No known issue corrupts data or hangs the engine.

## Release 1.2

Release 1.2 adds packed ID streams to release 1.1: a job with `control` bit
5 set gives each bag's IDs as zigzag delta varints in a byte range of its
own, with offset pairs, a byte-length rule and the cause BAD_IDS (status
word bit 8, counted by `ERR_BAD_IDS`). It also splits the pool's
dequantization multiplies over two more stages, which took the pool off the
top of the synthesis timing list. `VERSION` reads 0x00010200, which
`top_regs` reads through the register slave. Raw-ID jobs run as before. Its
figures are those of Measured results:

- The packed bandwidth targets are met: packed IDs keep the row port busy
  95.2% to 97.0% of cycles against 88% and 80%, and with 64-byte rows packed
  jobs of 3-byte and of 10-byte varints stay within 0.04 of a percentage
  point of raw IDs. The ID stream reads 2.99 bytes an ID for uniform IDs
  over 1M rows, against 8 raw.
- Every earlier target is still met. A few release 1.1 figures that are no
  target moved down with the pool's two added stages (known issues).
- Both layouts, at the smallest corner and at default parameters, meet
  480 MHz at both corners with 0 routing DRC, are proved equal to the RTL
  and pass the netlist runs (`make pnr`, `make pnr-eq`, `make pnr-sim`). The
  default-size layout was ended by the out-of-memory killer once and resumed
  from its placed database, so `make pnr-report` reads that exit and fails.
- `.ci/run` passed on a clean clone in 12.7 minutes on eight idle cores:
  lint, 449 tests, elaboration, the 109 enabled deliberate test bugs
  killed, seven formal jobs, and coverage. Of `make test-long` we ran only
  its four new packed cases, which passed, so its other figures are from
  earlier releases.

No known issue corrupts data or hangs the engine.

## Release 1.1

Release 1.1 adds two features to release 1.0: the row formats (INT4 rows,
and INT8 or INT4 rows with an FP16 scale and bias per row), and the
registered reset with its copies per unit and region. `VERSION` reads
0x00010100, which `top_regs` reads through the register slave. A descriptor
and feature map of release 1.0 run exactly as before. Its figures were:

- The row-wise bandwidth targets are met: INT8 row-wise rows keep the row
  port busy 95.1% to 97.0% of cycles and INT4 row-wise rows keep the pool
  taking a pass in 95.0% to 97.0%, against 88% and 80%.
- Every release 1.0 target is still met. A few release 1.0 figures that are
  no target moved with the pool's three dequantization stages (known
  issues).
- Both layouts, at the smallest corner and at default parameters, meet 480 MHz
  at both corners with 0 routing DRC, are proved equal to the RTL and pass
  the netlist runs (`make pnr`, `make pnr-eq`, `make pnr-sim`).
- The CI steps passed on the release's RTL and testbench: lint, 405 tests,
  elaboration, the 93 deliberate test bugs enabled at the time killed (row
  111 was enabled and killed after), six formal jobs, and coverage once one
  new case at the smallest corner was listed as a known issue.

No known issue corrupts data or hangs the engine.

## Release 1.0

Release 1.0 holds every feature of the list above but the row formats, the
registered reset and packed ID streams, with the specification,
the architecture note, the test plan, the C register header and the layout
settings of this repository. `VERSION` reads 0x00010000, which
`top_regs` reads through the register slave. Its figures were:

- Every bandwidth, skewed-traffic and 16x16 tile target is met, at default
  parameters and at the parameter corners that have the slots and reads for
  it.
- The layout at the smallest corner meets 480 MHz with 0 DRC, is proved
  equal to the RTL, and passes the netlist runs.
- The layout at default parameters meets the clock flop to flop, is proved
  equal to the RTL and passes the netlist runs, but misses setup on the
  reset input by 207.3 ps and hold by 0.1 ps.
- CI passes: lint, 374 tests, elaboration, 76 of 76 enabled
  deliberate test bugs killed, six formal jobs, and coverage.

No known issue corrupts data or hangs the engine. Its misses are timing
figures (the reset input of the default-size layout, the synthesis aims),
the stall target of the 8x8 tile, and the bandwidth of the 16-slot corner at
pooling 20.

## Known issues

Every known issue stands in one list, `dv/tests/known_issues.txt`, a line
and a reason each: failing tests, cover points that are unreachable or not
reached with their reasons, missed targets with their best figures, waived
and surviving mutants, bounded proofs with their depths, and weaknesses
found by reasoning. The test runner and the coverage report read it by name.
No known issue corrupts data or hangs the engine in simulation. The main
misses are:

- Synthesis meets the clock by 34.3 ps in the layout estimate (28.6 ps with
  the RAM macros) against the 100 ps we aim at, and misses by 3.2 ps before
  buffering (203.6 ps with the macros, in the fetcher's emitter), in
  `make synth` on release 1.3.
- The smallest-corner layout of release 1.3 misses hold at the fast corner
  by 7.81 ps on a write data pin of the tile's weight buffer macros, whose
  net the global routing estimate makes about 90 ps slower than extraction
  does, so hold repair leaves it alone (`make pnr`; -10.55 ps with a 70 ps
  macro margin). `.ci/run` was not timed on two cores.
- One clean-clone `.ci/run` of release 1.3's RTL and tests took 34.9
  minutes on an idle eight-core machine, against 17.4 minutes in an earlier
  run and a 25-minute budget. The cause is not traced: the simulator's
  build threads are not it (capping them at one cut a 32-case sample by
  10%).
- Under Verilator several two-port cases of the coverage lists fail. Some
  stop on the testbench's own port 1 AR check, and in others the port
  stalls do not build the full queues or the unfinished job that the case
  requires. The simulator runs with the same knobs and seeds
  (`top_min_ports_lost_pair`, `top_min_ports_abort_queues`) pass, and the
  causes are not traced. Two cover points that need those cases (port 1's
  AR queue full, withdrawal from both queues) are not reached under
  Verilator.
- A few release 1.1 figures that are no target moved down with the pool's
  two added stages: pooling 20 at 192 cycles keeps the row port busy 94.8%
  against 95.2% with the cache off, INT4 row-wise rows keep the pool taking
  a pass in 94.4% of cycles against 95.0%, and the longest abort in
  `make test` takes 252 cycles against 193 (bound 2,000). Bags of one row
  reach 40.3% against release 1.0's 41.1%.
- Runs of bags of one ID reach about 0.16 items a cycle in the fetcher's
  unit test at 192 cycles of latency, raw and packed alike, and about 0.5 at
  a short latency, where each bag's header takes a cycle
  (`fetch_packed_perf`, `fetch_packed_perf_short`). The limit lies ahead of
  the decoder, in the stream reads that raw jobs share.
- The 8x8 tile stalls the embedding path in 51.5% of cycles at pooling 20
  (the target is for the default 16x16 tile).
- At `NUM_SLOTS` 16 with 256 reads, pooling 20 keeps the row port busy
  82.0% and 71.9% of cycles against 88% and 80% (`make test-long` on
  release 1.3).
