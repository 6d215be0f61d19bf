Valdivia-EMB microarchitecture
==============================

Valdivia-EMB runs on one clock (``clk``, 480 MHz target on ASAP7 at the slow
corner, 2.08 ns) with one synchronous active-low reset (``rst_n``). There are no
clock crossings. This note describes the units, the channels between them, the
pipelines, RAMs and flow control. What is visible at the ports is specified in
the Valdivia-EMB interface specification, which wins wherever the two differ.

The hot-row cache (``vd_cache``) sits between the hash unit and the miss
tracker when ``CACHE_KB`` is 64 or 256. At ``CACHE_KB`` = 0 it is left out by a
generate branch and the hash unit's requests go straight to the miss tracker.
The hot-row cache is described in its own section below.

Block
-----

::

      s_axil --> vd_regs <--> vd_cmd --table/feature broadcast--+-------------+
                    |           |  job                          |             |
                   irq          v                               v             v
                             vd_fetch --bag headers, items--> vd_seq --> vd_hash
                                |                              ^  ^  |      |
      m_axi AR/R <-- vd_axi_mux-+ (6 read streams)   outcomes  |  |  |      | reads
                                                  without read-+  |  |      v
                                                                  |  |   vd_cache --> hit beats to vd_beat_arb
                                                                  |  |      |    ^
                                                                  |  |      |    | fill beats
                                                                  |  |      v    |
                                                                  |  |   vd_mshr <--> vd_axi_rd <--> m_axi_row0, m_axi_row1
                                                                  |  |      | fan-out beats
                                                      counted     |  |      v
                                                                  |  |   vd_beat_arb (walker and hit beats)
                                                                  |  |      |
                                                                  |  |      v
                                                                  +--+-- vd_pool (1R1W accumulator)
                                                           retire    |      | readout
                                                                     +----> v
                                                                        vd_requant
                                                 dense, weights             | beats
                                     vd_axi_mux <-------------------- vd_inter <--> vd_tile
                                                                            | beats, interaction output
      m_axi AW/W/B <---------------------------------------------------- vd_writer --> vd_cmd (records)

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Module
     - Job
   * - ``vd_regs``
     - AXI4-Lite slave, register map, interrupt status and coalescing,
       performance and error counters.
   * - ``vd_cmd``
     - Ring and doorbell, descriptor fetch and validation, table and feature
       map load (broadcast into the units' table copies), two jobs in flight,
       status records, abort sequencing, post-reset sweep wait.
   * - ``vd_fetch``
     - Offsets, ID and weight streams on the 256-bit port, offset lookahead and
       bag validation, packed ID decoding, output addresses, bag headers and ID
       items.
   * - ``vd_seq``
     - Slot allocation in bag order, per-slot counts and causes, the oldest
       slot, in-order retirement, the abort generation.
   * - ``vd_hash``, ``vd_mul64``
     - splitmix64 mix, multiply-high reduction, direct index and range policy,
       row address, cache set hash. Fixed latency, one item per cycle.
   * - ``vd_mshr``
     - Miss entries with the two-stage key CAM, merging into fan-out node
       lists, credit reserve, fan-out walker, watchdog expiry walk, abort
       staleness.
   * - ``vd_axi_rd``, ``vd_axi_rd_port``, ``vd_axi_slice``
     - One or two row ports (``ROW_PORTS``), each with an AR queue, the 4 KB
       split and register slices, the round-robin port arbiter into one beat
       register, R routing by ID, per-entry beat count, withdrawal of queued
       reads at an abort.
   * - ``vd_beat_arb``
     - Round robin between the walker's beats and the cache's hit beats into
       the pool, one beat per cycle.
   * - ``vd_pool``, ``vd_pool_deq``, ``vd_pool_read``
     - Return FIFO, INT4 passes, dequantization and weight multiply, RMW
       accumulation with forwarding, first-write bits, contribution reports,
       readout with the row-wise realignment.
   * - ``vd_requant``, ``vd_requant_lane``, ``vd_srdhm``
     - Per-bag effective multiplier, 32 lanes per cycle, saturation counts,
       status word. The interaction path uses the same lane.
   * - ``vd_inter``, ``vd_inter_rd``, ``vd_inter_out``
     - Interaction job queue, feature tap from the requantizer to the tile,
       dense vector and projection weight reads, tile job configs, INT8
       requantization of Gram values, interaction output bursts.
   * - ``vd_tile``
     - Gram triangle and projection per sample on a ``TILE_DIM`` x
       ``TILE_DIM`` array, feature and dense buffers, weight scratchpad.
   * - ``vd_writer``
     - Embedding bursts, packed status words, interaction output bursts,
       status records, B accounting.
   * - ``vd_axi_mux``
     - Read arbitration of the 256-bit port with one fixed ID per stream and
       R routing by ID.

Internal channels
-----------------

Every channel is a valid/ready handshake unless it is marked *push*, in which
case the receiver accepts every cycle. Field widths are named in the shared
include file. A transfer happens in a cycle where both valid and ready are high.

Table and feature broadcast (push)
  ``tbl_wr_*`` writes the parsed table record of ``(bank, index)`` into every
  table copy (hash unit, requantizer). ``fm_wr_*`` writes the parsed feature
  record into the fetcher. ``vd_cmd`` writes a bank only while no job of that
  bank is in flight, and completes every write of a job before its job record
  is offered on ``job_*``. The record's valid bit is zero for an invalid table.
  The feature record's ok bit is one only when the table number is below the
  job's table count, the table record is valid, the table's output beats (R,
  or 2R for the INT4 formats) equal the feature's, and the feature's element
  count fits the row. The record carries the table's format and F, and its
  element count with 0 already resolved to the row's capacity.

Job start (``job_*``)
  One transfer per job with the bank and the job record (offsets, IDs and
  weights addresses, ID count, samples, features, embedding address, sample
  stride, status address, the packed flag and the packed stream's length). The fetcher takes the next job only after it has
  sent the previous job's last bag header and item.

Bag headers and items (``fq_*``)
  In bag order. A header (``fq_hdr`` = 1) carries the bank, table, mode,
  output beats, the causes known before issue, the number of items that follow
  (zero for a bag with a cause), the embedding and status addresses and the
  last-bag-of-job flag. Exactly ``fq_count`` items follow, each with its 64-bit
  ID, its weight (0 when the table does not use weights) and two item flags
  (``fq_flag``). Bit 0 is set when the item's ID, stream byte or weight beat
  came back with an error, and bit 1 when the decoding of a packed bag marked
  the item BAD_IDS. Both can be set.

Hash requests (``hq_*``)
  Items stamped by the sequencer with slot and generation, in order.

Row reads (``rq_*``)
  From the hash unit to the miss tracker: slot, generation, bank, table, row,
  byte address, row beats, weight, mode and the cache set.

Requests after the cache (``mq_*``)
  From the cache to the miss tracker: every ``rq_*`` field, plus
  ``mq_fill`` (the entry this request allocates, if any, should fill a
  line), the cache's opaque fill context ``mq_fctx`` and its epoch bit
  ``mq_epoch``. The epoch toggles at every cache invalidation. With
  ``CACHE_KB`` = 0 the hash unit's requests drive this port directly with
  ``mq_fill`` and ``mq_epoch`` zero.

Fill beats (``fb_*``, push) and fill expiries (``fx_*``, push)
  From the miss tracker to the cache. ``fb_*`` carries every beat the walker
  takes for a live entry (neither stale nor expired) whose fill flag is set,
  in the cycle it is taken, with the entry, beat index, data, error flag,
  the row's last beat and the entry's fill context. ``fx_*`` names an entry
  with its fill flag set that expired under the watchdog. Its remaining
  beats are drained and never sent.

Table set closed (``cj_*``, push)
  From the command processor to the cache, once per job that runs: the bank
  and the keep-cache flag (descriptor control bit 3), one cycle before the
  job record is offered and after the job's last table write. A table write
  of index 0 starts a bank's new table set.

Outcomes without a read (``hc_*``, push)
  From the hash unit to the sequencer: a zero row (``hc_zero``), an index out
  of range under the error policy (``hc_cause`` RANGE), or a flagged item
  (``hc_cause`` FETCH, BAD_IDS or both, by its flags). Each counts as one
  contribution of its slot.

Oldest bag (``oldest_*``)
  The slot of the oldest unretired bag, for the credit reserve.

Row AR and R (``ar_*``, ``rb_*``)
  ``ar_*`` asks the read master for one row read with ID = entry on port
  ``ar_port``, which the miss tracker keeps in the entry beside the address
  and the beat count. ``rb_*``
  returns every accepted R beat with its entry, its beat index within the row,
  the error flag (SLVERR or DECERR) and ``rb_last`` on the row's last beat
  (after both halves of a split). ``rb_ready`` low fills the port slice,
  which then holds RREADY low. ``ar_start0`` and ``ar_start1`` name the
  entries whose first bursts were accepted on each port in the cycle before
  (both can be set in one cycle), and ``row_pause`` marks, one cycle late, a
  cycle in which a port held a beat at its pins and neither port took one,
  which the watchdog prescaler does not count. Both are delayed by the same
  cycle, so the prescaler counts exactly the cycles that the specification
  counts. ``wd_*`` hands back, one a cycle, the entries of reads withdrawn
  from the port queues at an abort, and the miss tracker frees them.

Fan-out beats (``wb_*``, ``hb_*``, ``pb_*``)
  One record per (beat, node): slot, generation, beat index, data, weight,
  mode, the row format and F of the request, and the row's header
  (``*_qhdr``, the low 32 bits of its first beat). The walker's records (``wb_*``) and the cache's hit beats
  (``hb_*``, same fields) meet in ``vd_beat_arb``, which passes one of them
  a cycle to the pool on ``pb_*``. A hit beat always has cause zero. ``pb_cause`` zero means data. A nonzero cause (ROW_ERR or
  ROW_TIMEOUT) is a flagged contribution without data, sent once per node with
  ``pb_last`` high. ``pb_last`` on a data record marks the row's last beat, so
  the contribution is complete when that record's write lands.

Contributions counted (``pc_*``, push)
  From the pool to the sequencer, one per completed contribution (data or
  flagged), issued when the last beat's accumulator write lands. Records of a
  generation other than the current one are dropped on both sides.

Retirement (``rt_*``) and readout (``ro_*``)
  When the oldest slot's count reaches its bag length, the sequencer offers it
  on ``rt_*`` with the bag's header fields, the number of contributions
  (``rt_count``, the divisor for mean) and whether a zero row was seen. The
  pool reads out the slot's output beats in order on ``ro_*``, one 2,048-bit
  word every two cycles at most, applying the first-write bits (an unwritten
  word reads as zero) and the zero-row rule of max, and then frees the slot on
  ``rt_free_*``. Each word carries the count and ``ro_recip_addr``, the
  reciprocal table's address for it (the count less one), which the pool
  registers when it takes the retirement. The requantizer turns each word into two 256-bit beats on
  ``wq_*`` (``wq_first`` and ``wq_last`` frame the bag); the status word rides on
  the bag's last beat.

Writer to command processor
  ``bag_done_*`` reports each bag's status word once its writes are issued.
  ``job_drained_*`` reports that every write of a job (embeddings, status
  words and interaction output) has its B response, with the OR of their
  errors. ``rec_*`` asks the writer to write a status record, and
  ``rec_done_*`` reports its B response.

Interaction jobs (``ij_*``) and projection errors (``pe_*``, push)
  One ``ij_*`` transfer per interaction job, after the job's broadcasts and
  before its ``job_*`` record, with the bank and the flags, B, F, R0, P, the
  dense, interaction and weight addresses, the multiplier and the shift. The
  same handshake tells the writer that the bank's job has interaction
  output. ``pe_*`` names the bank of a job whose weight load had an error
  beat, which sets PROJ_ERR in its record.

Feature tap (``fe_*``)
  The requantizer's ``wq_*`` beats of an interaction job go to the writer and
  to the tile in the same cycle. ``wq_ready`` is the writer's ready and, for
  an interaction job's beat, the tile's ``fe_ready``, which is low only while
  all feature banks are full. This is the only way the tile can hold the
  embedding path.

Tile channels
  ``tj_*`` carries one job config per interaction job in job order. ``dn_*``
  pushes dense beats in sample order, and the tile returns a dense entry with
  a ``dn_release`` pulse. After a ``wl_*`` handshake ``wt_*`` pushes the
  job's weight beats with their scratchpad index and then one ``wt_done``.
  ``tr_*`` returns eight INT32 values a beat, the triangle first and then the
  projection, with the sample's FETCH and PROJ_ERR bits.

Interaction output (``iw_*``)
  32-byte beats from the interaction path to the writer, grouped in bursts of
  up to 16 beats inside a 4 KB page. Every beat carries its burst's start
  address and bank; ``iw_last`` ends a burst and ``iw_job_last`` marks the
  job's last burst.

Abort
  ``abort`` is a one-cycle pulse from the command processor. The sequencer
  steps ``cur_gen``. Every unit drops work of the old generation, clears its
  queues and raises ``idle`` once it holds nothing and has nothing outstanding.
  The command processor waits for all ``idle`` outputs before it writes the
  aborted records.

Pipelines and budgets
---------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Path
     - Stages
   * - Hash
     - Table copy read (2), mix multiply 1 (4), xor-shift, mix multiply 2
       (4), xor-shift, reduction multiply (4), row select, then the row
       address (carry-save terms and 8-bit section sums, then the section
       carries and the upper part) beside the set hash (constant multiply,
       4, then the 32 x 11 scaling: its eleven rows reduced to two in
       carry-save form, 16-bit section sums, and the carry into the set
       bits, 3). With two row ports the row select also forms the port and
       the row on it (``r >> 1`` for a striped table), and the job's port-1
       offset is selected beside the address and added to its page bits in
       two 16-bit sections and a carry into the upper bits, three stages
       within the set hash's latency. 25 cycles from acceptance to
       ``rq_valid``. Outcomes without
       a read leave at stage 3. The pipeline never stalls: an output FIFO of
       26 entries, the 25 stages and one more for full rate, and a credit
       count gate the input.
   * - Varint decode
     - Pointer loop (shift of the continuation bits by the pointer, priority
       pick of ten stop bits, and the pointer and byte count selected from
       sums of the registers), token register with the bytes past the varint
       masked, gather of the 7-bit groups with the zigzag, low half of the
       running sum with its carry, high half. Each half adds two 16-bit
       sections, the upper one for both carries, and a bag's first item
       selects its delta after the add. Items enter a queue of 8 under a
       credit count, so the stages never stall. Synthesized alone, the
       decoder met a 1.6 ns clock in the layout estimate.
   * - Miss CAM
     - Stage 1 compares the key (table bank, table and row) with every
       open entry and registers a one-hot match, so requests of two jobs on
       different table banks never merge. Stage 2 re-checks that the entry is open and its
       allocation tag unchanged, and appends or allocates. Only an
       allocation one cycle ahead needs a bypass, because stage 1 sees an
       entry allocated two cycles ahead.
   * - Fan-out walk
     - One node per cycle. Each node links back to the previous one, so an
       append is one node write and an entry keeps only its newest node and
       a count.
   * - Accumulate
     - Return FIFO (16 passes), five dequantization stages, head register
       with the weighted product, clamp of the weighted term and mode
       select, RAM read, registered read data with forwarding from every
       stage up to the write, add or max, write. An INT4 record enters the
       FIFO as two passes, one per accumulator word, with ``pb_ready`` low
       for the first. The dequantization stages are:

       1. the element select beside the FP16 conversion of the record's
          scale S and bias B, and the radix-4 Booth digits of each element,
       2. the products of each element with the two 16-bit halves of S,
          the lower half taken as unsigned, each added as a 12-bit lower
          section with its carry and the upper section without it,
       3. the sum of the two products, their section carries and the bias
          with its rounding constant, added as the eight rounding bits and
          two 16-bit sections above them for both carry-ins,
       4. the choice of the sections by the carry out of the rounding bits
          or by the rounding, and the clamp to 22 bits,
       5. the product of the term with the weight, from the weight's Booth
          digits, as a lower section and the upper section for both
          carry-ins.

       The head picks the upper section of the weighted product before the
       clamp. Formats without a header take the same stages with a scale of
       1.0 and no bias, and every mode forms the weighted product, so every
       pass sees the same latency. The five stages and the head advance
       together, so a readout read that holds the head holds them too.

       The multiplies reduce their Booth rows in carry-save form, and their
       final adds and the add of q * S + B are split into sections of at
       most 16 bits. A section's carry is added, or picks the next
       section's sum, only in the following stage, because synthesis turns
       a carry select within one stage back into a ripple adder when the
       layout estimate allows it. For the same reason stage 3 forms each
       section's sum for carry-in 1 from other operands than its sum for
       carry-in 0, or synthesis would build it as an increment after that
       sum. Stage 3 also takes the lower product and the bias with their
       sign bits inverted and one constant in place of both sign
       extensions, so no sign bit drives a row of copies. The element
       digits are kept twice, one copy for each half of S, S and B have a
       kept copy for each group of four or eight lanes, and every lane has
       two copies of the weight's digits, one for each half of its rows, so
       that no flop drives more than about 30 gates.

       The sum and done matches are computed a stage early from the
       registered addresses. A word that the add stage
       is forming for the same address is registered as the next
       operation's old value, so the add stage starts from one register.
       Sums keep each 32-bit lane as two halves and the carry out of the
       lower half, which the next add or the write adds into the upper half,
       and the max compare is taken in halves, so no carry chain of the add
       stage is longer than 16 bits. Max results and words read from the RAM
       carry nothing. ``pc_*`` is sent one cycle after the write, so a retirement
       never reads a word still being written.

       The read and write requests reach the RAM from registers, 16 kept
       copies of each enable and address, one for each 16 macros of the
       layout grid. The read is chosen as the beat leaves the head register
       and registered as the beat enters the multiply stage, which always
       advances and reads in that cycle. The write copies are registered from
       the add stage. A beat therefore still reads three cycles before its
       write, and the forwarding covers the same distances of one, two and
       three beats as the matches above.
   * - Readout
     - One accumulator word every two cycles, the requantizer's rate, with
       priority over RMW reads on the read port. A readout read is chosen a
       cycle before it reaches the port, and a head beat that needs the port
       in that cycle waits one cycle. The read goes only if the output word
       and a spare word behind it can hold every word in flight, so
       ``ro_ready`` never reaches the RAM's request. The first word of a bag
       is on ``ro_*`` four cycles after the ``rt_*`` handshake, one cycle
       later than with a combinational request. ``rt_free_*`` is raised in
       the cycle the bag's last read is on the port, at the same distance from
       the ``rt_*`` handshake as before.

       A row-wise bag's output word k is formed as accumulator word k+1
       arrives, from the upper lanes of word k kept in a carry register and
       the lowest four or eight lanes of word k+1. Its last word is formed
       by a flush step that reads nothing and may follow the last read at
       once, so such a bag holds the readout one cycle longer. Lanes at or
       above the bag's element count are forced to zero as the word is
       formed.
   * - Requantize
     - Per-bag multiplier lookup while the previous word drains (mean adds
       the recip ROM and one doubling multiply, about 4 cycles). The ROM
       takes its address straight from the pool's register, so its decode
       starts from a flop that feeds nothing else. The word
       is split into halves when it is accepted. Each lane registers its
       half of the word, the multiplier and the shift, so the half select
       and the multiplier choice sit ahead of the lane. Then the lanes at
       32 per cycle and an 8-beat output FIFO guarded by credits.
   * - Requantizer lane
     - ``VD_RQL_LAT`` = 3 cycles, no enable, the caller carries valid.
       Stage 1 registers the value, the Booth digits of the multiplier and
       the shift. Stage 2 forms 17 partial product rows, reduces them in
       six carry-save levels and sums 8-bit sections. Stage 3 passes the
       section carries, shifts, rounds and clamps, and registers ``q`` and
       ``sat``.
   * - ``vd_srdhm``
     - The lane's first two stages. Radix-4 Booth rows of the multiplier
       with the signs and the rounding nudge in one constant row, a
       carry-save tree and 8-bit section sums with a carry-through flag.
       Its result leaves from section increments behind the second
       register, so the user registers it. The mean multiplier uses one.
   * - Interaction output
     - Result accepted, ``VD_RQL_LAT`` lane stages beside a side pipeline of
       the raw values, then packing, burst framing and an 8-beat output FIFO
       whose room is reserved when a result is accepted. A sample's first
       result waits until the previous sample has left the pipeline and the
       next sample's addresses are ready, about ``VD_RQL_LAT`` + 5 cycles a
       sample.
   * - ``vd_mul64``
     - Operand copies and radix-4 Booth digits, Booth rows reduced to two
       128-bit rows by a carry-save tree, 16-bit section sums for both
       carry-ins, a carry select. Four cycles. Constant or narrow
       operands fold away whole rows.

A 32-bit ripple add takes about 1.1 ns and a 16x16 multiply about 1.5 ns at
the slow corner, and synthesis trades all spare time for area, so a stage
that holds either ends up at the clock. The multipliers therefore keep their
partial products in carry-save form up to a register and add in 8- or 16-bit
sections, with the section carries resolved in the next stage. Wide address
sums add their low word and take the upper word or its increment by the
carry, starting from registers.

``make synth`` synthesizes the whole design at the slow corner with the RAMs
as black boxes. On release 1.2 two runs gave the same netlist and figures.
Its layout estimate meets 2.08 ns by 8.7 ps, on the command processor's
status record from its consumer index. Timed before buffering, with ideal
clocks, the netlist misses by up to 161.4 ps in the packed ID decoder's
pointer loop, where one pointer bit drives 40 pins that layout buffers (26
levels into the item count), and by 136.9 ps on the record path. The
decoder's running sum has 563.8 ps to spare. The pool's scale and weight
multiplies, which led the list in release 1.1 at -265.7 ps, are split over
more stages and no longer appear among the worst ten. An edit elsewhere in
the design moves these figures by tens of picoseconds, because synthesis
draws its cells anew.

The decoder's pointer now has copies for its groups of loads (section Unit
notes, Fetcher). Just before they were added, ``make synth`` gave the
loop -73.9 ps before buffering, over 24 levels into the item count with a
largest fan-out of 37. With the copies it gave +4.8 ps over 28 levels into
the byte count with a largest fan-out of 24. The design's worst path then
lay in the emitter's sample base at -63.3 ps, in a unit that had not
changed.

Synthesis trades all spare time for area, so splitting a
path moves the worst slack to another path that ends near the clock rather
than raising it. Margin in the layout estimate comes from the constraints
(clock uncertainty or a late derate for synthesis), not from the RTL.

Row port budget
~~~~~~~~~~~~~~~

At 128-byte rows a full port needs about 130 rows in flight at 192 cycles of
latency and about 250 at 480. With 256 entries less the reserve of 8, the
measured figures sit at the accumulator port's bound of L/(L+1) (95% at
pooling 20, 97% at pooling 32) at both latencies.

