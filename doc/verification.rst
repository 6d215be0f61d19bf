Valdivia-EMB verification plan
==============================

The top-level testbench drives ``vd_top`` through its three ports alone and
judges every result against a transaction-level reference model written from
the Valdivia-EMB interface specification. It does not look inside the design,
so the same tests can run on the RTL, on a netlist or on a later
microarchitecture. Unit testbenches and bound checkers cover the units, and
they are described with the units.

Environment
-----------

The testbench is class-based SystemVerilog in ``dv/tb``. One clocked process
samples the ports, calls each model once per cycle and drives the answers with
non-blocking assignments, so the models see exactly what the design saw at
the edge. The tests run as class tasks on top of it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - What it does
   * - row memory
     - 512-bit AXI4 read slave. Row data is a hash of the byte address, so it
       needs no storage and the reference model computes the same bytes.
       Latency is uniform between two knobs and is counted from the AR
       handshake to the first beat offered. Bursts of different IDs return
       out of order with interleaved beats. AR and R stalls, SLVERR and
       DECERR per beat at a rate, and poisoned beat addresses that always
       fail. Chosen rows can have their beats spaced by a fixed gap, which
       stretches a fill across an expiry or an abort. It counts AR and R
       handshakes, hold cycles and the busy window.
   * - 256-bit memory
     - AXI4 slave for reads and writes over a sparse byte memory. Unwritten
       memory reads as a canary pattern. Latency, AR, AW and W backpressure,
       read gaps, interleaved read beats, and error responses on R and B at a
       rate or per address range. It records every byte the engine writes.
   * - register driver
     - AXI4-Lite tasks for reads and writes with random gaps between AW, W
       and BREADY. Accesses queued during reset start in the first cycle
       after it.
   * - reset driver
     - ``rst_n`` for every model. The models drop their transfers in the
       same cycle as the design.
   * - job generator
     - Constrained random tables, feature maps, offsets, IDs and weights.
       ``randomize()`` is called once a table and once a job, and the arrays
       are sized and filled in ``post_randomize``. Cache knobs: way masks
       (none, all ways, random, one way, disjoint between tables, or a fixed
       value), the share of jobs with keep cache, Zipf rows, and jobs that
       take an earlier job's table set.
   * - reference model
     - Hash, direct indexing, policies, pooling, srdhm, the rounding shift,
       the reciprocal table, saturation, status words, records, counters
       and interrupts, the cache set hash and the keep rule. For interaction
       jobs also X, the Gram triangle, its INT8 requantization, the projection
       and the per-sample output.
   * - scoreboard
     - Checks every output byte, status word, record, counter, register and
       the ``irq`` pin, and watches the bus rules as they happen.

Every test has a cycle watchdog that stops it with ``$fatal``. A test prints
``TEST PASSED`` exactly once, and only when every check passed and at least
one check ran. The tests start the design from a random two-state value with
assertions on.

Reference model and outcome sets
--------------------------------

The specification leaves merging and the watchdog's exact expiry free, so one
bag can have more than one correct status. We do not guess the design's
choice. The memory models log what they answered, and the model turns the log
into a set of allowed outcomes for each bag.

- Each row address collects the outcomes of all its reads: good, error, or
  timeout. A read counts as timed out for sure when its first beat came more
  than ``WDOG_CYCLES * 9/8 + NUM_READS`` counted cycles after its AR, and as
  possibly timed out when its last beat came later than ``WDOG_CYCLES``
  counted cycles. Hold cycles are not counted, as in the design.
- Each 32-byte block of the offset, ID and weight arrays collects whether it
  was answered OKAY, with an error, or both.
- A bag gets a set of causes it must show and a set it may show. A good
  status is allowed only when every row and block it needs could have been
  good, and then the embedding and ``sat`` must be bit-exact. A bad status
  must come with an all-zero embedding and ``sat`` of zero.
- A good bag whose offsets, IDs, weights or rows were never read fails.

With poisoned rows, address error ranges and rows slower than the watchdog,
the sets have one member, so most tests check exact outcomes.

Interaction jobs
~~~~~~~~~~~~~~~~

For an interaction job the model builds X per sample from the dense vector
and the embeddings it expects for the sample's bags. A bag whose status word
shows a cause enters as zeros, and a feature with Rf below R0 is zero padded.
The model then forms the packed triangle (with or without the diagonal), the
INT8 values through the same requantization function as the bags, and the
projection X*W, and lays them out with the status word at ``inter_addr +
s*Si``. Every byte of that area must be written and equal the model's.

Dense and weight read errors are judged from the 256-bit memory's log, as
for the streams. A sample whose dense vector saw an error response must show
FETCH and a zeroed triangle and projection. A job whose weights saw one must
show PROJ_ERR in every sample, zeroed projections and result bit 8 in its
record, and bit 8 is never allowed without such an error. A dense vector or
weight block that was never read fails the job.

The arithmetic is checked against an independent NumPy implementation.
``dv/numpy/gen_vectors.py`` writes srdhm, rounding-shift, reciprocal, hash and
pooling vectors with their expected accumulators, outputs and saturation
counts into ``dv/tests/cases/numpy_vectors.txt`` (generated with a fixed
seed and committed). The ``model_vectors`` test runs the testbench's own
functions on them.

The interaction model is checked against onnxruntime.
``dv/onnx/gen_inter_vectors.py`` builds a graph of two ``MatMulInteger``
nodes (X as INT8 against X^T and against W), runs it on 60 cases and writes
the full output image of each sample, with the INT8 triangle requantized by
the NumPy functions above, into ``dv/tests/cases/onnx_inter_vectors.txt``.
The cases cover F + 1 of 2 and 32, every R0, mixed row sizes, P of 1, 3, 16,
17, 100 and 256, both output widths, the diagonal, the rails of INT8 and
dense and weight errors. ``inter_vectors`` runs the testbench's model on them,
and ``make lint`` regenerates the file with ``--check`` and fails if it
differs.

Hot-row cache
-------------

A hit returns the row's bytes, so the expected outputs do not depend on the
cache and the model holds no cache data. Every cache test checks every output
byte against the model at each cache size. The cache counters are checked
where the specification fixes them.

