Valdivia-EMB design review
==========================

The plan was reviewed before any design work by reviewers who had no part in
it and saw only the requirements and the plan. Each finding below is a case
that fails on the plan as first written, with the fix we took and the test or
run that covers it. A second review of the revised plan added the cases S1 to
S4. Later features had reviews of their own, recorded in the sections
below, the two row ports last.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 9 31 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A request matches an open entry in CAM stage 1 while, in the same
       cycle, the entry's first beat is accepted, it expires or an abort marks
       it stale. Stage 2 appends anyway, so the node misses beat 0, is never
       walked, or pools another row after the entry is reused. The bag hangs
       or is silently wrong.
     - critical
     - An entry closes for merging in the cycle of its first beat, expiry or
       stale marking. Stage 2 re-checks with a bypass of close and free
       events and recent allocations, and appends only under an unchanged
       allocation tag.
     - miss-merge Murphi model (``make model``); the bounded proof
       ``vd_mshr`` (``make formal``); the directed races of
       ``mshr_n32_directed`` and ``mshr_n256_directed``; top-level
       ``top_merge_lat4`` to ``top_merge_lat32``, ``top_merge_expiry``,
       ``top_merge_abort``, ``top_merge_realloc_32`` and ``_64``
   * - R2
     - Mixed row sizes with outputs at ``emb + k*R*64`` overlap.
     - critical
     - Outputs at ``emb + s*S + Pf``; the host supplies S and Pf (see S3).
     - ``top_mixed_rows``, ``top_modes``
   * - R3
     - A fill cut off mid-line leaves a valid tag over mixed data, or a
       victim is chosen under an in-flight lookup.
     - critical
     - Fill-in-progress table, victim choice excludes pinned and filling
       ways, tag written at the victim choice but the line made valid only
       after an all-OKAY fill, abandoned fill invalidates its victim, a
       lookup matching a filling or fresh victim way is a miss, no victim for
       a row already valid or being filled in its set.
     - cache pipeline Murphi model (``make model``); ``top_cache_cut_error``,
       ``top_cache_cut_expiry``, ``top_cache_cut_abort``,
       ``top_cache_collide``, ``top_cache_cx_victim_bypass``,
       ``top_cache_cx_victim_pinned``, ``top_cache_one_way``,
       ``cache_directed``
   * - R4
     - A fetch error inside a 1,024-row bag that already holds its slot
       leaves its count short and retirement hangs.
     - critical
     - Every bag header states its item count and exactly that many items
       follow; an item lost to a fetch error is emitted flagged.
     - ``top_fetch_err_long``, ``fetch_random_errors``
   * - R5
     - Keep cache across jobs with other tables or line length hits stale
       rows; after reset tags and free lists are random and a doorbell can
       start a job on them.
     - major
     - Post-reset sweeps run before the first job (the doorbell is accepted
       and waits); keep cache only when every cache-relevant field matches,
       never on the first job after reset.
     - ``top_doorbell_first``, ``top_reg_edges`` (sweep flag);
       ``top_cache_keep_fields``, ``top_long_cache_fields_kb64``,
       ``top_cache_keep_reset``
   * - R6
     - A line of 3, 5, 6 or 7 beats with a bit-field set index wraps sets
       or wastes a quarter of the array.
     - major
     - ``set = (h[63:32] * sets) >> 32`` with ``sets = floor(W/L)``.
     - ``hash_cache256``, ``hash_cache64``, ``hash_cache0`` check the set
       index for every line length; ``top_cache_lines`` and
       ``top_long_cache_lines_kb64`` fill every set at L = 1 to 8
   * - R7
     - A dense vector returning while retirement writes the freed feature
       bank has nowhere to land without holding the R channel.
     - major
     - Dense vectors land in their own two-entry buffer, reserved before
       the read.
     - ``top_inter_dense_race``
   * - R8
     - An abort during a write burst drops W beats and idle never comes; a
       reset with reads outstanding lets a late beat land in a reused entry.
     - major
     - AW only with the burst's data buffered; idle waits for every
       transfer; ``rst_n`` resets the AXI interfaces too.
     - ``top_abort_write``, ``top_abort``, ``top_reset_traffic``
   * - R9
     - A 4 KB ID buffer with 4 KB bursts tops the row port out near 65% at
       480 cycles latency.
     - critical
     - 8 KB ID buffer, ID bursts of at most 1 KB, weight bursts of at most
       128 bytes.
     - ``top_bw_p20_l192``, ``top_bw_p20_l480``, ``top_bw_p32_l192``,
       ``top_bw_p32_l480``
   * - R10
     - One ID repeated through a 1,024-row bag hangs about 500 nodes on one
       entry; the walker holds RREADY for thousands of cycles and good reads
       time out.
     - major
     - At most ``MAX_FANOUT`` nodes per entry; the watchdog does not count
       cycles the engine holds RREADY; the completion bound has the walker
       term.
     - ``top_long_bag_wdog``, ``top_repeat_ids``; the walker bound
       assertion of the miss tracker's checker
   * - R11
     - Jobs strictly in series leave the row port idle for about four
       latencies per job.
     - major
     - Two jobs in flight with a double-banked table copy; items, slots and
       entries carry the bank.
     - the four ``top_bw_*`` tests (five jobs back to back),
       ``top_two_jobs``
   * - R12
     - A projection of P = 64 or the 8x8 tile stalls the embedding path far
       beyond 2%.
     - major
     - The specification states the tile's cycles per sample; the target is
       measured on the 16x16 tile with the Gram matrix alone and with
       P = 16.
     - ``top_inter_budget_p16``, ``top_inter_budget_td8``,
       ``top_inter_stall_p20`` to ``top_inter_stall_p32_proj``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 9 31 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Two projection jobs in flight: the next job's weights overwrite the
       single scratchpad while the current job still projects its last
       samples, with good status.
     - critical
     - The next job's weights load only after the current job's last
       projection, and its first projection waits for the load.
     - ``top_inter_two_proj``, ``top_long_inter_two_proj_td8``
   * - S2
     - An abort before a required invalidation sweep, then a job with keep
       cache whose tables match the aborted job's, hits rows of an older
       table set.
     - critical
     - A full sweep before the first lookup after any abort and after any
       job that ended before its sweep finished.
     - ``top_cache_keep_abort``
   * - S3
     - A feature on a bad table has no valid row size, so computed S and Pf
       move every later feature's output or overrun the buffer.
     - critical
     - The host supplies S, Pf and Rf in the descriptor and feature map; a
       table whose R differs from Rf is a bad table for that feature.
     - ``top_bad_tables``, ``top_wide_job``
   * - S4
     - A dense vector or projection weight read error is reported nowhere
       and corrupt interaction results look valid.
     - major
     - A per-sample interaction status word; dense errors zero the sample's
       results, projection weight errors zero the job's projections and
       flag the record.
     - ``top_inter_dense_err``, ``top_inter_weight_err``

