Valdivia-EMB interface specification
====================================

Valdivia-EMB pools embedding rows into bags for recommendation inference. Rows
hold INT8 or INT4 elements, optionally with an FP16 scale and bias per row.
A host driver writes job descriptors into a ring in memory and rings a
doorbell. For each job the engine reads a table set, a CSR stream of bag
offsets, 64-bit categorical IDs and optional per-ID weights, gathers the rows
of every bag from one or two 512-bit read ports with up to ``NUM_READS`` reads
in flight, pools them in INT32, requantizes to INT8, and writes one embedding and
one status word per bag plus a status record per job. Every bad index, bad
descriptor and memory error is contained to the bag or job that caused it.

This specification states everything visible at the ports and registers. The
hot-row cache is specified where it affects the host's view (counters, keep
cache, and outputs that never depend on it).

Clock, reset and parameters
---------------------------

There is one clock, ``clk``, and one synchronous active-low reset, ``rst_n``.
``rst_n`` is also the reset of the AXI4-Lite slave and of every AXI4 master,
so the interconnect or memory on those ports must be reset with the block.

.. list-table:: Parameters
   :header-rows: 1

   * - Name
     - Default
     - Legal values
     - Meaning
   * - ``NUM_SLOTS``
     - 64
     - 16 to 64
     - bags in flight
   * - ``NUM_READS``
     - 256
     - 32 to 256
     - row reads in flight (miss entries)
   * - ``CACHE_KB``
     - 256
     - 0, 64, 256
     - hot-row cache size; 0 builds no cache
   * - ``TILE_DIM``
     - 16
     - 8, 16
     - interaction tile size (the tile is TILE_DIM x TILE_DIM multipliers)
   * - ``ROW_PORTS``
     - 2
     - 1, 2
     - row read ports built (section Row ports and placement)

Fixed constants: ``MAX_FANOUT`` = 32 bags per row read, credit reserve = 8
entries and nodes, return FIFO = 16 beats, maximum bag length = 1,024 IDs,
up to 64 tables and 64 features per job.

Reset
~~~~~

The block registers ``rst_n`` before it uses it. The pin loads one register,
the first stage, and the first stage loads one copy for each unit and for
each region of the die that a single copy cannot reach within a period. Every
copy is two registers from the pin, so the core takes its reset two edges
after the pin. The flops that drive the ready and valid outputs are held in
reset while the pin, the first stage or their unit's copy is low. They go low
with the pin and stay low until the core has left reset, so a port never
offers or accepts a transfer that the core would forget.

Edges are rising edges of ``clk``. Let edge n be the first edge that samples
``rst_n`` low and edge m the first edge that samples it high again, so the
pulse is sampled low at L = m - n edges.

.. list-table:: Reset timing
   :header-rows: 1

   * - Edges
     - Ready and valid flops of the ports, and ``irq``
     - Core
   * - n and n + 1
     - held low
     - not yet in reset
   * - n + 2 to m + 1
     - held low
     - in reset (exactly L edges)
   * - m + 2 and later
     - free
     - out of reset

For a pulse of one edge (L = 1) the ports are held at edges n, n + 1 and
n + 2 and the core is reset at edge n + 2 only. After power-up the state of
the core is unknown until edge n + 2 of the first reset, while the ports are
low from edge n.

Registers take their reset values at the core's reset edges. The register
slave's AWREADY, WREADY and ARREADY rise at edge m + 2, so they are low in the
first three cycles after ``rst_n`` rises and high in the fourth. An access
offered in the first cycle after reset is accepted in the fourth. The slave
accepts no access from edge n to edge m + 1, so every access that it accepts
is answered. The row ports and the 256-bit port issue no AR, AW or W, and hold
RREADY and BREADY low, from edge n to edge m + 1. RREADY and BREADY of the
256-bit port rise at edge m + 2 and stay high.

Once the core leaves reset at edge m + 2, the engine initializes its units for
at most ``NUM_READS`` + 8 cycles, during which ``STATUS.SWEEP`` is 1. A
doorbell written during the sweep is accepted and recorded, and its job starts
when the sweep ends and ``CONTROL.ENABLE`` is set. Because the interconnect
and memory are reset with the block, nothing issued before reset is answered
into the new run. No RAM content is relied on after reset.

Ports
-----

.. list-table:: Clock, reset and interrupt
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low, sampled at the rising edge of ``clk``
   * - ``irq``
     - out
     - 1
     - level interrupt, ``|(INT_STATUS & INT_ENABLE)``, registered

.. list-table:: AXI4-Lite register slave (``s_axil_``)
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``awaddr``, ``araddr``
     - in
     - 12
     - byte address; bits 1:0 are ignored
   * - ``awprot``, ``arprot``
     - in
     - 3
     - ignored
   * - ``awvalid``, ``awready``, ``wvalid``, ``wready``, ``bvalid``, ``bready``,
       ``arvalid``, ``arready``, ``rvalid``, ``rready``
     - 
     - 1
     - AXI4-Lite handshakes
   * - ``wdata``, ``rdata``
     - in, out
     - 32
     - data
   * - ``wstrb``
     - in
     - 4
     - byte strobes; a register byte is written only where its strobe is set
   * - ``bresp``, ``rresp``
     - out
     - 2
     - always OKAY

The slave accepts AW and W independently and answers each write with one B
after both have arrived. It handles one write and one read at a time. A read
samples the registers in the cycle after its AR handshake. A write lands at
the end of the cycle after the later of its AW and W handshakes, or later
while the previous write's B is still waiting. A read accepted in the same
cycle as the later of AW and W therefore returns the value before the write,
and a read accepted one cycle later returns the new value. Unmapped addresses read as zero and
ignore writes.

.. list-table:: AXI4 row read masters (``m_axi_row0_`` and ``m_axi_row1_``)
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``arid``
     - out
     - 8
     - miss entry index
   * - ``araddr``
     - out
     - 64
     - 64-byte aligned
   * - ``arlen``
     - out
     - 8
     - beats minus one, 0 to 7
   * - ``arsize``
     - out
     - 3
     - always 6 (64 bytes)
   * - ``arburst``
     - out
     - 2
     - always INCR
   * - ``arvalid``, ``arready``
     - out, in
     - 1
     - handshake
   * - ``rid``
     - in
     - 8
     - ID of the beat
   * - ``rdata``
     - in
     - 512
     - 64 bytes of a row, byte i in bits 8i+7:8i
   * - ``rresp``
     - in
     - 2
     - SLVERR and DECERR poison the row read
   * - ``rlast``
     - in
     - 1
     - last beat of the burst
   * - ``rvalid``, ``rready``
     - in, out
     - 1
     - handshake; the engine may hold ``rready`` low

The two row ports are identical. Each issues at most one AR per cycle, and
both can issue in the same cycle. Together they have at most ``NUM_READS``
row reads outstanding, each with a distinct ARID, so an ARID is outstanding
on one port at a time. A row is always read whole from one port. A row that
crosses a 4 KB boundary is read with two bursts on its port, both with the
same ARID, so AXI ordering keeps the halves in order. Beats of different IDs
may be interleaved in any order. An ARID is not reused, on either port,
before every beat of its previous bursts has been accepted.

A build with ``ROW_PORTS`` = 1 has port 0 alone. It drives ``m_axi_row1_``
outputs low (``arsize`` and ``arburst`` keep their constants), ignores its
inputs, and treats a table that places rows on port 1 as a bad table. In a
build with two ports, both ports must reach a slave that answers, as port 0
must in either build: a read on a port that never answers is only ended by
the watchdog, and its ARID stays in use.

.. list-table:: AXI4 256-bit master (``m_axi_``)
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``awid``, ``bid``, ``arid``, ``rid``
     - out, in, out, in
     - 4
     - stream ID, see below
   * - ``awaddr``, ``araddr``
     - out
     - 64
     - byte address
   * - ``awlen``, ``arlen``
     - out
     - 8
     - beats minus one, at most 31
   * - ``awsize``, ``arsize``
     - out
     - 3
     - always 5 (32 bytes)
   * - ``awburst``, ``arburst``
     - out
     - 2
     - always INCR
   * - ``wdata``, ``rdata``
     - out, in
     - 256
     - little-endian, byte i in bits 8i+7:8i
   * - ``wstrb``
     - out
     - 32
     - byte strobes
   * - ``wlast``, ``rlast``
     - out, in
     - 1
     - last beat
   * - ``bresp``, ``rresp``
     - in
     - 2
     - SLVERR and DECERR are errors
   * - handshakes
     - 
     - 1
     - ``awvalid``/``awready``, ``wvalid``/``wready``, ``bvalid``/``bready``,
       ``arvalid``/``arready``, ``rvalid``/``rready``

No burst on this port crosses a 4 KB boundary. Reads carry a fixed ID per
stream: 0 ring, descriptors, tables and feature map; 1 offsets; 2 IDs; 3
weights; 4 dense vectors; 5 projection weights. Every read is issued only when
space for all its data is reserved, so ``rready`` is always high after reset.
Writes carry ID 0 for embeddings, 1 for status words, 2 for status records and
3 for interaction output.
An AW is issued only when all of its burst's data is buffered, W beats follow
in AW order, and ``bready`` is always high after reset. The first W beat may
precede its AW.

Port timing
~~~~~~~~~~~