With two ports the engine's rate stays one beat a cycle, the pool's. Two
memories that each give half of it, at 0.45 beats a cycle each, hold about
115 rows in flight at 192 + 64 cycles and about 245 at 480 + 64, within the
256 shared entries less the reserve. Striped tables split their reads
evenly by the row's low bit, which the hash makes uniform.

Skewed traffic
~~~~~~~~~~~~~~

We account for every cycle at the pooling unit's input with a testbench
monitor bound to ``vd_top`` (``+ACCT``), which watches the units' handshakes
and prints its breakdown at the end of the run. A cycle is a beat taken, or
idle for the first of these reasons that holds: the pool not ready, the beat
arbiter holding no offer, the walker between beats or on a timeout walk, a
lookup in the cache with no hit beat out yet, a row beat at the walker not
taken, the key match stalled on miss entries, fan-out nodes or the AR queue,
a row AR not accepted, the cache's input held, the hash unit full, every slot
allocated, the sequencer held, the fetcher with no item, and reads in flight
with none returned. The window runs from the first to the last beat taken for
a bag of jobs 2 to 5.

The cases ``top_zipf_rate_p20`` and ``top_zipf_rate_p20_kb0`` (``make test``)
run five uniform jobs and then five Zipf jobs (alpha 1.05 over 1M rows, keep
cache set) of the performance workload at pooling 20 and latency
192 +/- 64 in one run, and fail unless the Zipf window keeps the pool busy in
88% of its cycles and takes at most 3% more cycles than the uniform one. The
breakdown of jobs 2 to 5 of each group, in cycles:

