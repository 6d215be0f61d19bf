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
   * - row memories
     - One 512-bit AXI4 read slave for each row port. Row data is a hash of
       the port and the byte address, so it needs no storage, the reference
       model computes the same bytes, and the two ports hold different data
       at the same address. Each memory accepts only the rows that the
       model placed on its port, so a read on the wrong port or at a wrong
       address fails at its AR.
       Latency is uniform between two knobs and is counted from the AR
       handshake to the first beat offered. Bursts of different IDs return
       out of order with interleaved beats. AR and R stalls, SLVERR and
       DECERR per beat at a rate, and poisoned beat addresses that always
       fail. Chosen rows can have their beats spaced by a fixed gap, which
       stretches a fill across an expiry or an abort. It counts AR and R
       handshakes, hold cycles and the busy window. Rows of a row-wise table
       get a header drawn from their address and the table's header classes,
       and a case can pin a row's header or a whole beat on port 0. Every
       knob is kept per port, and each port can be capped at one beat every
       two cycles.
   * - 256-bit memory
     - AXI4 slave for reads and writes over a sparse byte memory. Unwritten
       memory reads as a canary pattern. Latency, AR, AW and W backpressure,
       read gaps, interleaved read beats, and error responses on R and B at a
       rate or per address range. B responses of chosen write IDs can be
       held for a stretch of every period (``+B_HOLD``, ``+B_HOLD_PERIOD``,
       ``+B_HOLD_MASK``), and responses of other IDs pass them. It records
       every byte the engine writes. Random errors on a packed ID stream
       follow the beat's address (see Packed ID streams below).
   * - register driver
     - AXI4-Lite tasks for reads and writes with random gaps between AW, W
       and BREADY. Accesses queued during reset start in the first cycle
       after it.
   * - reset driver
     - ``rst_n`` for every model, low for a chosen number of edges. The
       models drop their transfers at the first edge that samples it low,
       as the specification asks of the interconnect, and accept nothing
       before the second edge that samples it high.
   * - job generator
     - Constrained random tables, feature maps, offsets, IDs and weights.
       ``randomize()`` is called once a table and once a job, and the arrays
       are sized and filled in ``post_randomize``. Cache knobs: way masks
       (none, all ways, random, one way, disjoint between tables, or a fixed
       value), the share of jobs with keep cache, Zipf rows, and jobs that
       take an earlier job's table set. Format knobs: the formats a table
       draws from, the range of F, shares of features with Df below or above
       the capacity, of INT4 tables with R above 4 and of broken format
       rules, the per mille of rows with a non-finite header, and the header
       classes. They draw nothing at their defaults (INT8 alone), so older
       cases keep their random streams. Packed knobs: the share of packed
       jobs, the varint lengths drawn, overlong forms, IDs at least 2^62 from
       the one before, ranges that step back and junk ranges for bags that
       read no IDs. These too draw nothing at their defaults. Port knobs:
       the places a table draws from (``+PLACES``, one bit a place) and the
       kinds of port-1 offset a job draws (``+ROW1_KINDS``: bit 0 zero, bit 1
       1 to 2^16 - 1, bit 2 any 32-bit value, bit 3 within 255 of 2^32 - 1),
       or one offset for every job (``+ROW1_OFFSET``). A job that draws no
       offset writes a random word at 0x7C, as release 1.2 did.
   * - reference model
     - Hash, direct indexing, policies, pooling, srdhm, the rounding shift,
       the reciprocal table, saturation, status words, records, counters
       and interrupts, the cache set hash and the keep rule. The row formats:
       elements of each format, FP16 scale and bias to fixed point, terms
       and their clamps, the realignment by the header, Df and ROW_QPARAM.
       For interaction
       jobs also X, the Gram triangle, its INT8 requantization, the projection
       and the per-sample output.
   * - scoreboard
     - Checks every output byte, status word, record, counter, register and
       the ``irq`` pin, and watches the bus rules as they happen.

Stalls come from the two memory models. Each stall pattern has a chance in
percent that a stall starts in a cycle and a longest run. A run lasts 1 to
the longest run cycles, drawn uniformly, and no draw is made while it lasts,
so a low chance with long runs fills the queues behind a channel where a high
chance of single cycles only slows it. With the longest run at 1, the default,
a pattern is the single-cycle stall the models always had and every case
draws the same numbers as before. The B pattern draws nothing unless its
chance is set. Tests set the same knobs in their own set-up, and the plusargs
of the list line override them.

.. list-table::
   :header-rows: 1
   :widths: 36 18 46

   * - Plusargs
     - Channel
     - Stall
   * - ``+ROW_AR_STALL``, ``+ROW_AR_STALL_RUN``
     - row AR
     - ARREADY low
   * - ``+ROW_R_STALL``, ``+ROW_R_STALL_RUN``
     - row R
     - no beat offered
   * - ``+AR_STALL``, ``+AR_STALL_RUN``
     - 256-bit AR
     - ARREADY low
   * - ``+R_GAP``, ``+R_GAP_RUN``
     - 256-bit R
     - no beat offered
   * - ``+AW_STALL``, ``+AW_STALL_RUN``
     - 256-bit AW
     - AWREADY low
   * - ``+W_STALL``, ``+W_STALL_RUN``
     - 256-bit W
     - WREADY low
   * - ``+B_GAP``, ``+B_GAP_RUN``
     - 256-bit B
     - no response offered, on top of the B latency
   * - ``+LAT_MIN``, ``+LAT_MAX``
     - row R
     - latency, 20 to 40 cycles unless a test sets it
   * - ``+R_LAT_MIN``, ``+R_LAT_MAX``
     - 256-bit R
     - latency, 6 to 30 cycles
   * - ``+B_LAT_MIN``, ``+B_LAT_MAX``
     - 256-bit B
     - latency from the last W beat, 2 to 20 cycles
   * - ``+ROW0_HALF``, ``+ROW1_HALF``
     - row R of one port
     - no beat offered in the cycle after a beat was taken

The row knobs above set port 0. Port 1 takes port 0's latency, stall,
interleave and error knobs, and ``+ROW1_LAT_MIN``, ``+ROW1_LAT_MAX``,
``+ROW1_AR_STALL``, ``+ROW1_AR_STALL_RUN``, ``+ROW1_R_STALL``,
``+ROW1_R_STALL_RUN``, ``+ROW1_ERR_PPM`` and ``+ROW1_INTERLEAVE`` override
them. Poisoned beats, slow rows and beat gaps are set per port by the cases.
Port 1's memory draws its numbers in a process of its own, so the traffic of
every older case is the same as before for the same seed.

The engine keeps RREADY and BREADY of the 256-bit port high, which the model
checks, so the model is the only source of stalls on those channels.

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
- A row-wise row whose scale or bias is NaN or infinite gives ROW_QPARAM to
  every bag that a good read of it served. When the row was also answered
  with an error or a timeout, ROW_QPARAM is allowed and not required.
- ``CNT_DQ_CLAMP`` is checked against a range. Its low end counts the
  clamped terms of contributions whose ID, weight and row reads were all
  OKAY, and its high end adds those that may have been pooled. Without
  errors the two are equal. Runs with an aborted job skip the check.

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

``dv/numpy/gen_format_vectors.py`` checks the row formats the same way. It
decodes FP16 with NumPy's ``float16`` and scales it in ``float64``, where
every step is exact, and writes ``dv/tests/cases/numpy_format_vectors.txt``:
the fixed-point value of every exponent at eight values of F, F = 0 to 24
for the largest, the smallest and the unit values, terms at both clamp
limits, one beyond them and at rounding ties of both signs, the weighted
clamp, and whole bags of every format and mode with Df at 0, 1, 63, 64,
C - 1 and C, zero rows, and NaN and both infinities in the scale and in the
bias. ``model_vectors`` runs the testbench's own functions on both files, and
``make lint`` regenerates the format file with ``--check``.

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

Packed ID streams
~~~~~~~~~~~~~~~~~

A packed job writes B*F + 1 offset pairs at an 8-byte aligned
``offsets_addr``, with the ID offset in the low word and the byte offset in
the high word, and its byte stream at an ``ids_addr`` of any alignment with
``id_bytes`` at 0x3C. The testbench's encoder codes each bag's IDs as zigzag
deltas from 0 in varints of the shortest length, of a length drawn from a set
(``+VARINT_LENGTHS``, a bit per length) or padded to a random length
(``+OVERLONG``). ``+WIDE_DELTA`` puts IDs at least 2^62 away from the one
before, so the zigzag value has bit 63 set and the tenth byte is 0x01. A bag
that reads no IDs can get 1 to 40 junk bytes as its range (``+RANGE_GAP``).
``+RANGE_BACK`` makes a bag BAD_OFFSETS by a range that ends before it
starts: the next bag then starts on the last one to four varints of the bag
before, so their beat is read again for it, and its IDs start from those
varints. Cases that need malformed bags replace any bag's range with raw
bytes through ``set_bag_code``, and the stream is laid out again.
``+PACKED`` gives that share of jobs packed IDs in any case.

The model decodes each good bag from the job's bytes in byte order. A byte
from a beat that got an error response, a tenth byte above 0x01, a range
that ends inside a varint or before the n-th varint, and a byte left after
the n-th varint are the events, and the first one decides the rest of the
bag. Items before it carry their IDs through the same row, pooling and
status code as a raw job's IDs. Items from it on carry FETCH or BAD_IDS and
read no row, and a weight beat with an error still gives its item FETCH.
Validation comes first, with the pairs in place of the offsets and BAD_IDS
for a byte length outside n to 10n. The status checks allow BAD_IDS beside
BAD_TABLE alone among the validation causes. ``ERR_BAD_IDS`` is read in
every run that had a packed job.

A bag takes its bytes from the reads made for it or shared with the previous
good bag, so two reads of one beat can answer differently. We made the memory
model's random errors on a packed ID stream a function of the beat's address,
so every read of a beat answers alike and the model follows each bag by the
beat's address. Address error ranges behave this way already. A beat that
was still answered both ways gives the bag two decodings, one with the beat
good and one with it failed, and the bag may show either outcome.

The packed cases without pair errors also check how often each stream beat
was read on ID 2. A good bag whose range starts inside the last beat read for
the previous good bag with a nonempty range reads on from the next beat, and
any other start reads its first beat again. Empty and bad bags read nothing
and leave that beat in place. Each beat's count must equal the model's.

``dv/numpy/gen_varint_vectors.py`` is a second encoder and decoder in Python,
written from the specification alone. It splits a range into varints first
and then takes the earliest event, where the model walks the bytes once. It
writes ``dv/tests/cases/varint_vectors.txt`` (generated with a fixed seed and
committed): varints of every length with every padding, zigzag values, well
formed ranges of every length and mix of lengths, tenth bytes of 0x01,
negative deltas and sums that wrap, tenth bytes of 0x02 to 0x7F and 0x80 to
0xFF, varints of 11 to 13 bytes, cut ranges, missing and extra varints,
leftover bytes, and error bytes and 32-byte runs of them before, at and after
each kind of break and in leftovers. ``model_vectors`` runs the model's
decoder and the testbench's encoder on it and compares every issued ID and
every item's flag, and ``make lint`` regenerates the file with ``--check``.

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

The cache checker counts the lookups that miss on a valid line of their own
row because a first fill beat of their set is in the fill's stage 3, and
prints them against all lookups as ``MEASURE cache_first_fill_race_misses``.
The specification allows these misses. On the Zipf workload at 256 KB
``top_zipf_rate_p20`` measured 0.014% (6 of 41,600). Above 1% the fill
would be forwarded into the compare.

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
     - every ready, valid and ``irq`` low in the cycles after the edges that
       hold the port flops in reset (see below); no unknown valid or ready;
       AR, AW and W held stable until their handshake; no unknown ID,
       address, length, size, burst, strobe, ``WLAST``, strobed data byte,
       register read data or response at a handshake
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
     - OKAY responses, B only after AW and W, R only after AR, AWREADY,
       WREADY and ARREADY high in the fourth cycle after ``rst_n`` rises

The port flops are held in reset from the first edge that samples ``rst_n``
low through the core's last reset edge, which comes ``RESET_DEPTH`` (2)
edges after the last edge that samples it low. A pulse sampled low at L
edges therefore keeps every ready, valid and ``irq`` low for L + 2 cycles.
The testbench checks this at the models, and ``vd_top_sva`` checks it from
the pins alone (``a_reset_ports_quiet``, ``a_reset_irq_low``,
``a_reset_slave_ready``, ``a_reset_stream_ready``). ``vd_top_sva`` keeps its
own books in reset over the same edges, so the events of the two cycles
before the core's reset are dropped with it.