- Hits plus misses equal the lookups of every validated bag in every test
  without an abort. Only tables with a nonzero mask and IDs that read a row
  count, and an ID whose beat got an error reads none. The scoreboard checks
  this at the end of every top-level case. Where an abort or an ID beat
  answered both ways leaves the number open, it checks a range.
- Row reads plus ``CNT_MERGES`` plus hits lie between the requests of the
  good bags and those of every validated bag.
- Fills never exceed misses, evictions never exceed fills, and fills less
  evictions never exceed the lines of the resident sets. While one resident
  set lasts the whole case, every cached table has mask 0xF, no set is asked
  for more than four rows and every row read returns OKAY, the fills equal
  the distinct rows and there are no evictions. Otherwise which lookups hit,
  and so fills and evictions, depend on timing that the model does not
  follow.
- Flushes follow the keep rule and the aborts exactly, with the model's own
  copy of the resident set. A job without lookups changes nothing, an abort
  or a reset empties the resident set, and an invalid table never takes
  part. A job cut by an abort may or may not have flushed, which leaves a
  range.
- Without a cache every cache counter stays at zero.

The directed tests pick rows by the specification's set hash, so they can fill
chosen sets. Rows are drawn from a Zipf distribution by rejection-inversion,
and the ``cache_zipf`` case checks the share of rank 1 against the exact
harmonic sum before it runs.

Checks
------

.. list-table:: Results
   :header-rows: 1
   :widths: 30 70

   * - Result
     - Check
   * - embeddings
     - every byte of every bag, zeros for bad bags, at ``emb_addr + s*S + Pf``
   * - status words
     - causes within the allowed set, reserved bits zero, ``sat`` exact for
       good bags, validation causes never mixed with later ones
   * - status records
     - tag, result, bags, bad bags, saturation, ring index, reserved word,
       and ``cycles`` between the descriptor fetch and the record write
   * - interaction output
     - every byte of every sample at ``inter_addr + s*Si``: status word,
       triangle, projection and padding
   * - untouched memory
     - every byte the engine wrote lies in an embedding, status word,
       interaction output or record of a job, and bad-descriptor jobs write
       their record alone
   * - registers
     - ``CONSUMER``, ``STATUS``, ``INT_STATUS`` and every counter after the
       run, with the bus counters against the models' own counts
   * - row reads and merges
     - every row AR names a row some bag asked for, with its row size, and
       row reads plus ``CNT_MERGES`` lie between the requests of the good
       bags and those of every validated bag
   * - interrupt
     - ``irq`` equals ``|(INT_STATUS & INT_ENABLE)``

.. list-table:: Invariants checked every cycle
   :header-rows: 1
   :widths: 30 70

   * - Port
     - Invariant
   * - all
     - every ready, valid and ``irq`` low while in reset; no unknown valid
       or ready; AR, AW and W held stable until their handshake
   * - row port
     - ARSIZE 6, INCR, ARLEN at most 7, 64-byte aligned, no burst across
       4 KB, a row crossing 4 KB read as two bursts with one ARID, no ARID
       at or above ``NUM_READS``, no ARID reused while outstanding, at most
       ``NUM_READS`` reads outstanding
   * - 256-bit port
     - size 5, INCR, length at most 31, no burst across 4 KB, stream IDs
       match the arrays they read, write IDs match the outputs they write,
       WLAST on the last beat, RREADY and BREADY high after reset, no
       stream read for a bad descriptor
   * - ordering
     - a record only after every B of its job and after the previous job's
       record, no output write after its job's record, at most six
       256-bit reads issued once an abort has started
   * - register slave
     - OKAY responses, B only after AW and W, R only after AR

Tests
-----

The tests are cases of one testbench (``+CASE=name``). Plusargs on the list
line adjust latency, backpressure and the job mix.

