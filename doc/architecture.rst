Valdivia-EMB microarchitecture
==============================

Valdivia-EMB runs on one clock (``clk``, 480 MHz target on ASAP7 at the slow
corner, 2.08 ns) with one synchronous active-low reset (``rst_n``). There are no
clock crossings. This note describes the units, the channels between them, the
pipelines, RAMs and flow control. What is visible at the ports is specified in
the Valdivia-EMB interface specification, which wins wherever the two differ.

The hot-row cache and the interaction tile are planned and specified but not
yet instantiated. Their parameters (``CACHE_KB``, ``TILE_DIM``) are accepted and
reported in ``CONFIG1``, and a job that asks for interaction or projection ends
with a bad-descriptor status.

Block
-----

::

      s_axil --> vd_regs <--> vd_cmd --table/feature broadcast--+-------------+
                    |           |  job                          |             |
                   irq          v                               v             v
                             vd_fetch --bag headers, items--> vd_seq --> vd_hash
                                |                              ^  ^  |      |
      m_axi AR/R <-- vd_axi_mux-+ (4 read streams)   outcomes  |  |  |      | reads
                                                  without read-+  |  |      v
                                                                  |  |   vd_mshr <--> vd_axi_rd <--> m_axi_row
                                                      counted     |  |      | fan-out beats
                                                                  |  |      v
                                                                  +--+-- vd_pool (1R1W accumulator)
                                                           retire    |      | readout
                                                                     +----> v
                                                                        vd_requant
                                                                            |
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
       bag validation, output addresses, bag headers and ID items.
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
   * - ``vd_axi_rd``
     - Row AR issue with 4 KB split, R routing by ID, per-entry beat count.
   * - ``vd_pool``
     - Return FIFO, weight multiply, RMW accumulation with forwarding,
       first-write bits, contribution reports, readout.
   * - ``vd_requant``
     - Per-bag effective multiplier, 32 lanes per cycle, saturation counts,
       status word.
   * - ``vd_writer``
     - Embedding bursts, packed status words, status records, B accounting.
   * - ``vd_axi_mux``
     - Read arbitration of the 256-bit port with one fixed ID per stream and
       R routing by ID.

Internal channels
-----------------

Every channel is a valid/ready handshake unless it is marked *push*, in which
case the receiver accepts every cycle. Field widths are named in the shared
include file. A transfer happens in a cycle where both valid and ready are high.
Valid never depends combinationally on ready.

Table and feature broadcast (push)
  ``tbl_wr_*`` writes the parsed table record of ``(bank, index)`` into every
  table copy (hash unit, requantizer). ``fm_wr_*`` writes the parsed feature
  record into the fetcher. ``vd_cmd`` writes a bank only while no job of that
  bank is in flight, and completes every write of a job before its job record
  is offered on ``job_*``. The record's valid bit is zero for an invalid table.
  The feature record's ok bit is one only when the table number is below the
  job's table count, the table record is valid, and the table's row beats equal
  the feature's output beats.

Job start (``job_*``)
  One transfer per job with the bank and the job record (offsets, IDs and
  weights addresses, ID count, samples, features, embedding address, sample
  stride, status address). The fetcher takes the next job only after it has
  sent the previous job's last bag header and item.

Bag headers and items (``fq_*``)
  In bag order. A header (``fq_hdr`` = 1) carries the bank, table, mode,
  output beats, the causes known before issue, the number of items that follow
  (zero for a bag with a cause), the embedding and status addresses and the
  last-bag-of-job flag. Exactly ``fq_count`` items follow, each with its 64-bit
  ID, its weight (0 when the table does not use weights) and ``fq_flag`` when its
  ID or weight beat came back with an error.

Hash requests (``hq_*``)
  Items stamped by the sequencer with slot and generation, in order.

Row reads (``rq_*``)
  From the hash unit to the miss tracker: slot, generation, bank, table, row,
  byte address, row beats, weight, mode and the cache set.