Every case that offers a register access in the first cycle after a reset
checks that it is accepted at the end of the fourth cycle (release 1.0
accepted it in the second). The bound checkers of the units stay off until
their reset copy has been low once, and also at the edge after a reset of one
edge, because a disable condition sees ``rst_n`` after the edge. The checkers
of the units that drive port flops (the register file, the row read port,
the 256-bit read mux and the writer) also stay off while ``port_rst_n`` is
low, two edges before their copy.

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
     - reference arithmetic against NumPy, the varint decoder and encoder
       against Python
     -
   * - ``regs``
     - a reset of three edges with a read of ``STATUS`` and a write in its
       first cycle, reset values, RW fields with strobes, RO and unmapped
       addresses, W1C, same-cycle read and write, an abort with no job,
       counter clear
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
   * - ``reset_pulse``
     - a reset of one edge while row ARs wait for ARREADY, a 256-bit read
       and write are open, a register write waits for its W and a register
       read for RREADY. After it, no master VALID while ``ENABLE`` is clear,
       the dropped write has not landed, no row AR names a row of the run
       before, then two jobs on a new ring
     - F1
   * - ``reset_pulse_lengths``
     - resets of 1, 2 and 3 edges under row traffic, each with a read and a
       write in its first cycle and followed by a job on a new ring
     - F1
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
     - the performance workload at pooling 20 and 32, latency 192 and 480,
       and at pooling 1 against the ceiling of the accumulator and write
       ports
     - R9, R11
   * - ``random``
     - everything at once at moderate rates
     -
   * - ``reg_edges``
     - the sweep flag after reset, counted from the core's first edge out
       of reset, ignored address bits, writes without their byte strobes,
       an idle ring, a second abort during an abort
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
       row it did not evict then hits in a job whose reads return only after
       its last lookup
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
   * - ``inter_out_full``
     - four Gram jobs of F = 2, one for each diagonal and output width, so a
       sample is one result beat and its status word. AWREADY and WREADY
       are held low for 1,000 cycles at a time, each hold starting one cycle
       later after an interaction burst than the last, until the result
       queue's data and meta FIFOs were both seen full. It fails if they
       never were.
     -
   * - ``format_modes``
     - a job of 48 direct tables and one of 48 hashed tables, each with
       every format, pooling mode and policy once, and every legal R of
       each format across them
     -
   * - ``format_mixed``
     - tables of each format and, for each, a second table on the same rows
       in another format and mode, with hot IDs so one read serves bags of
       two formats and modes; then a job of drawn formats. It fails without
       a merge.
     -
   * - ``format_df``
     - features with Df of 0, 1, 63, 64, C and C + 1 on every format, at
       R = 2 and R = 1
     -
   * - ``format_bad_tables``
     - INT4 tables of R = 4 and R = 5, F of 0, 24, 25 and 31, reserved bits
       of byte 31, and features of R beats on INT4 tables and 2R beats on an
       INT8 row-wise table
     -
   * - ``format_headers``
     - row-wise tables with every header class; NaN and both infinities in
       the scale and in the bias pinned on rows that several bags want. It
       fails unless such a row was read fewer times than bags asked for it.
     -
   * - ``format_clamp``
     - rows pinned whole so terms fall at both clamp limits, one beyond and
       on ties of both signs, weights of 64 and -128 on terms of 2^15 and
       2^14, and one NaN row; ``CNT_DQ_CLAMP`` and ``ERR_QPARAM`` read back
       against the model, then cleared
     -
   * - ``format_cache``
     - INT4 and row-wise tables with all-way masks and hot rows, three jobs
       that keep the cache; it fails without a hit
     -
   * - ``format_inter``
     - interaction jobs whose features draw every format and Df below
       Rf * 64
     -
   * - ``format_cross4k``
     - two direct tables of each of INT4, INT8 row-wise and INT4 row-wise
       with row 0 one to four beats below a 4 KB boundary, so a row-wise
       header beat can make the first half alone; it fails unless a row of
       each format was read across the boundary
     -
   * - ``format_row_err``
     - row-wise tables of few rows so most rows serve several bags; SLVERR
       or DECERR on the header beat of five shared rows and on a later beat
       of five more, half of them with a non-finite header too, and four
       shared rows with a non-finite header alone. It fails without a merged
       read of a failed row, a ROW_ERR bag or a ROW_QPARAM bag.
     -
   * - ``format_wdog``
     - a 400-cycle watchdog against latencies of 340 to 480 cycles on INT4
       and row-wise tables, one row in eight at three times the watchdog and
       half of the slow row-wise rows with a NaN bias; it fails without a
       ROW_TIMEOUT bag
     -
   * - ``format_abort``
     - the ``abort`` case on INT4 and row-wise tables: an abort with almost
       every read outstanding, then a job that must be checked bag by bag;
       it fails without an ABORTED record
     -
   * - ``format_reset``
     - a reset with half the read IDs outstanding on INT4 and row-wise
       tables, then a new ring and a job checked bag by bag
     -
   * - ``format_int4_repeat``
     - bags of one ID on an INT4 table of R = 4, so every read serves up to
       32 bags and the walker takes two passes a beat for each; it fails
       unless the requests reach MAX_FANOUT a read. Run at the default
       parameters and at ``CACHE_KB`` 0, where the bound is tightest.
     - F3
   * - ``format_int4_one_row``
     - bags of one INT4 or INT4 row-wise row of R = 1 to 4. It counts the
       pool's passes against 2R for each good bag and the embedding beats
       against 2 * Rf a bag, and fails if the pool takes a pass in more than
       half of the cycles or the row port is busy in more than a quarter.
     - F3
   * - ``format_error_workload``
     - ``error_workload`` with every format drawn, every header class, 1% of
       row-wise rows with a non-finite header and 20% of features with a Df
       below C; it fails without a malformed, a ROW_ERR or a ROW_QPARAM bag
     -
   * - ``format_bandwidth``
     - the ``bandwidth`` workload on INT8 row-wise rows of R = 2
       (``+FMT=2``) or INT4 row-wise rows of R = 1 (``+FMT=3``)
     -
   * - ``format_merged_nonfinite``
     - four direct row-wise tables of six rows, three of them with NaN or
       an infinity in the scale or the bias. The bags of even samples read
       all three and those of odd samples only finite rows, and reads take
       400 to 500 cycles, so two bags of a sample meet on each open read. It
       fails unless every flagged row was read fewer times than bags asked
       for it.
     -
   * - ``format_qparam_causes``
     - two direct row-wise tables under the error policy with a 400-cycle
       watchdog. Every bag of eight IDs reads a row with a non-finite header
       and, by its place in the job, an ID out of range, a row answered with
       SLVERR, a row three watchdogs late, an ID beat answered with SLVERR,
       all four or none. It fails unless the model gives ROW_QPARAM alone,
       with each of RANGE, FETCH, ROW_ERR and ROW_TIMEOUT, and with all four.
     -
   * - ``packed_modes``
     - packed jobs of every pooling mode and policy on hashed and direct
       tables with a fifth of the varints overlong; it fails without a good
       bag of each mode, of each indexing and a weighted item
     -
   * - ``packed_formats``
     - packed jobs on tables of every row format with Df below C; it fails
       without a good bag of each format
     -
   * - ``packed_cache_keep``
     - eight packed jobs on one table set with all-way masks, hot IDs and
       keep cache, at 256 and 64 KB
     -
   * - ``packed_inter``
     - ``inter_random`` with packed IDs, row and stream errors at a rate
     -
   * - ``packed_lengths``
     - varints of random lengths from their shortest to 10 bytes, IDs far
       from the one before, repeats and IDs out of range under the zero and
       clamp policies; it fails without a good varint of each length 1 to
       10, a tenth byte of 0x01, a negative delta and a sum that wraps
     -
   * - ``packed_ten_byte_runs``
     - 24 to 32 samples of eight bags of one ID in a 10-byte varint on
       hashed tables; it fails below 100 good bags of one ID or with a
       shorter varint
     -
   * - ``packed_ranges``
     - ranges that step back, junk ranges of bags that read no IDs, bad
       tables, malformed offsets and empty bags; it fails without a step
       back or a junk range
     -
   * - ``packed_raw_mix``
     - raw and packed jobs in turn, so each follows the other
     -
   * - ``packed_bandwidth``
     - the ``bandwidth`` workload with packed IDs
     -
   * - ``packed_rate``
     - five raw and five packed jobs of 64-byte rows with varints of 3
       bytes (``+VARINT=3``) or 10 bytes on hashed tables (``+VARINT=10``)
     -
   * - ``packed_limits``
     - bags of 0, 1 and 1,024 IDs, 1,024 ten-byte varints (10,240 bytes)
       read in many bursts and across 4 KB lines, and a last range that
       ends at L, or one byte past it in a second job; then 32 small jobs
       with the stream starting at every byte of a beat
     -
   * - ``packed_validation``
     - byte lengths of n - 1, n, 10n and 10n + 1, BAD_TABLE with BAD_IDS,
       BAD_OFFSETS over BAD_LEN and BAD_IDS, BAD_LEN over BAD_IDS, o rising
       while b falls and the reverse, o past N, and an error on a pair beat
       over a bad byte length (FETCH) and over a bad table (BAD_TABLE),
       with good bags after each
     -
   * - ``packed_decode``
     - a varint of 11 bytes, tenth bytes of 0x02 and 0xFF, a range cut
       inside a varint whose tail starts the next bag, one varint fewer
       and one more than n, a stray byte, ten ten-byte varints that end a
       bag of 10 at a beat end or inside a beat, and a last range cut inside
       a varint at the end of the stream or before it, each followed by a
       good bag. A last bag of two IDs has the range 0x80 0x80, ending in
       the last byte of the last beat read.
     - V1
   * - ``packed_gaps``
     - bag 0 in bytes 0 and 1, bag 1 of one ID in bytes 2 to 13 (BAD_IDS),
       bag 2 in byte 14; a BAD_OFFSETS bag that steps back to beats before
       the last beat read and one that steps back inside it; 16 bags of one
       ten-byte varint; a bad table, BAD_LEN and BAD_IDS between good bags;
       random jobs with junk ranges and steps back. It fails without a good
       bag after a step back and after each of BAD_TABLE, BAD_OFFSETS,
       BAD_LEN and BAD_IDS.
     - V2
   * - ``packed_stream_err``
     - a bag of one ID holding 0x02 and one or two more bytes, and a bag
       whose second varint has a tenth byte of 0x02, with the break on a
       beat boundary and an error beat before it, at it, after it or on
       leftover bytes only. One of them also has a failed weight beat
       (BAD_IDS and FETCH). The bags beside them share the failed beats.
     - V3
   * - ``packed_long_broken``
     - a bag of 1,024 ten-byte varints broken at its first by a tenth byte
       of 0x02 or an eleventh byte, between good bags, with row and stream
       latency 192 or 480 +/- 64 cycles (``+LAT``)
     - V4
   * - ``packed_abort``
     - an abort once the ID stream has delivered 40 to 160 beats of a range
       of 1,024 ten-byte varints; it fails without an ABORTED record, and
       the packed job after it must be exact
     -
   * - ``packed_reset``
     - a reset of one edge while the ID stream delivers ranges of 300 to
       1,024 ten-byte varints, a read and a write in the first cycle after
       it, then two packed jobs on a new ring
     -
   * - ``packed_error_workload``
     - ``error_workload`` on packed jobs: 1% malformed bags, half of them
       malformed varints of five kinds, 1% of row reads and of ID and weight
       beats failing, an abort under traffic. It fails without a malformed
       range and without a BAD_IDS, a FETCH and a ROW_ERR bag.
     -
   * - ``stall_mix``
     - six jobs, every third an embedding job and the others interaction
       jobs with a projection of up to 32 columns, 4 to 8 samples of 2 to
       10 features, without errors, under the stall runs of the list line;
       it logs the stall cycles and longest run of each channel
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
       run, and ``CNT_JOBS`` checked above 2^16. ``COAL_COUNT`` is 65,535
       until index 65535, so ``JOB_DONE`` must stay clear through the bulk
       and be set by the next job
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
   * - ``b_hold``
     - five interaction jobs of 14 to 16 samples and 6 to 8 features while
       the B responses of the status and interaction IDs (or those of
       ``+B_HOLD_MASK``) are held for 30,000 of every 36,000 cycles, and a
       check that 16 bursts of each held ID waited for B at once
     -
   * - ``inter_abort_reads``
     - two projection jobs with dense and weight data 400 cycles late, and
       an abort while both reads still have beats to come
     -
   * - ``inter_abort_tile``
     - an abort up to one pass after the first interaction write, while the
       tile runs the sample's projection passes
     -
   * - ``inter_abort_writer``
     - AW and W held from the first interaction write, and an abort once
       beats of a burst whose last beat is not in have waited 32 cycles in
       the writer
     -
   * - ``inter_abort_ring``
     - B of the interaction bursts held until the tile has a pass ready and
       no room in its result ring, then an abort (two row blocks a sample)
     -
   * - ``counter_wrap_bags``
     - counters preloaded to 2^32 - 1, then jobs with every bag cause, a bad
       descriptor, a failed descriptor read, a record write error, merges,
       row holds and cache traffic, and last a write error
     -
   * - ``counter_wrap_inter``
     - the same with two tile-bound projection jobs (samples, tile stall)
     -
   * - ``counter_wrap_sat``
     - the same with saturating pooling and INT8 interaction, for
       ``ERR_SAT`` and ``ERR_INTER_SAT``
     -
   * - ``counter_bad_ids``
     - packed jobs whose bags get BAD_IDS in validation and in decoding,
       some with a bad table or a failed weight beat; ``ERR_BAD_IDS``
       against the model's count of both kinds, then after ``CLR_COUNTERS``
     -
   * - ``cache_keep_race``
     - a job on a moved table set that asks to keep the cache, announced
       once the previous job is resident, so its first lookup follows the
       previous job's last without a gap
     -
   * - ``read_write_race``
     - a register read whose AR comes from two cycles before to three
       cycles after the later of a write's AW and W, on ``COAL_TIMER`` and
       on the W1C bit ``ABORT_DONE``, against the old or the new value
     -
   * - ``stripe_limits``
     - striped tables of 1, 2 and 2^32 rows, hashed and direct, the clamp
       row of striped tables with odd and even row counts, a port-1 table
       of 2^32 rows, and port-1 offsets of 0, just below 2^32 - 1 and
       2^32 - 1, the last with port-1 addresses that pass 2^64
     -
   * - ``stripe_cross4k``
     - rows of 3, 5 and 7 beats on port 1 and striped with bases just below
       a 4 KB line; at least one split read required on each port
     -
   * - ``stripe_keep``
     - pairs of jobs in flight together on copies of one cached table set,
       the second asking to keep the cache, with the port-1 offset or the
       places changed or kept between them
     - S2
   * - ``stripe_queues``
     - ``ARREADY`` held low for 3,000 cycles on both ports, then on port 1
       alone and then on port 0 alone, with striped and port-1 tables
     -
   * - ``stripe_bandwidth``
     - the bandwidth workload on striped, port-1 or port-0 tables, with or
       without the half-rate cap
     -
   * - ``ports_poison``
     - rows poisoned with SLVERR and DECERR, on every beat or on the last
       beat alone, on port 1 alone (``+POISON_PORTS=2``) or on both ports,
       with tables on port 0, on port 1 and striped
     -
   * - ``ports_lost``
     - the row of the eighth first burst on each port (``+LOST_AT``) is
       never answered, under a watchdog of 2,000 cycles. Every job must
       finish while those reads are still open and the other port must take
       beats meanwhile. The reads are then answered and drained. With
       ``+PAIRS=n`` the rows lost are those of first bursts that leave both
       ports in the same cycle, under ARREADY stalls, until n such cycles
       are found
     - P3
   * - ``ports_abort_queues``
     - striped tables, ARREADY low on both ports for 2,000 cycles from the
       doorbell, then an abort, with ARREADY back 100 cycles later. At most
       three ARs on each port from the second edge after the abort write,
       idle within 2,000 cycles of the last response, ABORTED records, no
       ARVALID after ``ABORT_DONE``, then a new job
     - P5
   * - ``ports_abort_slices``
     - the same checks, with the abort in a cycle in which every row port
       holds a beat with RREADY low behind hot rows of large fan-out
     - P5
   * - ``ports_reset``
     - resets of 1, 2 and 3 edges while both ports have reads outstanding
       and take beats, each with an ID read and a doorbell in the first
       cycle after it. No master VALID while ``ENABLE`` is clear, no row AR
       on either port for a row of the run before, and the doorbell's job
       once the ring and ``ENABLE`` are written. With
       ``+RESET_AFTER_RECORD`` each reset follows the first job's record
     -
   * - ``ports_stall_ar``, ``ports_stall_r``
     - ARREADY low, or RVALID withheld, on port 1 for 4,000 cycles
       (``+HOLD``) while three jobs run: one on port 0, one with a port-1 and
       a striped table, one on port 0. The first must finish during the
       stall. Port 0's beats a cycle in the stall and each later job's time
       to finish after it are printed
     -
   * - ``ports_error_workload``
     - the error workload with tables on port 0, on port 1 and striped,
       random error beats and poisoned rows on each port, then an abort
       under traffic
     -
   * - ``ports_places``
     - one table of each place in every job, read after ``CONFIG2``. Every
       bag of place 3, and in the one-port build of places 1 and 2, must be
       BAD_TABLE, and no other bag
     - P1

The ``inter_abort_*`` cases run two projection jobs, abort at their point
and then run one more projection job, at the default parameters and at the
smallest corner. Each checks that ``ABORT_DONE`` comes within 2,000 cycles
of the last row or 256-bit response or of the release of the held channel,
whichever is latest, and that the engine is then idle. After the abort the
only writes allowed are the status records, written before ``ABORT_DONE``,
and bursts whose AW or first W beat was offered before the abort took
effect. Nothing is written between ``ABORT_DONE`` and the next descriptor
read. The first job's record must say ABORTED, and the last job must be
exact. Each case also requires its cover point, counted by a tap bound
beside the checker (``dv/tb/vd_cover_taps.sv``), and logs it as a
``COVER_POINT`` line.