Every output is driven straight from a flop, with no logic between the flop
and the port. The fixed fields (``arsize``, ``arburst``, ``awsize``,
``awburst``, ``bresp`` and ``rresp`` of the register slave) are constants.

Every AXI4 channel of the row ports and the 256-bit port passes through a
register slice with a skid register at the pins. A slice takes one address or
beat per cycle with no bubble, and its ready output comes from a flop. Where
the slice's outputs spread across the die, a second register stage stands
behind it, so the slice can be placed at its pins:

- Row port read data: the beat register that feeds the miss tracker,
  behind the port arbiter. Each port's R slice holds that port's beat while
  the arbiter serves the other port.
- 256-bit port read data: the response register that feeds the requesters.
- 256-bit port AW and W: the writer's AW and W registers, which feed the
  slices from the other side.

The 256-bit port's RREADY and BREADY stay high after reset, because every
beat and response is taken by the register behind its slice in the cycle it
leaves the slice. R beats and B responses reach the block's logic one cycle
after their handshake.

The register slave registers ``araddr`` when AR is accepted. A read samples
the registers in the cycle after its AR handshake, and RVALID rises in the
cycle after that. No second AR is accepted until the R handshake of the
first, and ARREADY is high again in the cycle after that handshake, so reads
can follow each other every three cycles.

Every input except ``rst_n`` reaches its first flop directly or through a
few gates into the flop's data or load enable, and no input meets a decode, a
compare or an adder before its first flop. Data inputs of a slice
reach its output register through the 2:1 select of the skid register.
The handshake inputs are the load enables of a slice's output and skid
registers (up to 522 bits on each row port's R channel and 289 on the W
channel), so they need a buffer tree and keep a larger share of the period.
``rst_n`` loads only the first stage of the reset and, through one AND gate
with the first stage and the unit's copy, the flops that drive the ready and
valid outputs: each row port's AR and R slices, the 256-bit port's AR, R, AW, W
and B slices, the register slave's AWREADY, WREADY, ARREADY, BVALID and RVALID
flops, and ``irq``.

The block is constrained on the assumption that the AXI slices around it are
clocked from the same clock tree as its own flops, and take the share of the
2,083 ps period below. Delays are counted from the clock edge as it reaches
the slice behind each interface (each row port's R slice, the 256-bit port's
R slice, and the register slave's read data register for the register slave,
``rst_n`` and ``irq``), at both corners. The block's clock insertion delay
therefore drops out of every port budget.

.. list-table:: Port budgets
   :header-rows: 1
   :widths: 40 20 20 20

   * - Ports
     - Latest input change, or output required
     - Earliest input change
     - Left to the block
   * - data inputs (every input but ``rst_n`` and the handshake inputs
       below)
     - 80% after the edge
     - 5% after the edge
     - 20%
   * - handshake inputs (``s_axil_awvalid``, ``s_axil_wvalid``,
       ``s_axil_arvalid``, ``s_axil_bready``, ``s_axil_rready``,
       ``m_axi_row0_arready``, ``m_axi_row0_rvalid``,
       ``m_axi_row1_arready``, ``m_axi_row1_rvalid``, ``m_axi_arready``,
       ``m_axi_rvalid``, ``m_axi_awready``, ``m_axi_wready``,
       ``m_axi_bvalid``)
     - 60% after the edge
     - 5% after the edge
     - 40%
   * - ``rst_n``
     - 60% after the edge
     - 5% after the edge
     - 40%
   * - every output
     - 40% after the edge (60% left to the slice)
     - at the edge (the slice asks no hold time)
     - 40%

Registers
---------

All registers are 32 bits. RW fields keep what was written; RO fields ignore
writes; W1C bits clear where a one is written; W1S bits act when a one is
written and read as zero. Bits outside the listed fields read as zero and
ignore writes. Counters are 32 bits, wrap, reset to zero and are cleared
together by ``CONTROL.CLR_COUNTERS``.

.. list-table:: Register map
   :header-rows: 1
   :widths: 8 18 8 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and side effects
   * - 0x000
     - ``ID``
     - RO
     - 0x5644454D
     - block identifier
   * - 0x004
     - ``CONFIG0``
     - RO
     - 
     - [15:0] ``NUM_READS``, [31:16] ``NUM_SLOTS``
   * - 0x008
     - ``CONFIG1``
     - RO
     - 
     - [15:0] ``CACHE_KB``, [23:16] ``TILE_DIM``, [31:24] ``MAX_FANOUT``
   * - 0x00C
     - ``VERSION``
     - RO
     - 0x00010300
     - [31:16] major, [15:8] minor, [7:0] patch
   * - 0x010
     - ``CONTROL``
     - RW, W1S
     - 0
     - [0] ``ENABLE`` (RW): fetch and start jobs; cleared by hardware when an
       abort completes. [1] ``ABORT`` (W1S): start an abort. [2]
       ``CLR_COUNTERS`` (W1S): clear every counter.
   * - 0x014
     - ``STATUS``
     - RO
     - 
     - [0] ``BUSY``: a job is in flight. [1] ``ABORTING``. [2] ``SWEEP``:
       initialization after reset running (see Reset). [3] ``IDLE``: no job
       in flight, no transfer outstanding on any port. [4] ``ENABLED``: copy
       of ``CONTROL.ENABLE``.
   * - 0x018
     - ``RING_BASE_LO``
     - RW
     - 0
     - ring base [31:7]; bits 6:0 read as zero (128-byte aligned)
   * - 0x01C
     - ``RING_BASE_HI``
     - RW
     - 0
     - ring base [63:32]
   * - 0x020
     - ``RING_LOG2``
     - RW
     - 0
     - [3:0] log2 of the ring's entry count, 1 to 15; 0 holds the ring idle
   * - 0x024
     - ``DOORBELL``
     - RW
     - 0
     - [15:0] producer index. Writing it makes the jobs up to it visible.
   * - 0x028
     - ``CONSUMER``
     - RO
     - 0
     - [15:0] index of the oldest job whose status record is not yet written
   * - 0x02C
     - ``INT_STATUS``
     - W1C
     - 0
     - [0] ``JOB_DONE``: coalesced completions. [1] ``JOB_ERROR``: a job ended
       with a result other than OK or BAGS_BAD. [2] ``ABORT_DONE``. [3]
       ``RECORD_ERR``: a status record write got an error response.
   * - 0x030
     - ``INT_ENABLE``
     - RW
     - 0
     - [3:0] enables of ``INT_STATUS``
   * - 0x034
     - ``COAL_COUNT``
     - RW
     - 1
     - [15:0] completions per ``JOB_DONE``; 0 acts as 1
   * - 0x038
     - ``COAL_TIMER``
     - RW
     - 0
     - [31:0] coalescing timeout in cycles; 0 disables the timer
   * - 0x03C
     - ``WDOG_CYCLES``
     - RW
     - 100000
     - [31:0] row read watchdog; 0 disables it
   * - 0x040
     - ``CNT_BUSY``
     - RO
     - 0
     - cycles with ``STATUS.BUSY`` set
   * - 0x044
     - ``CNT_ROW_AR``
     - RO
     - 0
     - AR handshakes on row port 0
   * - 0x048
     - ``CNT_ROW_BEATS``
     - RO
     - 0
     - R handshakes on row port 0
   * - 0x04C
     - ``CNT_MERGES``
     - RO
     - 0
     - row requests merged into an open read
   * - 0x050
     - ``CNT_BAGS``
     - RO
     - 0
     - bags written
   * - 0x054
     - ``CNT_JOBS``
     - RO
     - 0
     - jobs consumed: status records written, plus jobs whose descriptor
       read failed
   * - 0x058
     - ``CNT_ITEMS``
     - RO
     - 0
     - ID items issued
   * - 0x05C
     - ``CNT_ROW_HOLD``
     - RO
     - 0
     - cycles with row port 0 ``rvalid`` high and ``rready`` low
   * - 0x060
     - ``CNT_CACHE_HIT``
     - RO
     - 0
     - cache lookups that hit
   * - 0x064
     - ``CNT_CACHE_MISS``
     - RO
     - 0
     - cache lookups that missed (tables with a nonzero mask only)
   * - 0x068
     - ``CNT_CACHE_FILL``
     - RO
     - 0
     - cache lines written, counted when the line becomes valid after a
       clean fill
   * - 0x06C
     - ``CNT_CACHE_EVICT``
     - RO
     - 0
     - victims chosen that held a valid line
   * - 0x070
     - ``CNT_CACHE_FLUSH``
     - RO
     - 0
     - invalidations of the whole cache (keep cache refused, abort)
   * - 0x074
     - ``CNT_TILE_STALL``
     - RO
     - 0
     - cycles in which retirement is held because all feature banks of the
       interaction tile are full
   * - 0x078
     - ``CNT_SAMPLES``
     - RO
     - 0
     - interaction samples written
   * - 0x080
     - ``ERR_BAD_LEN``
     - RO
     - 0
     - bags with cause BAD_LEN
   * - 0x084
     - ``ERR_BAD_OFFSETS``
     - RO
     - 0
     - bags with cause BAD_OFFSETS
   * - 0x088
     - ``ERR_BAD_TABLE``
     - RO
     - 0
     - bags with cause BAD_TABLE
   * - 0x08C
     - ``ERR_RANGE``
     - RO
     - 0
     - bags with cause RANGE
   * - 0x090
     - ``ERR_FETCH``
     - RO
     - 0
     - bags with cause FETCH
   * - 0x094
     - ``ERR_ROW``
     - RO
     - 0
     - bags with cause ROW_ERR
   * - 0x098
     - ``ERR_TIMEOUT``
     - RO
     - 0
     - bags with cause ROW_TIMEOUT
   * - 0x09C
     - ``ERR_BAD_DESC``
     - RO
     - 0
     - jobs with result BAD_DESC
   * - 0x0A0
     - ``ERR_DESC_FETCH``
     - RO
     - 0
     - jobs with result DESC_FETCH
   * - 0x0A4
     - ``ERR_WRITE``
     - RO
     - 0
     - jobs with result WRITE_ERR
   * - 0x0A8
     - ``ERR_SAT``
     - RO
     - 0
     - saturated lanes, summed over bags
   * - 0x0AC
     - ``ERR_RECORD``
     - RO
     - 0
     - status record writes with an error response
   * - 0x0B0
     - ``ERR_INTER_SAT``
     - RO
     - 0
     - INT8 interaction triangle values whose value before clamping lay
       outside -128 to 127, summed over the interaction status words written
       (the sum of their ``sat`` fields)
   * - 0x0B4
     - ``ERR_QPARAM``
     - RO
     - 0
     - bags with cause ROW_QPARAM
   * - 0x0B8
     - ``CNT_DQ_CLAMP``
     - RO
     - 0
     - clamped dequantization terms, counted as the pool forms them (section
       Dequantization)
   * - 0x0BC
     - ``ERR_BAD_IDS``
     - RO
     - 0
     - bags with cause BAD_IDS
   * - 0x0C0
     - ``CNT_ROW1_AR``
     - RO
     - 0
     - AR handshakes on row port 1
   * - 0x0C4
     - ``CNT_ROW1_BEATS``
     - RO
     - 0
     - R handshakes on row port 1
   * - 0x0C8
     - ``CNT_ROW1_HOLD``
     - RO
     - 0
     - cycles with row port 1 ``rvalid`` high and ``rready`` low
   * - 0x0CC
     - ``CONFIG2``
     - RO
     - 
     - [7:0] ``ROW_PORTS``