.. list-table::
   :header-rows: 1
   :widths: 22 53 25

   * - Case
     - Stimulus
     - Review finding
   * - ``model_vectors``
     - reference arithmetic against NumPy
     -
   * - ``regs``
     - reset values, RW fields with strobes, RO and unmapped addresses,
       W1C, same-cycle read and write, an abort with no job, counter clear
     -
   * - ``smoke``
     - one small sum-pooling job
     -
   * - ``modes``
     - every pooling mode, indexing mode and policy, mixed row sizes
     -
   * - ``policies``
     - direct tables with small row counts and many IDs out of range
     -
   * - ``hash``
     - hashed tables, row counts up to exactly 2^32
     -
   * - ``cross4k``
     - tables placed so rows cross 4 KB; at least one split read required
     -
   * - ``mixed_rows``
     - up to ten features of 1 to 8 beats in one job
     - R2
   * - ``two_jobs``
     - two jobs on different table sets; the second descriptor must be read
       before the first record
     - R11
   * - ``repeat_ids``
     - a hot ID in most bags and repeats inside bags, 64 bags in flight
     -
   * - ``poison``
     - poisoned rows asked for by many bags, so merged reads fail alike
     -
   * - ``bag_extremes``
     - empty bags and 1,024-row bags
     -
   * - ``bad_tables``
     - bad tables, table numbers at or above T and row size mismatches
       among good features
     - S3
   * - ``malformed``
     - non-monotone offsets, offsets beyond N and bags over 1,024
     -
   * - ``backpressure``
     - heavy stalls on every channel, interleaved read beats
     -
   * - ``fetch_err_long``
     - an ID-beat error and a weight-beat error inside 1,024-row bags
     - R4
   * - ``merge_first_beat``
     - one row asked for by consecutive bags at a fixed latency, swept over
       the list so the first beat lands as later requests arrive
     - R1
   * - ``merge_expiry``
     - the same with ``WDOG_CYCLES`` near the latency
     - R1
   * - ``merge_abort``
     - the same with an abort when the first beats return, also with most
       IDs out of range so few reads are open at the abort
     - R1
   * - ``wdog_race``
     - ``WDOG_CYCLES`` inside the latency range, and rows slower than the
       watchdog
     -
   * - ``long_bag_wdog``
     - one ID through 1,024-row bags of 512-byte rows with a short
       watchdog; no good read may time out
     - R10
   * - ``abort``
     - abort with ``NUM_READS`` reads outstanding and long latency, then
       more jobs; idle within 2,000 cycles of the last response
     - R8
   * - ``abort_write``
     - abort while a write burst is held by AW and W backpressure
     - R8
   * - ``reset_traffic``
     - reset with row reads outstanding, a register read and write in the
       first cycle after it, then new jobs
     - R8
   * - ``doorbell_first``
     - a doorbell in the first cycle after reset, the ring and ``ENABLE``
       programmed during the sweep
     - R5
   * - ``bad_desc``
     - every descriptor and feature map rule broken once, errors on the
       descriptor, the table descriptors and the feature map, good jobs in
       between
     -
   * - ``write_err``
     - error responses on an embedding write, a status word write and a
       record write
     -
   * - ``stream_err``
     - errors on offset beats and at a rate on ID and weight beats
     -
   * - ``coalesce``
     - ``JOB_DONE`` by count, by timer, and with ``COAL_COUNT`` of zero
     -
   * - ``error_workload``
     - 1% malformed bags, about 1% of row reads failing, an abort under
       traffic
     -
   * - ``bandwidth``
     - the performance workload at pooling 20 and 32, latency 192 and 480
     - R9, R11
   * - ``random``
     - everything at once at moderate rates
     -
   * - ``reg_edges``
     - the sweep flag after reset, ignored address bits, writes without
       their byte strobes, an idle ring, a second abort during an abort
     -
   * - ``ring_edges``
     - rings of 2 and 2^15 entries, base and size moved while idle
     -
   * - ``wide_job``
     - 64 features on 64 tables, shared out of order, with bad table numbers
     -
   * - ``coal_edges``
     - bad descriptors counted toward ``COAL_COUNT``, the ``COAL_TIMER``
       delay, no timer interrupt after the count fired
     -
   * - ``w1c_race``
     - W1C writes of ``JOB_DONE`` landing within a few cycles of completions
     -
   * - ``cache_mix``
     - random jobs with row sizes 1 to 8, hot and repeated IDs, way masks
       by mode, keep cache on 60% of jobs and half the jobs on the previous
       job's table set. The same seed runs at 0, 64 and 256 KB, and others
       with masks of 0, one way, disjoint and all ways. The log prints a
       digest of every output byte, which is equal for every cache size
     -
   * - ``cache_keep``
     - keep cache on an identical table set, then each of base, rows, R,
       hashed, seed, mask, L and a newly enabled table changed in turn with
       the same IDs (flush, no hit on distinct rows), and tables dropped
       from the cache or uncached tables changed (kept)
     - R5
   * - ``cache_keep_reset``
     - a reset after kept lines, a counter read and a register write in the
       first cycle after it, then keep cache on the same and on moved
       tables
     - R5
   * - ``cache_keep_abort``
     - an abort of a job on a second table set (same table numbers and
       rows, other addresses) before or at its first lookup, alone or
       queued behind a slow job, then keep cache on either table set
     - S2
   * - ``cache_lines``
     - for L = 1 to 8, four rows in every set until every lookup hits, then
       two more rows a set with keep. Valid lines (fills minus evictions)
       must equal four times the sets both times
     - R6
   * - ``cache_cut_error``, ``cache_cut_expiry``, ``cache_cut_abort``
     - four resident rows in each of 24 sets, then a fifth row a set cut
       off after its first beat by SLVERR on the second beat, by expiry
       under a short watchdog, or by an abort. A cut row evicts at most one
       line (none when the fill table is full) and writes none, and every
       row it did not evict then hits
     - R3
   * - ``cache_race``
     - hot rows resident in a few sets and cold rows of the same sets
       filling around them, with gaps between fill beats, poisoned last
       beats, or write backpressure that holds hits
     - R3
   * - ``cache_zipf``
     - the performance workload with Zipf rows, all ways and keep cache
       on a shared table set; hit rate and busy
     -
   * - ``cache_one_way``
     - a hot row in every bag whose second beat comes 400 cycles after its
       first, so it misses again after its first read closed at its first
       beat or at ``MAX_FANOUT``; every row fills exactly once
     - R3
   * - ``cache_keep_invalid``
     - keep cache with an invalid table that has a nonzero mask and an R that
       would change L (kept), the table made valid (refused), and made
       invalid again while resident (kept)
     -
   * - ``cache_reset_traffic``
     - a reset with fills and hits in flight, a counter read and a
       register write in the first cycle after it, then kept jobs
     -
   * - ``inter_vectors``
     - interaction model against onnxruntime
     -
   * - ``inter_gram``
     - Gram matrix alone, the first four jobs covering the diagonal on and
       off with INT8 and INT32 output
     -
   * - ``inter_proj16``
     - projection with P = 16
     -
   * - ``inter_proj_odd``
     - projection with P from 1 to 256, mostly not a multiple of the tile
     -
   * - ``inter_rows2``, ``inter_rows32``
     - F + 1 = 2 and F + 1 = 32
     -
   * - ``inter_mixed_rows``
     - features of 1 to 8 beats, the dense vector at R0
     -
   * - ``inter_bad_bags``
     - malformed bags, bad tables and out-of-range IDs inside interaction
       samples
     -
   * - ``inter_two_proj``
     - three projection jobs back to back with their own weights, the
       second fetched before the first record
     - S1
   * - ``inter_dense_err``
     - error responses on single dense beats and on a whole dense vector
     - S4
   * - ``inter_weight_err``
     - an error response on one weight beat of two of four jobs
     - S4
   * - ``inter_write_err``
     - an error response on one interaction output write, which must end the
       job with WRITE_ERR while the jobs around it stay exact
     -
   * - ``inter_dense_race``
     - short bags and many samples with dense reads of 6 to 400 cycles,
       read gaps, interleaving and write backpressure
     - R7
   * - ``inter_budget``
     - a tile-bound job (F + 1 = 32, R0 = 8, one row a bag), its cycles per
       sample against the budget of the specification
     - R12
   * - ``inter_stall``
     - the stall target's Zipf workload
     - R12
   * - ``inter_abort``
     - abort after the first interaction write, then a clean job
     -
   * - ``inter_reset``
     - reset after the first interaction write, a read and a write in the
       first cycle after it, then new jobs
     -
   * - ``inter_bad_desc``
     - every interaction descriptor rule broken once, good interaction jobs
       in between
     -
   * - ``inter_random``
     - interaction and projection jobs with row and stream errors at a rate
     -
   * - ``sweep``
     - the ``random``, ``modes`` or ``repeat_ids`` mix (``+MIX``) with a share
       of tables given nonzero cache masks (``+CACHE_MASK``), at the parameter
       corners below
     -
   * - ``bandwidth_corner``
     - the performance workload at one parameter corner
     -
   * - ``ring_wrap``
     - 65,534 descriptors answered with errors, then jobs across index 65535
       in rings of 2^15 and 8 entries, with a doorbell that wraps while jobs
       run, and ``CNT_JOBS`` checked above 2^16
     -
   * - ``clear_live``
     - ``CLR_COUNTERS`` with row reads outstanding, then every counter
       against the events after the clear
     -
   * - ``disable_live``
     - ``ENABLE`` cleared with row reads outstanding and set again later,
       then cleared and set in consecutive writes under traffic
     -
   * - ``big_job``
     - one job of 65,535 samples of one feature with bags of 0 to 2 IDs,
       and ``CNT_BUSY`` read every 2,000 cycles while it runs
     -
   * - ``read_once``
     - stream reads counted per 32-byte block against the bags that need
       the block, with malformed bags and bad tables mixed in
     -
   * - ``merge_realloc``
     - three hot rows across bags at a fixed latency with 32 read IDs, and
       1,024-ID bags so that every ID is in use and a freed one is reissued
       within a few cycles
     - R1
   * - ``reset_units``
     - reset with row reads outstanding for cache-enabled tables of jobs that
       keep the cache, a register read and write (or the doorbell, with
       ``+FIRST_DOORBELL``) in the first cycle after it, then the same jobs
       again over changed row data, so that a line kept across the reset
       gives a wrong embedding
     -
   * - ``reset_tile_weights``, ``reset_tile_dense``, ``reset_tile_pass``
     - reset at the first projection weight beat, at the first dense beat, or
       100 to 400 cycles after it while the tile runs its passes, with every
       table cached, then a register read and the doorbell of new interaction
       jobs in the first cycle after it
     -