The packed error cases shape each job bag by bag. A bag gets its n, and
its range is coded from IDs drawn for a varint length or written byte by
byte, then the stream is moved so that a chosen byte lands at a chosen byte
of a beat or just before a 4 KB line. Error responses come from address
ranges, so every read of a failed beat fails. Each case states the outcome
it means for its key bags (causes, the decoding event and its item), and it
fails when the model's outcome differs, so a stream built wrongly cannot
pass unnoticed. ``packed_abort``, ``packed_reset`` and ``packed_long_broken``
also run at the smallest corner, and ``packed_long_broken`` relies on
``vd_top_sva.a_oldest_bound``, which every top-level case runs.
``counter_bad_ids`` takes its expected count from the model's outcomes
rather than from the status words, and ``ERR_BAD_IDS`` is not in the
counter backdoor, so no case preloads it.

The ``counter_wrap_*`` cases preload the counters through a testbench
backdoor on the register file's counter array (``u_regs.count_reg``). A
marker in each slot first shows which register reads it. From then on a
counter register reads as its count since the preload, so every counter
check of the testbench still holds while the counter passes 2^32. At the end
each counter that saw an event must read below the preload. Any case can run
this way with ``+PRELOAD_COUNTERS=1``, and ``+WRAP`` names the counters that
must wrap (``top_counter_wrap_cache`` does this for the cache counters with
``cache_race``). ``ERR_SAT`` and ``ERR_INTER_SAT`` are not in that array, so
``counter_wrap_sat`` fails until the backdoor reaches them. The internal
count of completions toward ``COAL_COUNT`` and the coalescing timer have no
register and are not preloaded.

The stall cases run ``stall_mix``, or an older case, under stall runs that
fill the queues behind a channel. A chance of 2% with runs of up to 1,200
cycles keeps a channel stalled about 90% of the time, in stretches long
enough for the engine to back up.

.. list-table::
   :header-rows: 1
   :widths: 30 38 32

   * - Lines
     - Stalls
     - Queues it fills
   * - ``top_stall_write``, ``top_min_stall_write``, ``cov_stall_write``,
       ``cmin_stall_write``
     - AW and W 2% (runs up to 1,200), B 2% (up to 1,500), row AR 2% (up
       to 300)
     - writer's command FIFO, interaction output's data and meta FIFOs,
       tile's beat FIFO and result handshake, miss tracker's AR queue
   * - ``top_stall_read``, ``top_min_stall_read``, ``cov_stall_read``,
       ``cmin_stall_read``
     - 256-bit R latency 600 to 900, R 2% (up to 200), row R 2% (up to 200)
     - tile's result handshake
   * - ``top_stall_desc_ar``
     - 256-bit AR 2% (up to 200)
     - the record's ``cycles`` count while the descriptor read waits for
       ARREADY
   * - ``cov_stall_ring``, ``cmin_stall_ring``
     - ``inter_gram`` with F + 1 = ``TILE_DIM`` and P = 256, AW and W 2% (up
       to 1,200)
     - tile's result ring, so that passes wait for room
   * - ``cov_stall_dense``, ``cmin_stall_dense``
     - ``inter_dense_race`` with 256-bit R latency 1,000 to 1,500
     - dense reader's queue of four reads
   * - ``cmin_stall_emb``
     - ``random`` without errors, W 1% (up to 3,000)
     - fetcher's bag FIFO at the smallest corner
   * - ``top_min_inter_out_full``, ``cmin_inter_out_full``
     - ``inter_out_full``: AW and W held for 1,000 cycles at a time
     - interaction output's data and meta FIFOs at the smallest corner
   * - ``top_b_hold_*``, ``cov_b_hold_*``, ``cmin_b_hold_*``
     - B of chosen write IDs held for long stretches
     - writer's B queues and interaction command FIFO, tile's descriptor
       FIFO

Every stall case is checked bit-exact against the reference model. A
record's ``cycles`` field counts from the job's launch, when the engine
requests its descriptor read (specification, Status record). Under long
ARREADY stalls the read waits behind the reads ahead of it, so the testbench
bounds the launch by the first cycle of the gapless run of AR offers that
ends with the descriptor's handshake (``top_stall_desc_ar``).

The cache cases take the cache size from ``-GCACHE_KB`` on their list line.
One case runs ``modes`` with other row data (``+ROW_SALT``), and
``top_xstart_smoke`` starts the design from unknown values instead of a
random two-state value.

Row ports
~~~~~~~~~

The reference model places every row by its table's ``place``, the job's
``row1_offset`` and the row index, as the specification's section Row ports
and placement gives it, and the scoreboard fills each port's memory with
the rows placed there. Pooled results do not depend on the place, but the
row bytes do, since each port is a memory of its own. A row read on the
wrong port, at a wrong address or as the wrong number of beats therefore
fails at its AR, and a cache line kept across a change of offset or place
fails the embedding check. The models also check the rules across ports:
an ARID never outstanding on both, the second half of a split read on the
first half's port, and at most ``NUM_READS`` reads on both together. The
expected outcome of a read follows the watchdog's counted cycles, which
pause only when a port holds a beat and neither port takes one.

Most lines reuse older cases with ``+PLACES`` and ``+ROW1_KINDS``. Every
such line fails unless it produced good bags of each place it draws that
the design serves, BAD_TABLE bags of each place it does not, and row reads
on each port a good bag needed. ``top_one_port_places`` runs every place on
the one-port build (``-GROW_PORTS=1``), where places 1 and 2 are bad tables,
and the testbench checks every cycle that port 1's outputs stay low while
its inputs change. ``top_counter_wrap_ports`` runs ``counter_wrap_bags``
with striped and port-1 tables and requires ``CNT_ROW1_AR``,
``CNT_ROW1_BEATS`` and ``CNT_ROW1_HOLD`` to pass 2^32. Every case checks
the three port-1 counters against the model's own bus counts at its end,
and every abort logs the row ARs that each port took after it.

The ``ports_*`` cases run in both builds. Their lines in ``top.list`` use
the default build and those in ``top_one_port.list`` the one-port build,
where the checks on port 1 are left out. That list also runs ``smoke``,
``modes``, ``policies``, ``hash``, ``format_modes``, ``format_mixed`` and
``packed_modes`` with every table on port 0, and ``make test`` runs it with
the other lists.

A lost read gets a latency far beyond the case. It is answered once the
case has seen every job finish, so that the engine can drain it and reach
idle. Port 0's model takes each edge before port 1's, so ``ports_lost``
finds a pair when port 1 accepts a first burst at the edge at which port 0
accepted one, and holds port 0's read back after the fact.

The ``ports_stall_*`` cases keep to in-order issue and retirement. A read
waits behind a port-1 read whose queue is full, and a bag retires only after
the bags ahead of it, so only the bags ahead of the first port-1 request can
finish during a stall. The cases require those to finish and print the rest.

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

The ``stripe_bandwidth`` case runs the same five jobs with every table
striped (``+PLACE=2``, the default), on port 1 (``+PLACE=1``) or on port 0,
each job with a port-1 offset of 1 to 2^16 - 1 pages. Busy counts the beats
of both ports together over the same window, as the specification does for
two ports. The case prints ``MEASURE row_busy_W_pP_lL`` and each port's share
of those beats as ``MEASURE row_share_port0_W_pP_lL`` and
``MEASURE row_share_port1_W_pP_lL``, where W names the workload. Without a
cap the ``striped`` and ``port1`` workloads have the targets of release 1.2.
With ``+HALF`` each port's memory gives at most one beat every two cycles.
The case then runs the ``striped_half`` workload, which must meet 0.88 at
192 cycles and 0.80 at 480, and after it the ``port0_half`` workload in the
same run, which one port at half rate holds to 0.5 and which is only
reported. ``make test`` runs the capped case at pooling 20 and 192 cycles
and at pooling 32 and 480 cycles, and the striped and port-1 workloads
without the cap at pooling 20 and 192 cycles. The other combinations run in
``make test-long``.

Measured on the current design (busy, and port 1's share of the beats in
parentheses):

.. list-table::
   :header-rows: 1

   * - Workload
     - p20 l192
     - p20 l480
     - p32 l192
     - p32 l480
   * - striped, both ports at half rate
     - 0.9363 (0.491)
     - 0.9452 (0.501)
     - 0.9605 (0.499)
     - 0.9555 (0.501)
   * - port 0, at half rate (reported only)
     - 0.4978
     - 0.5000
     - 0.5000
     - 0.5000
   * - striped, no cap
     - 0.9520 (0.499)
     - 0.9517 (0.505)
     - 0.9694 (0.503)
     - 0.9690 (0.495)
   * - port 1, no cap
     - 0.9508
     - 0.9520
     - 0.9695
     - 0.9692

The ``bandwidth_corner`` case runs the same workload at other corners
(``make test-long``). A read holds its ID for at least its latency and its
beats, so by Little's law ``NUM_READS`` IDs carry at most ``NUM_READS * R /
(L + R)`` beats a cycle, with R = 2 and L the mean latency. This bound is
0.33 at 192 cycles and 0.13 at 480 for 32 reads, 0.66 and 0.27 for 64, and
1 and 0.53 for 128, so only 128 reads or more can reach 88% at 192 cycles
and only 256 can reach 80% at 480. The case fails a share above the bound,
and below the target wherever the bound reaches the target.

The ``format_bandwidth`` case runs the same five jobs on INT8 row-wise rows of
R = 2 (``top_bw_rw8_*``) or INT4 row-wise rows of R = 1 (``top_bw_rw4_*``).
It prints ``MEASURE row_busy_rwN_pP_lL`` and ``MEASURE pool_pass_rwN_pP_lL``
over the same window. The pool's figure counts the cycles in which
``vd_pool.pass_taken`` is high, tallied by a tap in ``vd_cover_taps.sv``. The
INT8 row-wise runs fail on the row port's figure and the INT4 row-wise runs
on the pool's, below 0.88 at 192 cycles or 0.80 at 480. Both fail a pool
share above L/(L+1) and a row port share above that bound, halved for INT4
rows. Pooling 20 and 32 run in ``make test``.

The ``packed_bandwidth`` case runs the ``bandwidth`` workload with packed IDs
and prints ``MEASURE row_busy_packed_pP_lL``, with the same targets, at pooling
20 and 32 and 192 and 480 cycles (``top_bw_packed_*``). The ``packed_rate``
case runs five raw jobs and then five packed jobs of 64-byte rows at pooling
20 and 192 +/- 64 cycles, each set measured over its jobs 2 to 5, and prints
``MEASURE row_busy_raw_vV_pP_lL`` and ``MEASURE row_busy_packed_vV_pP_lL``.
It fails when the packed figure is more than one percentage point below the
raw one. Its varints are all 3 bytes on direct tables of 1M rows, whose
zigzag deltas fit in 21 bits, or all 10 bytes on hashed tables with 64-bit
IDs. Both cases print the ID stream's bytes read per ID, the R beats on
stream ID 2 times 32 over the IDs, as ``MEASURE id_bytes_per_id_*``.

Measured on the current design:

.. list-table::
   :header-rows: 1

   * - Line
     - Row port busy
     - ID bytes read per ID
   * - ``top_bw_packed_p20_l192``
     - 0.9522
     - 2.989
   * - ``top_bw_packed_p20_l480``
     - 0.9516
     - 2.994
   * - ``top_bw_packed_p32_l192``
     - 0.9699
     - 2.990
   * - ``top_bw_packed_p32_l480``
     - 0.9693
     - 2.988
   * - ``top_packed_rate_v3``, raw and packed
     - 0.9493 and 0.9490
     - 8.008 and 3.008
   * - ``top_packed_rate_v10``, raw and packed
     - 0.9492 and 0.9488
     - 8.005 and 10.006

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
     - 54.0% (``make test``)
   * - pooling 20, P = 16
     - 0.00% (``make test``)
     - 78.3% (``make test``)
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
``inter_budget`` jobs ran at 1,542 cycles a sample for the Gram matrix alone
(budget 1,636, ``make test-long``), 2,564 with P = 16 (budget 2,660, ``make
test``) and 9,224 with P = 16 on the 8 x 8 tile (budget 9,316, ``make
test``).