A bag with several cause bits counts once in each matching counter. A
counter read accepted in cycle a returns the count of the events of cycles
up to a - 1.

A completion is the first cycle in which ``CONSUMER`` reads past a job, with
or without a status record. Every completion counts toward ``COAL_COUNT``,
error results included. ``INT_STATUS.JOB_DONE`` reads 1 from the cycle after
the completion that reaches ``COAL_COUNT``, or from T + 1 cycles after the
first uncounted completion, with T the value of ``COAL_TIMER``. The
completion count and the coalescing timer never wrap, because both are
cleared when they set ``JOB_DONE``, at the latest when the count reaches
``COAL_COUNT`` (up to 65,535) or the timer reaches T (up to 2^32 - 1
cycles).

An event that sets an ``INT_STATUS`` bit in the cycle a W1C write clears it
leaves the bit set. Register writes take effect in the cycle after both AW
and W have been accepted. When the abort's clearing of ``CONTROL.ENABLE``
meets a host write of ``CONTROL`` in the same cycle, the clear wins.

Job ring and doorbell
---------------------

The ring holds ``2^RING_LOG2`` descriptors of 128 bytes at ``RING_BASE``.
Descriptor ``i`` lives at ``RING_BASE + 128 * (i mod 2^RING_LOG2)``. Indices
are 16 bits and wrap at 2^16. The host writes descriptors and then the
producer index to ``DOORBELL``. The ring holds at most ``2^RING_LOG2 - 1``
jobs that are not yet consumed, and the host must keep ``DOORBELL -
CONSUMER`` (mod 2^16) at or below that.

While ``CONTROL.ENABLE`` is set and ``SWEEP`` is clear, the engine fetches
descriptors in index order whenever ``DOORBELL`` differs from its fetch index
and it has fewer than two jobs in flight. Jobs complete strictly in index
order: each job's status record is written, and ``CONSUMER`` advances past
it, only after the previous job's. A doorbell written while jobs are in
flight only makes more jobs visible. Writing a ``DOORBELL`` value behind the
fetch index is a host error with undefined results. ``RING_BASE`` and
``RING_LOG2`` may be changed only while ``STATUS.BUSY`` is clear and
``DOORBELL`` equals ``CONSUMER``.

Two jobs are in flight at most. The second job's descriptor, table and
feature map loads and its streams start while the first drains, so its bags
follow the first job's bags without a gap. Results of the two jobs go to
their own addresses, and the order of their write bursts on the bus is free
except that a job's status record is written after every B response of that
job and after the previous job's status record.

Job descriptor
~~~~~~~~~~~~~~

Little-endian, 128 bytes. Addresses are byte addresses.

.. list-table::
   :header-rows: 1
   :widths: 10 12 22 56

   * - Offset
     - Type
     - Name
     - Meaning and rule
   * - 0x00
     - u32
     - ``control``
     - [0] interaction, [1] projection, [2] INT32 interaction output, [3] keep
       cache, [4] Gram diagonal, [5] ``packed_ids`` (section Packed ID
       streams). Other bits must be zero. The interaction
       fields below are ignored while bits 0 and 1 are clear, and their rules
       are given in the section Interaction and projection.
   * - 0x04
     - u32
     - ``samples``
     - B, 1 to 65,535
   * - 0x08
     - u8
     - ``features``
     - F, 1 to 64
   * - 0x09
     - u8
     - ``tables``
     - T, 1 to 64
   * - 0x0A
     - u16
     - ``proj_cols``
     - projection columns P
   * - 0x0C
     - u32
     - ``stride``
     - sample stride S of the embedding output in bytes, a multiple of 64,
       nonzero
   * - 0x10
     - u64
     - ``table_addr``
     - T table descriptors of 32 bytes, 32-byte aligned
   * - 0x18
     - u64
     - ``fmap_addr``
     - F feature map entries of 8 bytes, 32-byte aligned
   * - 0x20
     - u64
     - ``offsets_addr``
     - B*F + 1 offsets (u32), 4-byte aligned; with ``packed_ids``, B*F + 1
       offset pairs of 8 bytes, 8-byte aligned
   * - 0x28
     - u64
     - ``ids_addr``
     - IDs (u64), 8-byte aligned; with ``packed_ids``, the packed stream at
       any byte alignment
   * - 0x30
     - u64
     - ``weights_addr``
     - per-ID weights (s8), one per ID, any alignment; read only for bags of
       weighted-sum tables
   * - 0x38
     - u32
     - ``num_ids``
     - N, length of the ID array (and of the weight array)
   * - 0x3C
     - u32
     - ``id_bytes``
     - L, length of the packed stream in bytes; read only with
       ``packed_ids``
   * - 0x40
     - u64
     - ``emb_addr``
     - embedding output, 64-byte aligned
   * - 0x48
     - u64
     - ``status_addr``
     - status words, 32-byte aligned
   * - 0x50
     - u64
     - ``record_addr``
     - status record, 32-byte aligned; if it is not, the job is BAD_DESC and
       its record is written at the address with bits 4:0 cleared
   * - 0x58
     - u64
     - ``dense_addr``
     - dense vectors
   * - 0x60
     - u64
     - ``inter_addr``
     - interaction output
   * - 0x68
     - u64
     - ``proj_addr``
     - projection weights
   * - 0x70
     - s32
     - ``inter_mult``
     - interaction requantization multiplier M, signed Q31
   * - 0x74
     - u8
     - ``inter_shift``
     - interaction requantization right shift
   * - 0x78
     - u32
     - ``tag``
     - copied into the status record
   * - 0x7C
     - u32
     - ``row1_offset``
     - added to every row address on port 1, in 4 KB units (bits 43:12 of
       the byte offset); used only by tables with ``place`` 1 or 2

Offsets 0x75 to 0x77 are reserved and ignored, and so is 0x3C in a job
without ``packed_ids``. A descriptor of release 1.2 or earlier places no
table on port 1, so whatever it holds at 0x7C is never used.
A descriptor that breaks any rule above, or whose feature map breaks a rule
below, is a bad descriptor: no stream is read, nothing is written but the
status record, and the result is BAD_DESC. The table descriptors and
feature map of a descriptor that breaks a rule of its own fields are not
read, and its result is BAD_DESC. An error response while reading
the descriptor, the table descriptors or the feature map gives result
DESC_FETCH with the same effect (it wins over a rule broken in the feature
map), except that an error on the descriptor
itself leaves ``record_addr`` unknown: the job is then consumed with no
record, ``ERR_DESC_FETCH`` counts it and ``INT_STATUS.JOB_ERROR`` is set.

Feature map entry
~~~~~~~~~~~~~~~~~

Entry f (8 bytes at ``fmap_addr + 8f``) gives the table of feature f and
where its embedding goes in a sample. The host supplies the placement, so a
bad table never moves the output of another feature.

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Rule
   * - 7:0
     - ``table``
     - table number; a value at or above T makes every bag of the feature a
       BAD_TABLE bag
   * - 11:8
     - ``beats``
     - output row beats Rf, 1 to 8 (Rf * 64 bytes); otherwise a bad descriptor
   * - 21:12
     - ``elems``
     - element count Df, up to the row's capacity C; 0 means C (section Row
       formats)
   * - 31:22
     - reserved
     - ignored
   * - 63:32
     - ``offset``
     - byte offset Pf of the feature in a sample, a multiple of 64, with
       Pf + 64*Rf <= S; otherwise a bad descriptor