Changes after the reviews
-------------------------

Four changes to the architecture were made while the cache and the tile
were built. They have not had a review of their own.

- The cache keeps its line valid bits in flops beside the tag RAMs and
  clears them in one cycle, so no tag sweep runs after reset or between
  jobs. Fills of the epoch before an invalidation are abandoned instead of
  awaited, and the miss tracker clears every entry's fill flag when the
  first request of a new epoch reaches it. A job that keeps the cache is
  compared with the resident table set (the tables of the job at whose
  first lookup the last invalidation happened), not only with the previous
  job, so a job that ends with a bad descriptor in between cannot make a
  stale line look current. Covered by ``top_cache_keep_fields``,
  ``top_cache_keep_abort``, ``top_cache_keep_reset`` and the miss tracker's
  fill-tap unit tests.
- The tile has four feature banks instead of two. With two, in-order
  retirement released up to 64 finished bags at once when the oldest bag's
  read returned, and the tile stalled the embedding path in 4.8% of cycles
  (12.1% with P = 16) at pooling 20, against the 2% target. Covered by
  ``top_inter_stall_p20`` to ``top_inter_stall_p32_proj``, the tile unit
  tests at 2, 3, 4 and 6 banks and the ``vd_tile_fbuf`` proof.
- The tile's accumulators hold a 16-bit low half and a high half that takes
  the carry a cycle later, and the fetcher's streams take the base address
  with the burst, both for timing. Covered by the tile and fetcher unit
  tests and every top-level case.