The ``inter_budget`` case measures the mean spacing of sample completions
(the AW of each sample's last block) after the first sample, and fails above
1.1 times the specification's block passes of D cycles plus 100. Its job is
tile-bound, since retirement brings a sample in far less than the tile's
passes, so it also fails if ``CNT_TILE_STALL`` stays below a quarter of the
passes' cycles for every sample after the four feature banks. That keeps the
stall target from passing on a counter that never counts.

Features and limits
-------------------

We read the README's feature list and every limit of the specification
against the tests. Each feature below has top-level cases that check its
outcome against the reference model, and the bound checkers follow the same
feature inside the design in every run.

.. list-table:: Features and their tests
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Cases and checks
   * - register file, ring, doorbell, consumer index, abort, interrupts
       with coalescing, watchdog and counters
     - ``regs``, ``reg_edges``, ``ring_edges``, ``ring_wrap``, ``coalesce``,
       ``coal_edges``, ``w1c_race``, ``read_write_race``, ``clear_live``,
       ``disable_live``, ``wdog_race``, ``counter_wrap_*``; every case
       checks the counters, ``STATUS``, ``INT_STATUS`` and ``irq`` at its
       end
   * - outputs from flops, register slices at the pins, registered slave
     - the port flop check of ``make lint``; ``vd_axi_slice_sva`` on every
       slice; ``bandwidth`` (the row port's R slice passes a beat in 95% of
       the cycles); ``read_write_race`` and ``regs`` for the registered read
       address
   * - two jobs in flight with double-banked tables
     - ``two_jobs`` (second descriptor read before the first record);
       ``bandwidth``, whose window spans four job boundaries
   * - offset validation and ID and weight reads by address range
     - ``malformed``, ``bag_extremes``, ``bad_tables``, ``stream_err``,
       ``read_once``
   * - hashed and direct indexing with the three policies
     - ``hash``, ``policies``, ``modes``
   * - hot-row cache
     - ``cache_mix`` (sizes, masks, digest equal at every size),
       ``cache_lines`` (every line length fills the array), ``cache_race``
       (pins), ``cache_cut_*`` (fills cut by errors, expiries and aborts),
       ``cache_one_way``, ``cache_keep``, ``cache_keep_invalid``,
       ``cache_keep_abort``, ``cache_keep_reset``
   * - out-of-order sequencer, in-order retirement of up to 64 bags, abort
       generations, credit reserve
     - ``repeat_ids`` (64 bags in flight), ``abort``, ``merge_abort``,
       ``corner_abort_full_oldest``; ``vd_top_sva`` retirement order and
       ``vd_mshr_sva.a_entry_reserve``
   * - miss tracker: merging, fan-out walker, watchdog, abort staleness
     - ``poison``, ``merge_first_beat``, ``merge_expiry``, ``merge_abort``,
       ``merge_realloc``, ``wdog_race``, ``long_bag_wdog``,
       ``cover_fanout_limit`` (coverage lists)
   * - pooling modes, forwarding and requantization
     - ``model_vectors``, ``modes``, ``repeat_ids`` (one row twice in a
       bag), ``bag_extremes``
   * - feature interaction and projection on the 16x16 and 8x8 tile
     - ``inter_*`` cases, ``inter_gram_td8``, ``inter_proj16_td8``,
       ``inter_budget``, ``inter_stall``
   * - status words, interaction status words, records, buffered write
       bursts
     - every case; ``vd_writer_sva.a_burst_buffered``, ``abort_write``,
       ``stall_mix`` under write stalls
   * - RAM macro grids with their own request copies
     - ``top_macros_*`` and ``ram_grid_*`` of the RAM unit list,
       ``ram_copies_checkers``
   * - row formats: INT4 and row-wise rows, FP16 scale and bias, Df,
       ROW_QPARAM, ``ERR_QPARAM`` and ``CNT_DQ_CLAMP``
     - ``model_vectors`` against NumPy, ``format_*``; every case checks
       ``ERR_QPARAM`` and ``CNT_DQ_CLAMP`` once a job of its run used a
       format
   * - row formats under row errors, the watchdog, abort, reset and 4 KB
       splits
     - ``format_row_err``, ``format_wdog``, ``format_abort``,
       ``format_reset``, ``format_cross4k``, ``format_error_workload``
   * - packed ID streams: offset pairs, varints and zigzag deltas, shared
       beats, BAD_IDS and ``ERR_BAD_IDS``
     - ``model_vectors`` against Python, ``packed_*``; every case with a
       packed job checks ``ERR_BAD_IDS``

``make lint-header`` compiles the C header with its layout checks and then
compares the specification's register map with the header and with the RTL
defines. It reads the offset, reset value and field positions of each
register from the table and fails on a register, field or value that is
missing or differs. The header has no access types, so those are checked by
``regs``, which also reads ``VERSION`` (0x00010200) through the register
slave at three parameter points. ``gate_reset`` reads it on the netlist.

The port flop check of ``make lint`` elaborates the top at both parameter
points with Yosys, flattens it and fails on any output bit that is driven
by anything but a flop or a constant. We tried it on a copy of the RTL with
``irq`` and ``s_axil_bvalid`` made combinational, and it named both. On the
shared machine it took about two minutes and 1.4 GB at the default
parameters and one minute at the smallest corner, which ``make lint`` runs
side by side.

.. list-table:: Limits and their checks
   :header-rows: 1
   :widths: 40 60

   * - Limit (specification section)
     - Check
   * - ``NUM_SLOTS``, ``NUM_READS``, ``CACHE_KB``, ``TILE_DIM`` at every
       legal value (Clock, reset and parameters)
     - the sweep of this plan; ``regs`` reads ``CONFIG0`` and ``CONFIG1``
   * - at most ``NUM_READS`` row reads, distinct ARIDs, no reuse before the
       last beat (Ports)
     - row port invariants of the scoreboard; ``vd_axi_rd_sva.a_id_free``;
       ``abort`` waits for ``NUM_READS`` - 16 outstanding
   * - ``MAX_FANOUT`` of 32 requests a read, and a request after the first
       beat gets its own read (Errors and containment)
     - ``vd_mshr_walk_sva.a_left_range``; cover ``c_fanout_limit``
       (``cov_cover_fanout_limit``, ``cmin_fanout_limit``);
       ``merge_first_beat``
   * - credit reserve of 8 entries and nodes
     - ``vd_mshr_sva.a_entry_reserve``, ``a_node_reserve``; cover
       ``vd_mshr_cam_sva.c_reserve_serves_oldest``
   * - return FIFO of 16 beats
     - ``vd_fifo_sva.a_count_range`` on the pool's return FIFO
   * - bag length up to 1,024 IDs
     - ``malformed`` (longer bags get BAD_LEN), ``bag_extremes`` and
       ``fetch_err_long`` (1,024-ID bags are good)
   * - up to 64 tables and 64 features; B up to 65,535
     - ``wide_job``, ``bad_desc``, ``big_job``
   * - post-reset sweep of ``NUM_READS`` + 8 cycles at most from the
       core leaving reset (Reset)
     - ``reg_edges``
   * - port flops held from the first edge that samples ``rst_n`` low to
       the core's last reset edge, nothing issued before a reset answered
       after it (Reset)
     - ``vd_top_sva.a_reset_ports_quiet``, ``a_reset_irq_low``; covers
       ``c_reset_pulse_1`` to ``c_reset_pulse_3``; ``reset_pulse``,
       ``reset_pulse_lengths``
   * - slave ready in the fourth cycle after reset, read sampled in the
       cycle after AR, write landing in the cycle after AW and W (Ports,
       Registers)
     - ``vd_top_sva.a_reset_slave_ready``; ``vd_regs_sva.reset_quiet``,
       ``read_sample_follows``; ``reset_traffic``, ``doorbell_first``,
       ``regs``, ``reset_pulse_lengths``, ``read_write_race``
   * - row bursts of at most 8 beats, 64-byte aligned, no 4 KB crossing
     - row port invariants of the scoreboard; ``vd_axi_rd_sva.a_ar_shape``,
       ``a_ar_page``; ``cross4k``
   * - 256-bit bursts of at most 32 beats, no 4 KB crossing, stream IDs,
       RREADY and BREADY high
     - 256-bit port invariants of the scoreboard; ``vd_writer_sva.a_aw_page``,
       ``a_bready_after_reset``; ``vd_top_sva.a_reset_stream_ready``
   * - AW only with its burst's data buffered
     - ``vd_writer_sva.a_burst_buffered``, ``a_inter_burst_buffered``
   * - every output from a flop (Port timing)
     - port flop check of ``make lint``
   * - ring of 2 to 2^15 entries, ``RING_LOG2`` of 0 idle, indices wrapping
       at 2^16 (Job ring and doorbell)
     - ``ring_edges``, ``ring_wrap``, ``reg_edges``
   * - two jobs in flight at most
     - ``vd_cmd_sva.job_bank_free`` (a job starts only in a loaded, idle bank
       of the two); ``two_jobs``
   * - records in ring order, after every B of their job; no output write
       after the record
     - ordering invariants of the scoreboard; the interaction record check
       of ``vd_top_sva``; ``b_hold``
   * - descriptor, feature map and table descriptor rules (Job descriptor,
       Table descriptor)
     - ``bad_desc``, ``bad_tables`` (each bad table breaks one of nine rules
       at random), ``hash`` (rows of exactly 2^32)
   * - interaction rules: F + 1 up to 32, P from 1 to 256, 64*R0*P up to
       65,536
     - ``inter_bad_desc``, ``inter_rows32``, ``inter_proj_odd``
   * - each cause marks exactly the bags of the table of Errors and
       containment
     - ``poison`` and ``corner_merged_error`` (every bag of a failed read),
       ``stream_err`` and ``fetch_err_long`` (FETCH), ``policies`` (RANGE),
       ``wdog_race`` (ROW_TIMEOUT), ``bad_tables``, ``malformed``,
       ``error_workload``; the outcome sets of the reference model
   * - the cases of Ordering and shared resources
     - ``repeat_ids`` (an ID twice in a bag), ``two_jobs``, ``ring_wrap``
       (a doorbell while busy), ``doorbell_first`` (during the sweep),
       ``regs`` and ``read_write_race`` (a read and a write in one cycle),
       every abort case (abort and ``ENABLE`` in one write)
   * - validation order and cause combinations (Streams, Status word)
     - status word check of the scoreboard; ``malformed``, ``stream_err``,
       ``bad_tables``
   * - INT32 lanes never overflow; mean reciprocal for 1 to 1,024 IDs
     - ``model_vectors`` against NumPy; ``bag_extremes``
   * - watchdog expiry between ``WDOG_CYCLES`` and
       ``9 * ceil(WDOG_CYCLES / 8) + NUM_READS`` counted cycles
     - outcome sets of the reference model in ``wdog_race``,
       ``merge_expiry``, ``long_bag_wdog`` and ``cache_cut_expiry``;
       ``vd_mshr_wdog`` proof (bounded)
   * - at most six 256-bit reads once an abort has started (Bounds)
     - ``vd_top_sva.a_abort_reads`` and the scoreboard's count, in every
       abort case
   * - at most five row ARs accepted once an abort has taken effect (Abort)
     - ``top_review_abort_slice_bound``, ``top_review_abort_slice_bound_min``
   * - at most two write bursts first offered after an abort (Abort)
     - ``inter_abort_*``
   * - idle within 2,000 cycles of the last response (Abort, Bounds)
     - every abort case, which fails above 2,000 cycles
   * - ABORTED records in ring order, ``ENABLE`` cleared, a second abort
       ignored, an abort with no job, a record written once when an abort
       races it
     - ``abort``, ``corner_abort_full*``, ``reg_edges``, ``regs``; the
       scoreboard's record check
   * - a stale read never delivers data
     - ``merge_abort``, ``cache_cut_abort``, ``inter_abort_reads``;
       ``vd_mshr`` proof (bounded)
   * - oldest bag complete within ``B`` cycles (Bounds)
     - ``vd_top_sva.a_oldest_bound`` in every top-level case
   * - row port busy at most L/(L+1) (accumulator port) and, for L = 1, 50%
       (write port)
     - ``bandwidth``, with ``top_bw_p1_l192`` at one-row bags
   * - tile passes of D cycles plus about 100 a sample
     - ``inter_budget``
   * - four feature banks; retirement held only while all are full
     - ``vd_top_sva.a_tile_stall_count`` and the feature bank assertion;
       ``vd_tile_fbuf`` proof
   * - dense reads at most four samples ahead, sample s only after s-3
       (Weights and ordering)
     - ``vd_inter_rd_sva.a_start_after_embeddings``, ``a_credit_bound``;
       ``inter_dense_race``
   * - weights loaded only after the previous projection job
     - ``inter_two_proj``; ``vd_tile_sva.a_no_load_while_reading``,
       ``a_projection_has_weights``
   * - 32-bit counters that wrap; ``COAL_COUNT`` up to 65,535 without a wrap
       of the completion count
     - ``counter_wrap_*``; ``ring_wrap`` sets ``COAL_COUNT`` to 65,535 and
       expects ``JOB_DONE`` only at the 65,535th completion
   * - ``COAL_TIMER`` of T sets ``JOB_DONE`` T + 1 cycles after the first
       uncounted completion
     - ``coal_edges``
   * - every ready and valid low from the first edge in reset
     - invariants of the scoreboard; ``vd_regs_sva.reset_quiet``
   * - hits only in the table's ways, one way a row, lines valid only after
       a clean fill (Hot-row cache)
     - ``vd_cache_sva.a_hit_in_mask``, ``a_one_way_valid``,
       ``a_commit_clean``; ``cache_mix``, ``cache_one_way``
   * - performance targets
     - ``bandwidth``, ``inter_stall``, ``error_workload``
   * - F from 0 to 24, R up to 4 for the INT4 formats, byte 31 bits 7:5
       zero, ``beats`` equal to Rf and Df up to C (Table descriptor, Feature
       map entry)
     - ``format_bad_tables``, ``format_df``; the generator's
       ``format_bad_pct``, ``int4_wide_pct`` and ``elems_over_pct``
   * - FP16 scale and bias of every class, F + 8 fraction bits, saturation
       at 2^31 - 1 (Arithmetic)
     - ``model_vectors`` (every exponent, F = 0 and 24, 65504, subnormals);
       ``format_headers``
   * - terms clamped to -2^21 and 2^21 - 1, once more after the weight,
       counted once
     - ``model_vectors``, ``format_clamp``
   * - output element e from position e + h, zero past Rf * 64 and at or
       above Df, never saturated
     - ``model_vectors``, ``format_df``, ``format_modes``
   * - ROW_QPARAM only from a good read, never with bits 0 to 2, on every
       bag of a merged read or a hit; ROW_ERR or ROW_TIMEOUT alone when the
       read failed or expired
     - ``format_headers``, ``format_merged_nonfinite``,
       ``format_qparam_causes``, ``format_cache``, ``format_row_err``,
       ``format_wdog``, ``format_error_workload``; the status word check of
       the scoreboard
   * - oldest bag within ``B`` with W, H and the return FIFO counted twice
       while an INT4 bag is in flight, and D added (Bounds)
     - ``vd_top_sva.a_oldest_bound``; ``format_int4_repeat`` at both cache
       sizes
   * - bags of one INT4 row: the pool takes a pass in at most half of the
       cycles and the row port is busy in at most a quarter, with 2 * Rf
       256-bit beats written a bag (Bounds, write port)
     - ``format_int4_one_row``
   * - row port busy at least 88% at 192 cycles and 80% at 480 on INT8
       row-wise rows, and the pool taking a pass in as many cycles on INT4
       row-wise rows (Performance targets)
     - ``format_bandwidth`` (``top_bw_rw8_*``, ``top_bw_rw4_*``)
   * - offset pairs at an 8-byte aligned ``offsets_addr``, the stream at any
       alignment, ``id_bytes`` read only with ``packed_ids`` (Job
       descriptor)
     - every ``packed_*`` case; the stream's first byte and length are
       drawn for each job, and raw jobs keep a random word at 0x3C;
       ``packed_limits`` at every byte of a beat
   * - packed bags of 0 to 1,024 IDs in n to 10n bytes, b up to L (Packed ID
       streams)
     - ``packed_limits``, ``packed_validation``; ``fetch_packed_directed``
   * - varints of 1 to 10 bytes with redundant forms, a tenth byte of 0x00
       or 0x01, zigzag deltas summed modulo 2^64 from 0 in each bag (Packed
       ID streams)
     - ``model_vectors`` against Python; ``packed_lengths``,
       ``packed_ten_byte_runs``
   * - pairs validated in the order of the raw offsets with BAD_IDS for a
       byte length outside n to 10n, BAD_IDS beside BAD_TABLE alone, and the
       decode outcome in byte order (Packed ID streams, Status word)
     - ``model_vectors`` for every event kind; the scoreboard on every
       packed bag; ``packed_validation`` for each cause against the later
       ones; ``packed_ranges`` for ranges that step back and junk ranges
   * - the first event in byte order decides a packed bag, and a failed byte
       after the n-th varint gives the n-th item FETCH (Packed ID streams)
     - ``packed_decode``, ``packed_stream_err``, ``fetch_packed_directed``
   * - a good bag starting in the last beat read for the previous good bag
       reads that beat once, and each bag sees the responses of its own
       reads (Packed ID streams)
     - the beat read check of the ``packed_*`` cases
       and of the fetcher's bench; ``fetch_packed_directed`` (a beat read
       twice, its first or its second read failing)
   * - one varint a cycle whatever its length, no idle cycle between
       adjacent good bags, a decided bag's items one a cycle
     - ``fetch_packed_perf``, ``fetch_packed_perf_short``
   * - an abort clears the decoder; the bounds hold for packed jobs (Abort,
       Bounds)
     - ``packed_abort``, ``packed_reset``, ``fetch_packed_abort``;
       ``packed_long_broken`` under ``vd_top_sva.a_oldest_bound``
   * - ``ERR_BAD_IDS`` counts bags with BAD_IDS of either kind
     - ``counter_bad_ids``, ``regs``; every case with a packed job
   * - the bandwidth targets with packed IDs, and packed jobs of 3-byte and
       10-byte varints within one percentage point of raw IDs (Performance
       targets)
     - ``packed_bandwidth`` (``top_bw_packed_*``), ``packed_rate``
       (``top_packed_rate_v3``, ``top_packed_rate_v10``)

After an abort at most five row ARs may still go out: two in the row port's
address slice, the second half of a split read, and the read in the miss
tracker's AR register, which may split too. ``review_abort_slice`` with
``+SLICE_BOUND=1`` (``top_review_abort_slice_bound`` and its smallest-corner
twin) counts the row ARs accepted from the cycle after the abort write's
handshake, when the abort takes effect, and fails above five. Both runs see
three, the slice's two and the miss tracker's one, whose entry is stale, so
its data is dropped.