Features may overlap in the output only if the host places them so.

Table descriptor
~~~~~~~~~~~~~~~~

32 bytes at ``table_addr + 32t``.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Bits
     - Name
     - Rule
   * - 0-7
     - 63:0
     - ``base``
     - row 0 address, 64-byte aligned
   * - 8-15
     - 63:0
     - ``rows``
     - row count, 1 to 2^32
   * - 16-23
     - 63:0
     - ``seed``
     - hash seed
   * - 24-27
     - 31:0
     - ``mult``
     - requantization multiplier M, signed Q31
   * - 28
     - 7:0
     - ``shift``
     - requantization right shift, 0 to 31
   * - 29
     - 3:0
     - ``beats``
     - row size R in 64-byte beats, 1 to 8, and 1 to 4 for the INT4 formats
   * - 29
     - 4
     - ``hashed``
     - 1 hashed indexing, 0 direct
   * - 29
     - 6:5
     - ``policy``
     - out-of-range policy: 0 zero row, 1 clamp, 2 error; 3 is illegal
   * - 29
     - 7
     - reserved
     - must be zero
   * - 30
     - 1:0
     - ``mode``
     - pooling: 0 sum, 1 weighted sum, 2 mean, 3 max
   * - 30
     - 3:2
     - ``format``
     - row format: 0 INT8, 1 INT4, 2 INT8 row-wise, 3 INT4 row-wise
   * - 30
     - 7:4
     - ``mask``
     - cache way allocation mask; 0 means no lookup and no allocation
   * - 31
     - 4:0
     - ``frac``
     - dequantization fraction F, 0 to 24; used by the row-wise formats only
   * - 31
     - 6:5
     - ``place``
     - row placement: 0 port 0, 1 port 1, 2 striped, 3 illegal; 1 and 2 are
       illegal in a build with ``ROW_PORTS`` = 1 (section Row ports and
       placement)
   * - 31
     - 7
     - reserved
     - must be zero

A table descriptor that breaks a rule is a bad table. Every bag of a feature
is a BAD_TABLE bag when the feature maps to a bad table, when its ``beats``
differ from the table's output beats (section Row formats), or when its Df
exceeds the row's capacity C. Other features of the job are unaffected.

Row formats
~~~~~~~~~~~

A row of every format is R beats of 64 bytes at the address given by the
section Row ports and placement, so the row index, the cache and the row
ports treat all four formats alike. The
format gives the elements' width, whether a header holds a scale and bias,
and the bag's output beats Rf.

.. list-table::
   :header-rows: 1

   * - ``format``
     - Name
     - Element e
     - Header positions h
     - Output beats Rf
   * - 0
     - INT8
     - byte e
     - 0
     - R
   * - 1
     - INT4
     - nibble e
     - 0
     - 2R
   * - 2
     - INT8 row-wise
     - byte 4 + e
     - 4
     - R
   * - 3
     - INT4 row-wise
     - nibble 8 + e
     - 8
     - 2R

Elements are signed, -128 to 127 in a byte and -8 to 7 in a nibble. Nibble
2i of a row is bits 3:0 of byte i and nibble 2i + 1 is bits 7:4, so the low
nibble comes first. A row of a row-wise format starts with a 4-byte header,
an FP16 scale in bytes 0 and 1 and an FP16 bias in bytes 2 and 3, both
little-endian. In an INT4 row-wise row the header takes nibble positions 0
to 7. The header sits at the front, as in the common row-wise quantized
table layouts, so the scale and bias arrive with the row's first beat and no
beat waits for a later one.

::

   byte              0         1         2         3         4         5
                 +---------+---------+---------+---------+---------+---------+--
   INT8          |   e0    |   e1    |   e2    |   e3    |   e4    |   e5    | ...
                 +----+----+----+----+----+----+----+----+----+----+----+----+--
   INT4          | e1 | e0 | e3 | e2 | e5 | e4 | e7 | e6 | e9 | e8 | e11| e10| ...
                 +----+----+----+----+----+----+----+----+----+----+----+----+--
   INT8 row-wise |    scale [15:0]   |    bias [15:0]    |   e0    |   e1    | ...
                 +-------------------+-------------------+----+----+----+----+--
   INT4 row-wise |    scale [15:0]   |    bias [15:0]    | e1 | e0 | e3 | e2 | ...
                 +-------------------+-------------------+----+----+----+----+--
                 bits 7:4 of a byte on the left, bits 3:0 on the right

The pool accumulates by position in the row, bytes for the INT8 formats and
nibbles for the INT4 formats, with the header's positions included. Beat b
of an INT8 format row is accumulator word b. Beat b of an INT4 format row is
two words: word 2b takes nibbles 0 to 63 of the beat and word 2b + 1 nibbles
64 to 127. A slot holds 512 positions, which is why an INT4 format allows R
of 4 at most. The bag's output is 64*Rf INT8 elements, and the feature map's
``beats`` must equal the Rf of its table.

A row has the capacity C = 64*Rf - h elements. The feature map's Df gives the
elements the host uses, and Df = 0 stands for C. The host pads each row to
whole beats. An INT4 row-wise row of 128 elements, for example, needs
8 + 128 = 136 nibbles, or 68 bytes, so it takes R = 2 (128 bytes), with
Rf = 4 and a capacity of 248.

A table descriptor of release 1.0 has ``format`` 0 and F = 0, and a feature
map entry of release 1.0 has Df = 0, which stands for C = 64*R. A job of
release 1.0 therefore runs exactly as before.

Streams
-------

Bags are in sample-major order: bag ``k = s*F + f`` belongs to sample s and
feature f, uses the table of feature f, and holds the IDs
``ids[offsets[k] .. offsets[k+1] - 1]``. Its weights are
``weights[offsets[k] .. offsets[k+1] - 1]`` when its table's mode is weighted
sum. The engine reads each offset, ID and weight once per job in the common
case, and the order and size of its stream bursts are free. Every stream
read (offsets, IDs or the packed stream, weights, dense vectors and
projection weights) lies inside its array, rounded out to whole 32-byte
beats.

Bag validation uses the feature's table and the two bounds of the bag:

1. A bag of a feature with a bad table has cause BAD_TABLE.
2. If an offset beat holding ``offsets[k]`` or ``offsets[k+1]`` got an error
   response, the bag has cause FETCH, unless it already has BAD_TABLE.
3. Otherwise, if ``offsets[k+1] < offsets[k]`` or ``offsets[k+1] > N``, the
   bag has cause BAD_OFFSETS.
4. Otherwise, if ``offsets[k+1] - offsets[k] > 1024``, the bag has cause
   BAD_LEN.

A bag with any of these causes reads no IDs. Each remaining ID of a good bag
is read. An ID whose beat, or whose weight's beat, got an error response
gives its bag cause FETCH and counts as a contribution without data. A beat
is an aligned 32-byte block of the array, and an element's outcome is that of
the beat that delivered it. A block shared by two bags may be read once for
both or once for each.

Packed ID streams
~~~~~~~~~~~~~~~~~

A job with ``control`` bit 5 (``packed_ids``) set codes the IDs of every bag
as delta varints in a byte stream of ``id_bytes`` (L) bytes at ``ids_addr``.
The engine hands the rest of the pipeline the same bag headers and ID items
as for the ID array, so pooling, weights, hashing, the cache and the results
are those of a raw job with the decoded IDs.

Offset pair k (8 bytes at ``offsets_addr + 8k``, k = 0 to B*F) holds the ID
offset ``o[k]`` in bits 31:0 and the byte offset ``b[k]`` in bits 63:32.
Bag k has n = ``o[k+1] - o[k]`` IDs, takes its weights from
``weights[o[k] .. o[k+1] - 1]`` as in a raw job, and its IDs are coded in
stream bytes ``b[k]`` to ``b[k+1] - 1`` (its range), byte i being at
``ids_addr + i``.

Each ID is one varint: 1 to 10 bytes, 7 value bits a byte, least
significant group first, with bit 7 set on every byte but the last. The
tenth byte may only be 0x00 or 0x01, so the value v fits in 64 bits.
Redundant forms are legal (0x80 0x00 codes 0). The varint codes the zigzag
difference d = (v >> 1) XOR -(v AND 1), and ID j of the bag is
ID j-1 + d modulo 2^64, with ID -1 = 0 at the start of every bag. The bag's
IDs therefore depend on its own bytes alone.

Validation of a packed bag follows the rules of section Streams, with the
pair in place of the offset:

1. A bag of a feature with a bad table has cause BAD_TABLE.
2. If an offset beat holding pair k or pair k+1 got an error response, the
   bag has cause FETCH, unless it already has BAD_TABLE.
3. Otherwise, if ``o[k+1] < o[k]``, ``b[k+1] < b[k]``, ``o[k+1] > N`` or
   ``b[k+1] > L``, the bag has cause BAD_OFFSETS.
4. Otherwise, if n > 1024, the bag has cause BAD_LEN.
5. Otherwise, if the byte length ``b[k+1] - b[k]`` is below n or above 10n,
   the bag has cause BAD_IDS.