The cache cases take the cache size from ``-GCACHE_KB`` on their list line.
One case runs ``modes`` with other row data (``+ROW_SALT``), and
``top_xstart_smoke`` starts the design from unknown values instead of a
random two-state value.

Parameter sweep
~~~~~~~~~~~~~~~

Every legal value of each parameter runs in ``make test`` at least once. The
smallest corner (16, 32, 0, 8) is also the one that ``make lint`` and
``make elab`` check besides the default. ``regs`` checks ``CONFIG1`` at two
corners. The sweep runs embedding jobs only, so at ``TILE_DIM`` 8 the tile is
built and idle, and interaction jobs at that size are left to the
interaction cases. The ``sweep`` runs with masks put the cache in the path
at 64 and 256 KB.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - ``NUM_SLOTS``, ``NUM_READS``, ``CACHE_KB``, ``TILE_DIM``
     - Cases in ``make test``
   * - 16, 32, 0, 8
     - ``regs``, ``sweep`` (random and modes), ``abort``, ``clear_live``,
       ``disable_live``, ``read_once``, and ``big_job`` in ``make test-long``
   * - 16, 32, 256, 16
     - ``smoke``, ``modes``, ``abort``, ``abort_write``, ``random``,
       ``reg_edges``, ``w1c_race``, ``merge_realloc``
   * - 32, 64, 64, 8
     - ``regs``, ``sweep`` (random, masks), ``abort``
   * - 32, 128, 0, 16
     - ``sweep`` (random)
   * - 32, 128, 256, 16
     - ``abort`` with every channel stalled
   * - 32, 256, 256, 16
     - ``random`` with every channel stalled
   * - 64, 32, 256, 8
     - ``sweep`` (random, masks)
   * - 64, 128, 256, 8
     - ``sweep`` (modes and random, masks)
   * - 16, 256, 64, 16
     - ``sweep`` (modes, masks), ``abort`` with bags of 32 to 48 IDs
   * - 16, 32, 64, 8
     - ``reset_units``
   * - 64, 256, 64, 8
     - ``reset_tile_pass``
   * - 64, 256, 256, 8
     - ``reset_tile_dense``
   * - 64, 256, 256, 16
     - every other case

The ``abort`` case waits for ``NUM_READS`` - 16 reads outstanding. With 16
slots and 256 reads the bags must hold 32 IDs or more, on tables too large
for many merges, to get there.

The ``top_cache_*`` lines run cases with ``+CACHE_MASK``, which gives that
share of tables a random nonzero way mask, at ``CACHE_KB`` 256 and 64, and at
``CACHE_KB`` 0, where the masks must have no effect. Every output stays
bit-exact with hits, and the row read check counts ``CNT_CACHE_HIT`` with the
reads and merges. ``+REUSE_TABLES`` gives a share of jobs copies of the
previous job's tables and hot IDs, most of them with keep cache set, and
``+REUSE_MOVE`` moves one table's base in some of them, which the cache must
answer with an invalidation. A line kept wrongly would return another
address's row and fail the embedding check. The runs log the cache counters,
but no test predicts the number of invalidations yet.

Performance targets
~~~~~~~~~~~~~~~~~~~

The ``bandwidth`` case runs five jobs of 8 samples on 26 tables of 1M rows of
128 bytes with uniform random IDs, back to back. Busy is the share of cycles
with RVALID and RREADY high on the row port from the first row AR of the
second job to the last row beat. The test prints ``MEASURE row_busy_pP_lL
value`` and fails below 0.88 at 192 cycles or 0.80 at 480 cycles. The targets
hold for the default parameters. The abort tests print ``MEASURE
abort_to_idle`` and fail above 2,000 cycles.