Outcomes without a read (``hc_*``, push)
  From the hash unit to the sequencer: a zero row (``hc_zero``), an index out
  of range under the error policy (``hc_cause`` RANGE), or a flagged item
  (``hc_cause`` FETCH). Each counts as one contribution of its slot.

Oldest bag (``oldest_*``)
  The slot of the oldest unretired bag, for the credit reserve.

Row AR and R (``ar_*``, ``rb_*``)
  ``ar_*`` asks the read master for one row read with ID = entry. ``rb_*``
  returns every accepted R beat with its entry, its beat index within the row,
  the error flag (SLVERR or DECERR) and ``rb_last`` on the row's last beat
  (after both halves of a split). ``rb_ready`` low holds RREADY low, and
  ``row_hold`` marks a cycle with RVALID high and RREADY low, which the
  watchdog prescaler does not count.

Fan-out beats (``pb_*``)
  One record per (beat, node): slot, generation, beat index, data, weight,
  mode. ``pb_cause`` zero means data. A nonzero cause (ROW_ERR or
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
  word per cycle at most, applying the first-write bits (an unwritten word
  reads as zero) and the zero-row rule of max, and then frees the slot on
  ``rt_free_*``. The requantizer turns each word into two 256-bit beats on
  ``wq_*`` (``wq_first`` and ``wq_last`` frame the bag); the status word rides on
  the bag's last beat.

Writer to command processor
  ``bag_done_*`` reports each bag's status word once its writes are issued.
  ``job_drained_*`` reports that every write of a job (embeddings and status
  words) has its B response, with the OR of their errors. ``rec_*`` asks the
  writer to write a status record, and ``rec_done_*`` reports its B response.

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
     - Table copy read (1), mix multiply 1 (4), xor-shift (1), mix multiply 2
       (4), xor-shift (1), reduction multiply (4), range and address (2). Fixed
       latency, credit-protected output FIFO.
   * - Miss CAM
     - Stage 1 compares the key with every open entry and registers a one-hot
       match; stage 2 re-checks the entry is open, applies the bypass of
       close, free and recent allocations, and appends or allocates.
   * - Accumulate
     - RAM read (1), registered read data and forwarding mux (1), weight
       multiply is done before the loop, add or max (1), write (1). Forwarding
       covers every stage between read and write.
   * - Requantize
     - Doubling high multiply (2), rounding shift (1), saturation and count (1).
   * - ``vd_mul64``
     - Four stages: 16-bit partial products, two adder-tree stages, final add.

A 32-bit add takes about 1.1 ns and a 16x16 multiply about 1.5 ns at the slow
corner, so no stage holds more than one of either.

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
     - 2 x NUM_READS nodes
     - ``vd_ram_1r1w``
   * - Entry data (address, beats)
     - NUM_READS words
     - ``vd_ram_1r1w``
   * - ID, weight and offset buffers
     - 8 KB, 1 KB, 1 KB
     - ``vd_ram_1r1w``
   * - Table copies
     - 2 banks x 64 records
     - ``vd_ram_1r1w``

RAM wrappers have a registered read. A read of the address written in the same
cycle returns X in simulation, so every user forwards. Arrays over 4,096 bits
map to macros at synthesis, smaller ones to flops.

Flow control
------------

- Every read on the 256-bit port is issued only with space reserved for all of
  its data, so RREADY on that port is always high and no stream blocks another.
- On the row port the only backpressure is the fan-out walker and the return
  FIFO in front of the pool. The pool always drains, so there is no cycle of
  waits.
- The credit reserve keeps ``VD_CREDIT_RESERVE`` miss entries and fan-out
  nodes for items of the oldest bag. Items enter the miss tracker in bag
  order, so the oldest bag's items are always ahead of younger ones, and the
  reserve bounds the oldest bag's wait for entries when reads of younger bags
  hold them.
- Bags retire strictly in slot order. The writer writes them in that order.