A bag with any of these causes reads no IDs and has no items. A good bag
with n = 0 has an empty range and reads nothing.

A good bag's range is decoded in byte order from ``b[k]``. The first of the
following events, taken in byte order, decides the rest of the bag, and
nothing after it is examined:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Event
     - Items flagged
   * - a byte from a beat that got an error response (its value is never
       examined)
     - FETCH on the item of the varint that holds the byte and on every
       later item; for a byte after the n-th varint, FETCH on the n-th item
   * - a tenth byte above 0x01 (so also a varint of more than 10 bytes)
     - BAD_IDS on the varint's item and every later item
   * - the range ends inside a varint (its last byte has bit 7 set), or
       before the n-th varint starts
     - BAD_IDS on the item of the unfinished or missing varint and every
       later item
   * - a byte is left after the n-th varint
     - BAD_IDS on the n-th item

Items before the event are issued as usual. A flagged item reads no row and
counts as a contribution without data, as an ID with an error response does
in a raw job, and its cause is set in the bag's status word. The status word
therefore depends on the stream's bytes and responses alone, never on when
beats return. A weight whose beat got an error response gives its item FETCH
as in a raw job, whatever the item's decoding, so an item can carry FETCH and
BAD_IDS.

A beat of the stream is an aligned 32-byte block of memory. Ranges are read
in bursts of up to 32 beats that never cross a 4 KB boundary. A good bag
whose range starts inside the last beat read for the job's previous good bag
with a nonempty range uses that beat without reading it again, so a run of
good bags with adjacent ranges reads each beat once. Empty and bad bags read
nothing and leave that beat in place. Any other start begins a new read, so
a beat is read again only when a good bag's range starts before the last
beat read for that earlier bag. Each bag takes its bytes from the reads
made for it or shared with it, so two reads of one beat may get different
responses, and each bag sees its own.

The decoder forms one varint a cycle whatever its length, and a run of good
bags with adjacent ranges decodes without an idle cycle between bags. A bag
whose range starts elsewhere may cost one cycle. A bag decided by an event
still issues its n items, flagged from the event on, one a cycle, while the
rest of its range is read and skipped. An abort clears the decoder with the
rest of the fetcher.

Output addresses
----------------

.. list-table::
   :header-rows: 1

   * - Output
     - Address
     - Size
   * - embedding of bag k = s*F + f
     - ``emb_addr + s*S + Pf``
     - 64*Rf bytes, INT8, element i at byte i
   * - status word of bag k
     - ``status_addr + 4k``
     - 4 bytes
   * - status record
     - ``record_addr``
     - 32 bytes

A bag with any cause bit set has an embedding of 64*Rf zero bytes. Status
words are written with byte strobes, so the bytes of neighbouring words that
belong to other jobs are never written. Bytes of the embedding area not
covered by a feature are not written.

Status word
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Meaning
   * - 0
     - BAD_LEN
     - more than 1,024 IDs
   * - 1
     - BAD_OFFSETS
     - offsets not monotone, or beyond N
   * - 2
     - BAD_TABLE
     - bad table, table number, or row size mismatch
   * - 3
     - RANGE
     - an ID at or above the row count under the error policy
   * - 4
     - FETCH
     - error response on an offset, ID or weight beat of the bag
   * - 5
     - ROW_ERR
     - SLVERR or DECERR on a row read the bag used
   * - 6
     - ROW_TIMEOUT
     - a row read the bag used expired under the watchdog
   * - 7
     - ROW_QPARAM
     - the scale or bias of a row-wise row the bag used is not finite
   * - 8
     - BAD_IDS
     - the bag's packed IDs are malformed (section Packed ID streams)
   * - 15:9
     - reserved
     - zero
   * - 31:16
     - ``sat``
     - lanes that saturated in requantization (0 when a cause is set)

A word of all zeros except ``sat`` is a good bag. BAD_TABLE can be set
together with BAD_OFFSETS, BAD_LEN or a BAD_IDS found in validation. RANGE,
FETCH, ROW_ERR, ROW_TIMEOUT, ROW_QPARAM and a BAD_IDS found in decoding can
be set together in any combination, never with bits 0 to 2.

Status record
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Meaning
   * - 0x00
     - ``tag``
     - the descriptor's tag
   * - 0x04
     - ``result``
     - [7:0] result code, [8] PROJ_ERR, [31:9] zero. PROJ_ERR is set when a
       projection weight read of the job got an error response, and is zero
       in records with result BAD_DESC, DESC_FETCH or ABORTED.
   * - 0x08
     - ``bags``
     - bags whose embedding and status word were written
   * - 0x0C
     - ``bad_bags``
     - bags with a nonzero cause
   * - 0x10
     - ``sat``
     - saturated lanes over the job
   * - 0x14
     - ``cycles``
     - cycles from the job's launch, the cycle the engine requests its
       descriptor read, to the cycle the record is ready to write. The
       descriptor read may wait for the port after its launch, and the
       record may wait behind other writes
   * - 0x18
     - ``ring_index``
     - [15:0] ring index of the job
   * - 0x1C
     - reserved
     - zero

In a record with result ABORTED, ``bags``, ``bad_bags`` and ``sat`` count
the bags whose status words were written.

.. list-table:: Result codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - every bag good
   * - 1
     - BAGS_BAD
     - at least one bag with a cause, no job-level error
   * - 2
     - BAD_DESC
     - the descriptor or feature map broke a rule; nothing else written
   * - 3
     - DESC_FETCH
     - error response on the table descriptors or feature map
   * - 4
     - WRITE_ERR
     - an embedding or status word write got an error response
   * - 5
     - ABORTED
     - the job was in flight when an abort started

When several apply, ABORTED wins over WRITE_ERR, which wins over BAGS_BAD.

Arithmetic
----------

All arithmetic is on two's complement integers. ``>>`` on unsigned values is
a logical shift, ``>>>`` on signed values an arithmetic shift, products are
exact unless stated.

Row index
~~~~~~~~~

For a hashed table (``hashed`` = 1) the row of ID ``x`` is

.. code-block:: text

   z = x ^ seed
   z = z ^ (z >> 30);  z = (z * 0xBF58476D1CE4E5B9) mod 2^64
   z = z ^ (z >> 27);  z = (z * 0x94D049BB133111EB) mod 2^64
   z = z ^ (z >> 31)
   row = (z * rows) >> 64            (exact 64 x 33-bit product)

which is always below ``rows``. For a direct table the row is ``x`` if
``x < rows``. Otherwise the policy decides:

- zero row: the ID contributes a row of zeros without a read. It counts in
  the mean's divisor and takes part in max as zeros;
- clamp: the ID reads row ``rows - 1``;
- error: the bag gets cause RANGE, nothing is read, and the ID still counts
  as one contribution.

The row's port and address are given by the section Row ports and
placement.

Row ports and placement
~~~~~~~~~~~~~~~~~~~~~~~

Each table's ``place`` field says on which row port its rows live. With
``row`` from the section Row index, R the table's row size in beats and
``O1 = row1_offset * 4096`` the job's port-1 offset, a row is read at:

.. list-table::
   :header-rows: 1

   * - ``place``
     - Port
     - Address (mod 2^64)
   * - 0
     - 0
     - ``base + row * 64 * R``
   * - 1
     - 1
     - ``base + row * 64 * R + O1``
   * - 2 (striped)
     - ``row[0]``
     - ``base + (row >> 1) * 64 * R``, plus ``O1`` on port 1

A striped table thus holds rows 0, 2, 4 and so on packed at ``base`` in
port 0's memory, and rows 1, 3, 5 and so on packed at ``base`` in port 1's
memory (plus ``O1``). The hashed row index is uniform, so a hashed striped
table splits its reads evenly between the ports. A direct-indexed striped
table splits them by the parity of the row, so the host's IDs decide the
split. A clamped ID reads row ``rows - 1`` on port ``(rows - 1)[0]``. A
striped table of one row reads port 0 alone.

``O1`` is a multiple of 4 KB, so a row crosses a 4 KB boundary on port 1
exactly where it would without the offset. The offset serves systems in which
both ports reach one address space and the two halves of the tables must
live apart. It belongs to the job, so the two jobs in flight each use their
own. The rows, the miss tracker's merging, the cache and the results do not
depend on ``place``: only which port and address deliver the row's bytes do.

Reads are issued in the order the miss tracker allocates them, one a cycle,
into an AR queue for each port. When the queue of a read's port is full, the
read waits, and so do the reads behind it, whichever port they are for. Each
port splits its reads at 4 KB boundaries and issues them on its own, so both
ports can issue an AR in the same cycle. The queues are deep enough that
issue does not wait while both ports accept ARs and keep up with their
returns.

The two ports' read data meet in one beat path into the miss tracker, which
takes at most one beat a cycle. A round-robin arbiter picks between the
ports' holding registers, so a port with a beat waiting gets the path within
one beat of the other port. While the path is held (the miss tracker walks a
beat to the bags that requested it), ``rready`` of a port with a beat
waiting falls. Beats of one port reach the miss tracker in their order on
that port.

Cache set hash
~~~~~~~~~~~~~~