The ``bandwidth_corner`` case runs the same workload at other corners
(``make test-long``). A read holds its ID for at least its latency and its
beats, so by Little's law ``NUM_READS`` IDs carry at most ``NUM_READS * R /
(L + R)`` beats a cycle, with R = 2 and L the mean latency. This bound is
0.33 at 192 cycles and 0.13 at 480 for 32 reads, 0.66 and 0.27 for 64, and
1 and 0.53 for 128, so only 128 reads or more can reach 88% at 192 cycles
and only 256 can reach 80% at 480. The case fails a share above the bound,
and below the target wherever the bound reaches the target.

The same workload runs with the cache on and all ways allowed
(``top_cache_bw_p20_l192`` in ``make test``, the other three in
``make test-long``) and must meet the same targets. ``cache_zipf`` runs it
with Zipf rows (exponent 1.05 over 1M rows) on one table set with keep cache,
and prints ``MEASURE row_busy_zipf_pP_lL`` and
``MEASURE cache_hit_rate_zipf_pP_lL``. Its busy window opens at the first row
AR after the second descriptor is read, since shared tables do not tell the
jobs' rows apart. These figures are reported only.

The ``inter_stall`` case runs five interaction jobs of 8 samples on 26
tables of 1M rows of 128 bytes, with Zipf (alpha 1.05) rows drawn by
rejection, pooling 20 or 32, every table's cache mask at 0xF and latency 192
+/- 64. It runs the Gram matrix alone (INT8, no diagonal) and with a
projection of 16 columns. The stall share is ``CNT_TILE_STALL`` over
``CNT_BUSY`` for the whole run, printed as ``MEASURE
tile_stall_pP_poolN_tdT``, and the test fails at 0.02 or above on the 16 x 16
tile. The 8 x 8 tile only reports its figure. The row port's busy share over
jobs 2 to 5 is printed beside it.

Measured on the current design (share of busy cycles with retirement held,
target under 2% on the 16 x 16 tile, four feature banks):

.. list-table::
   :header-rows: 1

   * - Workload
     - 16 x 16 tile
     - 8 x 8 tile
   * - pooling 20, Gram alone
     - 0.00% (``make test``)
     - 52.5% (``make test``)
   * - pooling 20, P = 16
     - 0.00% (``make test``)
     - 78.2% (``make test``)
   * - pooling 32, Gram alone
     - 0.00% (``make test``)
     - 0.00% (``make test-long``)
   * - pooling 32, P = 16
     - 0.00% (``make test``)
     - 66.7% (``make test-long``)

With two feature banks the same cases gave 4.76%, 12.1%, 0.37% and 1.87% on
the 16 x 16 tile, because in-order retirement releases up to 64 finished
bags (about 2.5 samples) at once when the oldest bag's slow read returns.
Four banks absorb such a burst. The 8 x 8 tile needs ten Gram passes of 128
cycles per sample, more than the embedding path's roughly 1,090 cycles, so
no bank count brings it under the target. The row port is busy 73% to 75% of
cycles on these runs, as hits take no row reads. The tile-bound
``inter_budget`` jobs ran at 1,533 cycles a sample for the Gram matrix alone
(budget 1,636, ``make test-long``), 2,564 with P = 16 (budget 2,660, ``make
test``) and 9,222 with P = 16 on the 8 x 8 tile (budget 9,316, ``make
test``).