.. list-table::
   :header-rows: 1

   * - Class
     - Uniform
     - Zipf, ``CACHE_KB`` = 0
     - Zipf, ``CACHE_KB`` = 256
   * - beat taken
     - 33,567 (95.2%)
     - 33,611 (95.2%)
     - 33,746 (95.3%)
   * - pool not ready
     - 1,685 (4.8%)
     - 1,637 (4.6%)
     - 1,582 (4.5%)
   * - walker between beats
     - 0
     - 17
     - 9
   * - lookup in the cache, no hit beat
     - 0
     - 0
     - 73
   * - row beat at the walker not taken
     - 0
     - 6
     - 0
   * - reads in flight, none returned
     - 0
     - 29
     - 0
   * - every other class
     - 0
     - 0
     - 0
   * - window
     - 35,252
     - 35,300
     - 35,410

The uniform column is the ``CACHE_KB`` = 0 run. Every Zipf contribution,
whether it comes from a merged read, a hit or a read of its own, still costs
the pool one RMW read of its accumulator word per beat, and a bag's readout
takes one read per output word on the same port. That is the accumulator
port's bound of L/(L+1) in the specification's Bounds section (95.2% at
pooling 20, 97.0% at pooling 32), and the pool sits at it with either traffic
and any cache size. Merges and hits take reads off the row port (86% busy with
the cache off, 71% at 256 KB, against 95% for uniform traffic) but cannot
shorten a job. The Zipf figure of 25% more cycles than uniform jobs came from
the window of the cache's Zipf case, which opens at the first row AR after the
second descriptor is read. With two jobs in flight that read comes early in
the first job, so the window spans five jobs, where the bandwidth cases'
window spans four.

Measured by the monitor over jobs 2 to 5, latency 192 +/- 64:

.. list-table::
   :header-rows: 1

   * - Pooling
     - ``CACHE_KB``
     - Uniform cycles a job
     - Zipf cycles a job
     - Zipf pool busy
     - Zipf row port busy
   * - 20
     - 0
     - 8,813
     - 8,825 (+0.1%)
     - 95.2%
     - 86.3%
   * - 20
     - 64
     - 8,800
     - 8,912 (+1.3%)
     - 94.6%
     - 79.3%
   * - 20
     - 256
     - 8,815
     - 8,852 (+0.4%)
     - 95.3%
     - 71.1%
   * - 32
     - 0
     - 13,796
     - 13,807 (+0.1%)
     - 96.9%
     - 84.6%
   * - 32
     - 64
     - 13,790
     - 13,866 (+0.6%)
     - 96.9%
     - 81.1%
   * - 32
     - 256
     - 13,802
     - 13,850 (+0.3%)
     - 97.0%
     - 72.3%

Pooling 20 is measured by ``make test`` (``top_zipf_rate_p20*``), pooling 32
by ``make test-long`` (``top_long_zipf_rate_p32*``). The uniform jobs keep the
pool busy in 95.2% to 95.3% of their cycles at pooling 20 and 96.9% to 97.0%
at pooling 32.

``top_corner_hot_row`` (``make test``) puts one row in every bag of a job of
256 bags of 20 rows on one table, twice in every fourth bag, and checks every
bag bit-exact. The job took 10,708 cycles with the pool busy in 95.6% of them
and the row port in 89.6%, with 318 cache hits against 320 hot-row
requests. With the cache off (``top_long_corner_hot_row_kb0``,
``make test-long``) it took 10,668 cycles, with the pool busy in 96.0% and the
row port in 90.3%, and 303 requests merged.

Unit notes
----------

Command processor
  ``vd_cmd_load`` fetches the descriptor (4 beats), the table descriptors
  (bursts of up to 32 beats, never across 4 KB) and checks them.
  ``vd_cmd_fmap`` buffers a whole feature map (16 beats) and broadcasts the
  feature records with their ok bit. ``vd_cmd`` keeps the two job banks in
  ring order, composes records, advances the consumer index and runs the
  abort. An offered job or record that has not been accepted is withdrawn
  when an abort starts; an accepted record always completes.

  The loader takes ``packed_ids`` (control bit 5) from the first descriptor
  beat, so the second beat can apply the alignment rule of its form: 4-byte
  offsets and 8-byte IDs for a raw job, 8-byte offset pairs and a stream at
  any byte for a packed job. ``id_bytes`` goes into the job record as read,
  and the fetcher uses it only in a packed job.