Cover points
------------

The class-based testbench holds the functional cover points as covergroups
of its own (``vd_cover``), sampled from the bus monitors and from the
scoreboard's transactions: a bag when its status word is checked, a job
when its record is checked, a row read at its AR and at its last beat. Every
bin is listed by name, crosses are plain, and no bin depends on ``binsof``,
so the simulator that counts coverage sees every bin. The testbench also
prints each bin it sampled as a ``COVER_BIN`` line at the end of a run, for
the simulator that counts none. Levels of reads and
bags are relative to the parameters: ``one`` is 1, ``below_half`` 2 to N/2 -
1, ``half_to_full`` N/2 to N - 1 and ``full`` exactly N.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Covergroup
     - Sampled
     - Bins
   * - ``cg_table``
     - every checked bag of a valid table
     - ``cp_mode`` (sum, weighted, mean, max) x ``cp_rows`` (r1 to r8) x
       ``cp_index`` (direct, hashed) x ``cp_policy`` (zero_row, clamp,
       error), crossed as ``x_table``; ``cp_format`` (int8, int4, int8_rw,
       int4_rw) x ``cp_mode`` x ``cp_index`` x ``cp_policy`` as
       ``x_format``; ``cp_format_rows``, every legal R of each format
   * - ``cg_bag_length``
     - every checked bag with legal offsets
     - zero, one, short_2_19, pool_20_32, long_33_1023, max_1024
   * - ``cg_status``
     - every cause bit set in a status word
     - bad_len, bad_offsets, bad_table, range, fetch, row_err, row_timeout,
       row_qparam, bad_ids
   * - ``cg_result``
     - every status record read back
     - ok, bags_bad, bad_desc, desc_fetch, write_err, aborted
   * - ``cg_row_read``
     - the last beat of a row read that a bag in flight wanted
     - ``cp_resp`` (okay, slverr, decerr; the worst beat) x ``cp_merged``
       (one_bag, merged)
   * - ``cg_reads_outstanding``
     - every row AR, with the reads then outstanding
     - one, below_half, half_to_full, full (``NUM_READS``)
   * - ``cg_bags_in_flight``
     - every bag header, with the bags then in flight
     - one, below_half, half_to_full, full (``NUM_SLOTS``)
   * - ``cg_fanout``
     - every row of a table without a lookup, at the end of a test
     - one, few_2_7, many_8_31, limit_32
   * - ``cg_cache``
     - row reads and the cache counters
     - hit_one_way, hit_some_ways, hit_all_ways, miss_one_way,
       miss_some_ways, miss_all_ways, no_lookup_mask_none
   * - ``cg_inter``
     - every checked interaction job
     - ``cp_diag`` (without_diag, with_diag) x ``cp_output`` (int8, int32),
       ``cp_output`` x ``cp_proj`` (no_proj, p_multiple_of_tile,
       p_not_multiple), ``cp_rows`` (rows_2, rows_17, rows_32)
   * - ``cg_emb_sat``
     - every good bag
     - none, some_lanes, all_lanes
   * - ``cg_inter_sat``
     - every INT8 interaction sample without a dense error
     - none, some_values, all_values
   * - ``cg_abort``
     - every abort, at ``ABORT_DONE``
     - ``cp_reads_at_abort`` (below_200, from_200), ``cp_late_returns``
       (none, late_returns)
   * - ``cg_irq``
     - every rise of ``irq`` with only ``JOB_DONE`` enabled and
       ``COAL_COUNT`` above 1
     - by_count, by_timer
   * - ``cg_format``
     - every good bag of a valid table
     - ``cp_int4_passes`` (passes_2 to passes_8, 2R for INT4 rows),
       ``cp_realign`` (h4_one_word, h4_carry, h8_one_word, h8_carry: Rf of
       1, or more so an output word takes positions of the next),
       ``cp_elems`` (capacity_by_zero, capacity_given, one, below_capacity)
   * - ``cg_clamp``
     - every good bag with a clamped term in the model
     - high, low, weighted
   * - ``cg_qparam``
     - every status word with ROW_QPARAM
     - alone, with_other_causes
   * - ``cg_packed``
     - every varint of a good packed bag, and every packed status word
       with BAD_IDS
     - ``cp_varint_length`` (bytes_1 to bytes_10, tenth_byte_one),
       ``cp_bad_ids`` (range_below_n, range_above_10n,
       tenth_byte_above_one, varint_of_11_bytes, range_ends_inside,
       varint_missing, byte_left_over)
   * - ``cg_place``
     - every good bag, and every BAD_TABLE bag whose table breaks no rule
       but its place
     - port0, port1, striped, bad_place3, one_port_port1, one_port_striped
   * - ``cg_row1``
     - every job with a good table on port 1 or striped, as it is submitted
     - zero, nonzero, near_top (within 255 of 2^32 - 1)

Bags in flight are not visible at the ports. The testbench takes bag headers
and retirements from the checker bound to the top (the signals it already
follows) and counts headers less retirements, as the checker does. It also
uses the embedding address of each header to know which bags are in flight,
so a row read counts as merged when two or more bags in flight asked for its
row at some time between its AR and its last beat. That is the model's view
and not the engine's, which no port shows.

Requesters per read are not visible either. For a row of a table that no
lookup can serve, every request of a good bag was served by a read of that
row, and a read serves at most ``MAX_FANOUT`` requests, so the requests of
good bags divided by the reads of the row (rounded up) is a lower bound on
the busiest read. ``cg_fanout`` samples that bound, and the testbench fails
when it passes 32.

A cache hit is visible only in ``CNT_CACHE_HIT``. A miss bin is sampled at
every row read of a table with a nonzero mask, since only a miss reads
memory. A hit bin is sampled at the end of a test when ``CNT_CACHE_HIT`` is
nonzero and every table with a lookup had the same kind of mask.
``no_lookup_mask_none`` is sampled for every good bag of a table with a zero
mask, or of any table without the cache.

The format bins are the model's view. No cover property follows them inside
the design, and four would need a tap that does not exist yet: the pool's
two passes of an INT4 beat on consecutive cycles, the clamp count of a
pass at the pool, the readout's select of positions from the next
accumulator word, and the pool's handling of a beat flagged for
ROW_QPARAM while the walker fans it out to several bags.

An interrupt rise is put down to the count when the records written since
the previous rise reach ``COAL_COUNT``, and to the timer when they fall
short with ``COAL_TIMER`` set.

The requirements name five corner cases. Each has a directed test in
``dv/tests/top.list`` and a covergroup of one bin, sampled only when the case
is reached, and each test also fails if its case was not reached.

.. list-table::
   :header-rows: 1
   :widths: 26 46 28

   * - Test
     - Stimulus and checks
     - Cover point
   * - ``top_corner_hot_row``
     - one ID repeated inside a bag and across 64 bags in flight, with a
       throughput measurement
     - ``cg_corner_hot_row``: a row wanted by 32 or more bags in flight,
       one of which asks for it twice
   * - ``top_corner_merged_error``
     - two jobs of 32 samples on one table with two hot rows, SLVERR on the
       first beat of the hottest row and DECERR on the last beat of the
       next, fixed latency of 32 cycles; every bag that asked for either row
       must get ROW_ERR, every other bag is bit-exact
     - ``cg_corner_merged_error``: a read with an error response wanted by
       two or more bags in flight
   * - ``top_corner_bag_extremes``
     - one job with an empty bag and a bag of 1,024 rows, checked bit-exact
     - ``cg_corner_bag_extremes``: both in one checked job
   * - ``top_corner_abort_full``, ``top_corner_abort_full_oldest``
     - a first job of one 1,024-row bag and two jobs behind it, latency 1,500
       to 1,900 cycles, abort once ``NUM_READS`` reads are outstanding;
       idle within 2,000 cycles of the last row response, an ABORTED record
       for every job in flight, then a job after re-enable checked bit-exact
     - ``cg_corner_abort_full``: ``NUM_READS`` reads outstanding at the
       abort and row beats accepted after it
   * - ``top_corner_evict_race``
     - 4 hot and 40 cold rows of one cache set at 256 KB, slow cold beats and
       stalled writes, so hits wait while fills choose victims; every output
       is checked against the model, which has no cache, so it is bit-exact
       with the cache-off result
     - ``cg_corner_evict_race``: hits and evictions in a run on one set

``top_corner_abort_full`` starts with a 1,024-row bag because the miss
tracker keeps a credit reserve of eight entries for the oldest bag. With
bags of 16 to 24 rows the reads outstanding stopped at ``NUM_READS`` - 8,
and only an oldest bag with requests still to issue takes the last eight.
The case draws that bag's table at random, and at its seed the table has 38
rows. The 1,024 requests then share 38 reads and hold all 512 fan-out nodes
until rows return, so by the time younger bags take the entries the oldest
bag has no request left and the reads stopped at 248 on the design before
the port slices. On the current design the case reaches all 256 reads and
passes.
``top_corner_abort_full_oldest`` (and ``top_corner_abort_full_oldest_min``
at the smallest corner) runs the same abort with the first bag on one table
of 2^20 rows without repeated IDs. It fails unless that bag asks for at
least ``NUM_READS`` distinct rows, and it reaches ``NUM_READS`` reads at the
abort.
``top_cover_some_ways`` (run as ``cov_cover_some_ways`` in ``make coverage``,
like the other three) runs ``cache_mix`` with every mask at 0x6, so the
some-ways bins have a case, and ``top_cover_inter_rows17`` runs Gram jobs of
16 features, so F + 1 = 17 has one. ``top_cover_tables`` runs three jobs of
64 features, one table each, whose tables take each of the 192 cells of
``x_table`` once. ``top_cover_fanout_limit`` has 96 one-row bags ask for one
row with a latency of 1,500 cycles, so when the row is read three times each
read served exactly 32 requests.

The test plan's other points are reached by the directed tests above:
every descriptor rule and descriptor fetch error, a merge in the cycle of a
first beat, of an expiry and of an abort, an abort during a write burst, a
reset with reads outstanding, register accesses and a doorbell in the first
cycle after reset, the ring index, ``DOORBELL`` and ``CONSUMER`` through
65535 to 0, ``CNT_JOBS`` above 2^16, ``CLR_COUNTERS`` and a cleared
``ENABLE`` with row reads outstanding, a job of 65,535 samples, rows split at
4 KB and a read ID reissued to another row within 10 cycles of its last beat.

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
   * - ``make lint``
     - Verilator and slang on the design and the testbench, the C header
       with the register map check, the port flop check and the generated
       files (CI)
   * - ``make test``
     - the unit lists, ``dv/tests/tests.list``, ``dv/tests/top.list`` and
       ``dv/tests/top_one_port.list`` in the simulator (CI)
   * - ``make test-long``
     - the longer seeds, extreme knobs and corner bandwidth runs of
       ``dv/tests/top_long.list`` (outside CI)
   * - ``make test-verilator``
     - the cases of ``dv/tests/tests_verilator.list`` in the Verilator build
       that ``make coverage`` counts (CI)
   * - ``make coverage``
     - the runs of ``make test-verilator``, the cases of
       ``dv/tests/coverage.list`` at the default parameters, those of
       ``dv/tests/coverage_min.list`` at the smallest corner and those of
       ``dv/tests/coverage_one.list`` with one row port, then the coverage
       report (CI)
   * - ``make mutants``
     - the deliberate test bugs of ``dv/mutants/table.tsv``, each against
       its catching test (CI)
   * - ``make formal``
     - the seven SymbiYosys jobs of ``dv/formal`` (CI)
   * - ``make model``
     - the two Murphi protocol models (outside CI)

CI runs ``.ci/run``, which installs what is missing and then runs
``make lint test elab``, ``make mutants``, ``make formal`` and
``make test-verilator coverage``. The three Verilator builds start beside
the test command, and the proofs run beside the mutants, so that the long
serial ends of the builds and of the miss tracker's proof do not leave cores
idle. Every target runs as many jobs at once as the machine has cores
(``nproc``), or ``JOBS`` where it is given: test runs, lint runs, mutants and
formal jobs alike. The three Verilator builds of the testbench (default
parameters, smallest corner and one row port) take their compiles from one
job server of ``JOBS`` slots, and each splits its C++ into ``JOBS`` groups.

The testbench's Verilator build compiles the generated code that runs every
cycle at -O1 and the code that runs once at -O0. We chose this by measuring
one build of the default parameters in two groups, on a machine shared with
other jobs, with the CPU time of the compiles and of three runs:

.. list-table::
   :header-rows: 1
   :widths: 34 22 14 14 16

   * - Compile options
     - Compile CPU
     - ``smoke``
     - ``modes``
     - ``random``
   * - -O0 throughout
     - 245 s
     - 3.5 s
     - 7.6 s
     - 15.8 s
   * - -O1, run-once code at -O0
     - 614 s
     - 0.8 s
     - 1.6 s
     - 3.3 s
   * - -Os, Verilator's default
     - not finished
     - not run
     - not run
     - not run

At -Os the two groups of code that runs every cycle had taken 166 s and
170 s of CPU when we stopped them, against 39 s and 60 s at -O0 and 180 s
and 213 s at -O1. One of the eight groups of the former build had taken
474 s when it was stopped, in line with the 14 minutes a build used to take.
The first 17 runs of ``tests_verilator.list`` took 616 s of CPU at -O0, about
4.5 times what -O1 needs, so -O1 saves more run time than it adds compile
time. The largest file is the coverage
table's set-up function (7 MB), which takes 35 s of CPU at -O0 and bounds
the build from below.

We measured the CI steps on clean clones with an empty ``HOME`` on an
otherwise idle eight-core machine. For the two-core figure each step ran
under ``taskset`` on two cores of its own, four pairs side by side, and the
step times add up to the two-core run of ``.ci/run``. The eight-core column
is one whole ``.ci/run``:

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Step
     - Two cores
     - Eight cores
   * - ``make lint``
     - 58 s
     - 38 s
   * - ``make test``
     - 1,636 s
     - 608 s
   * - ``make elab``
     - 2 s
     - 3 s
   * - ``make mutants``
     - 234 s (69 rows)
     - 87 s (73 rows)
   * - ``make formal``
     - 59 s
     - 63 s
   * - ``make test-verilator coverage``
     - 1,072 s, without the report
     - 552 s, with the report
   * - ``.ci/run``
     - about 52 min, adding the report's few seconds
     - 1,351 s (22.5 min)

The two-core runs of the Verilator builds took 56 s and 37 s in Verilator
and 268 s and 236 s of C++ at the default and smallest parameters. The
SymbiYosys limits are wall-clock times, so a loaded machine can stop a proof
that passes on an idle one.

The table is older than release 1.0, whose cases, lint checks and mutant rows
it lacks. We timed the release's ``.ci/run`` as a whole, on clean clones with
an empty ``HOME``. With the steps one after another it passed in
30.9 minutes on six cores of an otherwise idle machine, which is why the
Verilator builds and the proofs now run beside other steps. In that form it
passed in 23.4 minutes on eight idle cores (its first minute overlapped the
end of a stopped run). Restricted to two cores with ``taskset``, while layouts and
equivalence checks ran on the other six, it passed in 73.0 minutes. That
run was of a commit without the last two fetcher assertions and without
mutant row 52, which add two assertions to every run and one row to
``make mutants``.