The ``inter_budget`` case measures the mean spacing of sample completions
(the AW of each sample's last block) after the first sample, and fails above
1.1 times the specification's block passes of D cycles plus 100. Its job is
tile-bound, since retirement brings a sample in far less than the tile's
passes, so it also fails if ``CNT_TILE_STALL`` stays below a quarter of the
passes' cycles for every sample after the four feature banks. That keeps the
stall target from passing on a counter that never counts.

Cover points
------------

The tests are directed at these points, and the log of each run shows the
split reads, the outstanding reads at an abort and the measured figures.

- every pooling mode with hashed and direct tables, and every policy with
  IDs in and out of range
- row sizes 1 to 8 in one job, rows split at 4 KB
- empty bags, 1,024-row bags and every malformed-bag kind
- every descriptor rule and every descriptor fetch error
- ROW_ERR, ROW_TIMEOUT, FETCH, RANGE, BAD_TABLE, BAD_OFFSETS and BAD_LEN,
  alone and together
- a merge in the cycle of a first beat, of an expiry and of an abort
- ``NUM_READS`` reads outstanding at an abort, an abort during a write burst,
  a reset with reads outstanding
- register accesses and a doorbell in the first cycle after reset
- WRITE_ERR, RECORD_ERR, DESC_FETCH, BAD_DESC and ABORTED results
- the ring index, ``DOORBELL`` and ``CONSUMER`` through 65535 to 0,
  ``CNT_JOBS`` above 2^16 and ``CNT_BUSY`` read across a 2^16 step
- ``CLR_COUNTERS`` and a cleared ``ENABLE`` with row reads outstanding
- a job of 65,535 samples
- a read ID reissued to another row within 8 cycles of its last beat while
  the old row is asked for again

A counter passing 2^32 is not reached in simulation, so the wrap of a 32-bit
counter is not tested. The host can observe a counter only by reading it,
and the tests check exact values above 2^16 instead.

Running
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Runs
   * - ``make test``
     - the CI set, including ``dv/tests/top.list``
   * - ``make test-long``
     - the top-level long seeds and extreme knobs of
       ``dv/tests/top_long.list``
   * - ``make test-verilator``
     - the cases of ``dv/tests/tests_verilator.list`` built and run under
       Verilator
   * - ``make mutants``
     - the deliberate test bugs of ``dv/mutants/table.tsv``, each against
       its catching unit test
   * - ``make formal``
     - the three SymbiYosys jobs of ``dv/formal`` (CI)
   * - ``make coverage``
     - the cases of ``dv/tests/coverage.list`` under Verilator with coverage
       counting, and the coverage report (CI)
   * - ``make model``
     - the two Murphi protocol models (outside CI)

Each case runs from the lists below, with one line per seed and parameter
point. ``make test`` took 907 s of wall time with three runs at a time on a
machine shared with other jobs. Its runs add up to 2,700 s, and the longest
took 49 s. ``top_long.list`` holds longer seeds, extreme knobs, the bandwidth
at other corners and ``big_job`` at the smallest corner. A case whose run
passes about a minute moves there.

.. list-table::
   :header-rows: 1
   :widths: 28 18 22 32

   * - Case
     - ``top.list`` runs
     - ``top_long.list`` runs
     - Longest run in ``make test``
   * - ``model_vectors``
     - 1
     - 0
     - 0 s
   * - ``inter_vectors``
     - 1
     - 0
     - 1 s
   * - ``regs``
     - 3
     - 0
     - 30 s
   * - ``smoke``
     - 5
     - 0
     - 14 s
   * - ``doorbell_first``
     - 1
     - 0
     - 17 s
   * - ``reset_traffic``
     - 1
     - 0
     - 49 s
   * - ``coalesce``
     - 1
     - 0
     - 39 s
   * - ``bad_desc``
     - 1
     - 0
     - 41 s
   * - ``modes``
     - 4
     - 1
     - 22 s
   * - ``policies``
     - 1
     - 0
     - 16 s
   * - ``hash``
     - 1
     - 0
     - 14 s
   * - ``cross4k``
     - 1
     - 0
     - 17 s
   * - ``mixed_rows``
     - 1
     - 0
     - 19 s
   * - ``two_jobs``
     - 1
     - 0
     - 16 s
   * - ``repeat_ids``
     - 4
     - 0
     - 22 s
   * - ``bag_extremes``
     - 1
     - 1
     - 12 s
   * - ``bad_tables``
     - 1
     - 0
     - 13 s
   * - ``malformed``
     - 1
     - 0
     - 15 s
   * - ``poison``
     - 2
     - 0
     - 21 s
   * - ``fetch_err_long``
     - 1
     - 0
     - 23 s
   * - ``write_err``
     - 1
     - 0
     - 9 s
   * - ``stream_err``
     - 1
     - 0
     - 14 s
   * - ``wdog_race``
     - 1
     - 1
     - 16 s
   * - ``long_bag_wdog``
     - 1
     - 0
     - 34 s
   * - ``error_workload``
     - 3
     - 1
     - 25 s
   * - ``merge_first_beat``
     - 5
     - 4
     - 22 s
   * - ``merge_expiry``
     - 2
     - 1
     - 13 s
   * - ``merge_abort``
     - 2
     - 1
     - 13 s
   * - ``abort``
     - 9
     - 1
     - 44 s
   * - ``abort_write``
     - 2
     - 1
     - 20 s
   * - ``backpressure``
     - 1
     - 2
     - 19 s
   * - ``random``
     - 8
     - 5
     - 21 s
   * - ``bandwidth``
     - 4
     - 3
     - 40 s
   * - ``reg_edges``
     - 2
     - 0
     - 18 s
   * - ``ring_edges``
     - 1
     - 0
     - 10 s
   * - ``wide_job``
     - 1
     - 0
     - 17 s
   * - ``coal_edges``
     - 1
     - 0
     - 22 s
   * - ``w1c_race``
     - 2
     - 0
     - 15 s
   * - ``sweep``
     - 10
     - 0
     - 15 s
   * - ``ring_wrap``
     - 1
     - 0
     - 37 s
   * - ``clear_live``
     - 2
     - 0
     - 19 s
   * - ``disable_live``
     - 2
     - 0
     - 19 s
   * - ``big_job``
     - 1
     - 1
     - 41 s
   * - ``read_once``
     - 2
     - 0
     - 19 s
   * - ``merge_realloc``
     - 2
     - 3
     - 18 s
   * - ``reset_units``
     - 3
     - 0
     - 16 s
   * - ``reset_tile_weights``
     - 1
     - 0
     - 17 s
   * - ``reset_tile_dense``
     - 1
     - 0
     - 16 s
   * - ``reset_tile_pass``
     - 2
     - 0
     - 22 s
   * - ``inter_gram``
     - 2
     - 1
     - 9 s
   * - ``inter_proj16``
     - 2
     - 0
     - 15 s
   * - ``inter_proj_odd``
     - 1
     - 1
     - 8 s
   * - ``inter_rows2``
     - 1
     - 0
     - 19 s
   * - ``inter_rows32``
     - 1
     - 1
     - 18 s
   * - ``inter_mixed_rows``
     - 1
     - 0
     - 10 s
   * - ``inter_bad_bags``
     - 1
     - 1
     - 12 s
   * - ``inter_two_proj``
     - 1
     - 1
     - 30 s
   * - ``inter_dense_err``
     - 1
     - 0
     - 18 s
   * - ``inter_weight_err``
     - 1
     - 0
     - 16 s
   * - ``inter_dense_race``
     - 1
     - 1
     - 22 s
   * - ``inter_abort``
     - 1
     - 1
     - 23 s
   * - ``inter_reset``
     - 1
     - 0
     - 27 s
   * - ``inter_bad_desc``
     - 1
     - 0
     - 21 s
   * - ``inter_random``
     - 1
     - 3
     - 23 s
   * - ``inter_budget``
     - 2
     - 1
     - 18 s
   * - ``inter_stall``
     - 6
     - 2
     - 27 s
   * - ``bandwidth_corner``
     - 0
     - 20
     -

A failing test that stays failing is listed with its reason in
``dv/tests/known_issues.txt``. The runner then reports it as a known issue,
and the check itself is never weakened.

Readings of the specification
-----------------------------

Where the specification left a choice, we took the reading a user would
expect.

- ``JOB_ERROR`` is set by every result other than OK and BAGS_BAD, ABORTED
  included, and by a descriptor that could not be read.
- A doorbell written in the first cycle after reset may be followed by the
  ring registers and ``ENABLE`` while ``ENABLE`` is clear, before any job is
  fetched.
- Stream reads stay within their arrays, counted in whole 32-byte blocks.
- The performance targets apply at the default parameters.
- At an abort the engine may be a few reads short of ``NUM_READS``
  outstanding because of the credit reserve, so the abort test asks for at
  least ``NUM_READS`` - 16.
- ``CNT_ITEMS`` counts the IDs of every bag that passed validation. It is
  checked only in runs without stream read errors.
- A bag with a bad table and an error on its offsets may show BAD_TABLE,
  FETCH or both.
- A bad bag may skip the rest of its row reads, so merges are checked as a
  range.
- Clearing ``ENABLE`` stops descriptor fetches within 4 cycles of the
  write's acceptance, and jobs whose descriptors were already read run on
  to their records. The specification says only that ``ENABLE`` fetches and
  starts jobs.
- The host cannot see the cycle in which ``CLR_COUNTERS`` acts, so the bus
  counters after a clear under traffic are checked against the events from
  4 cycles before to 4 cycles after the write's acceptance, and the bag
  counters between the jobs fetched after the clear and every job recorded
  after it.
- Each offset, ID and weight is read once per job. We check that every
  block of offsets is read exactly once, that an ID or weight block that one
  bag needs is read exactly once and one that n bags need at most n times,
  and that a block no validated bag needs (for weights, no validated bag of
  a weighted-sum table) is never read. The case has no stream errors or
  aborts.
- Dense and weight read errors leave the job's result code to the bags.
  Interaction saturation counts only in the interaction status words, not in
  ``ERR_SAT`` or the record's ``sat``.
- ``CNT_SAMPLES`` is checked by ``inter_gram``, ``inter_random``,
  ``inter_reset`` and ``inter_stall``, in runs without aborts and write
  errors. The other interaction cases print it.

Unit testbenches
----------------

The hardest units have testbenches of their own in ``dv/unit``, each with a
model written from the specification and its own cycle watchdog. The miss
tracker's bench pairs an AXI row memory that gives every read its own copy of
the row with a scoreboard that traces each data record to the read that
served it, and it fails if any of the named races (a merge in the cycle of a
first beat, of an expiry, of an abort) is never hit. It also drives the
cache's fill flag, fill context and epoch on every request and checks the
fill tap beat by beat: a record exactly for each beat the walker takes for a
live entry whose allocating request asked for a fill in the current epoch,
in beat order with that request's context, none for merged requests'
contexts, none after an epoch change, and a fill expiry for each such entry
that expires. The allocation it follows is read from the tracker's stage 2
and cross-checked against the reads that serve each request. The beat
arbiter's bench offers numbered beats from both sides against a stalling
pool, with aborts that withdraw offers, and checks that each side's beats
arrive once, in order and unmixed. The sequencer's bench
drives both contribution ports in random order, including one slot twice in
a cycle, and aborts with old-generation contributions arriving afterwards.
The requantizer lane's bench drives one value a cycle (every pair of 18
corner values at every shift, values at the rounding and clamping edges, and
random operands) and compares ``q`` and ``sat`` exactly ``VD_RQL_LAT``
cycles later with its own srdhm and rounding shift. The other units
(register file and command processor, fetcher and read arbiter, hash unit
and multiplier, pool, requantizer, writer, FIFO, RAM wrappers and reciprocal
ROM) have benches of the same kind.