Computed for every read. With ``t`` the table number, ``L`` the job's line
length in beats (the largest R of its valid tables with a nonzero mask) and
``W`` = ``CACHE_KB * 1024 / (4 * 64)`` beats per way:

.. code-block:: text

   sets = floor(W / L)
   h    = ((t << 32) | row) * 0x9E3779B97F4A7C15  mod 2^64
   set  = ((h >> 32) * sets) >> 32

Beat b of the row's line is word ``set * L + b`` of its way.

Pooling
~~~~~~~

Each bag has 64*Rf INT32 lanes, lane j for position j of its rows (section
Row formats). Each contribution adds a term ``t_j`` to every lane, formed
from the row's value ``q_j`` at that position and the ID's weight ``w``
(INT8):

- sum and mean: ``acc_j = sum(t_j)``
- weighted sum: ``acc_j = sum(t_j)``, with the weight in the term
- max: ``acc_j = max(t_j)``

For the INT8 and INT4 formats ``t_j = q_j``, and ``t_j = q_j * w`` in a
weighted sum, as in release 1.0. These terms are exact and never clamped.
The terms of the row-wise formats are given in the section Dequantization.
A zero row contributes ``t_j = 0`` at every lane in every format (not the
bias), so it takes part in max as zeros. The header's lanes take
``t_j = 0``. Lanes past the element data of the row are pooled like
elements.

No legal bag overflows INT32. A term of the INT8 and INT4 formats is at most
128 * 128 in magnitude, a row-wise term lies in -2^21 to 2^21 - 1, and a bag
has at most 1,024 terms per lane, so -2^31 <= ``acc_j`` <= 1,024 *
(2^21 - 1) < 2^31. An empty good bag (``offsets[k+1] = offsets[k]``) has
``acc_j = 0`` in every mode, and its embedding is all zeros.

Dequantization
~~~~~~~~~~~~~~

Rows return in any order, and a floating-point sum would depend on that
order. The row-wise formats therefore convert the FP16 scale and bias of
each row to signed 32-bit fixed point with FR = F + 8 fraction bits (8 guard
bits below F) and form every term as an integer, so the sum is exact and
independent of the order.

.. code-block:: text

   fx(h):                              FP16 to fixed point with FR fraction bits
     s = h[15],  e = h[14:10],  m = h[9:0]
     e == 31:  not finite (NaN or infinity), ROW_QPARAM
     e == 0:   M = m,        E = -24   (zero and subnormals)
     else:     M = m + 1024, E = e - 25
     k   = E + FR                      (-16 to 37)
     mag = (k >= 0) ? M << k : (M + 2^(-k-1)) >> -k
     mag = min(mag, 2^31 - 1)
     fx  = s ? -mag : mag              (signed 32 bits, -0 gives 0)

   rdiv8(x)   = (x + 128 - (x < 0 ? 1 : 0)) >>> 8
   clamp22(x) = min(max(x, -2^21), 2^21 - 1)

   S = fx(scale),  B = fx(bias)
   sum, mean, max:  t = clamp22(rdiv8(q * S + B))
   weighted sum:    t = clamp22(clamp22(rdiv8(q * S + B)) * w)

``q * S + B`` and the product with ``w`` are exact. The right shift in fx
rounds half away from zero, the saturation is symmetric, and subnormal
scales and biases convert exactly. ``rdiv8(x)`` equals ``rdiv(x, 8)`` of the
section Requantization. A term is clamped when either clamp changes its
value, and it counts once however many clamps changed it. The header's
lanes and zero rows never clamp. Clamped terms leave the bag good, and
neither the status word nor the status record counts them.

``CNT_DQ_CLAMP`` counts the clamped terms of every pass in which the pool
adds the data of a live beat into an accumulator word, whatever the bag's
outcome, and the lanes past Df are included. Zero rows, ROW_QPARAM
contributions and beats dropped by an abort make no pass. A row read that
ends in ROW_ERR or ROW_TIMEOUT makes no pass from its failed beat or its
expiry on, and the passes of its earlier beats count.

The accumulator of a row-wise table holds F fraction bits, and mean and
requantization act on it as on any other. The host folds 2^-F into the
table's multiplier and shift, for example by adding F to the shift it would
use for an unscaled sum, which must stay within 0 to 31.

Readout
~~~~~~~

Output element e of a bag takes lane e + h of its accumulator, with h the
header positions of its format. The readout reads the bag's Rf accumulator
words in order and carries h lanes from each word into the next, and lanes
at or above 64*Rf read as 0. Elements at or above Df are forced to 0 before
requantization, so they are written as 0 and never count as saturated. The
value of element j enters the requantization below as ``acc_j``. The
requantizer is the same for every format, and the interaction tile takes the
embedding as written, all 64*Rf elements.

Requantization
~~~~~~~~~~~~~~

.. code-block:: text

   srdhm(a, b):                        saturating rounding doubling high multiply
     if a == b == -2^31: return 2^31 - 1
     p = a * b                         (64-bit)
     nudge = (p >= 0) ? 2^30 : 1 - 2^30
     return trunc((p + nudge) / 2^31)  (division truncates toward zero)

   rdiv(x, e):                         rounding right shift, half away from zero
     mask = 2^e - 1
     rem = x & mask
     threshold = (mask >> 1) + (x < 0 ? 1 : 0)
     return (x >>> e) + (rem > threshold ? 1 : 0)

   out_j = clamp(rdiv(srdhm(acc_j, Meff), shift), -128, 127)

``Meff = M`` for sum, weighted sum and max. For mean,
``Meff = srdhm(M, recip[n])`` with n the bag's number of IDs (1 to 1,024),
computed once per bag, where ``recip[n] = min(2^31 - 1, floor((2^31 +
floor(n/2)) / n))``. A lane whose value before clamping lies outside -128 to
127 counts as saturated. The bag's ``sat`` field is the number of its
saturated lanes, and ``ERR_SAT`` and the record's ``sat`` sum them.

Errors and containment
----------------------

.. list-table::
   :header-rows: 1

   * - Cause
     - Detected when
     - Bags marked
   * - BAD_LEN, BAD_OFFSETS
     - offsets are validated
     - the bag the offsets bound
   * - BAD_TABLE
     - the job's tables and feature map are loaded
     - every bag of the feature
   * - FETCH
     - an error response on an offset, ID or weight beat
     - every bag with a bound, ID or weight in the beat; in a packed job, the
       bag whose decoding reaches a byte of the beat first
   * - BAD_IDS
     - a packed bag's byte length is validated, or its bytes are decoded
     - the bag
   * - RANGE
     - a direct index at or above ``rows`` under the error policy
     - the bag of the ID
   * - ROW_ERR
     - SLVERR or DECERR on any beat of a row read
     - every bag whose request was served by that read
   * - ROW_TIMEOUT
     - a row read outstanding for ``WDOG_CYCLES`` counted cycles
     - every bag whose request was served by that read
   * - ROW_QPARAM
     - a row read of a row-wise table whose beats all returned OKAY, with
       exponent 31 in its scale or bias
     - every bag whose request was served by that read or by a cache hit of
       that row

A contribution whose row read got an error response or expired gets ROW_ERR
or ROW_TIMEOUT alone, and its header is not examined. The INT8 and INT4
formats never examine a header, because their first bytes are elements.

Requests for one row from several bags in flight may be served by one read
(merged) or by several; which is free. A read serves at most ``MAX_FANOUT``
requests, and a request that arrives after the read's first beat was accepted
gets its own read. So with a poisoned row every bag that asked for it gets
ROW_ERR only if every read of the row is poisoned, as with a memory that
always fails on that address. Every good bag is bit-exact whatever the
merging.

Watchdog
~~~~~~~~

Each row read has a coarse age that counts steps of ``ceil(WDOG_CYCLES / 8)``
counted cycles. A cycle is not counted when a row port has ``rvalid`` high
and ``rready`` low and no R handshake takes place on either port, because
the engine itself is then the cause of the delay. A read waiting on one port
while the other port's beats are taken is still timed, so a lost read
expires while the other port streams. A read expires at its ninth step, so between
``WDOG_CYCLES`` and ``9 * ceil(WDOG_CYCLES / 8) + NUM_READS`` counted cycles
after its AR handshake. At
expiry every bag served by the read gets ROW_TIMEOUT as that request's only
outcome, data beats already pooled are discarded with the bag's output, and
the read's ID stays in use until its response has arrived and been drained.

Abort
~~~~~

Writing ``CONTROL.ABORT`` starts an abort one cycle after the write lands:
``STATUS.ABORTING`` is set, no new descriptor, stream read or row read is
requested (256-bit reads already queued inside the engine, at most six, may
still be issued and their data is dropped, and so may up to three row ARs on
each row port: two in its address slice and the second half of a read split
at a 4 KB boundary whose first half has entered the slice), every
outstanding row read is marked stale, and all bags in flight are dropped
without status words. A STATUS read accepted one cycle after the later
handshake of the ``ABORT`` write still returns ``ABORTING`` 0; one accepted
two cycles after returns 1. Reads still waiting in a port's AR queue, or in
the miss tracker's AR register, are withdrawn: no AR leaves the block for
them, so no response can come, and their entries are freed at once. Write
bursts already issued complete. A burst counts as issued once the writer has
committed it to its AW register, so up to two bursts that the AW slice and
the register behind it hold while AWREADY is low may first be offered on AW
after the abort starts, and complete with their data. The engine then waits
for every outstanding transfer on both masters; stale row responses are accepted and
dropped. It then writes a status record with result ABORTED for every job in
flight (in ring order), advances ``CONSUMER`` past them and clears
``STATUS.ABORTING``, and one cycle later clears ``CONTROL.ENABLE`` and sets
``INT_STATUS.ABORT_DONE``. The engine reaches idle within 2,000 cycles of the
last row response or watchdog expiry, provided every master's ports accept
and answer their transfers within that time. Embedding and status words of aborted jobs may be partly
written. An abort written while no job is in flight still completes with
``ABORT_DONE``. An abort while an abort is running is ignored, but an
``ABORT`` write that lands at the edge at which ``STATUS.ABORTING`` falls
starts a new abort. A job whose
record was written before the abort started keeps its record. A stale read
can never deliver data, whatever the number of later aborts.