Each case runs from the lists below, with one line per seed and parameter
point. ``top_long.list`` holds longer seeds, extreme knobs, the bandwidth at
other corners and ``big_job`` at the smallest corner. A case whose run
passes about a minute moves there. The Verilator lists run the same cases
under Verilator, and the last column gives the longest run of each case in
``make test``. The rows of the ``inter_abort_*``, ``counter_wrap_*``,
``cache_keep_race`` and ``read_write_race`` cases were timed alone on a
machine loaded by other runs, where ``top_inter_abort`` took 75 s and
``top_counter_wrap_cache`` (``cache_race`` on preloaded counters) 42 s, so
they overstate an idle machine's times. The two ``reset_pulse`` cases were
timed apart from CI, three cases at a time on eight cores.
The cases of the covergroups, the corner cases, the skewed-traffic
comparison, the review and the cache's one-way and keep rules
(``top_cover_*``, ``top_corner_*``, ``top_zipf_rate_*``, ``top_review_*``,
``top_cache_one_way*``, ``top_cache_keep_invalid``) are not yet in the table.
The four ``top_cover_*`` cases run only as their coverage twins
(``cov_cover_*``, same seed and plusargs) in ``make coverage``, and
``cover_tables`` also at the smallest corner. Of the others,
``corner_merged_error``, ``corner_bag_extremes`` and
``corner_abort_full_oldest`` also run at both corners in the coverage lists,
and ``corner_evict_race``, ``inter_rows32``, ``review_inter_sat`` and
``cache_mix`` with one-way masks at the default parameters, each with the
seed of its ``make test`` line. The cases on the RAM macro models
(``top_macros_*``) run from the RAM unit list in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 22 12 14 30 22

   * - Case
     - ``top.list``
     - ``top_long.list``
     - Verilator lists
     - Longest run in ``make test``
   * - ``model_vectors``
     - 1
     - 0
     - 0
     - 0 s
   * - ``inter_vectors``
     - 1
     - 0
     - 0
     - 0 s
   * - ``regs``
     - 3
     - 0
     - coverage 1, smallest corner 1
     - 7 s
   * - ``smoke``
     - 5
     - 0
     - test-verilator 1, smallest corner 1
     - 5 s
   * - ``doorbell_first``
     - 1
     - 0
     - coverage 1
     - 4 s
   * - ``reset_traffic``
     - 1
     - 0
     - coverage 1
     - 12 s
   * - ``reset_pulse``
     - 1
     - 0
     - test-verilator 1
     - 13 s
   * - ``reset_pulse_lengths``
     - 2
     - 0
     - coverage 1, smallest corner 1
     - 13 s
   * - ``coalesce``
     - 1
     - 0
     - coverage 1, smallest corner 1
     - 11 s
   * - ``bad_desc``
     - 1
     - 0
     - coverage 1, smallest corner 1
     - 12 s
   * - ``modes``
     - 5
     - 1
     - test-verilator 1
     - 8 s
   * - ``policies``
     - 1
     - 0
     - test-verilator 1
     - 8 s
   * - ``hash``
     - 1
     - 0
     - coverage 1
     - 8 s
   * - ``cross4k``
     - 1
     - 0
     - coverage 1, smallest corner 1
     - 6 s
   * - ``mixed_rows``
     - 1
     - 0
     - test-verilator 1, smallest corner 1
     - 11 s
   * - ``two_jobs``
     - 1
     - 0
     - coverage 1
     - 8 s
   * - ``repeat_ids``
     - 5
     - 0
     - coverage 2, smallest corner 1
     - 20 s
   * - ``bag_extremes``
     - 1
     - 1
     - coverage 1
     - 9 s
   * - ``bad_tables``
     - 1
     - 0
     - coverage 1
     - 7 s
   * - ``malformed``
     - 1
     - 0
     - coverage 1
     - 9 s
   * - ``poison``
     - 2
     - 0
     - test-verilator 1, smallest corner 1
     - 11 s
   * - ``fetch_err_long``
     - 1
     - 0
     - coverage 1
     - 16 s
   * - ``write_err``
     - 1
     - 0
     - coverage 1, smallest corner 1
     - 6 s
   * - ``stream_err``
     - 1
     - 0
     - coverage 1
     - 10 s
   * - ``wdog_race``
     - 1
     - 1
     - coverage 1
     - 7 s
   * - ``long_bag_wdog``
     - 1
     - 0
     - coverage 1
     - 24 s
   * - ``error_workload``
     - 3
     - 1
     - test-verilator 1, smallest corner 1
     - 14 s
   * - ``merge_first_beat``
     - 5
     - 4
     - 0
     - 10 s
   * - ``merge_expiry``
     - 2
     - 1
     - coverage 1, smallest corner 1
     - 8 s
   * - ``merge_abort``
     - 2
     - 1
     - coverage 1, smallest corner 1
     - 11 s
   * - ``abort``
     - 9
     - 1
     - test-verilator 1, smallest corner 1
     - 33 s
   * - ``abort_write``
     - 2
     - 1
     - coverage 1, smallest corner 1
     - 10 s
   * - ``backpressure``
     - 1
     - 2
     - coverage 1
     - 7 s
   * - ``random``
     - 10
     - 5
     - test-verilator 1, coverage 3, smallest corner 2
     - 12 s
   * - ``bandwidth``
     - 5
     - 6
     - 0
     - 34 s
   * - ``reg_edges``
     - 2
     - 0
     - coverage 1
     - 13 s
   * - ``ring_edges``
     - 1
     - 0
     - coverage 1
     - 8 s
   * - ``wide_job``
     - 1
     - 0
     - 0
     - 10 s
   * - ``coal_edges``
     - 1
     - 0
     - coverage 1
     - 13 s
   * - ``w1c_race``
     - 2
     - 0
     - 0
     - 9 s
   * - ``sweep``
     - 10
     - 0
     - test-verilator 1, smallest corner 2
     - 16 s
   * - ``ring_wrap``
     - 1
     - 0
     - 0
     - 47 s
   * - ``clear_live``
     - 2
     - 0
     - test-verilator 1, smallest corner 1
     - 16 s
   * - ``disable_live``
     - 2
     - 0
     - test-verilator 1, smallest corner 1
     - 14 s
   * - ``big_job``
     - 1
     - 1
     - 0
     - 45 s
   * - ``read_once``
     - 2
     - 0
     - test-verilator 1, smallest corner 1
     - 14 s
   * - ``merge_realloc``
     - 2
     - 3
     - smallest corner 1
     - 21 s
   * - ``reset_units``
     - 3
     - 0
     - test-verilator 1, smallest corner 1
     - 12 s
   * - ``reset_tile_weights``
     - 1
     - 0
     - 0
     - 14 s
   * - ``reset_tile_dense``
     - 1
     - 0
     - 0
     - 18 s
   * - ``reset_tile_pass``
     - 2
     - 0
     - 0
     - 26 s
   * - ``inter_gram``
     - 2
     - 1
     - test-verilator 1, smallest corner 1
     - 14 s
   * - ``inter_proj16``
     - 2
     - 0
     - test-verilator 1, smallest corner 1
     - 20 s
   * - ``inter_proj_odd``
     - 1
     - 1
     - coverage 1
     - 11 s
   * - ``inter_rows2``
     - 1
     - 0
     - 0
     - 24 s
   * - ``inter_rows32``
     - 1
     - 1
     - coverage 1
     - 18 s
   * - ``inter_mixed_rows``
     - 1
     - 0
     - coverage 1
     - 16 s
   * - ``inter_bad_bags``
     - 1
     - 1
     - coverage 1
     - 15 s
   * - ``inter_two_proj``
     - 1
     - 1
     - coverage 1
     - 33 s
   * - ``inter_dense_err``
     - 1
     - 0
     - test-verilator 1
     - 22 s
   * - ``inter_weight_err``
     - 1
     - 0
     - test-verilator 1, smallest corner 1
     - 14 s
   * - ``inter_dense_race``
     - 1
     - 1
     - coverage 1
     - 35 s
   * - ``inter_abort``
     - 1
     - 1
     - coverage 1, smallest corner 1
     - 30 s
   * - ``inter_abort_reads``
     - 2
     - 0
     - coverage 1, smallest corner 1
     - 32 s
   * - ``inter_abort_tile``
     - 2
     - 0
     - 0
     - 32 s
   * - ``inter_abort_writer``
     - 2
     - 0
     - coverage 1, smallest corner 1
     - 44 s
   * - ``inter_abort_ring``
     - 2
     - 0
     - coverage 1, smallest corner 1
     - 61 s
   * - ``counter_wrap_bags``
     - 2
     - 0
     - 0
     - 56 s
   * - ``counter_wrap_inter``
     - 2
     - 0
     - 0
     - 71 s
   * - ``counter_wrap_sat``
     - 1
     - 0
     - 0
     - 34 s
   * - ``read_write_race``
     - 2
     - 0
     - coverage 1, smallest corner 1
     - 20 s
   * - ``inter_reset``
     - 1
     - 0
     - coverage 1
     - 36 s
   * - ``inter_bad_desc``
     - 1
     - 0
     - coverage 1
     - 35 s
   * - ``inter_random``
     - 1
     - 3
     - coverage 1, smallest corner 1
     - 30 s
   * - ``inter_budget``
     - 2
     - 1
     - 0
     - 34 s
   * - ``inter_stall``
     - 6
     - 2
     - 0
     - 31 s
   * - ``bandwidth_corner``
     - 0
     - 20
     - 0
     -
   * - ``cache_mix``
     - 5
     - 5
     - coverage 2
     - 11 s
   * - ``cache_keep``
     - 1
     - 1
     - test-verilator 1
     - 16 s
   * - ``cache_keep_reset``
     - 1
     - 0
     - coverage 1
     - 8 s
   * - ``cache_keep_abort``
     - 1
     - 1
     - coverage 1
     - 17 s
   * - ``cache_keep_race``
     - 1
     - 0
     - 0
     - 30 s
   * - ``cache_lines``
     - 1
     - 1
     - 0
     - 35 s
   * - ``cache_cut_error``
     - 1
     - 0
     - test-verilator 1
     - 7 s
   * - ``cache_cut_expiry``
     - 1
     - 0
     - coverage 1
     - 15 s
   * - ``cache_cut_abort``
     - 1
     - 0
     - coverage 1
     - 12 s
   * - ``cache_reset_traffic``
     - 1
     - 0
     - coverage 1
     - 18 s
   * - ``cache_race``
     - 9
     - 2
     - test-verilator 1, coverage 2
     - 12 s
   * - ``cache_zipf``
     - 2
     - 2
     - 0
     - 28 s
   * - ``inter_write_err``
     - 1
     - 0
     - 0
     - 18 s
   * - ``stall_mix``
     - 5
     - 0
     - coverage 2, smallest corner 2
     - see Running, stall cases
   * - ``ports_poison``
     - 2, one-port 1
     - 1
     - 0
     - 27 s
   * - ``ports_lost``
     - 3, one-port 1
     - 2
     - 0
     - 22 s
   * - ``ports_abort_queues``
     - 2, one-port 2
     - 1
     - 0
     - 30 s
   * - ``ports_abort_slices``
     - 1, one-port 1
     - 1
     - 0
     - 33 s
   * - ``ports_reset``
     - 2, one-port 1
     - 1
     - 0
     - 28 s
   * - ``ports_stall_ar``
     - 1
     - 1
     - 0
     - 25 s
   * - ``ports_stall_r``
     - 1
     - 1
     - 0
     - 22 s
   * - ``ports_error_workload``
     - 1, one-port 1
     - 3
     - 0
     - 26 s
   * - ``ports_places``
     - 1, one-port 1
     - 0
     - 0
     - 15 s

The ``ports_*`` rows count the lines of ``top_one_port.list`` as one-port,
and their times were taken two cases at a time on a machine shared with other
runs. The older cases that ``top_one_port.list`` runs again are counted in
their own rows without those lines. Each took at most 18 s there.

A failing test that stays failing is listed with its reason in
``dv/tests/known_issues.txt``. The runner then reports it as a known issue,
and the check itself is never weakened.

Netlist runs
~~~~~~~~~~~~

``make pnr-sim`` runs the cases of ``dv/gate/netlist.list`` on the top
netlist of a layout run, the routed one where it exists and else the
synthesized one, with the kit's cell models (timing off) and our macro
models. No two-state start is given, so the netlist comes out of reset from
unknown values. ``PNR_NAME`` and ``PNR_PARAMS`` choose the netlist and the
parameters it was built with, and every case is built with those parameters.
A case passes only with its pass line, and every case must pass.

The first case is ``dv/gate/tb_gate.sv``. It holds reset for 16 cycles,
checks that every valid, ready and interrupt output is known for 200 cycles,
reads ``ID``, ``VERSION``, ``CONFIG0``, ``CONFIG1`` and ``CONTROL`` against
the reset values and the parameters, and waits for the post-reset sweep to
end. A netlist built at other parameters fails here.

The other cases run the top-level testbench from ``dv/gate/tb_netlist.f``,
which defines ``VD_NETLIST``. That build differs from the RTL one in three
ways:

- It leaves out the bound checkers, ``vd_pool_acct`` and the bags-in-flight
  cover points, which read the checker bound to the top.
- The design is instantiated without parameters, because a netlist has them
  built in.
- The outputs are sampled at the falling edge before each rising edge. A
  netlist's flops change its outputs in the time step of the rising edge, in
  a race with the models. Read at the rising edge, both cases below also
  passed, because the simulator ran the models ahead of the cells, but the
  standard leaves that order open.

The scoreboard and its checks are the same as in the RTL build. We ran the
target on the synthesized top at the smallest corner, two cases at a time on
a shared machine:

.. list-table:: Netlist runs (``make pnr-sim``), routed top at the smallest corner
   :header-rows: 1
   :widths: 20 44 12 12 12

   * - Case
     - What it runs
     - Cycles
     - Wall time
     - Result
   * - ``gate_reset``
     - reset, register reads and the sweep
     - 212 after reset
     - 5 s
     - passed
   * - ``gate_modes``
     - ``modes``, four jobs (48 bags) of every pooling mode over hashed and
       direct tables with out-of-range IDs
     - 3,308
     - 24 s
     - passed
   * - ``gate_inter_gram``
     - ``inter_gram``, four interaction jobs (82 bags, 19 samples) on the
       8x8 tile
     - 9,241
     - 35 s
     - passed
   * - ``gate_regs``
     - ``regs``, every register's reset value and access type
     - 1,495
     - 12 s
     - passed
   * - ``gate_abort``
     - ``abort``, an abort with 24 row reads outstanding and one job after it
       (288 bags)
     - 21,235
     - 102 s
     - passed

The whole target took 139 s on the routed netlist. The same five cases had
passed on the synthesized netlist before the dense buffer grew to four
entries, in 100 s. To see that these runs can fail, we tied bit 5 of
``m_axi_wdata`` to 0 in a copy of the synthesized netlist, and to X in
another, and ran the first three cases on each. ``gate_modes`` and
``gate_inter_gram`` failed on both copies, with wrong embedding and record
bytes for the stuck bit and with unknown strobed bytes for the X, while
``gate_reset`` passed.

Readings of the specification
-----------------------------

Where the specification left a choice, we took the reading a user would
expect.

- ``JOB_ERROR`` is set by every result other than OK and BAGS_BAD, ABORTED
  included, and by a descriptor that could not be read.