Fetcher
  ``vd_fetch_stream`` is used three times (offsets, IDs, weights). Each
  stream keeps a queue of address runs, merges runs of consecutive good
  bags that share or abut a 32-byte block, and issues a burst only into
  space it has reserved: offsets up to 256 bytes, IDs up to 1 KB into
  8 KB, weights up to 128 bytes into 1 KB. ``vd_fetch_check`` validates
  bags from two offsets at a time, and ``vd_fetch_emit`` emits headers and
  items, building output addresses by running sums. The next job's offset
  and ID reads start while the current job's last items are emitted.

  In a packed job the offsets stream reads two words for each offset pair,
  and the ID stream takes byte ranges. A packed range starts at its byte
  offset plus bits 4:0 of the stream's address and counts bytes. The run
  logic is the same for both forms, so a range that starts in the run's
  last beat shares it, one that starts in the next beat extends the run,
  and any other starts a new run. For each packed bag the unpacker hands
  ``vd_fetch_varint`` a record (first byte lane, byte length, item count
  and whether the first beat is shared) and then the range's beats in
  order, less a shared first beat. Beats are handed on against a credit of
  free window slots. The decoder keeps its own copy, so a beat leaves the
  buffer as it is handed on, and one 8 KB buffer serves both forms. The
  emitter takes a packed bag's items from the decoder and a raw bag's from
  the stream, and adds the weight's error to the item's FETCH flag.

  ``vd_fetch_varint`` holds a window of four beats (128 bytes), each with
  its error flag. Beats enter at the slot after the last one loaded. A slot
  is released once the pointer has left it, but the slot of a bag's last
  byte is kept until the next bag starts, because a shared range may start
  anywhere in it. The pointer loop takes one step a cycle. In a good bag it
  shifts the window's continuation bits by the pointer and picks the first
  of the ten bytes at the pointer that ends the varint: a clear
  continuation bit, an error flag or the bag's last byte, known from the
  bytes left. The new pointer and byte count are selected from sums of the
  registers. The pointer register feeds the sums, the skip and the slot
  release. Four copies of it, which synthesis keeps apart, feed the rest:
  one for each half of the continuation bits, one for the error flags and
  the check that the bytes are loaded, and one for the data bytes. No
  pointer bit then drives the whole loop. When a bag's last
  varint ends at its last byte and the next record starts at the byte
  after, the next bag is loaded in the same step and the pointer moves as
  for any varint, so adjacent good bags decode without an idle cycle. A bag
  that starts elsewhere (in the kept slot or the one after it, at the
  record's lane) is loaded in the next cycle. A varint waits until its
  bytes are loaded and never for a byte past its bag. The last varint also
  waits for the byte after it, whose error flag decides the flag of a byte
  left over. Once an event decides a bag, each step issues one flagged item
  and skips to the end of the pointer's beat, until both the items and the
  bytes are done. An abort clears the window, the records and the items.

  With 10-byte varints at one a cycle, the 544 cycles of latency hold about
  5.4 KB of the stream, and with 1 KB bursts and the window about 7.1 KB,
  inside the 8 KB buffer.

  A stream registers the array base of a run's context as the run starts,
  and the base's upper 27 bits plus one a cycle later, before the run's
  first burst can issue. A burst's address is then formed in two stages.
  When the burst issues, the first stage adds the run's next beat to the
  base in 16-bit sections, the middle section with and without a carry
  in, from a copy of the next-beat register that keeps the gap subtract's
  operand lightly loaded. The second stage only selects by the section
  carries, and the request register is loaded through multiplexers. The
  run's next beat after a burst is summed for both burst lengths before
  the length is chosen. The lane offset of the array base is added to a
  range's first element as the range enters its queue, and the bag length
  is subtracted in two 16-bit halves, the low half as the offset pair is
  taken. The job's bag count (samples times features) is multiplied in two
  partial products while the job waits and added one cycle later. The
  emitter registers the open job's sample stride when it loads the job's
  addresses, so the per-bag context select is off the running sum. None of
  these changes moves a request, an element or a header to another cycle.

  In a packed job the offsets stream delivers each pair as two 32-bit
  elements, o[k] and then b[k]. The checker holds o[k] and closes the pair
  on b[k], so a packed job validates one bag every two cycles. That rate
  shows only in runs of empty or bad bags, because a bag with n IDs emits n
  items at one a cycle. Both halves of both pairs contribute their beats'
  error flags to FETCH. The byte length is subtracted in halves like n, and
  the byte offsets join the order rule beside the ID offsets (b[k+1] below
  b[k] or above L). The BAD_IDS rule (byte length from n to 10n) is decided
  in the second compare stage from the low 11 bits of n and the low 14 bits
  of the byte length, with 10n formed as 8n + 2n. The low bits are all of
  n once BAD_LEN is ruled out, and a byte length of 2^14 or more is always
  above 10n, so BAD_IDS ranks below FETCH, BAD_OFFSETS and BAD_LEN exactly
  as the specification orders them. A bag with BAD_IDS, like any bag with a
  cause, hands on no ID or weight range. A good packed bag hands the ID
  stream its byte range (``id_start`` = b[k], ``id_count`` = the byte
  length) with n on ``id_items``, and the weight stream reads by o[k] as in
  a raw job.

  The IDs buffer (256 x 257) is built of 20 register files in the layout.
  Its request comes from two copies of flops, each driving the 10 macros
  of two grid rows, and every stream's buffer request comes from flops.
  These are loaded from next-state values, and the buffer keeps its timing.
  Because the arrival of a beat is not known a cycle ahead, the buffer is
  written in every cycle in which a read is outstanding, at the slot the
  next beat takes. A cycle without a beat writes the response register's
  old word into that free slot, and the beat overwrites it later. The
  buffer is read in every cycle in which the unpacker is active, at its
  head, and only the reads that an emit asked for are used. A stream's
  requests on the port and its elements keep their cycles.

Read arbiter
  Round robin over the six read streams into a two-word AR register slice,
  so no path runs from ARREADY to a stream and the AR outputs come from
  flops. R enters a slice at the pins, and the response register behind it
  routes each beat by RID, one cycle later than the port. The slice is never
  held, so RREADY stays high. The AR handshake is registered before it
  counts a burst in flight, so ARREADY reaches only flops.

Hash unit
  The fields an item needs after its multiplies (item header, row count,
  direct row, base address) travel beside them in shift registers, about
  2,700 flops in all. We keep them there. A delay memory written at stage 3
  would hold 154 bits for 16 stages. At 16 words it stays under 4,096 bits
  and would be built of flops with a read multiplexer, which is larger than
  the shift registers. At 32 words it takes four 32 x 46 register files
  (about 410 um2), and since the fields leave at stages 12 to 18 through one
  read port, about 800 flops would still follow it, so the saving is near
  zero. The base address travels without a precomputed upper increment,
  which the address stage forms itself.

Sequencer
  Slots are allocated in ring order from slot 0 after reset or abort. Per
  slot a remaining-count register is decremented by both contribution
  ports (registered for one cycle), and the header fields sit in a 1R1W
  RAM read ahead into a four-entry retirement FIFO. ``oldest_slot`` names
  the oldest slot whose contributions are not all in.

Miss tracker
  Free entries and free nodes come first from a counter of never-used
  indices and then from RAM queues, so there is no post-reset sweep and
  ``init_done`` rises a few cycles after reset. An abort returns every node
  at once. The watchdog prescaler steps every ``ceil(WDOG_CYCLES / 8)``
  counted cycles and an expiry walk visits one entry per cycle. Beats and
  timeout walks take turns on the walker.

  Some RAM inputs are taken ahead of the CAM's hit decision to keep it off
  their paths. The node written by an append links to the entry's previous
  tail, which is read by the index matched in the first CAM stage. The
  entry and fill RAMs are written only by allocations, which always take
  the head of the free entry list, and that head is their write address.
  The fill RAM is written at every allocation, also one without a fill,
  because its word is read only for entries whose fill flag is set.
  The walker looks up the entry flags of the waiting beat and of the
  waiting timeout walk separately and picks between them afterwards, and
  it keeps a flag for the job's last node beside the node count. No
  decision moves to another cycle.

  The allocating request's fill flag is kept in a flop per entry and its
  fill context in a RAM. Merges leave both alone. The RAM is read when the
  read master's beat register loads (``rb_load``), so the context sits next
  to the beat the walker takes and ``fb_*`` needs no extra stage. A beat
  taken in the cycle of an abort is not sent, because its entry goes stale
  at that edge. The tracker counts epoch changes in two bits and stamps each
  request with the count as it is taken. A request with a new epoch clears
  every fill flag at its handshake, and an allocation sets the flag only if
  its stamp still matches, so a request queued behind two epoch changes
  cannot start a fill of an old epoch.

  Each request's format and F travel in its fan-out node, so every record
  carries its own. The walker keeps each entry's header in a 1R1W RAM of
  ``NUM_READS`` x 32 bits. A first beat writes its entry's word and every
  later beat reads it as the beat is taken, so no word is read in the cycle
  it is written, and a second beat right behind the first already sees the
  new word. The read word holds until the next beat is taken, which comes
  no earlier than the job's last node read. Records of a first beat take
  the header from the beat itself, and flagged records carry zero. Beats of
  one read return in order under one ID, also across a 4 KB split, so the
  first beat is always taken first.

Beat arbiter
  A stalled offer keeps its source while that source still offers, so the
  pool sees a stable beat. Otherwise the side that did not transfer last
  goes first. An abort releases the hold, because both sources may drop
  their offers then. Neither side waits behind more than one beat of the
  other, so hit beats can double the walker's share of the oldest-bag
  bound.

Row read master
  Each port (``vd_axi_rd_port``) takes the reads routed to it into an AR
  queue of four, splits a row at a 4 KB crossing into two bursts and passes
  both into a register slice (``vd_axi_slice``: output register, skid
  register and a registered ready), so every AR output comes from a flop.
  The miss tracker's AR register waits while the queue of its read's port
  is full, so reads leave the tracker in allocation order. Four reads cover
  a run of reads for one port while the other is served, and the bandwidth
  workload never finds a queue full. Each burst carries a flag for the
  row's first burst, and the port reports that burst's handshake a cycle
  later on its own ``ar_start``. The entry's age starts there and the entry
  counts as outstanding from then on, so a read waiting in a queue or slice
  cannot age.

  R passes each port's slice, whose output register holds the port's beat
  while the arbiter serves the other port. The arbiter picks from flops
  alone and alternates when both ports hold a beat, so the 512-bit select
  in front of the beat register waits for no ready, and a port never waits
  behind more than one beat of the other. The beat register and everything
  behind it (the fill context read, the header, stale drains, entry frees,
  the walker) still see at most one beat a cycle. A per-entry beat counter
  gives the beat index and the row's last beat. A last beat without RLAST
  is treated as an error beat.

  At an abort a port takes no new read, and the reads in its queue are
  withdrawn and handed back on ``wd_*``. Only the reads already in the AR
  slice and the second half of a split whose first half has entered it can
  still leave, three a port at most. A one-port build generates neither the
  queue nor the arbiter, and port 0 runs as in release 1.2.

Writer
  A 32-beat embedding buffer, AW only for a fully buffered burst, one
  status line of eight words filled by address and flushed on a line
  change or at a job's last bag, and per-bank B accounting. W beats may
  precede their AW. A bag is reported done when its status line's AW is
  committed. Interaction beats wait in a FIFO of 16 beats of their own, and
  a burst is queued for its AW once its last beat is in, so a full FIFO
  always holds a whole burst. Interaction and embedding or status commits
  take turns. An abort drops the interaction beats of bursts not yet
  committed after the committed ones have gone out. A job's drain report
  also waits for the commit of its last interaction burst.
  AW, W and B each pass a register slice at the pins. The AW and W registers
  feed the slices, so the commit and the W select see only the slices'
  registered ready. B responses reach the accounting one cycle after their
  handshake.

Interaction path
  ``vd_inter`` keeps up to two interaction jobs in order. Their sizes (T, the
  triangle's result beats, Si and the weight beats) are worked out in three
  short stages as a job arrives, and the tile config, dense reads, weight
  loads and output each walk the queue with a pointer of their own. The
  output side frees an entry after the job's last status word, and it is
  always the last to finish a job.

  ``vd_inter_rd`` reads each sample's dense vector (2*R0 beats, split at a
  4 KB page) as soon as a dense entry is free, with one credit per feature
  bank of the tile (four), which the tile returns by ``dn_release``. A read
  also waits until the tile has taken every embedding of the sample three
  back, as the specification's ordering rule asks. ``vd_inter`` counts the
  samples the tile takes at the feature tap, framed by the F of the last
  ``tj_*`` configuration, and the reader keeps a lead of three reads over
  that count. The lead runs across jobs, so a job's first samples also wait
  for the previous job's last embeddings. Weights are read in bursts of up
  to 32 beats only after the tile's load request, so the scratchpad is the
  space reserved for them. Beats of reads issued before an abort are counted
  and dropped.

  ``vd_inter_out`` takes results at one beat a cycle. INT32 values go out
  as they come; for INT8 output eight ``vd_requant_lane`` instances turn
  each beat into eight bytes and four beats fill one output beat. Each
  sample's data beats are written from ``base + 32`` in bursts that end at
  16 beats, at a 4 KB page and at the sample's end; the status word follows
  as a burst of its own, once the saturation count is complete. The next
  sample's base is added in two 32-bit halves while the current sample
  runs.

Row formats
-----------

The four row formats share everything up to the walker: rows are R beats at
the same addresses, so the fetcher's streams, the hash unit, the cache's
lines, the miss tracker's key match and the read master do not know the
format. The walker's and the hit path's header handling, the pool, the
readout and the command processor's checks depend on it.

Format and F travel with the work
  The fetcher copies the feature record's format and F into the bag header
  and every item, beside the mode, and the hash unit passes them to the
  request. A miss entry keeps the format and F of its allocating request.
  Its key holds the table bank and table, so every request that merges into
  it has the same two. A hit carries them from its own request. The element
  count and the header positions h go with the bag header to the sequencer,
  which returns them on ``rt_*``.

Header store in the walker
  Beats of a read arrive in row order, so beat 0 reaches the walker first.
  For a row-wise entry the walker writes the first 32 bits of beat 0 into a
  header store of one word per miss entry and checks both exponents there.
  Every record of the entry's beats carries the header from the store. An
  entry whose header is not finite sends no data records. At its last beat
  it sends one flagged record per node with cause ROW_QPARAM, unless an
  error beat came first, which sends ROW_ERR as in any other read. An
  expiry sends ROW_TIMEOUT and never looks at the store. The INT8 and INT4
  formats skip the store and the check.

Header on the hit path
  The hit queue reads a line's beats in order, so the hit output registers
  the header from the head hit's beat 0 and carries it on the later beats
  of that hit. The cache holds only the row's bytes, which keeps a hit equal
  to a read and leaves the keep decision without the format. A hit of a row
  whose header is not finite sends one ROW_QPARAM record with its last beat,
  in place of the data beats.

Pool passes and dequantization
  An INT8 format beat takes one pass of the read-modify-write and an INT4
  format beat two, on consecutive cycles: nibbles 0 to 63 into word 2b and
  nibbles 64 to 127 into word 2b + 1. The five dequantization stages sit
  between the return FIFO and the head, and the clamp of the weighted term
  between the head and the RAM read. They convert the scale and bias to
  fixed point, form the 64 products in two halves and add the bias, round
  and clamp, and apply the weight with the second clamp. Header lanes and
  the INT8 and INT4 formats pass the clamps untouched. Because the stages
  come ahead of the read, a beat still reads three cycles before its write
  and the forwarding distances are unchanged. Each of the five stages can
  wait one cycle for a readout read, so the oldest-bag bound counts two
  cycles for each (specification, section Bounds). The clamp count of each
  pass goes to ``CNT_DQ_CLAMP``, which is kept in 16-bit halves like
  ``ERR_INTER_SAT``.

Readout carry and element mask
  The readout reads the bag's Rf words in order. For a row-wise format it
  keeps lanes h to 63 of each word in a carry register and completes them
  with the first h lanes of the next word, so output word i leaves one read
  later than word i, and the last output word ends in h zero lanes. A
  lane mask built from the element count forces the elements at or above
  Df to 0 before the requantizer, so they never count as saturated. The
  requantizer and the tile see a plain embedding of Rf words.

Interaction tile
----------------

``vd_tile`` computes, per sample, the packed lower triangle of the Gram
matrix G = X X^T and the optional projection X W, where X holds the sample's
dense vector in row 0 and its F feature embeddings in rows 1 to F, each
D = 64 * R0 bytes long. It is built around a ``TILE_DIM`` x ``TILE_DIM``
output-stationary systolic array (16 by default, 8 also supported) with one
INT8 multiply and one INT32 accumulate per cell per cycle.

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - ``vd_tile_fbuf``
     - job intake, the ring of feature banks, the dense buffer, operand reads
   * - ``vd_tile_wbuf``
     - weight load handshake, scratchpad, window reads
   * - ``vd_tile_ctrl``
     - sample and pass sequencing, operand slots, capture tokens, result
       placement
   * - ``vd_tile_feed``
     - operand shift registers, row delay, weight skew
   * - ``vd_tile_array``, ``vd_tile_pe``
     - the cells
   * - ``vd_tile_out``
     - drain of captured sums into the result ring, reader, ``tr_*`` beats

Passes
  A sample's work is a sequence of block passes of D cycles each. The Gram
  passes cover blocks (I, J) with J <= I, row by row, and the projection
  passes cover (I, Jp) for every block of ``TILE_DIM`` weight columns, again
  row by row. Passes follow each other without a gap while they can be
  issued, so a sample costs ``ceil((F+1)/TILE_DIM) * (ceil((F+1)/TILE_DIM)+1) / 2``
  Gram passes plus ``ceil((F+1)/TILE_DIM) * ceil(P/TILE_DIM)`` projection
  passes, plus a few cycles of set-up between samples.

Operand feed
  Each feature bank holds 32 rows of 16 beats of 32 bytes (512 x 256 bits,
  one port). Within every 32-cycle beat period the scheduler reads one beat
  per cycle: rows of block I in slots 0 to ``TILE_DIM``-1, rows of block J in
  the next ``TILE_DIM`` slots (Gram passes only). Each beat is loaded into a
  32-byte shift register that feeds one array row or column a byte per
  cycle. We stagger the loads so that they produce the systolic skew by
  themselves, which saves a skew line on every operand.
  Row operands wait ``TILE_DIM`` more cycles to meet the column operands,
  which are loaded later in the period. At ``TILE_DIM`` = 16 the bank port is
  busy in every cycle of a pass.

  The scheduler gives each operand read a cycle ahead of the read, and the
  feature buffer registers the request of each feature bank and of the dense
  buffer from it, so each bank is driven from registers of its own and the
  data still arrives in the cycle after the read. A feature beat is written
  into its bank one cycle after it is taken. It never meets a read of that
  bank, because a bank is read only once it is full.

  Row 0 comes from the dense buffer (an entry of 16 beats per feature bank,
  1R1W) and rows past F read as zeros. A feature with Rf < R0 reads zeros
  from beat 2 Rf on, using the Rf recorded with its first beat, so short rows
  are never padded in the RAM.

Weights
  The scratchpad is two one-port banks of 1,024 x 256 bits, even and odd
  32-byte words of the row-major W, so a load takes one beat per cycle in any
  order. For element k of column block Jp the window starts at byte
  k * P + Jp * ``TILE_DIM``, kept as a running sum. One read of each bank and
  a byte rotate give the ``TILE_DIM`` columns, and columns at or past P are
  forced to zero. Reads are delayed by ``TILE_DIM`` cycles to meet the row
  operands, and a triangle of registers skews the columns.

  Each bank is driven from request registers of its own. A read is formed
  from the delay line one stage before its issue, so the window still
  arrives ``TILE_DIM`` + 2 cycles after the step. A load beat is written one
  cycle after it arrives. It never meets a read, because reads start only
  once the load is done.

  ``wl_valid`` is raised for the next projecting job once no projection read
  is in flight and the previous job's weights are released, which happens
  with its last projection step. A projection pass is issued only while the
  loaded weights are ready, so a job never runs on another job's weights.

Cells and capture
  A cell registers its operands (passed on to its neighbours), multiplies in
  the next stage and accumulates in the one after. Two control bits travel
  with the row operands: start replaces the sum with the first product of a
  pass, and capture copies the finished sum to the cell's shadow register in
  the same cycle. A pass that follows another without a gap captures its
  predecessor with its own start. Otherwise a lone start and capture token
  (flush) is sent when the array would idle. Captures are therefore at least
  64 cycles apart. The sum is held as a 16-bit low half and a high half that
  takes the low half's carry and the product's sign one cycle later, so the
  start select sits in front of a 16-bit add only. The shadow folds the
  pending carry and sign in as it captures.

Result ring
  ``3 * TILE_DIM + 4`` cycles after a capture is launched every shadow
  register holds its sum, and the drain reads them a row of 8 values at a
  time (``TILE_DIM * TILE_DIM / 8`` cycles), long before the next capture
  reaches the same row. Each group of 8 values goes to its packed position:
  the triangle index i(i-1)/2 + j (i(i+1)/2 + j with the diagonal) or i P + p,
  counted from the section's base in a ring of 512 x ``TILE_DIM`` INT32
  values. That is twice the largest projection block row (``TILE_DIM`` x 256
  values), so one block row is read out while the next one is computed. The
  ring keeps even and odd words in two banks of 8 lanes of 32 bits (1R1W
  with a write enable per lane), so a group that starts at any position is
  one rotate and at most one masked write in each bank.

  Each bank takes its request from four copies of its request registers,
  one for each group of 16 register files. The write lanes and word are
  formed beside the lane registers, a cycle ahead, so the drain keeps its
  timing. The issue decision comes too late to be registered, so a bank
  reads whenever a descriptor is queued or arriving and the next word lies
  in it. Its data is taken only in the cycle after an issued read, so reads
  that were not issued change nothing, and the reader's latency and rate are
  as before.

  Each section (triangle or projection) starts on a fresh 8-value word. When
  the last pass of a block row has drained, the frontier moves to the end of
  that block row, and the reader may read every whole word below it. A pass
  is issued only if the ring has room for the end of its block row beyond
  the reader, so the drain never waits and never overwrites unread values,
  and the reader never reads a word that is being written.

  The reader follows a queue of sample descriptors (words and the count of
  the last word of each section, FETCH and PROJ_ERR). Every beat holds 8
  values except the last beat of each section. A sample's FETCH zeroes both
  sections and PROJ_ERR zeroes the projection. The descriptor of a
  projecting sample is queued at its first projection pass, when the load
  result of the job's weights is known, so its triangle waits in the ring
  until then.

Buffer ownership
  The feature banks form a ring of ``FEATURE_BANKS`` banks (a parameter of
  ``vd_tile`` and ``vd_inter``, which ``vd_top`` sets to 4, and at least 2)
  with a write pointer, a read pointer and a full bit per bank. Retirement
  writes the next sample into the bank at the write pointer while the
  scheduler reads the oldest full bank at the read pointer. A bank is
  released, with its dense entry (``dn_release``), at the last step of the
  sample's last pass. ``fe_ready`` falls only while every bank is full, and
  ``evt_tile_stall`` marks those cycles with a beat offered. A new job's
  configuration (``tj_*``) is taken once the previous job's last feature beat
  has been written. That the full bits follow the two pointers, that
  retirement writes only an empty bank and that ``fe_ready`` falls only with
  every bank full is proved at 2, 3, 4 and 6 banks (``make formal``, job
  ``vd_tile_fbuf``).

  The dense buffer has one entry per bank. Entry k holds the dense vector of
  the sample in bank k, so both rings share the read pointer and an entry is
  released with its bank. ``fe_ready`` does not depend on the dense buffer.

Dense read-ahead
  A dense entry is held from its read to the release of its sample: the
  256-bit port's latency, the read arbiter, the 2*R0 beats, then the
  sample's passes. With K entries the tile therefore needs at least that
  time divided by K per sample. The shortest sample needs the most entries.
  At F = 1 and R0 = 1 a sample is one pass of 64 cycles, and the
  specification's section Bounds allows it 64 + 100 = 164 cycles. At 480
  cycles of latency the entry is held for about 563 cycles (four times the
  figure measured below), which needs K >= 563 / 164 = 3.4. At the 544
  cycles of the specification's performance workloads it is held for about
  627 cycles, and K >= 3.8. Four entries, one per feature bank, cover both.
  With two entries the dense read of sample s+2 waited for the release of
  sample s, and the same case ran at about (64 + 8 + 480) / 2 cycles a
  sample.

  ``top_review_tile_dense`` (``make test``) runs 24 such samples at a
  latency of 464 to 480 cycles and measures 140.8 cycles a sample against
  the bound of 164. At 528 to 544 cycles (``top_review_tile_dense_lat544``)
  it measures 157.7, and on the 8x8 tile 141.1. The ordering rule never holds a read in this case,
  because the embedding path runs ahead and the tile takes the sample three
  back as soon as a bank frees, well before the entry of the sample being
  read is free.

Why four feature banks
  The tile's average rate is ample. At F+1 = 27 and D = 128 it needs 392
  cycles per sample for the Gram matrix and 648 with P = 16, against about
  1,090 cycles per sample of the embedding path on the Zipf workload of the
  specification's performance targets. The stalls come from bursts. Bags
  retire in slot order, so when the oldest bag's slow read returns, up to
  ``NUM_SLOTS`` = 64 finished bags (about 2.5 samples of 26 bags) retire back
  to back within a few hundred cycles. Two banks cannot absorb that, and the
  burst then waits on the tile. We measured the stall share
  (``CNT_TILE_STALL`` over ``CNT_BUSY``) with the top-level cases
  ``top_inter_stall_*`` of ``make test``, changing ``FEATURE_BANKS`` in
  ``vd_top`` for each column. The dense buffer follows the bank count.

  .. list-table::
     :header-rows: 1

     * - Case
       - 2 banks
       - 3 banks
       - 4 banks
       - 6 banks
     * - ``top_inter_stall_p20`` (Gram, pooling 20)
       - 4.41%
       - 0.59%
       - 0.00%
       - 0.00%
     * - ``top_inter_stall_p20_proj`` (P = 16, pooling 20)
       - 12.10%
       - 2.07%
       - 0.00%
       - 0.00%
     * - ``top_inter_stall_p32`` (Gram, pooling 32)
       - 0.05%
       - 0.00%
       - 0.00%
       - 0.00%
     * - ``top_inter_stall_p32_proj`` (P = 16, pooling 32)
       - 1.14%
       - 0.00%
       - 0.00%
       - 0.00%
     * - ``top_inter_stall_td8_p20`` (``TILE_DIM`` = 8)
       - 75.20%
       - 64.62%
       - 53.95%
       - 26.34%
     * - ``top_inter_stall_td8_p20_proj`` (``TILE_DIM`` = 8, P = 16)
       - 85.26%
       - 81.73%
       - 78.30%
       - 69.33%

  Three banks leave the projection case at pooling 20 above the 2% target,
  and four bring every ``TILE_DIM`` = 16 case to zero stalls. Each bank is
  another 16 KB RAM and 512 bytes of dense buffer, so we stop at four. The 8 x 8 tile needs more cycles per
  sample than the embedding path supplies (10 Gram passes of 128 cycles at
  F+1 = 27), so extra banks only delay its stalls, and its figures are only
  reported.

Abort
  An abort clears every valid bit, counter, bank flag, credit and queue in
  one cycle, so the tile is idle in the next cycle. Tokens still in the array
  only start or capture sums inside the cells, and the drain starts only on a
  new capture, so they need no clearing beyond reset.

The unit testbench measures, at both array sizes, passes x D + 8 cycles per
sample in steady state (``make test``, case ``perf`` of the tile's unit
tests).

Hot-row cache
-------------

``vd_cache`` sits between the hash unit and the miss tracker. It takes every
row request, looks up the rows of tables with a nonzero mask, sends hits to
the pool as hit beats and everything else to the miss tracker with a fill
flag and a fill context. Lines are filled from the beats the miss tracker's
walker takes. We split it into four files.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Job
   * - ``vd_cache``
     - Input stage, lookup pipeline, valid bits, tag banks, miss FIFO, events.
   * - ``vd_cache_keep``
     - Table copies, lookup masks, keep-cache decision.
   * - ``vd_cache_fill``
     - Fill pipeline, fill-in-progress table, fill-side tags, victim choice,
       line commit.
   * - ``vd_cache_hitq``
     - Hit queue, data banks, write buffers, hit beat output.

Lookup
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - Input
     - The request is registered and its table's mask is read as it is taken.
       It waits here for its job's keep decision and while an allocation
       writes its tag.
       It leaves only when the hit queue (8) and the miss FIFO (4) have room for
       it and for every lookup ahead of it, and then reads all four tag banks.
       A waiting lookup reads its set in every cycle, and only the read of
       the cycle it leaves in is used.
   * - 1
     - Tag data registered, the set's valid bits selected from the 4 x W
       flops, ``set * L`` registered.
   * - 2
     - Compare. A hit enters the hit queue and pins its set and way. A miss,
       or a request of a table with mask 0, enters the miss FIFO.

The hit queue reads one beat per cycle from the head hit's way. The head's
way, word and remaining beats sit in registers. The port request of each
data bank (read or buffer write) is chosen one cycle and registered into the
way's own request registers, which drive the bank in the next, so the read
data follows the read issue by two cycles. A hit is unpinned when the read
of its last beat is issued, and a four-beat output buffer holds the beats
for the beat arbiter. The buffer's room counts the beats in both read
stages. A hit's beats reach the buffer in order, so one register beside the
bank's read data keeps the row's header from its first beat for the beats
that follow, and each beat carries the format and F of its lookup.

Fill
~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - 1
     - ``fb_*`` and ``fx_*`` registered. A first beat reads the fill-side
       tags of its set. The set's valid bits, the ways being filled in the
       set and the set's pins are read.
   * - 2
     - The fill-side tags are compared with the beat's key. ``set * L`` is
       registered. The set and key are compared with the allocation, commit
       and hit push history, and the entry's busy and due bits are read,
       each as it will stand in stage 3.
   * - 3
     - A clean first beat whose row is neither valid nor being filled in its
       set chooses a victim among its mask's ways that are neither pinned nor
       being filled, an invalid way first and otherwise by a rotating pointer.
       Every beat of an allocated fill goes to its way's write buffer. A clean
       last beat marks the entry for commit. A fill that saw an error beat, an
       expiry or an abort leaves the table at once and its victim stays
       invalid. A first beat with an error allocates nothing.
   * - Tag write
     - In the cycle after the choice the line's tag is written into both tag
       copies, and the lookup input waits for that cycle. Both writes come
       from request registers loaded at the choice.
   * - Commit
     - One entry due for commit is moved into registers. It sets the line's
       valid bit once none of its beats wait in the write buffer.

The fill-in-progress table has one entry per miss entry (256), indexed by
``fb_entry`` and ``fx_entry``, so a fill never waits for room and no search
finds its entry. An entry holds busy, commit-due and poison bits, the way and
the set. The ways being filled in a set are found by comparing the set with
all 256 entries in stage 1. An entry whose last line still waits for its
commit when its next read's first beat arrives takes no new line. We have
not seen this happen.

The victim choice reads a second copy of the tags (four 1R1W RAMs of W x 38
bits), written with the lookup's copy at every allocation, so it can check
the row's key without taking the lookup's tag port. A way holds the row when
its key matches and it is valid or being filled. Stage 1 read the table, the
valid bits and the pins two cycles before the choice, and the side tags miss
the writes of the three cycles before it. Stage 3 therefore adds the
allocations of the last three cycles (set, way and key), and the commits and
hit pushes of the last two.

These compares are made in stage 2 and registered, which keeps the victim
choice, and the 256-entry table update behind it, free of any set compare.
Stage 2 compares each history entry with the value that shifts into it in
the same cycle (the stage 3 beat, the commit candidate or the lookup's hit),
so the registered match is the one stage 3 would have made, and stage 3 only
gates it with the entry's valid bit. The entry's busy and due bits are read
in stage 2 with that cycle's table update applied (commit, last beat,
expiry, allocation and invalidation, in the order of the update), and the
commit candidate as it is reloaded. The fill checker compares every
registered match and bit with the late compare whenever stage 3 holds a
beat.

Hazards
~~~~~~~

- A victim's valid bit clears in the cycle after its choice, which keeps the
  4,096-bit clear decode off the victim path. A lookup compares two cycles
  after its tag read, so it misses when a victim of its set and way was
  chosen in either of the two cycles before its compare, and when a first
  fill beat of its set is in fill stage 3 during its compare. The last rule
  ignores the way the beat takes, because checking the chosen way would put
  the victim choice in front of the compare.
- A line's tag changes at its allocation, a cycle after the victim's valid
  bit starts to clear, so a lookup that reads the new tag reads a cleared
  valid bit and misses until the commit. A commit only sets a valid bit, so
  lookups no longer wait for commits.
- A row that misses again while its first fill is in flight gets a read of
  its own once the first read stopped taking requests (at its first beat, at
  ``MAX_FANOUT`` requests or at expiry). Its first beat finds the row's key
  in the side tags and allocates nothing, so a row is held by one way at
  most.
- A hit is unpinned a cycle before the bank reads its last beat. A fill
  that takes the line chooses it in stage 3 at least two cycles later, and
  its first beat passes the write buffer before it reaches the bank, so the
  read always comes first.
- Each way's data bank has one port. Hits read first. A two-entry write
  buffer per way writes when its way is not read, when it is full, or when a
  commit waits for it. Fill beats arrive at most one per cycle, so the
  buffer never overflows and hits are never starved.
- The epoch toggles at every invalidation. A lookup of the old epoch still
  in stage 1 or 2 misses, a fill beat whose context carries the old epoch is
  ignored, and a hit of the old epoch pins its whole way, because its set
  index was taken with the old L.
- An invalidation also clears the fill table and the commit candidate in the
  same cycle as the valid bits, so no fill of the older contents can commit.

.. list-table:: Fill context (``mq_fctx``, ``fb_fctx``)
   :header-rows: 1

   * - Bits
     - Field
   * - 9:0
     - set
   * - 47:10
     - tag (table in 47:42, row in 41:10)
   * - 51:48
     - allocation mask
   * - 52
     - epoch
   * - 55:53
     - zero

The miss tracker is unchanged by the fill table. It already sends each beat's
fill context and its miss entry.

Request copies
~~~~~~~~~~~~~~

Every RAM instance of the cache has its own request registers, kept apart
in synthesis, so that no flop drives the macros of more than one instance.
Each instance takes one copy, since no grid of the cache has more than 16
macros. Where the request was combinational, it is now chosen a cycle
earlier and registered. Write data shared by the ways reaches at most 16
macros a bit. The side tags' key would reach 64, so each way registers its
own.

.. list-table::
   :header-rows: 1

   * - Instances
     - Macros each
     - Request registered from
   * - ``u_hitq.g_bank[0..3].u_data``
     - 8
     - The hit read or buffer write chosen in the cycle before. Each way
       also registers its write data.
   * - ``u_fill.g_side[0..3].u_side_tag``
     - 16
     - Reads from ``fb_*`` as the beat enters stage 1, writes and their key
       from the victim choice.
   * - ``g_tag[0..3].u_tag``
     - 1
     - Writes from the victim choice, reads from the lookup that stage 0
       will hold in the next cycle.
   * - ``u_keep.g_copy[0..2].u_copy``
     - 3
     - Writes from ``tbl_wr_*``, with the copy chosen from the slot
       assignment and resident set as that cycle's updates leave them.
       Walk reads from the walk's next state.

Only the data banks add a cycle, to the hit beats. The other requests keep
their timing, and the checkers compare every copy with the request it
replaced.

Keep decision
~~~~~~~~~~~~~

Three table copies in 1R1W RAMs (64 x 172 bits each) hold the two banks and
the resident set. A bank that starts a new table set (index 0) takes the copy
that neither the other bank nor the resident set uses, so an invalidation
only moves the resident pointer. The compare of a job's copy with the
resident copy walks all 64 entries, one a cycle, in about 70 cycles. We start
it as soon as ``cj_*`` announces a job that asks to keep the cache, so the
job's first lookup usually finds the answer waiting and is decided in 2
cycles. The early answer is dropped when the resident set or the bank's
tables change first, and the walk gives way to a first lookup of the other
bank, so that lookup is never held behind it. A first lookup that finds no
answer waits for a walk of its own. Keep off, an empty resident set or a
different L refuse at once. A lookup without a resident set is decided even
when no ``cj_*`` record announced its job.

An abort drops every stage, queue, buffer and fill, clears the valid bits and
the resident set, and ``idle`` rises in the next cycle. The events are
registered one-cycle pulses.

Limits
~~~~~~

- Every fill-eligible miss now gets a line, but that does not raise the hit
  rate on the Zipf workload (see below). The cache has no admission rule, so
  a row asked for once evicts a line as readily as a hot row does.
- Every allocation takes the lookup's tag port for a cycle. As every miss
  is now filled, there are more such cycles: on uniform rows at pooling 20
  and latency 192 (``top_cache_bw_p20_l192``, ``make test``) the row port
  is busy 94.9% of the window, against 95.2% with the 32-entry table.
- The one-way check is made at the first beat. A lookup that misses on a
  valid line because a fill of its set is in the compare window still reads
  memory, and its fill then allocates nothing.
- The side tags are four more 1R1W RAMs of W x 38 bits (19 KB at 256 KB),
  64 register files at default parameters.
- The commit candidate is found by a two-level search of the 256 due bits
  and a 256-way read of the entry's set and way, and the stage 1 compare of
  the set against all 256 entries feeds the victim choice. These are the
  deepest logic of the fill unit. Placement and routing have not been run.

Measured
~~~~~~~~

Synthesis of ``vd_cache`` alone at 256 KB, RAMs as black boxes
(``make synth TOP=vd_cache``), with the fill table of one entry per miss
entry and the side tags:

.. list-table::
   :header-rows: 1

   * - Measure
     - Value
   * - Cells
     - about 86,500 (19,300 registers)
   * - Standard-cell area
     - about 12,350 um2, RAMs not counted
   * - Worst setup slack, layout estimate
     - +12.8 ps (keep decision state to ``rq_ready``)
   * - Worst setup slack, netlist before buffering
     - +4.8 ps (``abort`` input through unbuffered fan-out to the valid
       bits, with the input arriving at 0.4 of the period)

The fill unit has about 30,800 cells and 5,900 registers of these. The
commit candidate is searched in two levels of 16 entries, which keeps it off
the latest paths.

In synthesis of the whole top (``make synth``), the victim choice's set
compares ended at the fill table's due bits at -99.9 ps before buffering.
With the compares made in stage 2 and the request copies in place, the
cache's worst endpoint before buffering is the commit candidate's set at
+145.7 ps, and every copy register is kept.

Fill allocation on the Zipf workload (26 tables, alpha 1.05 over 1M rows,
128-byte rows, 256 KB, latency 192 +/- 64), counted by the fill checker's
monitor (``top_cache_zipf_p20_l192`` and ``top_cache_zipf_p32_l192``,
``make test``). A clean first beat of the current epoch with a nonzero mask
is eligible. The 32-entry table that this one replaced is given for
comparison.

.. list-table::
   :header-rows: 1

   * - Measure
     - Pooling 20
     - Pooling 32
   * - eligible first beats left without a line, 32-entry table
     - 19.7% (3,088 of 15,640, table full)
     - 27.2% (6,835 of 25,151, table full)
   * - the same, one entry per miss entry
     - 0.25% (39 of 15,665, row already held)
     - 0.11% (28 of 25,122, row already held)
   * - hit rate, 32-entry table
     - 22.2%
     - 20.0%
   * - hit rate, one entry per miss entry
     - 21.7%
     - 20.0%

Filling almost every miss does not raise the hit rate. Each of the 26 tables
draws from 1M rows, far more than the 2,048 lines of the cache at L = 2, and
a fill evicts a line that is about as likely to be asked for again.

A lookup that misses because a first fill beat of its set is in fill stage 3
costs a hit only when its own row is valid in the set. The cache checker
counts such lookups (row valid and not evicted, current epoch, first beat of
the set in stage 3) and prints ``MEASURE cache_first_fill_race_misses`` at
the end of a run. On the Zipf workload at 256 KB (``top_zipf_rate_p20``,
``make test``) it counted 6 of 41,600 lookups (0.014%), and 7 of 41,600 at
64 KB (``top_zipf_rate_p20_kb64``). We do not forward the fill into the
compare, since the loss is far below 1% of lookups.

Lines valid after twice as many distinct rows as lines were filled, with
each read's beats returned back to back (``cache_lines256``, ``make test``).
Every line length fills every line of the array.

.. list-table::
   :header-rows: 1

   * - L
     - Sets
     - Words used of 1,024
     - Lines valid
   * - 1
     - 1,024
     - 1,024
     - 4,096 of 4,096
   * - 2
     - 512
     - 1,024
     - 2,048 of 2,048
   * - 3
     - 341
     - 1,023
     - 1,364 of 1,364
   * - 4
     - 256
     - 1,024
     - 1,024 of 1,024
   * - 5
     - 204
     - 1,020
     - 816 of 816
   * - 6
     - 170
     - 1,020
     - 680 of 680
   * - 7
     - 146
     - 1,022
     - 584 of 584
   * - 8
     - 128
     - 1,024
     - 512 of 512

Limits
~~~~~~

- A job's first lookup waits up to about 70 cycles when keep is asked for
  and its early compare has not finished or was dropped.
- Hits of an older epoch block their whole way for victims until they drain.
- An entry whose previous line still waits for its commit when the entry's
  next read returns its first beat takes no line for that read.
- The ``idle`` output and the ``abort`` input have little slack against the
  port budgets of a standalone synthesis, and the netlist before buffering
  misses on the ``abort`` fan-out.
- The input's room count does not credit hits leaving the hit queue in the
  same cycle, so a nearly full hit queue admits lookups a cycle later than
  it could.

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - Organization
     - Wrapper
   * - Accumulator
     - NUM_SLOTS x 8 words x 2,048 bits
     - ``vd_ram_1r1w``
   * - Fan-out nodes
     - 2 x NUM_READS x 35 bits
     - ``vd_ram_1r1w``
   * - Row headers
     - NUM_READS x 32 bits
     - ``vd_ram_1r1w``
   * - Entry data (address, beats)
     - NUM_READS x 68 bits
     - ``vd_ram_1r1w``
   * - Fill contexts
     - NUM_READS x 56 bits
     - ``vd_ram_1r1w``
   * - Free entry, free node and timeout queues
     - NUM_READS or 2 x NUM_READS indices
     - ``vd_ram_1r1w``
   * - ID, weight and offset buffers
     - 8 KB, 1 KB, 1 KB
     - ``vd_ram_1r1w``
   * - Bag headers in slots
     - NUM_SLOTS words
     - ``vd_ram_1r1w``
   * - Table copies (hash unit, requantizer)
     - 2 banks x 64 records
     - ``vd_ram_1r1w``
   * - Tile feature banks
     - ``FEATURE_BANKS`` (4) x 512 x 256 bits
     - ``vd_ram_sp``
   * - Tile dense buffer
     - ``FEATURE_BANKS`` x 16 x 256 bits (64 x 256)
     - ``vd_ram_1r1w``
   * - Tile weight scratchpad (even and odd words)
     - 2 x 1,024 x 256 bits
     - ``vd_ram_sp``
   * - Tile result ring (even and odd words)
     - 2 x 32 x TILE_DIM x 256 bits, 8 lanes
     - ``vd_ram_1r1w_mask``
   * - Cache tags
     - 4 ways x W x 38 bits (W = 1,024 at 256 KB, 256 at 64 KB)
     - ``vd_ram_sp``
   * - Cache data
     - 4 ways x W x 512 bits
     - ``vd_ram_sp``
   * - Cache table copies
     - 3 copies x 64 x 172 bits
     - ``vd_ram_1r1w``

Every wrapper has a registered read: the word addressed in a cycle with the
read enable (``rd_en``, or ``en`` without ``we`` on the one-port wrapper)
appears on the read data after that clock edge and stays there until the next
read. The units rely on the following, and nothing more:

- A read of the address written in the same cycle is undefined (X in
  simulation), so every user forwards the new word itself.
- A write on the one-port wrapper leaves its read data undefined.
- No content is relied on after reset. Words read before they are written
  are undefined.
- The read data holds while no read is made. The units rely on this: with
  wrappers whose read data turns to X in the cycle after a read, the
  top-level cases ``top_modes``, ``top_backpressure`` and ``top_random``
  fail, for example on a row address from the miss tracker's entry RAM that
  changes while the row port stalls.

``vd_ram_1r1w_mask`` is the two-port wrapper with a write enable for each of
``LANES`` equal lanes of the word.

Macro plan
~~~~~~~~~~

Synthesis and simulation take the wrappers' flop arrays by default, and
synthesis then keeps every wrapper as a black box. The layout build defines
``VD_RAM_MACROS`` (file list ``rtl/vd_top_macros.f``), and every wrapper
array over 4,096 bits is then built as a grid of the ASAP7 kit's fakeram7 and
fakeregfile macros. Arrays of 4,096 bits or fewer stay in flops. The grids
are ``vd_ram_grid_1r1w`` and ``vd_ram_grid_sp``:

- The two-port wrappers take the register files (fakeregfile 64 x 64 and
  32 x 46, one read and one write port, each bit with its write mask). Every
  two-port user reads and writes in one cycle, so none can take a one-port
  macro. The kit's 128 x 64 register file is not used. Its M4 signal pins lie
  24 nm from its M4 supply rails, and the router left spacing and end-of-line
  faults at nearly every one of them (8,560 of the 8,657 violations of a
  layout of the top at the smallest corner, at 34 of its 63 instances, while
  its 64 x 64, 32 x 46 and fakeram7 instances were nearly clean).
- The one-port wrapper takes the single-port SRAMs (fakeram7 128 x 64,
  2048 x 39, 256 x 256, 256 x 32, 256 x 34, 64 x 21, 64 x 25, 64 x 256 and
  64 x 28, chip enable and write enable, no mask).
- The grid is chosen from the wrapper's depth and width by a table of the
  macros in the grid module. Each macro is charged its LEF area with a
  2 um halo on each side, and the grid of the lowest total wins. Without the
  halo, grids of many small macros would win by a sliver of area (32 fakeram7
  64 x 21 for a 1,024 x 38 tag bank).
- The upper address bits pick the grid row, and only that row's macros are
  enabled. They are registered with the read and select the row's read data
  one cycle later. The columns split the word. Unused columns are written
  with zeros (and masked off in the register files), and their read data is
  left unconnected. Where the row count is not a power of two, the row
  select spans every row code and reads zero past the last row, so that no
  read indexes beyond the grid.
- The row select of the one-port grid follows every access, so a write shows
  the written macro's undefined read data as the wrapper does.
- The request ports take ``COPIES`` equal copies of the request (enables,
  addresses, write mask), which the caller keeps in registers of its own, one
  set for each group of at most 16 macros. Group k of the macros, in row-major
  order with ceil(macros / ``COPIES``) macros each, takes copy k, so a group
  may hold part of a row or several rows. The row decode is made for each
  group and each row it holds, so no decode gate drives two groups. Copies
  past the last group are left unused, which happens where ``COPIES``
  exceeds the macro count or does not divide it. The grid accepts this
  rather than stop the elaboration, because a caller chooses ``COPIES`` for
  the default parameters and its grid is smaller at other corners.
- The registered read row is kept in one register for every 64 bits of the
  word, so that no select flop drives more than 64 select cells. Slice s is
  loaded from the group that holds its column's macro in row s mod
  ``ROWS``, which spreads these loads over the groups.
- The request copies and the select registers are written in always blocks
  with the ``keep`` attribute, so synthesis does not join the equal
  registers. The wrappers' checkers assert that every copy equals the first
  in every cycle, addresses from the first request of their port on (they
  need no reset).

We take the macros' behaviour from their Liberty views: read data registered
on the rising clock edge, active-high enables, and a write mask whose high
bits are written. The views do not say what the read data does while a macro
is not read, and the kit's own SRAM models turn it unknown. The units rely on
the wrapper's read data holding between reads, so each grid keeps the last
word it read in a holding register (one flop for each bit of the word, with a
read flag for every 64 bits) and shows it while no read is made. Our
simulation models in ``dv/macros`` turn the read data unknown in every cycle
without a read, so the top-level cases on the models (``dv/macros/tb.f``)
fail if a unit reads a grid's output that the holding register does not
cover.

At default parameters the plan is as below. Copies gives the instance's
``COPIES``, the request copies that drive its groups of macros. Areas are the
macros' LEF sizes (fakeregfile 64 x 64: 234.1 um2, 32 x 46: 102.1 um2,
fakeram7 2048 x 39: 3,387.0 um2, 256 x 256: 2,793.0 um2), without halos.