Ordering and shared resources
-----------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - one row requested by many bags in flight
     - one or more reads; each bag gets the row once per request
   * - the same ID twice in one bag
     - two contributions
   * - results of consecutive jobs
     - each job's writes go to its own addresses; records in ring order
   * - doorbell while busy
     - accepted, more jobs become visible
   * - doorbell during the post-reset sweep
     - accepted; the job starts when the sweep ends
   * - output areas overlapping inputs or each other
     - undefined contents; the engine does not order writes against reads of
       another stream
   * - abort racing a job's completion
     - the job's record is written once, with result ABORTED if the abort
       lands before the B response of the job's last output write, its
       normal result if it lands after the record's AW is offered, and
       either in between. ``CONSUMER`` passes it once
   * - register read and write in one cycle
     - both accepted; the read samples in the cycle the write lands and
       returns the old value
   * - register read accepted in the cycle after the write's AW and W
     - the read samples after the write has landed and returns the new value
       of the written register; ``STATUS.ABORTING`` rises one cycle later
       than an ``ABORT`` write lands (see Abort)
   * - abort and ``ENABLE`` set in one write
     - the abort runs and clears ``ENABLE`` at its end
   * - ARs on both row ports in one cycle
     - both issued; each port issues its own reads in allocation order
   * - R beats on both row ports in one cycle
     - both accepted into their slices; the port arbiter takes them in turn,
       so the order between the ports is free and each port's own order is
       kept
   * - a row port's AR queue full while the next read is for the other port
     - the read waits; issue stays in allocation order

Bounds
------

- Oldest bag: a bag of R-beat rows completes (its last contribution is
  counted) within ``B`` cycles of the last of these events, provided the
  requantizer and the writer take the pool's output: the bag becomes the
  oldest bag whose contributions are not all in, a request of the bag leaves
  the hash unit or joins a read, a beat of a read serving the bag is accepted
  on a row port, or a timeout walk of such a read starts. With
  ``P = 1 + 2 * ROW_PORTS`` waiting beats, ``W = (2 * P + 1) * MAX_FANOUT +
  3``, with the cache ``H = 11 * R + 6``, and ``Q = 10``:

  .. list-table::
     :header-rows: 1

     * - ``CACHE_KB``
       - ``B``
       - At R = 2, one port (two ports)
       - At R = 2, INT4 formats, one port (two ports)
     * - 0
       - ``2 * (W + 16) + 32 + Q``
       - 528 (784)
       - 1,014 (1,526)
     * - 64 or 256
       - ``2 * (W + H + max(W, H) + 16) + 105 + P + Q``
       - 1,114 (1,628)
       - 2,110 (3,136)

  W counts the walker's records that can come first: the job it is on, the
  P beats waiting for it, one timeout walk it may take before each of these
  beats and the three records already past its node read. The waiting beats
  are the one held in the read master's beat register and two in each row
  port's R register slice, whose output register holds the port's beat
  while the arbiter serves the other port. The arbiter alternates, so of the
  other port's beats only the two its slice holds can pass. A bag can become
  the oldest while the last beats of its own read fill the beat register and
  its port's slice, so all of them come before its last record.
  Beats and timeout walks take turns, so a timeout walk can go ahead of each
  waiting beat. H counts the hit beats that can come first: the lookups in
  the cache's input, its two compare stages and its hit queue of 8 (each a
  whole row) and the six beats of its output (two data bank read stages and
  a buffer of four). Older bags still in flight have all their
  contributions, so these beats are the bag's own or those of younger bags.
  Where bags in flight read rows of several lengths, R is the longest. The
  beat arbiter lets neither side pass more than one beat of the other, so
  the later of the two streams waits behind at most ``max(W, H)`` beats of
  the other, and 16 more may sit in the return FIFO. Complete bags ahead of
  the bag retire meanwhile, and their readout takes every other cycle of the
  accumulator port, so every beat is counted twice.

  A beat of an INT4 format takes two pool passes on consecutive cycles, so
  the walker holds it two cycles a node and a hit beat or a beat of the
  return FIFO takes two cycles too. Where a bag in flight reads a table of an
  INT4 format, W, H and the 16 of the return FIFO therefore count twice in B
  (the walker term becomes ``MAX_FANOUT * R * 2`` cycles for a row that
  ``MAX_FANOUT`` bags requested).

  The constant covers the pool's stages (32) and its five dequantization
  stages, each of which can hold a pass for one readout cycle (Q), and,
  with the cache, the cycles in which the cache's input stage holds the
  bag's last lookup: a keep decision at the job's first lookup (70) and the
  tag writes of allocations (P + 3). The keep decision is longest when an early
  compare for the other bank is running as the lookup arrives:

  - 1 cycle in which the lookup cancels the early compare,
  - 1 cycle in which the decision starts from idle,
  - 64 cycles of the walk over the table copies, one table a cycle,
  - 3 cycles in which the last tables' reads and compares drain,
  - 1 cycle of the result, which also invalidates the cache if the job is
    refused.

  The lookup leaves the input in the next cycle. An early compare for the
  lookup's own bank is not cancelled and gives its answer a cycle sooner.

  An allocation writes its tag in the cycle after its victim choice, and the
  input waits for that cycle alone, because a commit only sets a valid bit.
  Requests leave the hash unit in bag order, so while the bag's last lookup
  waits in the input, every request past it belongs to the bag or to an
  older bag, and older bags have all their contributions. Every read whose
  beats fill the cache then serves the bag, and each beat of it accepted on
  a row port restarts the interval. Only first beats accepted by the
  interval's start can allocate within it:

  - 2 in each row port's R register slice, counting one accepted in that
    cycle,
  - 1 in the read master's beat register,
  - 3 in the fill's stages 1 to 3.

- Abort: the engine reaches idle within 2,000 cycles of the last of the last
  row response, the last watchdog expiry and the last 256-bit response, with
  both masters' write and read channels ready. Once ``STATUS.ABORTING`` is
  set at most six 256-bit reads are issued: the two in the read arbiter's AR
  queue, which can be dense or projection weight reads, and the one each of
  the offsets, ID and weight streams and the descriptor loader holds. The
  dense and projection weight streams withdraw their own requests at the
  abort. Each read is at most 32 beats, so the port returns at most 192
  beats for them after their latency.
- Write port: a bag of L rows of R beats reads ``L*R`` row beats, which the
  pool takes in ``L*Rf`` passes, and writes ``2*Rf`` 256-bit beats
  (64*Rf bytes) and 4 bytes of status. Bags of one row (L = 1) cap the row
  port at 50% busy for the INT8 formats. Bags of one INT4 row cap the pool at
  half its passes and the row port at a quarter of its beats.
- Accumulator port: a bag of L rows costs ``L*Rf`` RMW reads, one a pass,
  and Rf readout reads, so the pool takes a pass in at most L/(L+1) of
  cycles. That bounds the row port at L/(L+1) of its beats for the INT8
  formats and at half of that for the INT4 formats.
- Packed jobs: the fetcher hands on the items of a raw job, so the bounds
  above hold for packed jobs unchanged. A bag decided by an event issues its
  items at one a cycle, like a good bag, and its reads are those of its
  range, at most 32 beats each.
- Tile: with ``N = ceil((F+1)/TILE_DIM)``, the Gram matrix of a sample at
  D = 64*R0 elements takes ``N * (N+1) / 2`` block passes of D cycles plus
  about 100 cycles of fill and drain, and a projection of P columns adds
  ``N * ceil(P/TILE_DIM)`` passes of D cycles. The tile holds the
  embeddings of four samples (four feature banks): the sample it computes and
  three more. Retirement is held only while all four banks are full.

Hot-row cache
-------------

With ``CACHE_KB`` of 64 or 256 the engine keeps recently read rows in a 4-way
set-associative cache of ``W = CACHE_KB * 1024 / (4 * 64)`` beats per way.
Every row read of a table with a nonzero mask is looked up first. A hit
returns the row from the cache, and a miss reads memory as without the cache.
With ``CACHE_KB`` = 0 there is no cache.

- Lines are one row long. The job's line length L is the largest R among its
  valid tables with a nonzero mask. A way then holds ``floor(W / L)`` sets,
  and the set of a row is given by the section Cache set hash.
- A table's rows are looked up and allocated only in the ways its mask names.
  A mask of 0 means no lookup and no allocation.
- A hit returns exactly the row's bytes, so outputs are the same with the
  cache on or off, for any mask.