The interaction path's bench (``dv/unit/inter``) plays the command processor,
the requantizer, a loop model of the tile, both read streams and the writer.
Jobs of 2 to 32 rows, R0 up to 8, INT32 and INT8 output, with and without the
diagonal and a projection, run back to back with random backpressure on every
handshake, dense and weight error beats, read bursts at 4 KB pages and two
aborts. Every byte of every sample's output is compared with an image built
from the specification's layout and requantization rules. The bench also
fails if a dense vector arrives without a free entry, if weight beats arrive
out of order or for the wrong job, or if a dense read at a page end, a
projection error or 40 samples are never reached. The command
processor's bench checks the interaction record against the descriptor and
breaks each interaction rule once, and the writer's bench mixes interaction
bursts into its jobs and checks that no drain report comes before them.

Bound checkers
--------------

Every unit has a checker module in ``dv/sva`` bound into it, with concurrent
assertions on its handshakes (valid held, payload stable, no unknown valid
after reset), its FIFOs and its invariants. ``vd_top_sva`` checks across
units that bags retire in header order with exactly their length of
contributions, that every row request gets exactly one outcome, and that the
oldest bag is offered for retirement within 48 cycles of its last outcome.
It also follows each request through the cache: a request leaves the cache
once, as a miss to the miss tracker or as a hit finished on its last beat,
the walker answers every miss once, and the pool counts hit contributions
like the walker's.
It checks that a job's record is asked for only after its last
interaction burst has its B response, and that the tile never holds more
than two dense vectors.
It checks the specification's oldest-bag bound on every bag that completes
as the oldest, from the last of its events (becoming the oldest, a request
leaving the hash unit or joining a read, a beat of a read serving it on the
row port, a timeout walk of such a read) to its last contribution, and
prints the largest interval of the run. It counts the 256-bit reads issued
while an abort runs against the six the specification allows. It keeps its
own count of tile stall cycles from the tile's job, feature and dense
release handshakes and compares it with ``CNT_TILE_STALL`` in every cycle,
clearing it with ``CLR_COUNTERS`` as the register does.
The miss tracker's checker bounds the walker term of the specification's
oldest-bag bound. The checkers run in every unit and top-level test.

Formal proofs
-------------

``make formal`` runs every SymbiYosys job in ``dv/formal`` in CI and fails
on any result but a pass. The sequencer's wrapper drives the unit at
``NUM_SLOTS`` = 4 from a legal fetcher and pool and keeps a shadow record of
every slot: expected and received contributions, header fields and cause
bits. Current-generation contributions come only for stamped items still
owed; older-generation ones may name any slot at any time.

.. list-table::
   :header-rows: 1

   * - Job
     - Size
     - Mode
     - Depth
     - Time
   * - ``vd_seq``
     - ``NUM_SLOTS`` = 4
     - bmc (smtbmc, yices)
     - 11 cycles from reset
     - 94 to 326 s
   * - ``vd_mshr``
     - ``NUM_READS`` = 4, two rows of two beats
     - bmc (smtbmc, yices)
     - 16 cycles from reset
     - 34 to 115 s
   * - ``vd_tile_fbuf``
     - 2, 3, 4 and 6 feature banks
     - prove (k-induction, smtbmc, yices)
     - unbounded, induction depth 4
     - under a minute

Up to that depth the job proves that slots are allocated in ring order and
never while held, that items carry their bag's slot and the current
generation, that retirement follows allocation order with exactly the bag's
count of current-generation contributions, that the retired header fields,
causes and zero flag are those given, and that a complete oldest bag is
offered within 3 cycles. The same properties run as concurrent SVA in the
sequencer's bound checker. k-induction did not converge, so the proof is
bounded, and depth 11 completes only bags of a few items.