.. list-table::
   :header-rows: 1

   * - Instance
     - Words x bits
     - Macro
     - Grid
     - Macros
     - Copies
     - Area (um2)
   * - ``u_pool.u_acc``
     - 512 x 2,048
     - fakeregfile_64x64
     - 8 x 32
     - 256
     - 1
     - 59,924.5
   * - ``u_mshr.u_walk.u_node_ram``
     - 512 x 35
     - fakeregfile_64x64
     - 8 x 1
     - 8
     - 1
     - 1,872.6
   * - ``u_mshr.u_walk.u_hdr_ram``
     - 256 x 32
     - fakeregfile_64x64
     - 4 x 1
     - 4
     - 1
     - 936.3
   * - ``u_mshr.u_entry_ram``
     - 256 x 68
     - fakeregfile_64x64
     - 4 x 2
     - 8
     - 1
     - 1,872.6
   * - ``u_mshr.u_fill_ram``
     - 256 x 56
     - fakeregfile_64x64
     - 4 x 1
     - 4
     - 1
     - 936.3
   * - ``u_mshr.u_free_nodes.u_ram``
     - 512 x 9
     - fakeregfile_64x64
     - 8 x 1
     - 8
     - 1
     - 1,872.6
   * - ``u_fetch.u_ids.u_buffer``
     - 256 x 257
     - fakeregfile_64x64
     - 4 x 5
     - 20
     - 1
     - 4,681.6
   * - ``u_fetch.u_offsets.u_buffer``, ``u_fetch.u_weights.u_buffer``
     - 32 x 257 each
     - fakeregfile_32x46
     - 1 x 6
     - 12
     - 1
     - 1,225.7
   * - ``u_fetch.u_check.u_features``
     - 128 x 45
     - fakeregfile_64x64
     - 2 x 1
     - 2
     - 1
     - 468.2
   * - ``u_hash.u_table_ram``
     - 128 x 165
     - fakeregfile_64x64
     - 2 x 3
     - 6
     - 1
     - 1,404.5
   * - ``u_requant.u_table``
     - 128 x 37
     - fakeregfile_64x64
     - 2 x 1
     - 2
     - 1
     - 468.2
   * - ``u_seq.u_hdr_ram``
     - 64 x 153
     - fakeregfile_64x64
     - 1 x 3
     - 3
     - 1
     - 702.2
   * - ``u_writer.u_emb``
     - 32 x 256
     - fakeregfile_32x46
     - 1 x 6
     - 6
     - 1
     - 612.9
   * - ``u_tile.u_fbuf.u_dense``
     - 64 x 256
     - fakeregfile_64x64
     - 1 x 4
     - 4
     - 1
     - 936.3
   * - ``u_tile.u_out.g_bank[0..1].u_ring``
     - 512 x 256 each
     - fakeregfile_64x64
     - 8 x 4
     - 64
     - 8
     - 14,981.1
   * - ``g_cache.u_cache.u_keep.g_copy[0..2].u_copy``
     - 64 x 172 each
     - fakeregfile_64x64
     - 1 x 3
     - 9
     - 1
     - 2,106.7
   * - ``g_cache.u_cache.u_fill.g_side[0..3].u_side_tag``
     - 1,024 x 38 each
     - fakeregfile_64x64
     - 16 x 1
     - 64
     - 1
     - 14,981.1
   * - ``g_cache.u_cache.g_tag[0..3].u_tag``
     - 1,024 x 38 each
     - fakeram7_2048x39
     - 1 x 1
     - 4
     - 1
     - 13,547.9
   * - ``g_cache.u_cache.u_hitq.g_bank[0..3].u_data``
     - 1,024 x 512 each
     - fakeram7_256x256
     - 4 x 2
     - 32
     - 1
     - 89,376.0
   * - ``u_tile.u_fbuf.g_bank[0..3].u_bank``
     - 512 x 256 each
     - fakeram7_256x256
     - 2 x 1
     - 8
     - 1
     - 22,344.0
   * - ``u_tile.u_wbuf.u_even``, ``u_tile.u_wbuf.u_odd``
     - 1,024 x 256 each
     - fakeram7_256x256
     - 4 x 1
     - 8
     - 1
     - 22,344.0
   * - Register files
     -
     -
     -
     - 480
     -
     - 109,983.5
   * - SRAMs
     -
     -
     -
     - 52
     -
     - 147,611.9
   * - Total
     -
     -
     -
     - 532
     -
     - 257,595.4