- A doorbell written in the first cycle after reset may be followed by the
  ring registers and ``ENABLE`` while ``ENABLE`` is clear, before any job is
  fetched.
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
- The cache keeps raw row bytes, so the keep rule ignores the format and F,
  and two tables of different formats may share rows and reads.
- The row ARs that a port may still issue after an abort are counted from
  the second edge after the abort write's handshake. The write lands at the
  first of those edges, so an AR accepted there was offered before the abort
  took effect.
- A run of good packed bags with adjacent ranges must pass a header or an
  item to the hash unit in every cycle. Bags of one ID are held by the
  offset stream in raw and packed jobs alike (about 0.16 items a cycle at
  192 +/- 64 cycles of latency, and 0.47 to 0.49 at 4 cycles), so the
  fetcher's bench holds such runs to the raw jobs' rate at the same latency
  and longer bags to the header bound.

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
The fetcher's bench drives packed jobs at the fetcher's ports and checks
every header and item against its own decoder, written from the
specification. Its generator lays out offset pairs and streams with
malformed ranges, padded ranges, steps back to an earlier varint and pairs
past L, and its directed jobs build streams byte by byte: the limits, each
validation cause, every decoding event, the cases of the review findings V1
to V4 and streams at every alignment. Each directed bag's intended outcome
is checked against the decoder. Errors can fail one read of a beat alone
(the first or the second), and the decoder follows the sharing rule to give
each bag the responses of its own reads. At the end every beat of a packed
stream must have been read as often as that rule says, under either reading
of an empty good bag. ``fetch_packed_perf`` prints the items per cycle for
each varint length from 1 to 10 (``MEASURE
fetch_packed_items_per_cycle_vN``), for bags of one ID and for a decided bag
of 1,024 items. Aborts come in mid-decode (``fetch_packed_abort``).
The macro grids' bench (``tb_ram_grid``) compares every grid shape with the
wrappers' flop arrays, and again with several request copies driven equal,
where groups split a row or ``COPIES`` does not divide the macro count
(``ram_grid_*_c*``). ``tb_ram_copies`` drives the three RAM checkers with
one copy of one field wrong for a cycle, 32 times, and expects exactly one
failure each time, after idle ports with differing addresses and 400 cycles
of equal copies that must give none (``ram_copies_checkers*``).
The register file's bench takes each read's expected value from its model in
the cycle after the AR handshake, when the slave samples. It offers AR, AW
and W in one cycle and expects the value before the write, and offers AR one
cycle after AW and W and expects the value written (``regs_*``).

The interaction path's bench (``dv/unit/inter``) plays the command processor,
the requantizer, a loop model of the tile, both read streams and the writer.
Jobs of 2 to 32 rows, R0 up to 8, INT32 and INT8 output, with and without the
diagonal and a projection, run back to back with random backpressure on every
handshake, dense and weight error beats, read bursts at 4 KB pages and two
aborts. Every byte of every sample's output is compared with an image built
from the specification's layout and requantization rules. The bench also
fails if a dense vector arrives without a free entry, if the dense read of
sample s starts before its tile model has taken every embedding of sample
s-3, if weight beats arrive out of order or for the wrong job, or if a dense
read at a page end, a projection error, a dense read checked against the
tile model or 40 samples are never reached. The command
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
interaction burst has its B response, that the tile never holds more
dense vectors than it has feature banks, and that the interaction path
counts the samples the tile takes exactly as the tile does.
It checks the specification's oldest-bag bound on every bag that completes
as the oldest, from the last of its events (becoming the oldest, a request
leaving the hash unit or joining a read, a beat of a read serving it on the
row port, a timeout walk of such a read) to its last contribution. The
bound is taken at the longest row of the bags in flight when the bag
completes, and a longer interval fails the run. Each run prints its largest
interval and its smallest margin to the bound. It counts the 256-bit reads issued
while an abort runs against the six the specification allows. It keeps its
own count of tile stall cycles from the tile's job, feature and dense
release handshakes and compares it with ``CNT_TILE_STALL`` in every cycle,
clearing it with ``CLR_COUNTERS`` as the register does.
The miss tracker's checker bounds the walker term of the specification's
oldest-bag bound. The checkers run in every unit and top-level test.

We ran 63 top-level cases with the bound checked: ``top_smoke``,
``top_random_1``, ``top_random_2``, ``top_random_stalls``, ``top_min_random``,
``top_sweep_min_random``, ``top_sweep_s32_r64``, every ``top_cache_*`` case of
``top.list``, the three ``top_zipf_rate_p20*`` cases and the seven
``top_corner_*`` cases. All passed but ``top_corner_abort_full``, which then
failed on its read count, unrelated to the bound, and passes on the current
design. The closest approach at each corner,
and the longest interval with the cache, were:

.. list-table::
   :header-rows: 1

   * - Cache
     - Case
     - Interval
     - Bound
     - Margin
   * - 0 KB
     - ``top_cache_off_repeat``
     - 151
     - 262
     - 111
   * - 256 KB
     - ``top_cache_cx_victim_pinned``
     - 139
     - 592
     - 453
   * - 256 KB
     - ``top_cache_merge_expiry``
     - 176
     - 680
     - 504

The bound of the last row is taken at R = 6, the longest row in flight. An
earlier run of the same cases, before the cache's output grew to six beats,
came no closer than 191 cycles without the cache and 348 with it.

Formal proofs
-------------

``make formal`` runs every SymbiYosys job in ``dv/formal`` in CI and fails
on any result but a pass. Each job drives its unit from a wrapper that plays
a legal environment, keeps a shadow book of what the unit owes and asserts
the unit's outputs against that book.

.. list-table::
   :header-rows: 1

   * - Job
     - Size
     - Engine
     - Result
     - Time
   * - ``vd_seq``
     - ``NUM_SLOTS`` = 4
     - k-induction (smtbmc, bitwuzla)
     - unbounded, induction depth 1
     - 62 to 280 s
   * - ``vd_mshr``
     - ``NUM_READS`` = 4, two rows of two beats, four requesters
     - bmc (smtbmc, yices)
     - bounded, 16 cycles from reset
     - 71 to 252 s
   * - ``vd_mshr_wdog``
     - ``NUM_READS`` = 2, two rows of two beats, two requesters
     - bmc (abc bmc3)
     - bounded, 21 cycles from reset
     - 105 to 365 s
   * - ``vd_mshr_cover``, ``vd_mshr_wdog_cover``
     - as ``vd_mshr`` and ``vd_mshr_wdog``
     - cover (smtbmc, yices)
     - every cover reached
     - 14 to 46 s and 24 to 139 s
   * - ``vd_tile_fbuf``
     - 2, 3, 4 and 6 feature banks
     - k-induction (smtbmc, yices)
     - unbounded, induction depth 4
     - 4 s
   * - ``vd_fetch_varint``
     - four window beats, 2 records and 4 items queued, bags of up to
       10,240 bytes and 1,024 items
     - k-induction (smtbmc, bitwuzla)
     - unbounded, induction depth 2
     - 6 to 9 s

The times are wall-clock times of ``make formal`` and of single runs of
each job on the shared eight-core machine while other work kept its load
above 100. The solvers themselves used 21 s for the sequencer and 72 s for
the miss tracker in the ``make formal`` run. The watchdog and cover jobs
were timed in two runs of the four miss tracker jobs side by side, at loads
of 50 to 80 and of about 40, where ``vd_mshr`` took 496 and 224 s.
SymbiYosys counted 122 and 142 s of process time for ``vd_mshr``, 71 and
65 s for ``vd_mshr_wdog`` and at most 22 s for a cover job.

The sequencer's wrapper drives the unit from a legal fetcher and pool and
keeps a shadow record of every slot: expected and received contributions,
items issued, header fields and cause bits. Current-generation contributions
come only for stamped items still owed, and older-generation ones may name
any slot at any time. The job proves that slots are allocated in ring order
and never while held, that items carry their bag's slot and the current
generation, that retirement follows allocation order with exactly the bag's
count of current-generation contributions, that the retired header fields,
causes and zero flag are those given, and that a complete oldest bag is
offered within 3 cycles.

The proof holds for every reachable state. k-induction closes at depth 1
with these invariants, written as assertions that tie the unit's state to
the shadow book:

- The allocation pointer and the busy bits equal the book's next slot and
  held slots, and every pointer is a valid slot.
- From the oldest held slot the ring holds, in order, the retired slots, the
  retirement FIFO's entries, the slot in the header fetch and the slots not
  yet launched, and their counts add up to the held slots. The FIFO's write
  pointer is its read pointer plus its count.
- While a bag's items are still coming, its slot is the newest held one, is
  not launched and is the unit's current slot.
- A hash-unit contribution still in the unit's input register names a held
  slot.
- A held slot's remaining count is its length less its counted
  contributions plus those still registered, and its cause bits and zero
  flag are the book's less those still registered. Items issued never
  exceed the length, and the current bag's items issued and still to come
  add up to its length.
- Launched slots are complete, and the header RAM holds the header of every
  slot not yet launched.
- The header fetch and each FIFO entry hold their slot's header, causes and
  zero flag.
- Once a complete oldest bag has waited one cycle its count is zero, after
  two it is launched, and after three it is in the FIFO.

We ran the induction once without each invariant, and it failed without
every one but two. Without the current bag's slot being the newest held
one, or without the hash-unit contribution naming a held slot, the
induction step ran past five minutes, so these two are kept for the run
time. Six further invariants that the induction did not need were removed.

The sequencer's bound checker holds the job's properties as concurrent SVA,
and also those invariants that concern the design alone: the allocation and
launch pointers in ring order, the slots of the header fetch and of the
FIFO's head, the launched and unlaunched slots counted within the busy
ones, and contributions in the input registers naming busy slots. It ran
in the sequencer's unit tests and in ``top_abort`` and
``top_cache_repeat``.

The miss tracker's job proves merge, fan-out and fill tap at four entries,
two rows of two beats and four requesters, bounded from reset at depth 16.
The environment loads each issued read's beats in order under its own ID,
interleaved freely, into a beat register that holds a beat until the walker
takes it and pulses ``rb_load`` as it loads. It adds error responses, a
watchdog that is either off or set to the wrapper's ``WDOG_CYCLES`` of 8
(one step a cycle, the shortest the tracker allows), up to four aborts, and
a fill flag, a context and an epoch bit on every request. The job proves that every
current-generation record goes to a requester that is waiting, that a data
record carries the requested row's beat in order (each beat once, the last
flagged exactly on the row's last beat), that a flagged record is the
request's last, that the tracker is never idle while a request waits, and
that a read is issued only for a free ID. For the fill tap the wrapper
keeps each request from its handshake until stage 2 allocates or appends it
(read from the tracker), with its fill flag, its context and whether an
epoch change came after it. The job proves that ``fb_valid`` is asserted
exactly for the beats the walker takes of a read that is neither stale,
expired nor finished and whose allocating request asked for a fill with no
epoch change since its handshake, that ``fb_fctx`` is that request's
context and the other ``fb_*`` fields are the beat's, and that ``fx_valid``
is asserted exactly for the expiries of such reads.

A read expires nine watchdog steps after its AR, so the first expiry comes
at cycle 20 from reset and lies beyond depth 16. A second job,
``vd_mshr_wdog``, runs the same wrapper at two entries and two requesters,
without aborts, error beats, the reserve or output stalls
(``WDOG_FOCUS``), to depth 21, where the same assertions hold through the
first expiries. Two cover jobs use the two jobs' sizes and depths, and
SymbiYosys must reach every cover statement within the depth:

.. list-table::
   :header-rows: 1

   * - Cover
     - Job
     - First cycle
   * - return of a read made stale by an abort
     - ``vd_mshr_cover`` (depth 16)
     - 11
   * - an expiry
     - ``vd_mshr_wdog_cover`` (depth 21)
     - 20
   * - an expiry of a read that a merge joined
     - ``vd_mshr_wdog_cover``
     - 20
   * - a merge into a read in the cycle it expires
     - ``vd_mshr_wdog_cover``
     - 20

The first return of an expired read comes at cycle 21, the first timeout
walk at 23 and its first record at 26 (measured with cover statements at
two entries, with aborts and error beats allowed). A bound of 24 at four
entries had not finished cycle 17 after 16 minutes. At two entries the
solver time grew about threefold with each cycle past 18, so depth 22 would
have doubled the job's time at least, and these later cases are left to the
unit tests and the top-level cases.
Removing the first-beat close of the CAM's second stage breaks the
beat-order assertion at cycle 15, and removing its open re-check broke the
earlier form of the proof, before the beat register was modelled. The
allocation-tag check is redundant in this pipeline, because a request in
stage 2 blocks every later allocation, so removing it does not break the
proof.

We tried twice to make the miss tracker's proof unbounded, and it stays
bounded. abc pdr ran for 8 minutes at this size and for 6 minutes at two
entries and two requesters, and in both it proved only 8 of the 20
assertions (the record payload and flag checks, the depth of the request
book, the fill beat's fields and the read ID's range). The requester book,
the idle rule and the fill flag need invariants that relate each waiting
requester to a node in an entry's list and to the beats that entry has
already walked, through the links in the node RAM, and we have not written
them, so k-induction was not attempted.

The miss tracker's bound checker keeps its own requester book from the
tracker's ports and holds the same rules as concurrent SVA. In the design a
slot can have several requests waiting, so the checker counts per slot:
a data record of beat 0 needs fewer earlier beat-0 records than requests,
one of beat b needs more earlier records of beat b - 1 than of beat b, a
data record's last flag must fall on the
row's last beat where the waiting requests share one row length, a flagged
record must be last, no record comes for a slot without a waiting request,
the tracker is not idle while one waits, and a read goes out only on an ID
whose previous read has had its last beat taken. The checker ran in the
miss tracker's unit tests and in ``top_repeat_ids``, ``top_merge_abort``,
``top_abort``, ``top_min_abort`` and ``top_cache_repeat``. Copies of both
checkers with some of the new rules broken on purpose failed in the unit
tests, so the rules are evaluated.

The third job proves the tile's feature-bank ring for every reachable state
at 2, 3, 4 and 6 banks, with the RAMs replaced by data-free boxes: the full
bits match the ring pointers, retirement writes only an empty bank, the tile
reads only a full bank other than the one being written, ``fe_ready`` falls
exactly when every bank is full, and the stall event is counted exactly then.
The tile's bound checker holds the same rules as concurrent SVA.

The fourth job drives the varint decoder. Its wrapper pushes records of 1
to 10,240 bytes and 1 to 1,024 items, a shared one only after an earlier
record, and beats of any content and error flag whenever the window has
room. It keeps the current
bag's start, length and items still owed, and the items owed over all
records. The job proves that every item issued belongs to a bag that still
owes one, that a bag ends with exactly its count issued, that no item
leaves without a record owing it and none is owed when the decoder is idle,
that a varint never reaches past its bag's last byte and a skip never past
it, that every byte the loop reads is in a loaded slot, and that a slot is
released only once loaded. The induction closes with these invariants:

- The queues' write pointers are their read pointers plus their counts, and
  the credit count equals the items in the four stages and the output queue.
- The items owed equal the credit count, the current bag's items still to
  issue and those of the queued records.
- While a bag is loaded, the pointer is its start plus the bytes consumed,
  its last slot is that of its last byte, and a bag not yet decided has
  items and bytes left.