- The cache's fill-in-progress table has one entry per miss entry instead of
  32, a line's tag is written at its victim choice and its valid bit set at
  its commit, and a second copy of the tags (four 1R1W RAMs) lets the victim
  choice refuse a row that is already valid or being filled in its set.
  Covered by ``cache_directed``, ``top_cache_one_way``,
  ``top_cache_one_way_64k``, the cache checker's one-way assertions and the
  cache pipeline Murphi model.

Review of the late changes
--------------------------

We worked cases of the five late changes through the specification and the
microarchitecture note, without the RTL, and ran a directed top-level case
for each suspected fault. The rows below record the faults found and the
cases that were worked through without one. Cases not listed here were not
examined.

.. list-table::
   :header-rows: 1
   :widths: 5 35 9 31 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - An interaction job with F = 1 and R0 = 1 (one Gram pass of 64
       cycles) on a 256-bit port that answers in 464 to 480 cycles. The
       dense read of sample s+2 is issued only when sample s is released,
       so two samples take at least one pass time plus one read latency,
       and the tile runs at about (64 + 8 + 480) / 2 cycles a sample. The
       specification's section Bounds gives 64 + 100. Measured 267.4 cycles
       a sample against 164 (72.0 at a latency of 40).
     - major
     - The dense buffer has one entry per feature bank (four), and a dense
       read is issued as soon as an entry is free and the tile has taken
       the embeddings of the sample three back. An entry is held for about
       563 cycles from read to release, so four entries keep the sample
       under 164 cycles. Measured 140.8 cycles a sample against 164, 157.7
       at 528 to 544 cycles of latency and 141.1 on the 8x8 tile
       (``make test``).
     - ``top_review_tile_dense``, ``top_review_tile_dense_lat544``,
       ``top_review_tile_dense_td8``
   * - L2
     - Row reads wait in the row port's address slice (ARREADY held low)
       when an abort starts. AXI forbids withdrawing them, so they are
       issued after the abort, while the specification's section Abort says
       no row read is requested. With ARREADY high in 3% of cycles, 3 row
       ARs were accepted after the cycle in which the abort write was
       accepted, at default parameters and at ``NUM_SLOTS`` = 16,
       ``NUM_READS`` = 32. Their data is dropped, no ARID is reused, and no
       AR follows ``ABORT_DONE``.
     - minor
     - Fixed in the specification's section Abort: row reads already in
       the row port's address slice may be issued, and the idle bound holds
       provided both ports accept and answer their transfers. A later check
       counted a third read from the miss tracker's AR register, so the
       section now allows five ARs (the slice's two, a split read's second
       half, and the tracker's read, which may split).
     - ``top_review_abort_slice``, ``top_review_abort_slice_min``,
       ``top_review_abort_slice_bound``, ``top_review_abort_slice_bound_min``
   * - L3
     - Two jobs in flight on the same table numbers and rows at other bases,
       the second refused for its bases. The second job's first lookup
       invalidates the cache while fills of the first job are due for
       commit. A commit landing after the invalidation would make a line of
       the older table set valid, and the second job would hit it. Worked
       through the documents: fill beats of the old epoch are ignored, but
       neither document says that the invalidation also drops the fill
       table's busy and commit-due bits and the commit register. No fault
       was seen at 256 KB or at 64 KB with 32 miss entries.
     - minor
     - Fixed in the microarchitecture note (section Hot-row cache,
       Hazards), which now states it; the fill unit clears both on the
       invalidation.
     - ``top_review_epoch_race``, ``top_review_epoch_race_64k``
   * - L4
     - The microarchitecture note still describes the scheme that the fill
       table replaced. Its second list of cache limits says a row can sit in
       two ways and that fills beyond 32 rows are not cached, and its
       protocol decisions say a tag is committed only after a clean fill and
       a victim is invalid from its choice. The RAM macro plan places two
       feature banks (4 macros) where ``FEATURE_BANKS`` = 4 needs 8, and
       leaves out the four side tag RAMs. Checks and the layout written from
       these lines would be wrong.
     - minor
     - Fixed. The limits and protocol decisions follow the section Fill,
       and the macro plan holds four feature banks (8 macros) and the four
       side tag RAMs (32 register files).
     - none (documents only)
   * - L5
     - The note's section Fill lets a miss entry whose last line still waits
       for its commit take no new line on its next read. The
       specification's allocation rule has no such case, so the row is not
       cached although a way qualifies. A stress run (32 miss entries,
       L = 1, row latency 1 to 3 cycles, hot rows) found no such beat among
       309 eligible first beats.
     - minor
     - Fixed in the specification. Its section Hot-row cache now lists the
       case (a read whose ARID's previous line is not yet valid at its first
       beat is left uncached).
     - the cache checker's monitor (``entry busy`` count) in every cached
       case
   * - L6
     - ``ERR_INTER_SAT`` is kept in halves with the carry resolved a cycle
       later. A read accepted in the cycle the carry is pending would return
       the lower half wrapped and the upper half stale (0x0000xxxx after
       0x0000FFxx). The counter was polled every 3 cycles while it passed
       0xFFFF (150 samples of 528 INT8 values, about 79,000 saturated) in
       five runs (seeds 3106 to 3110). No fall was seen and the final value
       matched the reference every time. A read lands in a given cycle with
       a chance of about one in three, so the five runs would all miss a
       one-cycle fault with a chance of about 13%.
     - none
     - None needed. The read path adds the pending carry to the upper half
       before the word is returned, so a read in the cycle the carry is
       pending returns the counter's value of that cycle.
     - the read path in the register slave's RTL; ``top_review_inter_sat``
       polls the counter every 3 cycles across 0xFFFF, fails on any read
       that falls below the one before, and compares the final value with
       the reference. It meets the carry's cycle by chance only
   * - L7
     - Worked through without a fault: a lookup that reads the old tag and
       valid bit while a victim of its set and way is chosen one cycle
       before its tag read, in either of the two cycles before its compare,
       or in its compare cycle. The first case reads the cleared valid bit,
       the next two are misses by the victim rule and the last by the rule
       on a first fill beat in stage 3. A hit pushed in the cycle of a
       victim choice is therefore never taken as a victim.
     - none
     - None needed.
     - ``top_cache_cx_victim_bypass``, ``top_cache_cx_victim_pinned``
   * - L8
     - Worked through without a fault: three table copies always leave a
       free copy for a bank that starts a new table set, since at most the
       other bank and the resident set hold one each, and the resident copy
       is never written while it is resident.
     - none
     - None needed.
     - ``top_cache_keep_fields``, ``top_review_epoch_race``
   * - L9
     - A job refuses the keep while the previous job's reads of the same
       rows are still open. If its requests merged into those reads, the
       miss tracker would clear their fill flags at the new epoch's first
       request, and rows that missed and were read with OKAY would get no
       line, against the specification's allocation rule. A kept third job
       would then miss where it must hit. In the run the second job's
       requests merged into nothing (``CNT_MERGES`` 0), as expected when
       entries carry their job's bank, and the kept job hit on all 144
       lookups. Neither document says that requests of the two banks never
       merge.
     - minor
     - Fixed in the microarchitecture note (the miss CAM's key includes the
       table bank), which makes this case unreachable.
     - ``top_review_merge_epoch``, ``top_review_merge_epoch_64k``
   * - L10
     - Worked through without a fault: stream reads wait in the 256-bit
       port's address slices (ARREADY high in 3% of cycles) when an abort
       starts. The reads already queued are issued after the abort, and
       their number stays within the specification's five. Measured 4
       read bursts after the abort at default parameters and 0 at
       ``NUM_SLOTS`` = 16, ``NUM_READS`` = 32, none after ``ABORT_DONE``.
     - none
     - None needed.
     - ``top_review_abort_reads``, ``top_review_abort_reads_min``

Review of the row formats and the reset distribution
----------------------------------------------------

A later review of the row formats and of the reset distribution found the
faults below. Each row gives the fix and the cases that cover it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 9 31 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A reset pulse of one cycle at ``rst_n``. The core's reset copies lag
       the pins by two cycles, so a port slice leaves reset while the core
       still holds a pending row AR (ID 17). The memory accepts it, the core
       then resets and forgets it, and entry 17 of a later job takes the
       stale response, which corrupts a good bag. A doorbell accepted on the
       register slave in that window is wiped.
     - major
     - The port slices' VALID and READY flops are held in reset from the
       first low cycle at the pins to the core's last reset cycle, and every
       copy of the reset sits at the same depth.
     - ``top_reset_pulse``, ``top_reset_pulse_lengths``
   * - F2
     - An INT8 row-wise table of R = 2 with a feature map entry of release
       1.0 (Df = 0). Read as Rf * 64 = 128 elements, Df exceeds the row's
       capacity of 124 and every bag of the feature is BAD_TABLE.
     - minor
     - Df = 0 stands for the capacity.
     - ``top_format_df``
   * - F3
     - An INT4 table of R = 4 requested by 32 bags. Every record of an INT4
       beat takes two pool passes, so the walker holds a beat 64 cycles and
       the row 256, where the oldest-bag bound allowed one cycle a record
       (``MAX_FANOUT * R`` = 128 for the row). The bound assertion would fire
       on a legal workload. Bags of one INT4 row also write 4R 256-bit beats
       for 2R pool passes, which the write-port bound did not state.
     - minor
     - The walker term is ``MAX_FANOUT * R * 2`` for a row of an INT4
       format, with the hit beats and the return FIFO counted twice as well.
       The readout term is Rf words, and the write-port bound is given per
       format.
     - ``top_format_int4_repeat``, ``top_format_int4_one_row``

Review of the packed ID streams
-------------------------------

The plan for delta-varint packed ID streams was reviewed in the same way
before its specification was written. The faults found and their fixes are
below.

.. list-table::
   :header-rows: 1
   :widths: 5 35 9 31 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - A bag of n = 2 whose range is 0x80 0x80, ending in the last byte of
       the last beat that any range needs. Validation passes (2 bytes within
       2 to 20), the pointer sees two continuation bits and waits for bytes
       that no read brings, and the job hangs. A 10-byte varint that ends
       exactly at the range end of a bag of n = 10 lets the pointer run on
       into the next bag, which then decodes from the wrong place.
     - serious
     - The bag's end is inside the pointer loop. The loop stops at the
       first clear continuation bit or at the bag's last byte, and loads the
       next bag's start when a bag ends, breaks or reaches its count.
     - ``top_packed_decode``, ``fetch_packed_directed``
   * - V2
     - Bag 0 (bytes 0 to 1) good, bag 1 (bytes 2 to 13, n = 1) BAD_IDS in
       validation and not read, bag 2 (byte 14) good. A pointer that only
       advances decodes bag 2 from byte 2. With ``b`` stepping back in a
       BAD_OFFSETS bag, the next good range lies before the last beat read,
       and a reader that only continues never reads it. Reading every range
       alone costs 20 beats for 16 one-ID bags of 10-byte varints.
     - serious
     - Each good bag sends the decoder a record (first byte, length, count,
       shared first beat), and the pointer loads each bag's start. A bag
       shares the previous read's last beat only when its range starts
       inside it, and any other start begins a new read.
     - ``top_packed_gaps``, ``top_packed_ranges``,
       ``top_packed_ten_byte_runs``, ``fetch_packed_directed``,
       ``fetch_packed_perf``
   * - V3
     - A bag of n = 1 with bytes 0x02 and one more byte from a beat answered
       with SLVERR. The varint ends at the first byte, so no item holds the
       error byte, and the bag is written as good or as BAD_IDS alone. With
       the break early and the error late, the cause depends on when the
       error beat returns.
     - minor
     - The outcome is decided in byte order by the first event (error byte,
       breaking varint, range end, leftover byte), nothing after it is
       examined, and every cause rides on an item.
     - ``top_packed_stream_err``, ``fetch_packed_directed``
   * - V4
     - A bag of 1,024 ten-byte varints broken at its first varint at latency
       480 +/- 64. Only 8 KB of its 10 KB range can be buffered or in
       flight, so skipping it waits for reads and ends near 640 cycles, not
       320.
     - minor
     - A broken bag issues its n flagged items one a cycle like a good bag,
       and the skip overlaps them. The oldest-bag bound starts at the last
       item, and an abort clears the decoder, so no bound changes.
     - ``top_packed_long_broken_l192``, ``top_packed_long_broken_l480``,
       ``top_min_packed_long_broken``

Review of the two row ports
---------------------------

The plan for striping across two memory ports was reviewed in the same way
before its specification was written. The reviewer worked cases through the
new placement, issue, return, watchdog, abort and keep-cache rules and their
joins with the miss tracker and the walker. The throughput budgets and the
watchdog's pause rule held in every case worked. The five faults found are
numbered P1 to P5, because S1 to S4 name the second review's rows above.

.. list-table::
   :header-rows: 1
   :widths: 5 35 9 31 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A one-memory system leaves port 1 with ARREADY low, and a bad
       descriptor places a table on port 1 or stripes it. The first read for
       port 1 waits in its AR queue, where its age never starts, the queue
       fills, in-order issue stops port 0 too, and an abort waits for the
       queued reads forever. With ARREADY tied high, each read expires but
       keeps its ID until a response that never comes, and after about 248
       of them no entry is free.
     - serious
     - Parameter ``ROW_PORTS`` (1 or 2, read in ``CONFIG2``). A one-port
       build has no port 1 logic and treats ``place`` 1 and 2 as a bad
       table. In a two-port build both ports must reach a slave that
       answers.
     - ``top_one_port_place_rules``, ``top_one_port_places``, the rest of
       ``dv/tests/top_one_port.list``, the one-port lint and elaboration
       runs, ``hash_one_port``, ``cmd_one_port``, ``regs_one_port``
   * - P2
     - The host changes a 64-bit port-1 offset register by two 32-bit
       writes. A job that starts between them, or one posted earlier that
       starts after them, reads port-1 rows from the wrong half with OKAY
       responses, and every bag is written as good with wrong data.
     - serious
     - The offset is a job field, ``row1_offset`` at descriptor word 0x7C
       in 4 KB units, carried with each job's table records. There is no
       register.
     - ``top_stripe_keep``, ``top_stripe_cache_keep``,
       ``top_stripe_offsets``, ``cache_directed`` (case
       ``directed_keep_ports``)
   * - P3
     - Both ports start a burst in the same cycle, but the entry age logic
       takes one start a cycle, so one entry is never aged and a lost read on
       it never expires, or is freed while its response is due. With a beat
       register per port, two loads in one cycle read the one-port fill
       context RAM for two entries, and the cache commits a line under
       another entry's key.
     - serious
     - Each port's start event reaches the age and issued flags on its own.
       The port arbiter feeds release 1.2's single beat register, so the
       fill context, header and stale drain paths stay one beat a cycle. A
       port keeps only its slices.
     - ``top_ports_lost_pair``, ``top_min_ports_lost_pair``,
       ``mshr_n64_ports``, the arbiter proof ``vd_axi_rd_arb``
       (``make formal``), ``top_stripe_cache``
   * - P4
     - With 128-byte rows the oldest bag's last beat waits behind the beats
       of both ports' slices, each with a timeout walk ahead, so the walker
       term of one port no longer bounds it and the bound checker fires.
     - minor
     - The specification restates W and B for P = 1 + 2 * ``ROW_PORTS``
       waiting beats, with the INT4 and cache terms, and the bound checker
       uses the same figures.
     - the oldest-bag bound checker in every top-level case, among them
       ``top_ports_lost_pair`` and ``top_stripe_stalls``
   * - P5
     - Reads waiting in a port's AR queue at an abort either go out after
       it, past the stated limit of row ARs, or are dropped with their
       entries still waiting for a response that cannot come, so the engine
       never reaches idle.
     - minor
     - An abort withdraws every read not yet in a port's AR slice, and the
       read in the miss tracker's AR register, and frees their entries at
       once. At most three ARs leave each port after the abort.
     - ``top_ports_abort_queues``, ``top_ports_abort_slices``,
       ``top_min_ports_abort_queues``, ``top_review_abort_slice_bound``,
       the per-port AR-after-abort checker