The free entry and timeout queues (256 x 8) and the feature map summary
(64 x 7) stay in flops.

``make synth TOP_F=rtl/vd_top_macros.f`` builds the netlist with these
macros. On the current design it holds 528 macros and 781,232 cells
(177,893 registers) of 367,777 um2 with the macros, against 164,130
registers with black boxes: the difference is the arrays kept in flops, the
request copies, the grids' row selects and their holding registers. The
layout estimate meets the clock with 8.7 ps to spare.

At the smallest parameters (NUM_SLOTS 16, NUM_READS 32, CACHE_KB 0,
TILE_DIM 8) the accumulator is 128 x 2,048 (2 x 32 register files), the
result ring banks are 256 x 256 (4 x 4 each), and the miss tracker's RAMs and
the bag headers stay in flops. At CACHE_KB 64 a tag bank is 256 x 38 (two
fakeram7_128x64 in a column) and a data bank 256 x 512 (1 x 2 fakeram7_256x256).

Notes on the plan:

- The accumulator reads and writes every cycle, so it needs two-port macros,
  and no two-port macro we use is larger than 64 x 64. Its 256 register files
  are therefore the fewest that hold it, at 59,925 um2 (the 128 x 64 register
  file would have held it in 128, at 35,955 um2). Single-port SRAMs cannot
  read and write in one cycle.