A second job proves the miss tracker's merge and fan-out at four entries,
two rows of two beats and four requesters, bounded from reset at depth 16.
The environment returns each issued read's beats in order under its own ID,
interleaved freely, with error responses, RREADY holds, a watchdog of one to
seven cycles and up to three aborts. It proves that every current-generation
record goes to a requester that is waiting, that a data record carries the
requested row's beat in order (each beat once, the last flagged exactly on
the row's last beat), that a flagged record is the request's last, that the
tracker is never idle while a request waits, and that a read is issued only
for a free ID. Removing the first-beat close or the open re-check of the CAM's
second stage breaks the proof within the bound. The allocation-tag check is
redundant in this pipeline, because a request in stage 2 blocks every later
allocation, so removing it does not break the proof. The properties are
immediate assertions over the harness's requester book. In simulation the
miss tracker's bound checker holds the local parts as concurrent SVA (an
append only to an open entry, a flagged record is the last, beats only for
issued entries) and the top-level scoreboard checks the end-to-end rule on
every bag; the requester-book properties themselves are not written as
concurrent SVA.

The third job proves the tile's feature-bank ring for every reachable state
at 2, 3, 4 and 6 banks, with the RAMs replaced by data-free boxes: the full
bits match the ring pointers, retirement writes only an empty bank, the tile
reads only a full bank other than the one being written, ``fe_ready`` falls
exactly when every bank is full, and the stall event is counted exactly then.
The tile's bound checker holds the same rules as concurrent SVA.

Coverage
--------

``make coverage`` builds the top-level testbench under Verilator with line,
branch and user coverage, runs the cases of ``dv/tests/coverage.list``
(the main-path, cache and interaction cases at the default parameters, one
build for all), merges the results and reports every design file under
``rtl/`` with ``scripts/coverage_report.py``. Verilator's line points are
statement blocks, and its branch points are each arm of every ``if``,
``case`` and conditional operator. A point counts as hit when any instance
of it was hit in any run. The target is 90% of each, and the target fails
CI unless ``dv/tests/known_issues.txt`` lists it. The only exclusion, in
``dv/coverage/exclusions.txt``, is the reciprocal ROM's table, whose entries
``make lint`` checks one by one against the generator. On the 60 cases of the
list, ``make coverage`` measured 98.3% of lines (703 of 715) and 99.0% of
branches (1,335 of 1,348). The only SystemVerilog cover properties are the
six of the tile's checker; five are hit, and ``c_ring_full`` (the result
ring full) is hit only by the tile's unit tests, which is listed in
``dv/tests/known_issues.txt``. There are no covergroups, and the cover
points below are directed cases.

Protocol models
---------------

``dv/protocol`` holds two Murphi models, run by ``make model`` with rumur.
``miss_merge.m`` models the messages of the miss tracker (request, merge,
first beat, last beat, error beat, expiry, abort, late response, ID reuse)
at 2 entries, 2 rows, 3 slots and a fan-out of 2, where a message a state
does not expect is an error, and checks ownership, data, order, one outcome
per request and freedom from deadlock. ``cache_fill.m`` models the planned
cache's lookup and fill pipeline cycle by cycle at 1 set, 2 ways and 2-beat
lines. ``make -C dv/protocol counterexamples`` switches off each protocol
rule in turn and requires each model to fail, which shows that every rule is
needed. The counterexamples met while building the models map to tests as
follows.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Counterexample
     - Test
   * - append to an entry whose first beat came between compare and append;
       a node appended after beat 0 sees beat 1 first
     - ``mshr_n32_directed``, ``mshr_n256_directed`` (merge in the cycle of
       a first beat), ``top_merge_lat4`` to ``top_merge_lat32``
   * - a follower takes an entry freed and reallocated to another row
     - the random runs of the miss tracker at 32 entries, and
       ``top_merge_realloc_32`` and ``top_merge_realloc_64`` (with 40, 48
       and 96 in ``make test-long``), which reissue a read ID to another row
       within 6 to 8 cycles of its last beat while the old row is asked for
       again. Below about 32 cycles of latency the 32 IDs are never all in
       use, and an ID is not reissued within 8 cycles.
   * - two back-to-back requests for one row open two entries
     - ``mshr_n32_directed`` (one row from 64 slots), ``top_repeat_ids``
   * - a late response for an expired entry; an entry freed before its
       timeout walk
     - ``mshr_n32_directed`` (expiry racing a late response),
       ``top_wdog_race``, ``top_merge_expiry``
   * - an entry in mid-walk at an abort delivers to a dropped slot
     - ``mshr_n32_directed`` (abort while the pool stalls the walker),
       ``top_merge_abort``
   * - a narrow generation wraps and a stale entry delivers to a live slot
     - ``seq_slots64`` (nine aborts), ``top_abort`` followed by new jobs
   * - a lookup that matches a way in the fill table hits and reads the new
       row's first beats (``FIP_MISSES``)
     - ``top_cache_cx_fip_misses``
   * - a lookup compared in the cycle its way is chosen as a victim hits
       (``VICTIM_BYPASS``)
     - ``top_cache_cx_victim_bypass``
   * - a fill takes a way with hits waiting on it (``VICTIM_SKIPS_PINNED``)
     - ``top_cache_cx_victim_pinned``, ``top_cache_collide``
   * - a fill with an error beat writes its tag (``COMMIT_ONLY_CLEAN``)
     - ``top_cache_cx_commit_clean``, ``top_cache_cut_error``
   * - an abandoned fill leaves the victim's old tag over new data
       (``ABANDON_INVALIDATES``)
     - ``top_cache_cx_abandon``, ``top_cache_cut_error``,
       ``top_cache_cut_expiry``
   * - the fill table releases a way before its tag is written
       (``RELEASE_WITH_TAG_WRITE``)
     - ``top_cache_cx_release_tag``
   * - a lookup reads a tag bank in the cycle it is written
       (``TAG_WRITE_BLOCKS_READ``)
     - ``top_cache_cx_tag_write_read``