- While a bag has bytes left, the pointer's slot is loaded or next to load.
  Otherwise, once a bag has ended, its last slot is loaded, and before any
  bag the window is at its reset position.
- Before the first bag, the first queued record does not share.

The job fails on copies of the decoder that end a bag at its last byte with
items left, that wait for one loaded byte only, or that release the slot of
a bag's last byte while the bag still issues items. The window and the byte
and item ranges are those of the design. At the design's queue depths (four
records and eight items) the induction did not finish within the
nine-minute limit, so the job runs at two and four, which change only the
queues' depths. The decoder's bound checker holds the same rules as
concurrent SVA, with the item count kept per record at the output.

Coverage
--------

``make coverage`` counts line, branch and user coverage of the top-level
testbench under Verilator at three parameter points. One build at the default
parameters serves the runs of ``make test-verilator`` and the cases of
``dv/tests/coverage.list``. A second build at the smallest corner
(``NUM_SLOTS`` 16, ``NUM_READS`` 32, ``CACHE_KB`` 0, ``TILE_DIM`` 8) runs
``dv/tests/coverage_min.list``: registers, every pooling mode, merges,
errors, aborts, resets and interaction jobs on the 8 x 8 tile, so that the
points that exist at that corner are reached there. A third build has one
row port (``ROW_PORTS`` 1) and the default parameters otherwise. It runs
``dv/tests/coverage_one.list``, which holds the cases of
``dv/tests/top_one_port.list``, every place on the one-port build, and cases
of merges, the cache, interaction, aborts, resets and stalls, because port 0
has no AR queue in that build and its read master is built differently.
``scripts/coverage_report.py`` merges the files of each corner.

- Lines and branches of every design file under ``rtl/``. Verilator's line
  points are statement blocks, and its branch points are each arm of every
  ``if``, ``case`` and conditional operator. A point counts as hit at a
  corner when any instance of it was hit in any run there. The target is
  90% of each at every corner on its own and for the merge of all three.
  The only exclusion, in ``dv/coverage/exclusions.txt``, is the reciprocal
  ROM's table, whose entries ``make lint`` checks one by one against the
  generator.
- User points: the cover properties of the bound checkers, named
  ``checker.label``, and the covergroup bins of the testbench, named
  ``group.coverpoint.bin``. Every point built at a corner must be hit at
  that corner, or be listed by name in ``dv/tests/known_issues.txt`` with
  its reason. A name there followed by ``@default``, ``@min`` or ``@one``
  excuses one corner only. The points of a unit that a corner leaves out
  (the cache at ``CACHE_KB`` 0, the two-port points of the read master at
  ``ROW_PORTS`` 1) are printed by name as not built there. A cover property
  or covergroup of the sources that is in no coverage file fails the report,
  as do an unparsed line and a point of an unknown kind.

Each checker ends with cover properties for its unit's corner states: every
FIFO and queue full, a key match on a miss entry that closes in the same
cycle, the credit reserve holding back a request and serving the oldest bag,
the walker at the fan-out limit, the cache's hit queue, fill buffers and
fill table full, the tile's result ring full, pool forwarding at distances 1,
2 and 3, a row read and a write burst split at 4 KB, a write burst waiting
for its data, stalls on every AXI channel, interleaved read data and aborts
with reads, writes or interaction work outstanding.

We ran the three builds and their lists on release 1.3 with ``JOBS`` at 3,
on a machine shared with other jobs (a load average of 40 to 130 on eight
cores). The builds took 383 s, 284 s and 374 s in Verilator and 1,573 s,
1,440 s and 1,596 s of C++ at the default parameters, the smallest corner and
one row port, 33.0 minutes in all. The runs took 58 s for
``tests_verilator.list``, 349 s for ``coverage.list``, 324 s for
``coverage_min.list`` (two jobs, before its place and offset cases joined)
and 197 s for ``coverage_one.list``, which ran in three parts as its cases
joined it.

.. list-table:: Coverage on release 1.3
   :header-rows: 1
   :widths: 28 24 24 24

   * - Corner
     - Lines
     - Branches
     - User points hit
   * - default parameters
     - 98.6% (891 of 904)
     - 99.2% (1,726 of 1,740)
     - 630 of 643
   * - smallest corner
     - 98.0% (769 of 785)
     - 98.1% (1,460 of 1,488)
     - 604 of 630
   * - one row port
     - 98.4% (875 of 889)
     - 98.8% (1,695 of 1,716)
     - 620 of 635
   * - all corners
     - 98.7% (893 of 905)
     - 99.5% (1,733 of 1,742)
     -

The read master, its port and the miss tracker are fully covered, and so are
the cache and the registers. The keep rule of the cache misses one line and
one branch, the command loader four lines and two branches, and the hash
unit one line. The report passed on these files, and every point missed is a
known issue.
Every point missed is listed by name in
``dv/tests/known_issues.txt`` with its reason:

- Queues that the cases do not fill: the fetcher's offset queue and offset
  ranges, the feature map buffer, the requantizer's headers and the writer's
  queue of status records. The table below gives each reason.
- A lookup racing a change of the kept tables, which the cache's fixed
  stages make unreachable, an embedding burst that waits for its data, and
  the sequencer's check for a stale contribution, which the pool makes
  unreachable.
- At the smallest corner, the points of the cache and of the beat merge's
  second source (``CACHE_KB`` 0), an abort with 200 reads outstanding
  (``NUM_READS`` 32) and a row wanted by 32 bags in flight (``NUM_SLOTS``
  16).
- At both two-port corners, port 1's AR queue full and a withdrawal from
  both queues at one abort. The cases that aim at them fail under Verilator
  (below).
- With one row port, the places and port-1 offsets that such a build cannot
  serve, and a withdrawal at an abort, since port 0 has no AR queue there.
  With two ports, the one-port bins of ``cg_place``.
- At the smallest corner, the writer's command FIFO full, which
  ``cmin_stall_write`` reached on release 1.2 and no longer reaches.

.. list-table:: Row port cover points and the cases that reach them
   :header-rows: 1
   :widths: 34 22 22 22

   * - Cover point
     - Default parameters
     - Smallest corner
     - One row port
   * - ``cg_place``: ``port0``, ``bad_place3``
     - ``cov_ports_places``
     - ``cmin_ports_places``
     - ``cone_place_rules``
   * - ``cg_place``: ``port1``, ``striped``
     - ``cov_ports_places``, ``cov_stripe_cross4k``
     - ``cmin_ports_places``, ``cmin_stripe_modes``
     - unreachable
   * - ``cg_place``: ``one_port_port1``, ``one_port_striped``
     - unreachable
     - unreachable
     - ``cone_place_rules``
   * - ``cg_row1``: ``zero``, ``nonzero``, ``near_top``
     - ``cov_stripe_offsets``, ``cov_stripe_limits``
     - ``cmin_ports_places``
     - unreachable
   * - ``vd_axi_rd_sva.c_both_start``
     - ``cov_stripe_offsets``, ``cov_ports_reset``
     - ``cmin_ports_places``
     - not built
   * - ``vd_axi_rd_sva.c_port0_held``, ``c_port1_held``
     - ``cov_stripe_cross4k``, ``cov_ports_places``
     - ``cmin_stripe_modes``
     - not built
   * - ``vd_axi_rd_sva.c_port0_queue_full``, ``c_queue_blocks_other``
     - ``cov_corner_abort_full_oldest`` and others
     - ``cmin_stall_write``, ``cmin_review_abort_slice``
     - not built
   * - ``vd_axi_rd_sva.c_port1_queue_full``, ``c_withdraw_both``
     - not hit
     - not hit
     - not built
   * - ``vd_axi_rd_sva.c_withdraw``
     - ``cov_review_abort_slice``, ``cov_ports_abort_slices``
     - ``cmin_review_abort_slice``, ``cmin_packed_abort``
     - unreachable
   * - ``vd_axi_rd_sva.c_port1_split_4k``
     - ``cov_stripe_cross4k``
     - ``cmin_stripe_modes``
     - not built

Twelve port cases fail under Verilator and stay in their lists as known
issues. ``cov_stripe_queues``, ``cov_stripe_stalls``,
``cov_ports_lost_pair``, ``cmin_ports_lost_pair`` and ``cmin_stripe_stalls``
stop when port 1's model sees its AR withdrawn or changed before the
handshake. The simulator runs ``top_min_ports_lost_pair`` with the same knobs
and seed and passes, and the cause is not traced yet.
``cov_ports_abort_queues`` and ``cmin_ports_abort_queues`` find no AR
waiting behind port 0's held ARREADY. The simulator runs
``top_min_ports_abort_queues`` with the knobs and seed of
``cmin_ports_abort_queues`` and passes, so only the Verilator run fails, and
its cause is not traced. ``cov_ports_stall_ar`` finds its first
job unfinished during the stall. ``cov_stripe_modes`` (and
``vl_stripe_modes``, the same run), ``cov_counter_wrap_ports`` and
``cone_places`` draw no good bag of a place that they require.

.. list-table:: Queue cover points and the cases that fill them
   :header-rows: 1
   :widths: 40 30 30

   * - Cover point
     - Default parameters
     - Smallest corner
   * - ``vd_mshr_sva.c_ar_queue_full``
     - ``cov_stall_write``, ``cov_corner_abort_full_oldest``
     - ``cmin_stall_write``, ``cmin_bad_desc``
   * - ``vd_fetch_sva.c_bag_fifo_full``
     - ``cov_inter_rows32`` and earlier cases
     - ``cmin_stall_emb``
   * - ``vd_fetch_sva.c_offset_queue_full``, ``c_offset_ranges_full``
     - not hit
     - not hit
   * - ``vd_cmd_fmap_sva.c_fmap_buffer_full``
     - not hit
     - not hit
   * - ``vd_requant_sva.c_header_fifo_full``
     - not hit
     - not hit
   * - ``vd_tile_sva.c_descriptor_fifo_full``
     - ``cov_b_hold_status_inter``
     - ``cmin_b_hold_status_inter``
   * - ``vd_tile_sva.c_ring_full``
     - ``cov_stall_ring``
     - ``cmin_stall_ring``
   * - ``vd_tile_sva.c_beat_fifo_full``, ``c_result_stalled``
     - ``cov_stall_write``, ``cov_inter_rows32``
     - ``cmin_stall_write``, ``cmin_b_hold_status_inter``
   * - ``vd_inter_out_sva.c_data_fifo_full``, ``c_meta_fifo_full``
     - earlier cases
     - ``cmin_inter_out_full``
   * - ``vd_inter_rd_sva.c_sample_beats_full``
     - ``cov_stall_dense``
     - ``cmin_stall_dense``
   * - ``vd_writer_sva.c_command_fifo_full``
     - ``cov_stall_write``, ``cov_corner_evict_race``
     - ``cmin_stall_write``
   * - ``vd_writer_sva.c_inter_command_full``
     - ``cov_b_hold_status_inter``
     - ``cmin_b_hold_status_inter``
   * - ``vd_writer_sva.c_emb_bid_fifo_full``
     - ``cov_b_hold_emb``
     - ``cmin_b_hold_emb``
   * - ``vd_writer_sva.c_status_bid_fifo_full``, ``c_inter_bid_fifo_full``
     - ``cov_b_hold_status_inter``
     - ``cmin_b_hold_status_inter``
   * - ``vd_writer_sva.c_burst_waits_data``
     - not hit
     - not hit

With one row port, ``coverage_one.list`` reaches every point of the table
that the other corners reach, through its ``cone_*`` runs of the same cases.

The queues that stay empty of a full state do so under the stall runs that
fill the queues around them:

- The offset stream issues bursts of up to 256 bytes only into space it has
  reserved in its 1 KB buffer, and a job's offsets are one contiguous array
  of which the engine holds two jobs. With the bag FIFO full behind it
  (``cmin_stall_emb``) the stream still held fewer than 8 ranges and 32
  queue entries.
- The feature map buffer holds one whole map of 16 beats, so only a job of
  61 to 64 features can fill it. A probe of four such jobs under write stall
  runs of up to 3,000 cycles (``+CASE=random +FEATURES_MIN=64
  +FEATURES_MAX=64 +W_STALL=1 +W_STALL_RUN=3000``, seed 6001, at both
  corners) filled the bag FIFO but not this buffer. The command processor
  keeps two job banks, so a map is likely read only into a free bank.
- Under write stall runs the writer's command FIFO and the bag FIFO fill,
  but six headers never wait for the requantizer. Retirement reads the
  headers ahead through the sequencer's four-entry FIFO, so the stall stops
  retirement first.
- Requantization sends the beats of a bag back to back, so an embedding
  burst never waits between beats.
- The command processor sends a status record only after the previous
  record has its B response, so the writer's two-entry queue of records
  holds one at most.

Cases now aim at six more of the points that run missed. ``top_inter_abort``
did abort while the interaction path was busy: its Verilator run (seed 1117)
counts ``vd_top_sva.c_abort_interaction`` once. Its 256-bit port answers
within 30 cycles and its write port is always ready, so at its abort no dense
or weight beat was still to come and no interaction beat waited in the
writer, and it could not reach ``vd_inter_rd_sva.c_beat_dropped`` or
``vd_writer_sva.c_abort_drops_beats``. Run alone in Verilator builds of the
current design, ``cov_inter_abort_reads`` reaches ``c_beat_dropped`` (24
times) and ``c_abort_interaction``, ``cov_inter_abort_ring`` reaches
``c_abort_drops_beats`` (16 times), and their ``cmin_*`` twins do the same at
the smallest corner, where ``cmin_inter_abort_ring`` also reaches
``vd_tile_sva.c_ring_full``. ``cov_read_write_race`` and
``cmin_read_write_race`` reach ``vd_regs_sva.c_read_and_write`` and
``c_read_after_write``. The ``inter_abort_writer`` lines of the coverage lists
fail under Verilator and are known issues: their random stream leaves no
open interaction burst in the writer during the hold. Up to two bursts that
the writer committed before the abort started may reach AW after it
(specification, Abort), which the abort cases allow. ``vd_cache_sva.c_race_keep_epoch`` is
unreachable, because the cache's stages 1 and 2 never hold a lookup and the
epoch changes two cycles after the keep decision starts; ``cache_keep_race``
runs the race and checks both jobs and the counters. The last ``.ci/run``
ran ``make coverage`` in full (see Coverage).

Three directed cases aim at the points that the smallest corner's list
missed in that run. In a Verilator build of the current design at that
corner, ``cmin_format_qparam_causes`` reaches
``cg_qparam.cp_qparam.with_other_causes`` (20 bags) and
``cmin_inter_out_full`` reaches ``vd_inter_out_sva.c_data_fifo_full`` and
``c_meta_fifo_full`` (813 cycles each). In those runs the result queue took
no more results at seven entries and took the eighth only for a status word,
so it fills only when a hold finds a sample's last result in the seventh
entry. The random stall runs no longer meet that phase, and
``inter_out_full`` steps the start of its holds instead.
``cmin_format_merged_nonfinite`` serves each of its twelve rows with a NaN or
infinite header by 3 reads for 6 bags, the merged read that
``cmin_format_headers`` misses under Verilator. A run of the whole list in
the same build hit 536 of 557 user points, and every point it missed is a
known issue.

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
       within 10 cycles of its last beat while the old row is asked for
       again (8 cycles before the row ports' AR queues and the registered
       entry free added two). Below about 32 cycles of latency the 32 IDs are
       never all in use, and an ID is not reissued within 10 cycles.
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