- The result ring was eight rings of 1,024 x 32, 64 register files with half
  of every word unused. A rotated group of 8 values writes at most two
  adjacent words, which lie in different banks once even and odd words are
  kept apart. The ring is now two lane-masked banks of 512 x 256, each read
  and written once a cycle, so it keeps the rates of the drain and the
  reader in 64 register files with every bit used.
- The node RAM (512 x 35), the entry RAM (256 x 68) and the free node queue
  (512 x 9) are deeper than any register file and are stacked from 64-word
  macros.
- A cache tag bank of 1,024 words fills half of a fakeram7_2048x39, which is
  still smaller with its halo than eight fakeram7_256x32.
- The line valid bits of the cache (4 x 1,024) are flops beside the tag
  banks, so an invalidation clears them in one cycle.

The unit testbench ``tb_ram_grid`` (``dv/unit/ram``, run by ``make test``)
checks every grid shape of the default and smallest parameters and of
CACHE_KB 64, and two shapes of three grid rows, against the flop wrappers,
in all four states: every word and bit at both values, both sides of every
grid row boundary, reads beside writes to other words, back-to-back reads
across rows, read data held while the read port is idle, and random traffic
with partial lane writes. The expected grid
of each shape comes from ``dv/macros/plan.py``, which reads the LEF sizes.
The same list runs the wrapper test and four tile cases with the define set,
and twelve short top-level cases (``top_macros_*``) on the macro models.

Flow control
------------

- Every read on the 256-bit port is issued only with space reserved for all of
  its data, so RREADY on that port is always high and no stream blocks another.
- On the row port the only backpressure is the fan-out walker and the return
  FIFO in front of the pool. The pool always drains, so there is no cycle of
  waits.
- The credit reserve keeps ``VD_CREDIT_RESERVE`` miss entries and fan-out
  nodes for requests of the oldest bag. Requests enter the miss tracker in
  bag order, so while the oldest bag still has requests to make they are
  ahead of every younger one. The reserve therefore only binds on younger
  bags when entries or nodes run short, where it keeps room for the oldest
  bag's reads once they reach the head.
- Bags retire strictly in slot order. The writer writes them in that order.
- Dense reads go only into a dense entry of the tile that is free, and weight
  reads only after the tile asks for the next job's weights, so the tile
  takes their data as it arrives.
- Retirement waits for the tile only while all feature banks are full. The
  tile's results wait for room in the interaction output FIFO, which drains
  into the writer.

Protocol decisions
------------------

The Murphi model of the miss-merge messages found, at 2 entries, 2 rows and
a fan-out of 2, each of the hazards below when its rule was switched off. The
RTL follows every rule.