- A row that missed is allocated when the first beat of its read returns OKAY,
  in a way of its mask that holds no line with a hit waiting for its data and
  is not being filled. An invalid way is taken first. When no way qualifies
  the row is not cached. The line becomes valid only when every beat
  of the read has returned OKAY. A read that ends with an error beat, a
  watchdog expiry or an abort leaves the chosen way invalid.
- A row is held by one way at most. A read of a row that is valid or being
  filled in its set when the read's first beat returns allocates nothing, as
  when the row missed again after its first read stopped taking requests.
- A read is also left uncached when the line of the previous read with the
  same ARID has not yet become valid at the read's first beat.

Keep cache
~~~~~~~~~~

The cache holds rows of one table set, the resident set. It is made of the
valid tables with a nonzero mask of the job at whose first lookup the cache
was last invalidated. At a job's first lookup the cache is kept when all of
these hold:

- The job's ``control`` bit 3 (keep cache) is set.
- Every valid table of the job with a nonzero mask has the same ``base``,
  ``rows``, R, ``hashed``, ``seed``, ``mask`` and ``place`` as the table of
  the same number in the resident set, and that table is in the resident
  set.
- When any of those tables has ``place`` 1 or 2, the job's ``row1_offset``
  equals that of the job that made the resident set.
- The job's L equals that of the resident set.

An invalid table takes no part in the comparison, whatever its mask. Its bags
are BAD_TABLE and never looked up, it does not count towards L, and it never
enters the resident set. A job that asks to keep the cache and differs from
the resident set only in an invalid table keeps it, and a later job in which
that table is valid with a nonzero mask is refused.

Otherwise the whole cache is invalidated at that lookup and the job becomes
the resident set. After reset and after an abort the resident set is empty,
so the next job with a lookup always starts from an empty cache. A job
without lookups leaves the cache and the resident set unchanged. An
invalidation takes effect at once. It does not wait for fills of the older
contents, which are abandoned.

The host must not change the rows of a table in the resident set while a
later job asks to keep the cache, because the engine cannot see such a write.

Counters
~~~~~~~~

``CNT_CACHE_HIT`` counts a hit when its last beat is handed to the pool, and
``CNT_CACHE_MISS`` a miss when the miss tracker takes it. A lookup dropped by
an abort is not counted, so their sum is the number of lookups delivered, and
without an abort the number of row reads of tables with a nonzero mask.
``CNT_CACHE_FILL`` counts lines made valid, ``CNT_CACHE_EVICT`` victims that
held a valid line, and ``CNT_CACHE_FLUSH`` every invalidation at a first
lookup (the first job after reset included) and every abort.

Interaction and projection
--------------------------

A job with ``control`` bit 0 set is an interaction job. Its bags are pooled
and written as in any other job, and for every sample s the engine also forms
the INT8 matrix X of F + 1 rows and D = 64*R0 columns, where R0 is the largest
Rf of the job's features:

- row 0 is the sample's dense vector, 64*R0 bytes at ``dense_addr + s*64*R0``;
- row f + 1 is the embedding of feature f exactly as it is written to the
  embedding output, zero padded to D bytes when Rf < R0. A bag with a cause
  enters as its zero embedding.

From X the engine computes the Gram matrix G = X X^T and, with ``control``
bit 1, the projection X W. W is a D x P INT8 matrix stored row-major, row k at
``proj_addr + k*P``. Every value is an exact INT32 sum; no legal input can
overflow it.

Descriptor rules
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - When
     - Rule
   * - bit 1 set
     - bit 0 set
   * - bit 0 set
     - F + 1 <= 32, ``dense_addr`` 64-byte aligned, ``inter_addr`` 32-byte
       aligned, ``inter_shift`` from 0 to 31
   * - bit 1 set
     - P from 1 to 256, ``proj_addr`` 64-byte aligned, 64*R0*P <= 65,536

A job that breaks one of these rules is a bad descriptor. The last rule
depends on the feature map and is checked with the feature map's rules, so an
error response on the feature map wins over it.

Output
~~~~~~

Sample s of the job is written at ``inter_addr + s*Si`` in 32-byte beats with
full byte strobes. With E the size of a triangle value (4 bytes with
``control`` bit 2, INT32 output, and 1 byte otherwise, INT8 output):

.. list-table::
   :header-rows: 1

   * - Bytes
     - Content
   * - 0 to 31
     - interaction status word (u32 at byte 0), bytes 4 to 31 zero
   * - 32 to 32 + Tb - 1
     - T triangle values in row-major order over (i, j) with i > j, or
       i >= j with ``control`` bit 4 (Gram diagonal), each E bytes
       little-endian, then zeros up to Tb
   * - 32 + Tb to Si - 1
     - with ``control`` bit 1 only: (F+1)*P INT32 projection values in
       row-major order over (i, p), then zeros up to Pb

where T = (F+1)F/2, or (F+1)(F+2)/2 with the diagonal,
Tb = 32*ceil(T*E/32), Pb = 32*ceil((F+1)*P*4/32) with a projection and 0
without, and Si = 32 + Tb + Pb.

With INT8 output each Gram value is requantized by the rules of the section
Requantization, with Meff = ``inter_mult`` and the shift ``inter_shift``.
The projection is always INT32.

.. list-table:: Interaction status word
   :header-rows: 1

   * - Bits
     - Name
     - Meaning
   * - 3:0
     - reserved
     - zero
   * - 4
     - FETCH
     - error response on a beat of the sample's dense vector; the sample's
       triangle and projection are zero
   * - 7:5
     - reserved
     - zero
   * - 8
     - PROJ_ERR
     - error response on a projection weight read of the job; the sample's
       projection is zero
   * - 15:9
     - reserved
     - zero
   * - 31:16
     - ``sat``
     - INT8 triangle values whose value before clamping lay outside -128 to
       127 (0 with INT32 output)

Errors
~~~~~~

- An error response on the dense vector of a sample affects that sample only.
- An error response on any projection weight read of a job zeroes every
  projection of the job, sets PROJ_ERR in every sample's status word and sets
  PROJ_ERR (bit 8 of ``result``) in the job's status record.
- Neither changes the job's result code. An error response on an interaction
  output write gives WRITE_ERR, as for the other writes of the job.

Weights and ordering
~~~~~~~~~~~~~~~~~~~~

The weights of a projection job are read into the tile's 64 KB weight
scratchpad only after the tile has finished the previous projection job's
last projection, and the job's first projection waits until its weights are
loaded, so a job is never projected with another job's weights. Dense vectors
are read sample by sample ahead of the bags that need them, at most four
samples ahead of the tile. The dense vector of sample s is read only after the tile has
taken every embedding of sample s-3. A job's status record is written only after every
interaction write of the job has its B response.

Performance targets
-------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Workload
   * - at least 88% of row read-data beats busy
     - uniform random IDs over 1M rows per table, 128-byte rows, cache off,
       memory latency 192 +/- 64 cycles (uniform), 26 tables (one feature per
       table), every bag of pooling factor 20, and separately every bag of
       pooling factor 32, jobs of 8 samples (208 bags) run back to back, five
       jobs, measured over jobs 2 to 5
   * - at least 80%
     - the same at 480 +/- 64 cycles
   * - the same two targets
     - the same workloads with tables of the INT8 row-wise format
   * - at least 88% of cycles in which the pool takes a pass
     - the same workload at 192 +/- 64 cycles with 64-byte rows of the INT4
       row-wise format (R = 1, Rf = 2)
   * - at least 80% of cycles in which the pool takes a pass
     - the same at 480 +/- 64 cycles
   * - the same two targets
     - the bandwidth workloads above with packed IDs (``packed_ids``)
   * - within one percentage point of the same job with raw IDs
     - 64-byte rows, latency 192 +/- 64 cycles, packed jobs whose IDs are all
       coded in 3-byte varints, and separately in 10-byte varints
   * - interaction tile stalls the embedding path in under 2% of cycles
     - 26 tables, pooling 20 and 32, Zipf (alpha 1.05) rows over 1M rows,
       Gram matrix alone and with a projection of P = 16
   * - every good bag bit-exact, every bad bag flagged with the right cause,
       abort to idle within 2,000 cycles
     - 1% malformed bags and 1% of row reads with an error response
   * - at least 88% of cycles with row read-data beats, counting both ports
       together
     - the bandwidth workload above at 192 +/- 64 cycles with every table
       striped (``place`` 2), each port's memory giving at most one R beat
       every two cycles
   * - at least 80%
     - the same at 480 +/- 64 cycles
   * - the first two targets
     - the bandwidth workloads with every table striped, and with every
       table on port 1, with no cap on either port
   * - every good bag bit-exact, every bad bag flagged with the right cause,
       abort to idle within 2,000 cycles
     - the error workload with striped, port-0 and port-1 tables and 1% of
       row reads on each port with an error response

"Busy" is the fraction of cycles with ``rvalid`` and ``rready`` both high on
the row port, or the number of such cycles of both ports together divided by
the cycles when two ports carry the workload, over the window from the first row AR of the second job to the
last row beat of the last job. Latency is from the AR handshake to the first
R beat offered. A beat of an INT4 format takes two pool passes, so its target
is set on the pool, which takes a pass when it adds a beat of an INT8 format,
or one half of a beat of an INT4 format, into an accumulator word. The pool's
figure is taken over the same window.