- Stage 2 re-checks that the entry is still open, or it appends to an entry
  whose first beat arrived between compare and append.
- The allocation tag is checked, or a request follows an entry that was
  freed and reallocated to another row.
- An entry closes on its first beat, or a node appended after beat 0 sees
  beat 1 first.
- An expired entry stays reserved until its late response drains, and is
  freed only after both the drain and its timeout walk.
- An abort marks every allocated entry stale, not only open ones, with a
  sticky stale bit rather than a generation compare, because a narrow
  generation wraps after enough aborts.
- A merge in the cycle of an expiry is accepted and that request gets
  ROW_TIMEOUT. A merge in the cycle of a first beat is refused and gets a
  read of its own.
- An abort flushes both CAM stages and cancels the walker's current walk
  and any owed timeout walks.

The cache pipeline model (1 set, 2 ways, 2-beat lines) fixed the rules
below, and the cache follows them.

- A lookup that matches a way being filled is a miss, and so is one whose set
  takes a first fill beat in its compare cycle.
- A pinned way is never a victim.
- A victim is invalid from its choice, so an abandoned fill needs no tag
  write. Its new tag is written one cycle after the choice, and the line
  becomes valid only at the commit after a clean fill.
- A row that is valid or being filled in its set takes no second way.
- A tag write takes the tag bank's only port, so the lookup input waits that
  cycle.

Layout
------

``make pnr`` lays out one block with the stock OpenROAD flow on ASAP7, from a
netlist synthesized for it at the slow corner. The settings are in
``syn/config.mk`` and the constraints in ``syn/vd_top.sdc``, the same file that
``make synth`` reads. Setup is closed at the slow corner (WC) and hold at the
fast one (BC). ``PNR_TOP``, ``PNR_PARAMS`` and ``PNR_NAME`` choose the block,
its parameters and its folder in ``build/pnr``, and the run ends with a table
of the setup and hold slack at each corner, area, utilization, macros, the
clock insertion delay at each corner, and the router's DRC and antenna counts
(``make pnr-report``). A missing report or a line that cannot be read fails
the target, and so does a negative setup or hold slack at either corner or a
routing DRC violation.

Hold is repaired after the clock tree and again after global routing, with a
30 ps margin, because detailed routing and extraction take hold from data
pins after the last repair. The global routing estimate makes the long nets
into RAM macro data pins slow, and their extracted delay is far shorter, so
both repairs count 40 ps more of hold uncertainty at the macro clock pins.
The uncertainty is removed after each repair, so the constraints that later
steps read and the sign-off figures do not carry it. At the smallest corner
one net, from an inverter to the same data pin of seven weight buffer
macros, still loses about 90 ps between the estimate and extraction, more
than the margin covers (known issues).

The layout build reads ``rtl/vd_top_macros.f``, so RAM wrappers over 4,096
bits are grids of the kit's fakeram7 and fakeregfile macros, which synthesis
keeps as black boxes from their Liberty files. The macros keep 10 um clear
around them, and the core is sized for 35% utilization.

Pins are placed by interface, so that each port's slices and the logic they
feed sit at one edge. ``syn/vd_top_pins.tcl``, which the flow reads at the end
of the floorplan (``IO_CONSTRAINTS``), constrains the pin placer:

- Row port 0 (``m_axi_row0_*``): left edge.
- Row port 1 (``m_axi_row1_*``): bottom edge.
- 256-bit port (``m_axi_*``): right edge.
- Register slave, ``clk``, ``rst_n`` and ``irq``: top edge.

A unit laid out alone has none of these ports, and its pins are placed freely.

The port delays follow the budgets of the specification's port timing
section. The slices around the block are taken to hang on the block's own
clock tree, so each interface's ports are timed from the clock pin of one flop
of the slice behind it (``-reference_pin``). Launch and capture then move
together at both corners, and the constraints carry no insertion figure.
Earlier layouts modelled the slices by a virtual clock with one insertion
figure for both corners. Its min delays had to be moved earlier for the fast
corner, so hold repair at the slow corner put about 200 ps of buffers on
every input, and the fast corner saw the launch about 300 ps late. A unit
laid out alone has none of the top's interfaces, and its ports are timed from
the ideal clock. Synthesis leaves ``rst_n`` untimed, because it is not
buffered there. Layout buffers it and times it as a data input.

We laid out units alone at their default parameters and the whole top at the
smallest corner (``NUM_SLOTS`` 16, ``NUM_READS`` 32, ``CACHE_KB`` 0,
``TILE_DIM`` 8), and ran the top at default parameters as far as the time
allowed. A unit laid out alone keeps the top's port budgets on its own
ports, so a path from an input to an output has only 0.2 of the period. Its
flop-to-flop slack is given apart. The unit runs used the earlier
constraints (0.40 of the period on every port) and a 2 um macro halo.

.. list-table:: Layout results (``make pnr``), times on a shared machine with four cores (``vd_regs`` two)
   :header-rows: 1

   * - Block
     - Setup at WC (ps)
     - Flop to flop (ps)
     - Hold at BC (ps)
     - DRC
     - Antenna
     - Cell area (um2)
     - Utilization
     - Macros
     - Layout time, peak memory
   * - ``vd_regs``
     - +39.8
     - +292.7
     - +17.8
     - 0
     - 0
     - 1,046
     - 69.1%
     - 0
     - 12 min, 0.4 GB
   * - ``vd_seq``
     - +232.2
     - +287.9
     - +19.1
     - 0
     - 0
     - 2,029
     - 66.1%
     - 3
     - 13 min, 0.4 GB
   * - ``vd_tile_array``
     - -119.4
     - +299.1
     - +12.5
     - 0
     - 0
     - 20,531
     - 62.2%
     - 0
     - 56 min, 1.8 GB

The setup miss of ``vd_tile_array`` is the read-out path from the
``result_row`` input to the ``result_data`` outputs, a row select of 16
accumulator rows. Inside the tile it runs from the drain step register of the
output stage through the row select and the chunk select to the stage's
value register, so the budget of 0.2 of the period is an artifact of laying
the array out alone. Its final report was run again for the flop-to-flop figure.

The first layout of ``vd_seq`` missed hold at BC by 7.7 ps on the enabled
flops of its FIFO arrays, whose output loops back to their input through one
mux. Hold repair had stopped at its default limit of buffers, a fifth of the
cells. The flow now repairs hold once more after the clock tree with a limit
of half, and the table gives the second run.

Earlier layouts of the top found faults that the shipped settings and the
current RTL avoid:

- Port delays counted from the clock at the port, while the tree reached
  the flops several hundred picoseconds later, so inputs missed hold by up
  to 639 ps.
- The grids of 128 x 64 register files left 8,560 routing violations at the
  macros' signal pins, which sit 24 nm from their M4 supply rails. The grids
  now take 64 x 64 register files (Macro plan), and the macros keep 10 um
  clear.
- At default parameters the accumulator's read enable fanned out to the
  rows of its 256 register files (-157.7 ps), and the 256-bit port's read
  data crossed the core to its slice (-181.0 ps). Every group of 16 macros
  now has its own request flops, and the pins are placed by interface.
- A virtual clock with one insertion figure for both corners timed the
  ports. Hold repair at the slow corner then put about 200 ps of buffers on
  every input, and the row port's read data missed setup by 133.1 ps at
  default parameters, the 256-bit port's by 51.5 ps at the smallest corner.
  The ports are now timed from the clock at their slices.

Release 1.2, with the packed ID decoder and the pool's split multiplies, was
laid out at both sizes from the shipped settings, the two runs side by side.
At the smallest corner setup is met by 193.2 ps at WC, on the row read
master's second address, and hold by 4.3 ps at BC, on the write data pin of
a feature bank macro. At default parameters setup is met by 159.6 ps, on the
row port's R slice, and hold by 1.9 ps, on the write data pin of a hit queue
data macro. Neither has a routing DRC or antenna violation. The default-size
run was ended by the out-of-memory killer in clock tree synthesis while the
other run used the rest of the machine's memory, and was resumed from its
placed database.

Release 1.3 was laid out at both sizes from the shipped settings, one run
each, and the README's Measured results give setup and hold at both
corners for each. The default size meets all four. The smallest corner
misses hold at the fast corner by 7.81 ps on the one net described above.

Release 1.0 was laid out at both sizes from the shipped settings, on a
machine shared with other runs:

.. list-table:: Release 1.0 layouts (``make pnr``)
   :header-rows: 1

   * - Measure
     - Smallest corner
     - Default parameters
   * - Cells after synthesis, estimate
     - 481,537 (110,500 registers), +40 ps
     - 778,858 (177,893 registers), +8 ps
   * - Macros
     - 164
     - 528
   * - Setup at WC, at BC
     - +141.6 ps, +244.7 ps
     - -207.3 ps, +128.2 ps
   * - Setup at WC, flop to flop
     - +234.8 ps
     - +12.9 ps
   * - Hold at BC, at WC
     - +6.9 ps, +34.8 ps
     - -0.1 ps, +32.5 ps
   * - Routing DRC, antenna
     - 0, 0
     - 0, 0
   * - Standard-cell area, core, utilization
     - 81,585 um2, 427,037 um2, 37.1%
     - 134,507 um2, 1,063,400 um2, 36.8%
   * - Clock insertion at WC, at BC
     - 482 to 568 ps, 292 to 350 ps
     - 706 to 844 ps, 439 to 546 ps
   * - Synthesis, layout, peak memory
     - 4 min, 68 min, 6.7 GB
     - 7 min, 124 min, 11.5 GB

The smallest corner meets the clock at both corners. Its worst setup path
is the miss tracker's node RAM read register, and its worst hold path an
accumulator macro's address pin.

At default parameters every flop-to-flop path meets the clock, but
``rst_n`` misses by 207.3 ps at WC. It keeps 40% of the period after the
slice's edge, and reaches the far side of the 1.06 mm2 core through about
twenty repeaters before the logic of the tile's feature bank enables. A
reset registered in each region of the die, in a few flops behind
``rst_n``, would take this path off the port, at the price of a later reset
at the ports, which the specification's section Reset would have to state.
Hold misses by 0.1 ps at BC at an accumulator macro's data pin, after repair
put in 50,801 hold buffers.

The reset is now registered inside the block. ``rst_n`` loads one first-stage
flop, and the top level builds from it one copy for each unit and for the tile
array, the tile's feature banks and each cache way (21 copies at default
parameters, 16 without the cache). Each copy is written in a kept always block,
so synthesis does not join the equal copies. The feature banks gate their
bank requests with their own copy, and the tile's control no longer gates the
read it hands them. The pin itself loads only the first stage and the flops
behind the ports' ready and valid outputs, which are held while the pin, the
first stage or their unit's copy is low. Holding them, rather than resetting
them from the pin alone, keeps a slice from leaving a short reset before its
unit and issuing a request that the unit then forgets, such as a pending row
read whose late response would later land in a reused miss entry.

With the registered reset the default-size layout meets the clock: +136.1 ps
of setup at WC and +4.2 ps of hold at BC, +186.9 ps flop to flop, and no
routing DRC. We also raised the hold repair margin from 20 to 30 ps, because
detailed routing took 20.1 ps of hold from the accumulator macro's data pin
after repair, and the flow repairs hold no later than global routing. That
layout was of the RTL before the row formats. With the row formats the
default size meets the clock with +145.7 ps of setup at WC and +4.9 ps of
hold at BC, and the smallest corner with +200.2 ps and +3.5 ps. Its worst setup endpoints are the row
port's R slice, timed from the port's input budget, its worst flop-to-flop
path is the pool's dequantization multiply (+226.6 ps), and its worst hold
endpoint a result ring macro's data pin. The README's layout table gives
both runs in full.

``make pnr-eq`` proves the routed netlist equal to the RTL, with macros
compared at their pins. It passed on ``vd_regs``, ``vd_seq`` and
``vd_tile_array`` laid out alone, and on the release's tops at the smallest
corner (8 minutes, 12.6 GB, 164 macros) and at default parameters
(10 minutes, 11.2 GB, 528 macros).
``make pnr-sim`` runs a reset test and four cases of the top-level testbench
(embedding jobs of every pooling mode, interaction jobs, the registers and an
abort) on the top netlist with the kit's cell models and the macro models,
from unknown values (Valdivia-EMB verification plan, Netlist runs). All five
passed on the release's tops at the smallest corner (89 s) and at default
parameters (182 s), with the release's testbench.

