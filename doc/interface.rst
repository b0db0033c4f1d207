Cenote-NPU interface specification
==================================

This document specifies what software and the SoC see of one Cenote-NPU
instance: its ports, registers, ring entries, layer descriptors, the
arithmetic of every stage, tensor layouts, faults and ordering. A layer
described here gives the same result in DRAM on every conforming
implementation, so the reference model and the tests are written from this
document alone. Where two requests can meet on one address or resource, the
outcome is stated, or the order is stated to be free.

Ports
-----

There is one clock and one synchronous active-low reset. Every signal is
sampled on the rising edge of ``clk``.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - protocol
   * - ``clk``
     - in
     - 1
     - core clock, 480 MHz target
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low. Also ARESETn of both AXI links and the
       reset of the semaphore link
   * - ``instance_id``
     - in
     - 2
     - strap, stable from reset onwards
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - slave
     - 12-bit address, 32-bit data
     - AXI4-Lite. ``awaddr``, ``awvalid``, ``awready``, ``wdata``,
       ``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``, ``bready``,
       ``araddr``, ``arvalid``, ``arready``, ``rdata``, ``rresp``,
       ``rvalid``, ``rready``. No ``prot`` signals
   * - ``m_axi_*``
     - master
     - 40-bit address, 256-bit data, 6-bit ID
     - AXI4. AR: ``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``,
       ``arvalid``, ``arready``. R: ``rid``, ``rdata``, ``rresp``,
       ``rlast``, ``rvalid``, ``rready``. AW: ``awid``, ``awaddr``,
       ``awlen``, ``awsize``, ``awburst``, ``awvalid``, ``awready``. W:
       ``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``. B: ``bid``,
       ``bresp``, ``bvalid``, ``bready``
   * - ``irq``
     - out
     - 1
     - level, high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero
   * - ``sem_tx_valid``, ``sem_tx_ready``, ``sem_tx_dest``, ``sem_tx_index``
     - out, in, out, out
     - 1, 1, 2, 4
     - valid/ready. One increment of semaphore ``index`` of instance ``dest``
   * - ``sem_rx_valid``, ``sem_rx_ready``, ``sem_rx_src``, ``sem_rx_index``
     - in, out, in, in
     - 1, 1, 2, 4
     - valid/ready. One increment of local semaphore ``index``, sent by
       instance ``src``

AXI4 master rules
~~~~~~~~~~~~~~~~~

* Every burst is INCR (``arburst`` = ``awburst`` = 1) with 32-byte beats
  (``arsize`` = ``awsize`` = 5), at most 8 beats, starting on a 32-byte
  boundary and never crossing a 4 KiB boundary.
* ARID 0 to 61 carry tile loads, ARID 62 and 63 carry ring-entry and
  descriptor fetches. At most 64 reads are outstanding. Read data of
  different IDs may return in any order and interleaved. Beats of one ID
  return in order.
* Every write uses AWID 0. At most 64 write bursts await their B response.
  ``wstrb`` marks the bytes written; bytes outside a tensor are never
  written. AW may lead or follow its W beats.
* ``rresp`` or ``bresp`` of SLVERR (2) or DECERR (3) is an error, handled as
  described under Faults. EXOKAY is never requested.
* Every channel accepts back-pressure at any time. A valid signal, once
  raised, stays high with stable payload until its handshake.

Reset
-----

``rst_n`` low for at least one cycle resets the instance. From the first
rising edge of ``clk`` at which ``rst_n`` is low until it is released:

* ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready`` and
  ``sem_rx_ready`` are low;
* ``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``,
  ``s_axil_bvalid``, ``s_axil_rvalid``, ``sem_tx_valid`` and ``irq`` are
  low; ``m_axi_rready`` and ``m_axi_bready`` may take any value.

Because ``rst_n`` is also ARESETn of both AXI links and the reset of the
semaphore link, the SoC resets the far end of every link in the same
cycles. A transaction outstanding when reset is asserted is abandoned by
both ends, and no response to it arrives afterwards.

Reset clears all control state, every register to its reset value below,
all rings to IDLE with head and tail 0, and every semaphore to 0. The global
buffer contents are not preserved. After reset the global buffer runs an
ECC initialization sweep of 2,048 cycles that writes zero with valid check
bits to every row; ``STATUS.GLB_READY`` rises when it ends.

Registers are accessible from the first cycle after ``rst_n`` is released.
A doorbell written during the sweep is recorded, and the ring is served
once ``STATUS.GLB_READY`` is set and ``CTRL.ENABLE`` is 1.

A clean stop before a reset is: set ``CTRL.HALT``, wait for
``STATUS.IDLE``, then assert ``rst_n``. With HALT set, the command processor
finishes the entry in progress, starts no new entry and then reports IDLE.

Registers
---------

All registers are 32 bits at 4-byte aligned offsets. Reserved bits read 0
and ignore writes. A read of a WO register returns 0 with OKAY. A read or
write of an offset not listed returns SLVERR (reads return 0) and has no
effect. ``wstrb`` must be ``4'b1111``; other strobes write the bytes they
select. A read and a write accepted in the same cycle are handled write
first. When hardware sets a W1C bit in the cycle software clears it, the bit
stays set.

Shadowed registers (TILE_LIMIT, WATCHDOG) are written to a shadow copy. The
shadow becomes the active copy when the next layer's compute configuration
commits, so a layer always runs under one setting. Both copies can be read.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x434E5055
     - ASCII "CNPU"
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - [31:16] major, [15:0] minor
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] ENABLE, rings are served. While it is 0, as with HALT, the entry
       in progress finishes, no entry starts and no layer gives way. [1]
       HALT, start no new entry
   * - 0x00C
     - STATUS
     - RO
     - 0x1
     - [0] IDLE: no entry in progress, no read or write outstanding on any
       port. [1] GLB_READY: initialization sweep finished. [2] HALTED: HALT
       and IDLE
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - [3:0] RING_DONE per ring, an entry with its interrupt flag completed.
       [7:4] RING_FAULT per ring. [8] TILE_OVERRUN. [9] ECC_UNCORRECTABLE.
       [10] SEM_FAULT. [11] SCRUB_ERROR, the scrub found an uncorrectable row
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS
   * - 0x018
     - INSTANCE
     - RO
     - strap
     - [1:0] ``instance_id``
   * - 0x020
     - TILE_LIMIT
     - RW, shadow
     - 0
     - cycles; a compute tile longer than this raises TILE_OVERRUN. 0
       disables the check
   * - 0x024
     - TILE_LIMIT_ACTIVE
     - RO
     - 0
     - active copy
   * - 0x028
     - WATCHDOG
     - RW, shadow
     - 0x00010000
     - cycles without progress after which a tile faults. 0 disables
   * - 0x02C
     - WATCHDOG_ACTIVE
     - RO
     - 0x00010000
     - active copy
   * - 0x040
     - FAULT_INFO
     - RO, write clears
     - 0
     - [7:0] fault code, [9:8] ring, [31] VALID. A write of any value
       clears VALID. A new fault overwrites the record
   * - 0x044
     - FAULT_DESC_LO
     - RO
     - 0
     - descriptor or entry address [31:0]
   * - 0x048
     - FAULT_DESC_HI
     - RO
     - 0
     - [7:0] address [39:32]
   * - 0x04C
     - FAULT_ADDR_LO
     - RO
     - 0
     - failing DRAM address [31:0] (AXI faults), global row of the
       failing GLB row (ECC fault of a store), else 0
   * - 0x050
     - FAULT_ADDR_HI
     - RO
     - 0
     - [7:0] address [39:32]
   * - 0x060
     - ECC_CORRECTED
     - RO
     - 0
     - count of reads with at least one corrected lane, saturating
   * - 0x064
     - ECC_UNCORRECTABLE
     - RO
     - 0
     - count of uncorrectable reads, saturating
   * - 0x068
     - ECC_LAST_ROW
     - RO
     - 0
     - [14:0] global row of the last uncorrectable read
   * - 0x080
     - CYCLE_LO
     - RO
     - 0
     - cycle counter [31:0]. A read also copies [63:32] to the snapshot
   * - 0x084
     - CYCLE_HI
     - RO
     - 0
     - snapshot of [63:32] taken by the last CYCLE_LO read
   * - 0x088
     - LAYERS_DONE
     - RO
     - 0
     - layers completed without fault
   * - 0x08C
     - TILES_DONE
     - RO
     - 0
     - compute tiles ended
   * - 0x090
     - TILE_OVERRUNS
     - RO
     - 0
     - compute tiles longer than TILE_LIMIT_ACTIVE
   * - 0x094
     - BUSY_CYCLES
     - RO
     - 0
     - cycles in which any compute tile ran
   * - 0x0A0
     - ECC_INJECT_CTRL
     - RW
     - 0
     - [0] ARM, cleared by hardware when the injection fires. [1] DOUBLE,
       also flip BIT_B. [3:2] LANE. [13:8] BIT_A. [21:16] BIT_B. Bit
       numbers 0 to 31 are data bits, 32 to 38 check bits, 39 to 63 flip
       nothing
   * - 0x0A4
     - ECC_INJECT_ROW
     - RW
     - 0
     - [14:0] global row of the injection
   * - 0x0B0
     - SCRUB_CTRL
     - RW
     - 0
     - [0] ENABLE
   * - 0x0B4
     - SCRUB_INTERVAL
     - RW
     - 0x100
     - [23:0] cycles from the start of one row visit to the start of the
       next. Values below 16 act as 16
   * - 0x0B8
     - SCRUB_STATUS
     - RO
     - 0
     - [10:0] ROW, the row index of the visit in progress or the next one.
       [16] ACTIVE, ENABLE and GLB_READY are set. [17] VISIT, a row visit is
       in progress
   * - 0x0BC
     - SCRUB_PASSES
     - RO
     - 0
     - completed passes over all rows, wrapping
   * - 0x0C0
     - SCRUB_CORRECTED
     - RO
     - 0
     - rows written back with a correction, saturating
   * - 0x0C4
     - SCRUB_UNCORRECTABLE
     - RO
     - 0
     - rows found uncorrectable, saturating
   * - 0x0C8
     - SCRUB_LAST_ROW
     - RO
     - 0
     - [14:0] global row of the last uncorrectable row found by the scrub
   * - 0x0D0
     - PERF_CLEAR
     - WO
     - 0
     - writing 1 to bit [0] clears every performance counter and snapshot
   * - 0x300 + 8 i
     - PERF_LO
     - RO
     - 0
     - performance counter i [31:0]. A read also copies [63:32] to the
       snapshot of counter i
   * - 0x304 + 8 i
     - PERF_HI
     - RO
     - 0
     - snapshot of [63:32] of counter i taken by its last PERF_LO read
   * - 0x100 + 0x20 r
     - RING_BASE_LO
     - RW
     - 0
     - ring r base [31:5], bits [4:0] read 0
   * - 0x104 + 0x20 r
     - RING_BASE_HI
     - RW
     - 0
     - [7:0] base [39:32]
   * - 0x108 + 0x20 r
     - RING_SIZE
     - RW
     - 0
     - [3:0] log2 of the entry count, 0 to 12. Values above 12 read as 12
   * - 0x10C + 0x20 r
     - RING_HEAD
     - RW
     - 0
     - [11:0] index of the next entry software will write. A write is the
       doorbell. The index is taken modulo the ring size
   * - 0x110 + 0x20 r
     - RING_TAIL
     - RO
     - 0
     - [11:0] index of the next entry hardware will execute
   * - 0x114 + 0x20 r
     - RING_STATE
     - RO, W
     - 0
     - [2:0] state: 0 IDLE, 1 RUNNING, 2 WAITING, 3 PREEMPTED, 4 FAULTED,
       5 YIELDING. Writing 1 to bit [31] clears FAULTED to IDLE
   * - 0x118 + 0x20 r
     - RING_SAVE_LO
     - RW
     - 0
     - context save area [31:5]
   * - 0x11C + 0x20 r
     - RING_SAVE_HI
     - RW
     - 0
     - [7:0] save area [39:32]
   * - 0x180 to 0x1BC
     - CTX_*
     - RO
     - 0
     - context record of each ring, four words per ring (Preemption)
   * - 0x200 + 4 i
     - SEM_COUNT
     - RO
     - 0
     - semaphore i: [7:0] count, [8] FAULTED (an increment overflowed)
   * - 0x240
     - SEM_SIGNAL
     - WO
     - 0
     - [1:0] destination instance, [7:4] semaphore index. Sends one
       increment on the semaphore port, or, when the destination is this
       instance, increments the local semaphore without using the port
   * - 0x244
     - SEM_CLEAR
     - WO
     - 0
     - [15:0] mask; each set bit clears that semaphore's count and FAULTED

Software writes RING_BASE, RING_SIZE and RING_SAVE only while the ring is
IDLE and empty (head equal to tail). Other writes to them take effect at an
unspecified entry boundary.

The register header ``sw/include/cn_regs.h`` gives these offsets and fields
as C macros.

Performance counters
~~~~~~~~~~~~~~~~~~~~

The performance counters are 64 bits wide, count from reset and wrap.
Software reads a counter by reading PERF_LO and then PERF_HI of the same
index. Each counter has its own snapshot, so reads of other counters in
between do not disturb it. Events reach the counters through a register
pipeline. A PERF_LO read includes every event at least two cycles before the
cycle in which its address is accepted. Events in that cycle and the one
before it can be missing from the value read. A PERF_CLEAR write sets every
counter and snapshot to 0. Events in the three cycles before the write can
be lost, so software clears the counters while the instance is idle.
Counters that add several events in one cycle add them all. Offsets from
0x3C0 to 0x3FF are not mapped.

.. list-table::
   :header-rows: 1

   * - i
     - offset
     - name
     - one event is
   * - 0
     - 0x300
     - PERF_CYCLES
     - a cycle
   * - 1 + n
     - 0x308 + 8 n
     - PERF_BUSY(n)
     - a cycle in which a compute tile runs in node n (n = 0 to 7), from
       the cycle after the tile start to the cycle in which the node ends
       the tile
   * - 9
     - 0x348
     - PERF_MAC_ACTIVE
     - a sequencer step of one cluster. It equals the number of sequencer
       steps of all clusters, so a layer adds, for every compute tile and
       every node of its mask, the product of the six level counts
   * - 10
     - 0x350
     - PERF_STALL_INPUT
     - a cycle of one cluster in which a step is pending and an enabled PE
       does not hold the iact or weight entry it needs
   * - 11
     - 0x358
     - PERF_STALL_DRAIN
     - a cycle of one cluster in which a step has its operands but waits
       for drain space or for a psum entry still written by an older step
   * - 12
     - 0x360
     - PERF_STALL_LOAD
     - a cycle of a running layer in which no compute tile runs, the next
       one has not started and it waits for its load (prologue included)
       but not for a store
   * - 13
     - 0x368
     - PERF_STALL_STORE
     - a cycle of a running layer in which no compute tile runs and the
       next one waits for a store to read its GLB rows (Tile loop)
   * - 14
     - 0x370
     - PERF_READ_BYTES
     - 32 bytes for every R beat accepted on the AXI4 master, fetches of
       ring entries and descriptors included
   * - 15
     - 0x378
     - PERF_WRITE_BYTES
     - 32 bytes for every W beat accepted on the AXI4 master
   * - 16
     - 0x380
     - PERF_READS_MAX
     - not an event count. The highest number of read bursts outstanding
       at once since the last clear, a burst being outstanding from the
       cycle after its AR handshake to the handshake of its last R beat
   * - 17
     - 0x388
     - PERF_LAYERS
     - a LAYER entry completed without fault (same event as LAYERS_DONE)
   * - 18
     - 0x390
     - PERF_TILES
     - a compute tile ended (same event as TILES_DONE)
   * - 19
     - 0x398
     - PERF_PREEMPTIONS
     - a ring entering the PREEMPTED state
   * - 20
     - 0x3A0
     - PERF_PREEMPT_MAX
     - not an event count. The longest preemption latency since the last
       clear, in cycles from the first cycle in which a ring of higher
       priority than a RUNNING ring has work to the cycle in which that
       ring reads PREEMPTED, the YIELDING cycles included
   * - 21
     - 0x3A8
     - PERF_ECC_CORRECTED
     - a read with at least one corrected lane (same event as
       ECC_CORRECTED, without saturation)
   * - 22
     - 0x3B0
     - PERF_ECC_UNCORRECTABLE
     - an uncorrectable read (same event as ECC_UNCORRECTABLE)
   * - 23
     - 0x3B8
     - PERF_FIRST_WRITE_MAX
     - not an event count. The longest time since the last clear, in
       cycles, from the first cycle in which a ring of higher priority than
       a RUNNING ring has work to the first GLB write of the next layer of a
       higher ring (a DMA row write of its loads or restore, or its first
       compute tile start, whichever comes first)

A cluster counts in at most one of PERF_MAC_ACTIVE, PERF_STALL_INPUT and
PERF_STALL_DRAIN in a cycle, and only in a cycle that PERF_BUSY of its node
counts, so their sum never exceeds the sum of the eight PERF_BUSY counters.
PERF_STALL_LOAD and PERF_STALL_STORE never count in the same cycle.
PERF_PREEMPTIONS and PERF_PREEMPT_MAX are taken from the ring states and
the ring registers, so they count every preemption the command processor
makes. PERF_FIRST_WRITE_MAX starts at the same cycle as PERF_PREEMPT_MAX.
A measurement is dropped when the lower ring runs again before a layer of a
higher ring has committed, as when the higher ring held only SIGNAL, WAIT
or FENCE entries. A ring counts as having work here when its HEAD differs from its
TAIL and it is neither WAITING nor FAULTED.

Rings and entries
-----------------

Each of the four rings is an array of 2^SIZE entries of 32 bytes at its
base address in DRAM. Ring 0 has the highest priority. The ring has work
when HEAD differs from TAIL. Software writes entries at HEAD, then writes
the new HEAD. At most 2^SIZE - 1 entries are pending.

When no entry is in progress, the command processor picks the
lowest-numbered ring that has work and is not FAULTED, provided
``CTRL.ENABLE`` is 1, ``CTRL.HALT`` is 0 and ``STATUS.GLB_READY`` is 1. It
reads the entry at TAIL with one 32-byte read (ARID 62 or 63) and executes
it. The priority choice is made again at every entry boundary, and a
running layer can give way at a tile boundary (Preemption below). When an
entry completes, TAIL advances by one modulo the ring size, and the ring
returns to IDLE if it has no more work. A PREEMPTED ring has work, because
the preempted LAYER entry is still at TAIL. A WAITING ring has none until
its semaphore condition holds.

A ring reads RUNNING from the cycle its entry starts to execute. An entry
that is only fetched ahead, and may still be dropped for a higher ring,
leaves RING_STATE as it was. A ring whose layer gave way reads YIELDING
until the writes of that layer have their B responses (Preemption).

Entry format (little-endian 32-bit words):

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [3:0]
     - type: 0 NOP, 1 LAYER, 2 SIGNAL, 3 WAIT, 4 FENCE
   * - 0
     - [8]
     - IRQ: set RING_DONE of this ring when the entry completes
   * - 1
     - [31:0]
     - LAYER: descriptor address [31:0], 512-byte aligned
   * - 2
     - [7:0]
     - LAYER: descriptor address [39:32]
   * - 3
     - [1:0], [7:4], [15:8]
     - SIGNAL: destination instance, semaphore index. WAIT: semaphore index
       in [7:4], count in [15:8]
   * - 4 to 7
     -
     - reserved, zero

A NOP completes at once. A LAYER entry fetches its 512-byte descriptor with
two 256-byte reads, checks and executes it (next sections) and completes
when every output write of the layer has its B response. Any type value
other than 0 to 4 faults its ring with DESC_INVALID.

A SIGNAL entry sends one increment to semaphore ``index`` of instance
``dest`` once every earlier write of its ring has its B response. When
``dest`` equals ``instance_id`` the local semaphore is incremented without
using the port, as a SEM_SIGNAL write does. Otherwise the increment is
placed in the transmit register of ``sem_tx`` and the entry completes; while
that register still holds an earlier increment, the entry waits. A
SEM_SIGNAL write to another instance waits, without its B response, while
the transmit register holds an increment. SIGNAL entries and SEM_SIGNAL
writes share the port, a SEM_SIGNAL write taking the register first when
both arrive together.

A WAIT entry completes when local semaphore ``index`` holds at least
``count``, and ``count`` is subtracted in the same cycle. A WAIT with a
count of 0 completes at once. A WAIT on a semaphore whose FAULTED bit is set
faults its ring with SEMAPHORE (code 9), whatever the count, and the fault
record gives the entry address. A WAIT that cannot complete blocks its ring:

* RING_STATE shows WAITING (2) and TAIL stays on the WAIT entry;
* the ring does not count as having work, so it is never picked and never
  preempts another ring, and lower rings run meanwhile;
* the entry is read again from DRAM when the count reaches ``count`` or the
  semaphore becomes FAULTED, and then completes or faults as above. Another
  WAIT may take the count first, in which case the ring blocks again. A
  WAIT entry may therefore be read more than once;
* a WAITING ring is not an entry in progress, so ``STATUS.IDLE`` can be set
  while it waits.

A FENCE entry completes when every earlier write of its own ring has its B
response. It orders nothing across rings and never waits for the writes of
another ring, such as the psum save of a ring it preempted. Rings are
ordered with each other only through semaphores.

The writes of a ring are its layers' output stores and the psum saves of
its preempted contexts. The command processor counts the store and save
jobs of each ring whose B responses are outstanding, and a SIGNAL or FENCE
looks only at the count of its own ring. A SIGNAL or FENCE of ring 0 that
follows a preemption of ring 3 therefore completes while ring 3's stores
and save are still being written.

A LAYER entry completes only after every one of its writes has its B
response, so in practice a SIGNAL or FENCE finds its ring's writes already
acknowledged and completes in a few cycles. RING_DONE is set when a SIGNAL,
WAIT or FENCE with the IRQ flag completes, and never when it faults.

Layer descriptor
----------------

A descriptor is 128 little-endian 32-bit words. Word w is at byte offset 4w.
Signed fields are two's complement. Reserved bits should be written as zero;
they are not checked and have no effect. A LAYER entry whose descriptor
address is not 512-byte aligned fails with DESC_INVALID.

Header
~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [7:0]
     - format version, 1
   * - 0
     - [10:8]
     - pooling channel groups minus one (Post-processor)
   * - 0
     - [11]
     - pooling pixel pitch: 0 one unit per group, 1 two units per group
   * - 0
     - [13:12], [15:14]
     - pooled rows left out at the first row tile and added at the last,
       0 to 3, with pooling across row tiles
   * - 0
     - [31:16]
     - PE enable mask, bit p enables PE p of every cluster
   * - 1
     - [1:0]
     - MAC mode: 0 INT8, 1 INT4 weights, 2 FP8 E4M3, 3 FP8 E5M2. The
       output format follows the mode (MAC arithmetic)
   * - 1
     - [2]
     - lane mode: 0 broadcast, 1 elementwise
   * - 1
     - [3]
     - pooling enable
   * - 1
     - [4], [5], [7]
     - pooling kind (0 max, 1 average), window (0 2 x 2, 1 3 x 3), average
       counts padded elements
   * - 1
     - [26], [6]
     - pooling stride minus one, 0 to 2 (bit 26 the high bit)
   * - 1
     - [15:8]
     - node mask, bit n enables node n
   * - 1
     - [19:16]
     - tile reduction mask, bit l marks tile level l as a reduction
   * - 1
     - [22:20]
     - reduction group size, log2, 0 to 4
   * - 1
     - [23]
     - pooling across row tiles (Post-processor)
   * - 1
     - [25:24]
     - final destination of drained psums: 0 PPU, 2 GLB psum region
   * - 1
     - [27]
     - add the GLB psum region in every tile's drain
   * - 1
     - [29:28], [31:30]
     - pooling top pad (the row origin across row tiles) and left pad, 0
       to 2
   * - 2
     - [31:0]
     - tile counts minus one, level l in bits [8l+7:8l]. Level 0 is the
       innermost
   * - 3 to 7
     - [31:0]
     - routing tables for planes weight 0, weight 1, iact 0, iact 1, psum.
       Bits [4d+3:4d] describe destination node d: [3] valid, [2:0] source
       node

Load and store streams
~~~~~~~~~~~~~~~~~~~~~~

Words 8, 24 and 40 start the three load streams (weights, input
activations, PPU parameters), and word 56 starts the store stream. Each
stream is 16 words:

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [0], [1], [2], [3]
     - enable, static, streaming, slice
   * - 0
     - [6:4], [7]
     - store: short count2 (0 for none), short tile on level 3 (else 2)
   * - 0
     - [7:4]
     - load: element pad bytes P, below E
   * - 0
     - [15:8]
     - pad value, or the index of the short tile in a store
   * - 0
     - [31:16]
     - element bytes E, 1 or more
   * - 1
     - [31:0]
     - DRAM base [31:0]
   * - 2
     - [7:0]
     - DRAM base [39:32]
   * - 2
     - [22:8]
     - GLB base row, global (node, bank, row)
   * - 2
     - [31:24]
     - coordinate 2 step of level 3 (signed)
   * - 3
     - [15:0], [31:16]
     - count1, count2 (1 or more)
   * - 4
     - [15:0], [31:16]
     - count3 (1 or more), GLB row stride 2 (signed)
   * - 5
     - [15:0]
     - GLB row stride 3 (signed)
   * - 5
     - [31:16]
     - DRAM tile stride of level 3 in 256-byte units (signed)
   * - 6, 7, 8
     - [31:0]
     - DRAM byte strides 1, 2, 3 (signed)
   * - 9
     - [15:0], [31:16]
     - origin1 (signed), extent1
   * - 10
     - [15:0], [31:16]
     - origin2 (signed), extent2
   * - 11
     - [8l+7:8l]
     - coordinate 1 step of tile level l (signed)
   * - 12
     - [8l+7:8l]
     - coordinate 2 step of tile level l (signed)
   * - 13, 14, 15
     - [31:0]
     - DRAM byte tile strides of levels 0, 1, 2 (signed)

A load of a stream for tile indices (t0, t1, t2, t3) and half h walks:

.. code-block:: text

   for i3 in 0 .. count3-1:
     for i2 in 0 .. count2-1:                       # one run
       row = glb_base + i2*gstride2 + i3*gstride3   # 15-bit wrap
       if streaming and h == 1: row ^= 1 << 11      # other bank, same node
       for i1 in 0 .. count1-1:                     # one element of E bytes
         c1 = origin1 + i1 + sum(t[l]*coord1[l])
         c2 = origin2 + i2 + i3*coord2_step3 + sum(t[l]*coord2[l])
         pad = (extent1 != 0 and not 0 <= c1 < extent1) or
               (extent2 != 0 and not 0 <= c2 < extent2)
         a = dram_base + i1*stride1 + i2*stride2 + i3*stride3
             + sum(t[l]*tile_stride[l])
         element = E bytes of pad value if pad else
                   DRAM[a .. a+E-P-1], then P bytes of pad value
       run = the count1 elements in order, count1*E bytes
       GLB bytes from byte 0 of row onwards = run, then pad value up to the
       end of its last row; row + k is the row after row + k - 1 (15-bit)

When level 3 walks the nodes of a row split, each node loading its own band
of input rows, the coordinate 2 step of level 3 is the number of input rows
between two bands. Every band then meets the top and bottom padding at its
own rows.

A load stream with slice = 1 walks level 3 innermost and starts every
element on a row of its own:

.. code-block:: text

   for i2 in 0 .. count2-1:
     for i1 in 0 .. count1-1:
       for i3 in 0 .. count3-1:                     # one element, one run
         row = glb_base + i2*gstride2 + i3*gstride3 + i1*ceil(E/16)
         element (i1, i2, i3) as above, the same pad rule and address a
         GLB bytes from byte 0 of row = element, then pad value up to the
         end of its last row

The row wraps and changes bank for half 1 as above. The coordinate 2 step of
level 3 is not used with slice = 1, where c2 is ``origin2 + i2 +
sum(t[l]*coord2[l])``. When E is a multiple of 16 the GLB receives the same
rows as with slice = 0, and only the order of the DRAM reads changes. We use
this for a tensor loaded in channel slices,
one slice per node (E the slice bytes, stride3 the slice offset, count3 the
slices), so that every pixel is read once and the reads form full bursts.

A store stream with slice = 1 walks the same loops and writes element
(i1, i2, i3) from byte 0 of its row to ``DRAM[a .. a+E-1]``. A channel-sliced
output (one slice per node, stride3 = E) then leaves pixel by pixel, and the
slices of the nodes fill whole beats and bursts. When E and stride3 are both
16 and count3 is even, slices 2j and 2j + 1 of an element are read together
and written as one 32-byte element, so such an output is written at one
beat per cycle.

A padded element is never read from DRAM, and neither is a byte at or above
the read limit of its stream (below). A store of the same stream
format walks the same loops with padding off (``pad`` is always false) and
writes each element's E bytes from the GLB run to ``DRAM[a .. a+E-1]``,
where the run is read starting at byte 0 of ``row``. Elements of one store
that overlap in DRAM are written in an unspecified order. A store with a
non-zero short count walks count2 equal to the short count in every tile
whose index on the short level equals its word 0 bits [15:8], so the last
band of a tensor can end inside the band.

The element pad bytes P of a load stream end every element with P bytes of
the pad value, in both walks, and those bytes are never read. We use them
for input channels rounded up past C, so that an element of E bytes holds
the C channels of one pixel followed by padding, whatever lies after the
pixel in DRAM. A load with P = 0 reads whole elements as before. Each
element with P > 0 takes at least two cycles of the walk, one for its data
and one for its pad bytes, so such a stream loads at most E bytes every
two cycles.

The loads of one tile (or of the layer prologue) write their GLB rows in no
fixed order, and the next tile's loads write only after every row of the
previous one is written. When two runs of one tile's loads write the same
GLB row, the row ends up holding the bytes of one of them, and which one is
not specified.

A static load stream (static = 1) is loaded once, in the layer prologue,
with all tile indices zero. A streaming or plain load stream (static = 0)
is loaded for every tile. The store stream runs for every tile that is the
last of its reduction (below).

The DMA reads only the 32-byte blocks that hold non-padded element bytes.
Blocks are requested in walk order; a block equal to the previously
requested block is not requested again, and consecutive blocks are merged
into bursts of up to 8 beats that do not cross 4 KiB. A load walks its
enabled streams in the order 0, 1, 2, and the previous block carries from
one stream to the next within a load, not from one load to the next.

Read limits
^^^^^^^^^^^

Each load stream has a read limit, a 40-bit DRAM byte address. A store has
no padding and does not use words 9 to 12 of its stream, so they hold the
limits:

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 65, 66, 67
     - [31:0]
     - read limit [31:0] of load streams 0, 1 and 2
   * - 68
     - [7:0], [15:8], [23:16]
     - read limit [39:32] of load streams 0, 1 and 2

When the limit L is not zero, every byte of a non-padded element at an
address of L or above is taken as the pad value, as if the element were
padded, so the stream reads no block that lies wholly at or above L. The
block that holds byte L - 1 is still read whole. A limit of zero reads every
element in full. The limits are taken with the load streams at the load
commit, and the store stream ignores them.

We set the limit to the first byte after the tensor that the stream reads.
A layer whose elements are wider than the data they hold (fully connected
K padded to a multiple of 8, or the last channel slice of a chain whose K
does not divide C) then reads nothing past the tensor, and the bytes that
would lie past it meet zero weights as before.

Cluster
~~~~~~~

Words 72 to 93 configure every cluster:

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 72
     - [15:0]
     - iact plane of PE p (bit p): 0 plane 0, 1 plane 1
   * - 72
     - [31:16]
     - weight plane of PE p (bit 16+p)
   * - 73
     - [7:0], [15:8], [23:16], [31:24]
     - pooling input width, input height, output width, output height, each
       minus one (Post-processor)
   * - 74 + p/2
     - [16(p%2)+15 : 16(p%2)]
     - PE p IDs: [3:0] iact row, [7:4] iact column, [11:8] weight row,
       [15:12] weight column. 15 matches every tag
   * - 82 + 2k
     - [7:0], [15:8], [23:16], [31:24]
     - sequencer level k: count minus one, iact byte stride, weight entry
       stride, psum entry stride (strides signed)
   * - 83 + 2k
     - [5:0], [13:8], [16]
     - sequencer level k: iact release, weight release, reduction level

Network sources
~~~~~~~~~~~~~~~

Words 94, 99, 104 and 109 start the sources of planes weight 0, weight 1,
iact 0 and iact 1 (five words each):

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [11:0], [12], [13], [15]
     - base local row (bank, row), streaming, resident, enable
   * - 0
     - [19:16], [23:20]
     - base tag row, base tag column
   * - 0
     - [27:24], [31:28]
     - row and column added to the tag of entry 1
   * - 1
     - [8l+7:8l]
     - count minus one of level l (level 0 outermost)
   * - 2, 3
     - [16(l%2)+15 : 16(l%2)]
     - row stride of level l (signed), levels 0 and 1 in word 2
   * - 4
     - [4l+3:4l], [16+4l+3:16+4l]
     - tag row step and tag column step of level l

Psum region
~~~~~~~~~~~

Words 114 (reader) and 118 (writer), four words each: word 0 [10:0] base row,
[15] enable; word 1 counts minus one; words 2 and 3 row strides, laid out as
for a source, level 0 outermost. Row addresses wrap at 11 bits. Word 114
bits [23:16] and [31:24] belong to the post-processor (Pooling). A psum word
at row r of the region is lanes 0 to 3 at row r of bank 0 and lanes 4 to 7
at row r of bank 1 of the node.

Post-processor
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 122
     - [12:0], [13], [15]
     - output base in 8-byte units (bank, row, half), streaming, enable
   * - 122
     - [23:16], [31:24]
     - output zero point (signed), clamp minimum (signed). In the FP8 modes
       the zero point is ignored and the clamp minimum is an FP8 value
   * - 123
     - [8l+7:8l]
     - count minus one of level l (level 0 outermost)
   * - 124, 125
     -
     - output stride of level l in 8-byte units (signed), as for a source
   * - 126
     - [5:0], [6l+11:6l+6]
     - channel base, channel step of level l (signed 6-bit)
   * - 127
     - [11:0], [12]
     - parameter base local row, streaming
   * - 127
     - [22:16], [31:24]
     - parameter channels (0 to 64), clamp maximum (signed, or an FP8
       value in the FP8 modes)
   * - 114
     - [23:16], [31:24]
     - pooling columns cut from the right of the block, and rows cut from
       the bottom of the last row tile's block (Pooling)

Checks at decode
~~~~~~~~~~~~~~~~

A descriptor fails with DESC_INVALID, before any of its work starts, when:
the version is not 1; the
group size exceeds 16; the drain destination is 1 or 3; a routing-table
entry names a destination or source node outside the node mask; a psum
table names one source node twice or a node as its own source; clamp
minimum exceeds clamp maximum (as signed bytes in the integer modes, and as
FP8 values of the layer's format in the FP8 modes, where -0 equals +0 and a
NaN bound is never out of order); parameter channels exceed 64; an enabled
stream has a zero count or element size; a load stream has element pad
bytes P of E or more; the store stream is static; or a
sequencer release exceeds the register-file depth; the psum writer is
enabled and its save rows wrap past row 2,047; pooling is enabled with a
stride field of 3, or with columns or rows cut that leave no column or row
of the block; or the save bound of the
Preemption section is exceeded. It fails with
ROUTE_CONFLICT when two different source nodes of one plane need the same
router output.

Tile loop
---------

The tile loop has four levels with counts from word 2, level 0 innermost,
so tile n has indices t0 = n mod count0, and so on. A tile is *first* when
every level marked in the tile reduction mask has index 0 and *last* when
every such level has its highest index. With a zero mask every tile is both.
Tile n uses half n mod 2 of every streaming region.

For each tile the command processor runs a load (all enabled non-static
load streams), a compute tile in every node of the node mask, and, for a
last tile only, a store. The order rules are:

* the prologue (all enabled static load streams) completes before the first
  compute tile starts;
* the load of tile n starts after compute tile n-2 has ended, or after
  compute tile n-1 has ended when an enabled per-tile load stream is not
  streaming (it has only one copy);
* compute tile n starts after the load of tile n has completed, compute tile
  n-1 has ended, and the store of tile n-2, if any, has read every GLB row,
  or the store of tile n-1 when the output has only one copy (the
  post-processor is enabled and its output region is not streaming, or the
  final destination of drained psums is the GLB psum region);
* the layer completes when every compute tile has ended and every store has
  its B responses.

The first load of a layer waits until every earlier write of the same ring
has its B response. The next entry and descriptor are fetched, checked and
written to the shadow registers while the current layer runs. Configuration
commits in three groups, each when its own engine is idle: load (DMA load
engine), compute (networks, clusters, post-processors, once every network
is empty) and store (DMA store engine). Without preemption a layer commits
after the previous entry has completed, so layers never overlap. During a
preemption the load group of the new layer commits while the old layer
still computes and stores, and the rules of the Preemption section keep the
two apart in the GLB.

Compute tile
------------

At the start of a compute tile every node of the mask empties its iact and
weight register files and starts its sources, psum reader and writer,
cluster sequencer and post-processor. The psum file is not cleared, so a
step without *init* on an entry that no *init* step of the tile wrote reads
an undefined value. The tile ends when every source has sent its last word,
every cluster has drained its last psum and every post-processor and psum
writer output is in the GLB.

Networks
~~~~~~~~

Node n sits at mesh row n / 4 and column n mod 4; row 0 is north and column
0 is west. A route from source node s to destination d goes first along s's
row to d's column, then along that column to d. Every router output is
registered, so a word moves one hop per cycle. A source with several
destinations sends each word once, and the routes form a tree. Iact and
weight words are 128 bits, entry 0 in bits [63:0] and entry 1 in bits
[127:64], each with a tag of a 4-bit row and a 4-bit column. Psum words are
256 bits.

A source whose node is named in its plane's table walks its four-level nest
once per tile. Step (j0, j1, j2, j3) reads local row ``base + sum(j[l] *
stride[l])`` (12-bit wrap, bank bit flipped for half 1 when streaming) and
sends it with tag ``base_tag + sum(j[l] * step[l])`` on entry 0 and that
tag plus the entry-1 offset on entry 1, each field modulo 16. Words of one
source arrive at every destination in the order sent.

A resident source adds ``rank * W`` to its base (12-bit wrap), where W is
the product of its four counts and ``rank = t0 + count0 * t1`` (8 bits)
comes from the tile indices. A walk over a region of whole walks, one per
rank, then reads the part of the region that belongs to the tile. Its walk
starts two cycles after the tile, because the offset is built in
registers.

Every destination port has a 16-word buffer. A source sends a word only when
it holds a credit for every destination in its table row, and gets a credit
back when a destination pops a word. Credits are full at every configuration
commit and after every tile. A reduced build for layout can define a smaller
depth for every buffer of all five planes at once (``CN_NOC_BUF_DEPTH``, 2 or
more). The credits follow it, and descriptors behave the same at any depth.

A routing table can express the four modes of a hierarchical mesh network
(Efficient Processing of Deep Neural Networks, section 5.9.1). The mode is
a property of the table the descriptor supplies, and the routers treat every
table alike.

.. list-table::
   :header-rows: 1

   * - mode
     - table
   * - high bandwidth
     - every destination is its own source, so each cluster reads its own
       GLB
   * - broadcast
     - one source for every destination
   * - grouped multicast
     - one source per group of destinations, each group a mesh row or column
       that contains its source
   * - interleaved multicast
     - one source per group, with the groups interleaved across the mesh
       (for example alternate nodes of each row)

Psum chains
~~~~~~~~~~~

The psum table links clusters into chains that add their psums in space.
Entry d naming source s means that cluster s sends its drain words to
cluster d, which adds them to its own. A cluster that is a source sends
every drain word of the tile on the psum network and writes neither the
GLB nor the post-processor. The last cluster of a chain, which is not a
source, adds the GLB psums when the tile calls for them and delivers the
sums as any cluster without a chain would. The rules a chain must follow:

* every cluster of a chain drains the same number of words per tile, in the
  same order, so that word i of one cluster meets word i of the next;
* a chain has no cycle, and a cluster whose incoming word never arrives
  stalls its drain until the watchdog fires;
* the psum routes of different sources must not share a router output
  (ROUTE_CONFLICT otherwise), which holds for chains that step between
  neighbouring nodes.

A psum source sends only when it holds a credit of the 16-word buffer at
its destination, so a slow chain stalls the drains behind it and no word
is lost.

A psum table names one source per destination and each source once, so it
describes only chains. Its two modes are an empty table (every cluster
delivers its own psums) and one or more chains.

Layer shapes
~~~~~~~~~~~~

The reference mapper maps a convolution within the bounds below, in INT8,
with INT4 weights and in FP8, and refuses any other layer with the reason.
Within the bounds it refuses only the shapes listed below the rules.

.. list-table::
   :header-rows: 1

   * - parameter
     - bound
   * - input height and width
     - 1 to 2,048, any output height and width
   * - C and M
     - 1 to 2,048
   * - R and S
     - 1 to 7
   * - stride and dilation
     - 1 to 4
   * - pads
     - top and bottom 0 to R - 1, left and right 0 to S - 1, each on its own
   * - groups
     - any count that divides C and M
   * - fused pooling
     - max or average, 2 x 2 or 3 x 3, stride 1 to 3, with output-channel
       and channel tiles, in both dataflows

With ``"plan": "auto"`` the mapper estimates the MAC cycles of every
weight-stationary option (nodes, row split, rows per tile, strip, channel
tiles, width tiles and tap groups) and maps the best ones in turn until one
passes every check, preferring more nodes at equal estimates. It gives up
after 48 options that fail the costly checks, or after 2,000 options in
all. Options that exceed the GLB or cannot place their tile levels are
refused before those checks and count only towards the 2,000. A layer
with at least eight output channels per node, or enough rows or columns
to split, then runs on all eight clusters.

The following rules let any output size and channel count map with the
fields the descriptor already has:

* **Short last strip.** The strips of a tile may cover more columns than
  the output has. The PEs compute the extra columns on pad input and the
  output block keeps its computed width, but the store walks only the
  valid columns of each row (slice mode, level 1 over the pixels of a row,
  level 2 over the rows, level 3 over the nodes).
* **Short last row tile.** When P is not a multiple of the rows per tile,
  the row tiles go on tile level 2 and the store's short count gives the
  rows of the last one. The output-channel tiles then take level 1.
* **Width tiles.** Outputs wider than eight strips are cut into width
  tiles. Every width tile has the same valid width, and when Q does not
  split evenly the last tile starts early and overlaps the one before. The
  overlapped columns are computed and stored twice with equal values.
* **Tile levels.** Channel tiles and tap groups, the reduction levels,
  take the lowest tile levels. The other tile counts above one follow, and
  the mapper orders them so that every stream steps level 3 in whole
  256-byte units. A layer whose tiles need more than four levels, or whose
  level 3 cannot be placed that way, is refused for that option.
* **Row tiles on two levels.** More than 256 row tiles are split into
  blocks of row tiles on a second tile level. The last block starts early
  and repeats rows of the block before, which are stored twice with equal
  values, so no tile is short. The block step is an even number of input
  rows where the load counts rows in pairs, and a multiple of 256 bytes in
  the input and output when the blocks take level 3. Its coordinate 2 step
  is capped at 127 rows, which keeps every later block clear of the top
  padding, and the read limit pads the rows past the bottom edge.
* **Tap groups.** When ``(S - 1) * dilation + 1`` exceeds the 16 input
  pixels of the iact register file, the kernel columns are split into
  ``tap_groups`` groups of ``ceil(S / tap_groups)`` columns. Each group is
  a reduction tile whose load starts ``ceil(S / tap_groups) * dilation``
  input columns further on, and the psums add up in the GLB psum region as
  for channel tiles. The last group is padded with zero-weight columns.
* **Partial channel shares.** When M does not fill the lanes of every node,
  each node of each output-channel tile stores the same number of channels
  (its share), starting ``step`` channels after the previous node. The
  lanes past the share get zero weights and zero parameter records and are
  never stored. When M does not split evenly, the shares overlap so that
  the last one ends at M, and the overlapped channels are written twice
  with equal values. Where equal shares would need more output-channel
  tiles than whole blocks do (M = 368 in blocks of 16 on eight nodes), the
  nodes keep whole shares and the last output-channel tile starts early
  instead, overlapping the tile before. A row split takes the same shares
  over its blocks. M of at most one block runs on one node or in a row
  split, because further blocks would hold no channel.
* **Resident weights.** With output-channel tiles and no channel tiles,
  the prologue can load the weights of every output-channel tile into one
  static region, one tile's part after the other in each node. The
  output-channel tiles then go on tile level 1, and the resident weight
  source reads the part of its rank (Networks), so no tile reloads them.
* **Channel tiles.** C is rounded up to whole tiles of a multiple of 16
  channels. The last tile reads into the next pixel, whose bytes meet zero
  weights, and the read limit pads the bytes past the tensor.
* **Pooling.** The pooling pass reads only the valid extent of a tile's
  block, so a fused pool runs over short last strips and a short last row
  tile, with the cut columns and rows in word 114 (Post-processor). The
  pooled rows stay on tile level 1, so the rank finds the last row tile.
  Pooling runs with output-channel tiles, and with channel tiles when its
  windows stay inside a row tile or the layer has one row tile.

Inside the bounds the mapper still refuses the following shapes. The shape
sweep (``make shapes``) lists them as known refusals:

* Row-stationary layers that need five tile loops or whose only candidate
  for tile level 3 has DRAM tile strides that are not whole 256-byte units,
  and pooled row-stationary layers whose windows read more columns than one
  strip holds, whose bands hold fewer rows than the pooling stride, or
  whose windows cross the bands while the layer has channel tiles or
  kernel-row passes (Row-stationary mapping).
* A fused pool over width tiles or a row split, a fused pool of stride 3
  over more than one row tile (rows per tile are not a multiple of 3), a
  short last row tile whose windows would need fewer pooled rows than a
  middle row tile (b below 0), a pooled short last row tile with more than
  256 tiles on levels 0 and 1, whose rank wraps, a pooled layer of more
  than 256 row tiles, and pooling across row tiles with channel tiles or
  tap groups, whose resume would have to recompute every channel tile of
  the previous row tile.
* A row-stationary strip whose single output pixel needs more than 16
  input pixels (``(S - 1) * dilation + 1`` above 16).
* Weight-stationary layers whose tiles need more than four tile levels,
  or all four (tap groups or channel tiles, two levels of row tiles and
  output-channel or width tiles) when no level that could go on level 3
  steps every stream in whole 256-byte units. These are mostly layers of
  more than 512 output rows.

The shape sweep draws 300 convolutions per seed within the bounds, in every
format and both dataflows, with groups, fused pooling, odd and prime sizes
and asymmetric pads, and maps each. It fails on a refusal that is not
listed above and on a layer below the utilization floor. The floor is an
estimated utilization (MACs over 1,024 MACs per cycle times the tiles'
MAC cycles, 2,048 with INT4 weights, 512 in FP8) of 30% for layers without
groups that have at least 16 input channels, at least 64 output channels in
whole blocks of 8 and an output of at least 14 x 14. Layers outside that
scope can fall below it, because 16-channel iact entries and overlapping
channel shares each can waste more than half of the MACs.

.. list-table::
   :header-rows: 1

   * - layer
     - limit
   * - convolution
     - a strip of at most 16 output pixels, 8 with INT4 weights, and
       ``2 * ((strip - 1) * stride + (S - 1) * dilation + 1)`` at most 32
       iact entries, at most 8 strips per tile and 1 or 2 rows per tile
   * - convolution, chain
     - a chain of K clusters without channel tiles takes any channel count,
       as slices of ``ceil(C / K)`` channels each rounded up to 16, and
       with element pad bytes. When K does not divide C the last slice
       also reads the first ``K * ceil(C / K) - C`` bytes of the next pixel,
       which meet zero weights. A single cluster rounds C up to 16 and loads
       the rounded-up channels as element pad bytes
   * - convolution, row split
     - one block of output channels on every node (at most 8, or 16 with
       INT4 weights), two blocks on the two mesh rows of four nodes each
       (block b on row b, weights multicast along the row from its first
       node, input bands sent down the columns from row 0), or four blocks
       on the four columns with two bands (band r on row r, weights
       multicast down the columns from row 0, band 0 sent from node 4 and
       band 1 from node 7, so that no node sends both weights and iacts).
       More channels run as output-channel tiles of
       the same blocks, and M that the blocks do not fill takes partial
       channel shares. The bands and strips must be whole. A band spans at most 127 input rows (``band *
       stride``), the range of the coordinate 2 step of level 3. With
       ``"weight_mode": "interleaved multicast"`` the two blocks run on
       alternate nodes instead (below)
   * - convolution, pooling
     - one row tile, or rows per tile a multiple of the pooling stride and
       windows that reach back at most one row tile, with 0 to 3 pooled rows
       left out at the first row tile or added at the last (Post-processor).
       A node of eight channels pools one unit of its two per pixel
   * - grouped convolution
     - any group count that divides C and M, in one of the forms of the
       Grouped mapping section
   * - convolution, row stationary
     - every number format, groups as a dense layer, any M as partial
       channel shares, fused pooling in one strip, dilation at most 7, a strip of at
       most 16 output pixels (8 with INT4 weights) and ``(strip - 1) *
       stride + (S - 1) * dilation + 1`` at most 16 input pixels, at most
       15 input rows per band and pass, and at most four tile loops
       (Row-stationary mapping)
   * - depthwise
     - INT8, INT4 weights, E4M3 and E5M2, C from 1 to 1,024, R and S from 1
       to 5, stride 1 or 2 and at most R, no dilation, H and W from 1 to
       2,048, any pad on each side and any output size (Depthwise mapping)
   * - depthwise, pooling
     - max or average, 2 x 2 or 3 x 3, stride 1 to 3, any channel count.
       Without pooling pads any tiles. A top or left pad needs the output
       row in one column tile, at most 8 strips of the strip limit, and
       four tile levels need one whose DRAM tile strides are whole 256-byte
       units (Depthwise mapping)
   * - fully connected
     - every number format, batch 1 to 16, K 1 to 16,384 and N 1 to
       8,192, any value in these ranges, in the tiles of the Fully
       connected mapping section

Row-stationary mapping
~~~~~~~~~~~~~~~~~~~~~~

With ``"dataflow": "row stationary"`` a convolution follows the row-stationary
dataflow (Efficient Processing of Deep Neural Networks, section 5.7.4). Each
node computes one or more blocks of output channels for a band of output
rows and one strip of output pixels per tile, and node 0 broadcasts the
input rows to every node. A block is 8 output channels, or 16 with INT4
weights, which the MAC updates in one step (MAC arithmetic).

A reduction group of G PEs (1, 2, 4 or 8) holds the kernel rows of one
pass, ``min(R, G)`` of them, and the layer runs ``ceil(R / G)`` passes. By
default G is R rounded up to 1, 2 or 4, and 4 when R is above 4. The layer
is replicated over the PEs a small kernel leaves free, and folded over
tiles where it exceeds the array (section 5.6 of the same book):

* PE ``G*B*q + G*b + r`` convolves kernel row r of the pass with input row
  ``q * stride + r * dilation`` of the tile for output row q of the band
  and output block b of the node's B blocks, over the channels of the tile
  and the S taps, which lie ``dilation`` pixels apart. PEs with r at or
  above R on a single pass are disabled.
* The reduction group size is G, so the drain adds the kernel rows of each
  output row and block. A drain step hands one word per output row and
  block, q outer and b inner. With INT4 weights it hands accumulators 0 to
  7 of every group and then accumulators 8 to 15.
* Iact words carry tag row ``q * stride + r * dilation`` and go to every PE
  with that iact row ID (column ID 15). Weight words carry tag row r and
  tag column b.
* Both networks send one block of 16 channels at a time, all input rows or
  kernel rows and blocks of it before the next, so that no PE runs ahead of
  another by more than a block.

The limits of a node are:

* B is at most ``16 / G`` and ``64 / 8`` (``64 / 16`` with INT4 weights),
  the parameter channels of the post-processor.
* A band has at most ``16 / (G * B)`` output rows, and its
  ``(rows - 1) * stride + (min(R, G) - 1) * dilation + 1`` input rows must
  be at most 15, so that iact row ID 15, which matches every tag, stays
  unused.
* A strip has at most 16 output pixels (8 with INT4 weights), and its
  ``(strip - 1) * stride + (S - 1) * dilation + 1`` input pixels at most 16,
  two iact entries each.

Output channels are spread over the nodes as partial channel shares (Layer
shapes). Node n of output-channel tile t stores ``share`` channels from
``(t * nodes + n) * step`` on, at most 8B (16B) of them, and the lanes past
the share get zero weights and zero parameter records. A grouped layer runs
as a dense one with zero weights outside each group's input channels, so
its estimated utilization counts only the group's MACs. C is rounded up to
16 times the channel tiles. With one channel tile the load writes the
rounded-up channels as element pad bytes, and otherwise the last tile reads
into the next pixel, whose bytes meet zero weights. In FP8 the products of
these zero weights are -0, so the padding is exact whatever bytes it meets.

The store trims either the last band or the last strip of the layer with
its short count, which holds at most 7 rows or pixels. The other of the two
covers the output with tiles of equal size, and when it does not split
evenly the last tile starts early and overlaps the one before, so that the
overlapped outputs are computed and stored twice with equal values.
``"short"`` (``"bands"`` or ``"strips"``) chooses, and by default the
mapper takes the one with fewer tiles.

The mapping keys are ``nodes``, ``group``, ``blocks`` (B, by default the
fewest that hold M on the nodes), ``strip`` (the largest strip, by default
the longest that fits), ``rows`` (the largest band), ``c_split`` (channel
tiles), ``m_tiles``, ``short`` and ``resident_weights``. With ``"plan":
"auto"`` the mapper estimates the MAC cycles of every node count, channel
split, group and block count, with the longest strip and band and with
strips of a half and a quarter and bands of half that length, and maps the
best in turn until one passes every check. The loops of the tile loop are:

.. list-table::
   :header-rows: 1

   * - loop
     - count
     - reduction
   * - channel tiles
     - ``c_split``
     - yes
   * - passes
     - ``ceil(R / G)``
     - yes
   * - output-channel tiles
     - ``m_tiles``
     - no
   * - strips
     - strips of the output width
     - no
   * - bands
     - bands of the output height
     - no

The reductions take the innermost levels, channel tiles inside passes, and
the other loops follow. A loop with a count of one takes no level. Level 3
takes a loop only when its DRAM tile strides are multiples of 256 bytes, the
unit of the level-3 stride, and the trimmed loop goes on level 2 or 3, the
levels of the short count. The mapper refuses a layer that needs five loops
or has no such order.

* A tile loads the input rows of its band and pass and the strip's input
  pixels into a streaming region. Pass p starts ``G * p * dilation`` rows
  below the band. Kernel rows of the last pass at or above R have zero
  weights.
* Weights are static with one pass, one channel tile and one
  output-channel tile. A folded layer either keeps the weights of all its
  passes and channel tiles resident (below) or has each tile load the
  weights of its pass, channel tile and output-channel tile into a
  streaming region. The weights and parameter records of an output-channel
  tile start on a 256-byte boundary in DRAM.
* Tiles that are not the last of their reduction write their psums to the
  psum region (one word per pixel, output row and block, two with INT4
  weights, in drain order), and the next tile of the reduction adds them
  back.
* With a trimmed band the post-processor packs the output pixels of each
  row of the strip, 8B bytes per pixel when the shares fill the blocks of
  every node, and the store writes the strip's columns of the band's rows.
  Otherwise every pixel takes GLB rows of its own, because a share that
  does not fill the blocks must start a store run, and with a trimmed
  strip the block is laid out column by column, so that the store's count2
  walks the pixels of a row.

A fused pool runs on the bands of one strip, because the pooling pass pads
the left edge of every block and so cannot take windows that cross strips.
The mapper then works as follows:

* It computes only the rows and columns that the pooled windows read,
  ``min(P, (P_out - 1) * s - pt + k)`` rows and the same for the columns,
  and refuses the layer when those columns do not fit one strip.
* The bands step by whole rows, the largest band whose rows pool as in the
  convolution, pooling row of the Layer shapes table (a multiple of the
  pooling stride, unless the layer has one band). The last band may be
  short, and word 114 [31:24] cuts its rows past the layer, so no store
  short count is needed and the band may be short by more than 7 rows.
* The reduction loop, channel tiles or passes, takes level 0, the bands
  level 1 and the output-channel tiles level 2, so the rank of the tile
  start finds the first and the last band. Windows that cross the bands
  need a single tile on level 0, so no channel tiles or passes, and a
  short last band needs at most 256 tiles on levels 0 and 1. The weights
  are never resident, because the rank then belongs to the bands.
* The output nest writes the block row by row and pixel by pixel, with
  the node's channel groups innermost. Each pixel starts a GLB row, so a
  node with an odd number of groups takes twice as many units per pixel
  and sets the sparse bit.
* The store walks the pooled pixels of the band, one element of the
  node's share per pixel and node, nodes innermost. Its tile strides move
  by the band's pooled rows and by the nodes' shares of an output-channel
  tile.

With resident weights the prologue loads every pass and channel tile of a
node's weights into one static region, in tile order (pass outer, channel
tile inner). The weight source is resident, so its walk over the weights of
one tile moves by one tile's worth of rows per rank, and a tile reads the
weights of its own pass and channel tile. Strips and bands then
load only input rows. The weight register file is not used to hold them,
because one pass of a 3x3 kernel over 16 channels already takes 48 entries
of its 32. The region holds the node's whole share of the weights, with C
rounded up to 16 and R to whole passes.

The static load of the region must end before the first tile starts, while
a per-tile weight load is hidden behind the previous tile when it is short.
The mapper therefore keeps the weights resident when a tile that reloads
them would need at least half of its MAC cycles for its load at 32 bytes a
cycle, and ``"resident_weights"`` (true or false) overrides that choice. It
falls back to per-tile weights when the region does not fit the GLB, a
reduction has more than 256 tiles, the layer has output-channel tiles (the
rank counts levels 0 and 1 only) or the passes and channel tiles cannot
keep levels 0 and 1.

Weight interleaved multicast
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A row split of two blocks of output channels on 8 nodes into 4 bands
(``"row_split": 4``) with ``"weight_mode": "interleaved multicast"`` places
block ``n mod 2`` and band ``n / 2`` on node n. Node 0 holds the weights of block 0 and sends
them to nodes 0, 2, 4 and 6, and node 3 holds those of block 1 and sends
them to nodes 1, 3, 5 and 7. The two routes share no router output. Node 2k
loads band k and sends it to nodes 2k and 2k + 1 (grouped multicast).

Iact banks
~~~~~~~~~~

A GLB bank serves one access a cycle, so two iact sources on one bank each
get half its rate. The weight-stationary mapper keeps the two iact planes of
a two-row tile on different banks:

* Without a chain or groups, plane 1 reads a copy of the input in node 1.
* In a chain or a grouped layer both planes read the node that holds the
  input slice. With an odd stride, row i of the tile's input lies in bank
  ``i mod 2`` of the region (half 1 swaps the banks), so the planes, which
  start ``stride`` rows apart and walk the kernel rows in step, read
  different banks. The kernel-row stride of both sources is ``dilation *
  (2048 + P)`` modulo 4096, where P is the GLB rows of one input row (its
  pixels times the node's channels over 16). Load stream 1 writes the even
  rows and load stream 2 the odd rows, each stepping two rows at a time.
  The tile advances by ``2 * stride`` rows, so each stream tests padding in
  row pairs (coordinate 2 step ``stride`` on the row-tile level).
* With an even stride, each plane reads its own ``(R - 1) * dilation + 1``
  kernel rows, plane 0 from load stream 1 and plane 1 from a copy in the
  other bank written by load stream 2.
* A row split with an odd stride and an even number of input rows between
  bands (``band * stride``) places its rows in the same way. Both planes
  read the node that holds the band, and the two load streams walk the
  bands on level 3 with a coordinate 2 step of ``band * stride / 2`` row
  pairs. Any other row split reads both planes from one bank of each node.

In the last three cases the parameter records of a node follow its weights,
and load stream 0 carries both. Chain inputs are loaded as channel slices
(slice = 1), so that every pixel is read in full bursts.

A row split needs the parameters in every node but the weights only in the
nodes that send them. Load stream 0 therefore writes each block's weights
and records to every node that computes the block, as a slice load (slice =
1) with level 2 walking the blocks and level 3 the copies of a block (DRAM
stride3 0). The copies of an element are consecutive reads of the same
32-byte blocks, so DRAM sees each block once. Elements are 32 bytes, or 16
when a block's bytes are not a multiple of 32.

Grouped mapping
~~~~~~~~~~~~~~~

A grouped convolution has G groups of ``C / G`` input and ``M / G`` output
channels. With L the output channels of a node (8, or 16 with INT4
weights), the mapper takes the first of these forms that applies:

* Blocks inside groups. When ``M / G`` is a multiple of L, ``C / G`` a
  multiple of 16 and M equals L times the nodes, node n computes output
  block n. The nodes of a group are neighbours in one mesh row, and the
  first of them loads the group's input slice and feeds the others
  (grouped multicast, or high bandwidth with one node per group).
* Groups inside blocks. When ``M / G`` divides L and M is a multiple of L
  times the nodes, block b holds ``L * G / M`` whole groups and reads the
  ``L * C / M`` input channels from channel ``b * L * C / M`` on, rounded
  up to 16 with element pad bytes. Every node loads its own window (high
  bandwidth), blocks past the nodes run as output-channel tiles, and the
  weights are zero outside each group's channels.
* Dense. Any other layer runs as an ordinary convolution whose weights are
  zero outside each group's channels, under the limits of that convolution.

The first two forms run without chains, channel tiles or a row split.

Depthwise mapping
~~~~~~~~~~~~~~~~~

A depthwise layer runs in elementwise mode. Each node computes a slice of 16
channels, and the layer's slices are spread over up to 8 nodes and over
channel tiles on the tile loop. PE 2k + b of a node computes output strip k
of the current output row for channel block b (channels 8b to 8b + 7 of the
slice), and the sequencer walks the output rows of the tile one after
another. A PE holds R input rows of ``(strip - 1) * stride + S`` pixels and
releases ``stride`` rows after each output row. Because the two channel
blocks of a pixel leave the drain as one pair and the output has one pixel
per GLB row, the post-processor writes both halves of a row in one access.

A tile computes a band of output rows and a block of ``strips * strip``
columns for the slices of one channel tile:

* The strip limit is the widest strip with ``R * ((strip - 1) * stride +
  S)`` at most 32 iact entries and ``(strip - 1) * stride + S`` at most 15
  pixels (8 pixels for 3 x 3 at stride 1, 2 for 5 x 5 at stride 1 and 1
  for 5 x 5 at stride 2). When the mapping names no strip (key ``strip``),
  the mapper takes the most strips, up to 8, that divide Q within that
  limit. Where none divides Q, it takes the narrowest strip that holds Q in
  8 strips, and where Q needs more than 8 strips of the limit it tiles the
  columns in blocks of 8 strips of the limit.
* The mapper finds the tallest band whose store (band rows x stored columns
  x slice bytes x nodes, or the pooled pixels of a tile in place of rows and
  columns) meets the save bound of 65,536 bytes, whose input
  and output fit the GLB and whose input spans at most 256 rows, and then
  takes the fewest bands of at most that height. The key ``band`` caps the
  height, and so does ``tile_limit`` through the mapper's tile estimate.
* Channel tiles, bands and column blocks that do not divide the layer
  overlap. With n tiles of size b on a level, tile i starts at ``i * step``,
  where ``(n - 1) * step + b`` equals the layer's extent and ``step`` is at
  most b, so no slice, band or block passes the edge of the tensor. The
  overlapping outputs are computed twice from the same inputs and written
  twice with the same bytes. Slices of a channel tile are ``slice step``
  channels apart and channel tiles ``tile step`` channels apart, both at
  most the width they cover.
* A block of columns computes its strips in full and stores its first
  stored-width columns. With one block the stored width is Q, and the last
  strip computes the columns past it on padding.
* Bands take tile level 0, column blocks the next level and channel tiles
  the outermost. A dimension that needs more than 256 tiles takes two
  levels, the outer one overlapping, and a narrower strip is used where
  this would need more than four levels. With four levels in use the mapper
  orders them so that level 3 holds a dimension whose DRAM tile strides are
  whole 256-byte units.

Every tile loads the ``(band - 1) * stride + R`` input rows of its band and
block, with padding, into two streaming copies, the second holding only the
columns of the strips of plane 1. Iact plane 0 sends strips 0 to k0 - 1 from the copy in
bank 0 and plane 1 sends the other strips from the copy in bank 1, where the
output block also lies. Odd tiles use the other bank of each region. The
mapper chooses k0 so that the GLB reads and writes of the two banks are as
even as possible. A layer of fewer than 16 channels loads 16 bytes per pixel
and stores its C, and the lanes past C compute on bytes that are never
stored.

A layer of at most 16 channels has one slice, so its nodes take bands of
rows instead. Node n computes the band that starts ``n * node step`` rows
after that of node 0, loads its own input rows through level 3 of the load
walk (the coordinate 2 step of level 3 is ``node step * stride``, at most
127) and stores its own rows. The mapper takes the most nodes, up to 8 and
at most the output rows, whose equal bands end at the last row of the
group, so node bands that do not divide the group overlap. The group of
node bands then tiles the rows as a band does above. Every node loads the
same record. A layer of one output row runs on one node, because the load
walk has no coordinate 1 step of level 3 to give each node its own padded
columns. With ``"row_split": false`` the layer keeps one node.

Each node's record holds R x S rows of 16 channel bytes followed by 16
parameter records. With one channel tile the records are static. With more,
every tile loads the records of its channel tile into a streaming region.
With ``"serial_loads": true`` they are loaded for every tile into a single
copy instead, so the load of a tile starts only when the compute tile before
it ends and the DMA writes no GLB row while a tile computes. This costs end
to end what the overlap of load and compute saved.

The post-processor pools the output block of every tile (Post-processor):

* Without a top pad, every band and node band holds whole windows and
  pools them on its own. Bands then start a whole number of pooling
  strides apart and overlap in whole windows, and the rows past the last
  window are not computed. Without a left pad the same holds for column
  blocks, whose pooling pass also pools the windows past the stored ones.
* With a top pad the layer pools across row tiles. The bands take tile
  level 1 with one tile on level 0, and every band holds a multiple of the
  pooling stride, so no band overlaps. The last band can end past P,
  where the valid extent of the pooling pass pads its rows, when its
  windows need no fewer pooled rows than a middle band. Such a layer keeps
  its channel slices on the nodes, because a window would cross the node
  bands, and its block holds the whole output row.
* With a left pad the block holds the whole output row. Where no strip
  width divides Q, the strips overlap (a strip step below the strip) so
  that the block ends exactly at Q, and the mapper takes the narrowest
  such strip. Otherwise the last strip runs past Q and the valid width of
  the pass pads its columns.
* Channel tiles take the outermost level in every case.

Fully connected mapping
~~~~~~~~~~~~~~~~~~~~~~~

A fully connected layer gives every PE of a node one block of outputs (8
lanes, or 16 with INT4 weights) and streams each PE its weights by tag
column on the two weight planes, while the iacts are broadcast to every PE
from node 0. The sequencer walks K in groups of eight, then the eight k of
a group, then the batch rows of the tile. The mapper uses all eight nodes
unless N has too few outputs for them, and on those nodes chooses the PEs
and the N, K and batch tiles with the fewest estimated cycles, taking the
longer of the loads and the compute of each tile. A case may fix any of
them with ``nodes``, ``pes``, ``k_split`` and ``batch_split``.

* PEs per node are even, at most 8, and at most 4 with INT4 weights,
  because the post-processor holds 64 channel parameters.
* Node j of N tile t holds the ``share`` outputs from ``t * n_step + j *
  node_step`` on, with zero weights on its other lanes. Where N splits
  evenly the blocks are adjacent. Otherwise they overlap, and the
  overlapping outputs are computed by two nodes in the same order and
  stored twice with equal bytes.
* K tiles are equal multiples of 16 on tile level 0, a reduction level
  added in the GLB psum region. K is padded at its end with zero weights to
  the tile count times the tile. A tile is at most 2,048 k (the sequencer
  count), and a padded tile at batch above 1 at most 1,016 k, the reach of
  the signed coordinate 2 step of its padding test. The mapper keeps every
  tile within 1,024 releases of a register file.
* Batch tiles hold at most 16 rows, or 8 with INT4 weights, and overlap
  the same way where the batch does not split. An odd batch tile computes
  one padded row that is not stored.
* Every tile level holds at most 256 tiles, and every region fits the GLB
  budget of one node.

In the FP8 modes a padded K element at batch above 1 holds the first bytes
of the next batch row when K is not a multiple of 8, and a NaN or infinite
byte there turns its zero-weight product into NaN. Such layers give the
layer's result only on finite input bytes.

Cluster fill
~~~~~~~~~~~~

An iact or weight word at the head of a plane buffer is offered to every
enabled PE bound to that plane. Entry e goes to a PE when the PE's row ID is
15 or equals the tag row, and its column ID is 15 or equals the tag column.
A PE appends the entries it takes to its register file in order (entry 0
first). The word leaves the buffer in the first cycle in which every PE that
takes an entry has room for it. A word that no PE takes leaves at once.

Sequencer
~~~~~~~~~

The 16 PEs run in lockstep under a six-level loop nest, level 0 outermost,
level k running count_k times. At step (k0 .. k5):

* iact byte address ``a = sum(k[i] * iact_stride[i])``: entry ``a >> 3``
  counted from the iact register-file head, byte ``a & 7``;
* weight entry ``sum(k[i] * weight_stride[i])`` from the weight head;
* psum entry ``sum(k[i] * psum_stride[i])``, 0 to 15;
* *init* when every reduction level is at index 0, *drain* when every
  reduction level is at its last index.

The step executes when every enabled PE holds the entries it reads. A
release never passes entries that have not arrived, so a descriptor that
releases more than its sources send stalls and ends in WATCHDOG. Every word
a source sends in a tile must be taken by the PEs of that tile, or the tile
never ends. After
it, for every level k whose inner levels are all at their last index, the
iact head of every PE advances by ``iact_release[k]`` entries and the weight
head by ``weight_release[k]``. Releases of several levels at one step add.
A register-file entry is 64 bits; the iact and weight files hold 32 entries
each and the psum file 16 words of eight 32-bit lanes. Psum entry addresses are
taken modulo 16. An iact or weight offset at or beyond the file depth can
never be satisfied and ends in WATCHDOG.

MAC arithmetic
~~~~~~~~~~~~~~

Every mode reads one iact entry and one weight entry per step, selects the
iact byte by ``a & 7`` in broadcast mode and accumulates into one psum entry.
With *init* a lane writes its product to the psum entry, otherwise it adds
the product to it.

.. list-table::
   :header-rows: 1

   * - mode
     - products per step
     - psum entry
     - output format
   * - INT8
     - 8
     - one word of eight int32 lanes
     - int8
   * - INT4 weights, broadcast
     - 16
     - two words, 16 int32 accumulators
     - int8
   * - INT4 weights, elementwise
     - 8
     - one word of eight int32 lanes
     - int8
   * - FP8 E4M3, FP8 E5M2
     - 8, over two cycles
     - one word of eight FP32 lanes
     - the same FP8 format as the operands

There is no FP8 layer with an int8 output, and no field can request one.

**INT8.** In broadcast mode lane i computes ``x * w_i``, with x the signed
iact byte and ``w_i`` signed weight byte i. In elementwise mode lane i
computes ``x_i * w_i`` with iact byte i. Sums are 32-bit two's complement
and wrap.

**INT4 weights.** A weight entry holds 16 signed 4-bit weights, two per byte
with the low nibble first, so weight k is nibble ``k mod 2`` of byte
``k / 2`` and ranges from -8 to 7. Iacts stay int8.

* Broadcast mode. Lane i computes ``x * w_2i`` and ``x * w_2i+1``, and
  accumulator k (0 to 15) sums the products of weight k, so a step updates
  16 output channels. The psum file is then viewed as 8 entries of 16
  accumulators: psum entry e is taken modulo 8 and holds accumulators 0 to 7
  in file word 2e and accumulators 8 to 15 in file word 2e + 1, each as
  lanes 0 to 7. At a drain step every PE hands word 2e to the drain and then
  word 2e + 1, as two consecutive drain steps. The sequencer issues no step
  in the cycle after a drain step.
* Elementwise mode. Lane i computes ``x_i * w_i`` with weights 0 to 7 of the
  entry (bytes 0 to 3). Weights 8 to 15 are ignored, and the psum file keeps
  its INT8 view of 16 words.

Sums are 32-bit two's complement and wrap, as in INT8.

**FP8.** Iacts and weights are both E4M3 (mode 2) or both E5M2 (mode 3), as
defined by the OCP 8-bit Floating Point Specification:

.. list-table::
   :header-rows: 1

   * - format
     - exponent bias
     - subnormals (exponent field 0)
     - largest finite
     - infinity
     - NaN
   * - E4M3
     - 7
     - ``m/8 * 2^-6``
     - 448 (0x7E)
     - none
     - ``S.1111.111``
   * - E5M2
     - 15
     - ``m/4 * 2^-14``
     - 57,344 (0x7B)
     - ``S.11111.00``
     - ``S.11111.mm``, mm not 0

Byte 0x80 is negative zero in both formats. A step computes the eight
products of the INT8 mode (broadcast or elementwise) on four multipliers,
lanes 0 to 3 in the first cycle and lanes 4 to 7 in the second, so FP8
issues at most one step every two cycles. Each product ``p = x * w`` is
exact in IEEE 754 binary32: the product of two E4M3 values is a multiple of
2^-18 below 2^18, and of two E5M2 values a multiple of 2^-32 below 2^32.
Special operands are handled as follows:

* a zero weight (0x00 or 0x80) gives -0 whatever the iact, NaN and
  infinity included
* otherwise a NaN operand, or a zero iact times an infinite weight, gives
  NaN
* infinity times a non-zero value gives infinity
* any other zero product has the sign ``sign(x) xor sign(w)``

The first rule departs from IEEE 754 on purpose. Because x + (-0) = x for
every binary32 x, a zero weight never changes a sum. The zero weights that
pad channels, output lanes and groups therefore leave FP8 results exact
whatever bytes they meet, and a layer's own zero weights follow the same
rule.

The lane then computes ``psum = p`` with *init*, otherwise
``psum = fl32(psum + p)``: one IEEE 754 binary32 addition with round to
nearest, ties to even. The steps of one lane and entry are added in the
order the loop nest issues them. In detail:

* an exact sum of zero from non-zero operands is +0, and (-0) + (-0) = -0;
* infinity plus a finite value is that infinity, and infinities of opposite
  sign give NaN;
* every NaN result is written as 0x7FC00000;
* a sum that overflows becomes infinity with the sign of the exact sum.

Subnormal FP32 values never arise in a psum. Every product is zero or a
multiple of 2^-32 of magnitude at least 2^-32, so every rounded sum is too.
The adder therefore has no subnormal path, and flushing or keeping them
gives the same results.

**Pipeline.** The psum entry is read in the multiply stage and written in
the write-back stage. A step that reads an entry waits until every earlier
step that writes the same entry has written it, comparing entries modulo 8
in the INT4 broadcast mode. The read-to-write loop is 2 cycles in the
integer modes, so a mapping that reuses an entry 3 or more steps later
never stalls. In the FP8 modes the FP32 add takes three stages and the
loop is 5 cycles, so with one step every two cycles a reuse distance of 3
or more steps never stalls. *Init* steps read nothing and never wait.

In the FP8 modes the drain, the psum chains and the tile reduction add
psums in binary32 as well, in the order given under FP8 accumulation.

Drain
~~~~~

At a *drain* step each enabled PE hands the lane sums of its psum entry to
the drain. PEs form groups of 2^g consecutive PEs; a group's word is the
lane-wise sum of its enabled PEs in PE order, and the words of one step
leave in group order, skipping groups with no enabled PE. Then, in order:

* if the psum table names a source for this node, the next word arriving on
  the psum network is added;
* if the tile is not first, or descriptor bit 27 is set, and this node is
  not a source in the psum table, the next word of the psum reader's nest
  is added. The psum reader of a psum source does not run.

Any psum-in add lowers the drain to one word per cycle. The result goes, in
order of preference: onto the psum network if this node
is a source in the psum table; to the psum writer's next address if the tile
is not last or the final destination is the GLB; otherwise to the
post-processor.

In the FP8 modes each of these adds is a binary32 addition (FP8
accumulation below). A tree level and the GLB psum add take three pipeline
stages instead of one, and the psum-network add takes four, so a drained
word leaves the cluster 2 cycles later per tree level or GLB psum add it
passes through, and 3 cycles later for a psum-network add. The output rates
stay as above. A reduction group above one PE takes at most two drain steps
in three cycles, which is more than the FP8 step rate.

The cluster watchdog counts cycles of a running tile in which no unit of
its node makes progress. A sequencer step, a drained word, a word sent by
one of the node's weight, iact or psum sources, a post-processor GLB access
(the reads and writes of a pooling pass included) and a psum writer write
each count as progress. The watchdog faults the tile when the count reaches
WATCHDOG_ACTIVE. Words that reach a cluster while no tile runs there are
dropped and their credits returned.

FP8 accumulation
~~~~~~~~~~~~~~~~

In the FP8 modes a psum lane is an IEEE 754 binary32 value, and the psum
region and the psum network carry those lanes unchanged. Every add of the
drain, of a psum chain and of the tile reduction is one binary32 addition
``fl32(a + b)`` with the rules below, and the order of the adds is fixed, so
a layer gives a bit-exact result.

**Addition.** These are also the rules of the MAC accumulation:

* an operand whose exponent field is 0 (a zero or a subnormal) is taken as
  a zero with its own sign;
* otherwise the exact sum is rounded to 24 significant bits with round to
  nearest, ties to even, as if the exponent range were unbounded;
* a rounded magnitude of 2^128 or more gives infinity with the sign of the
  exact sum;
* a rounded magnitude below 2^-126 gives a zero with the sign of the exact
  sum (results are flushed, never subnormal);
* an exact sum of zero is +0, except that two zeros of negative sign give
  -0;
* an infinity plus a finite value, or plus an infinity of the same sign, is
  that infinity;
* a NaN operand, or two infinities of opposite sign, give 0x7FC00000.

The addition is commutative, so the operand order within one add does not
matter. Psums from the MAC are zero or multiples of 2^-32 of magnitude at
least 2^-32 and never meet the flush rules. GLB psum words written by a load
stream (descriptor bit 27) can, and they follow the rules exactly.

**Reduction group.** The group word is a balanced tree over the group's PEs
in PE order. For a group of 2^g PEs starting at PE b, lane i:

.. code-block:: text

   s[0][j] = psum of PE b+j, lane i, if PE b+j is enabled, else -0
   s[l][j] = fl32(s[l-1][2j] + s[l-1][2j+1])     l = 1 .. g
   group   = s[g][0]

With g = 0 the group word is the PE's psum unchanged. Because -0 is the
identity of the addition, a disabled PE does not change the sum, except
that a NaN passing an add becomes 0x7FC00000.

**Psum-in words.** The group word then takes the adds of the Drain section
in their order, first the psum network word, then the GLB psum word:

.. code-block:: text

   v = group
   v = fl32(v + net)      if the psum table names a source for this node
   v = fl32(v + glb)      if the GLB psum region is added

**Chains.** A chain of clusters n(0), n(1), ..., n(m), where n(k) is the
source of n(k+1), adds in chain order from the first cluster to the last:

.. code-block:: text

   c(0) = group(n(0))
   c(k) = fl32(group(n(k)) + c(k-1))             k = 1 .. m

Only n(m) adds the GLB psum word, to c(m).

**Tiles.** The tiles of a reduction add in tile order. With T(n) the word
of tile n before its GLB add (c(m), or the group word without a chain), and
P the word the psum reader returns:

.. code-block:: text

   r(0) = T(0)                 first tile, bit 27 clear
   r(0) = fl32(T(0) + P)       first tile, bit 27 set
   r(n) = fl32(T(n) + r(n-1))  every later tile

The value r of the last tile goes to the post-processor or, with final
destination GLB, to the psum region. Within each PE the products are added
first, in the order of MAC arithmetic.

Post-processor
~~~~~~~~~~~~~~

At tile start the post-processor reads the parameters of ``param_channels``
channels. Channel k is the 8 bytes at half k mod 2 of local row
``param_base + k/2``: bytes 0 to 3 bias (int32), bytes 4 and 5 multiplier
(uint16), byte 6 bits [5:0] shift. The bank bit of the row is flipped for
half 1 when the parameter region is streaming. Lanes must use only channels
below ``param_channels``; the parameters of other channels are undefined. Word j of the tile's final psums takes
step j of the output nest, which gives output address ``out_base +
sum(j[l] * out_stride[l])`` (13-bit wrap, the bank bit, bit 12, flipped for
half 1 when streaming) and channel base ``c = chan_base + sum(j[l] *
chan_step[l])`` modulo 64. Lane i uses channel ``(c + i) mod 64`` and
produces:

.. code-block:: text

   s = (psum_i + bias) mod 2^32, as int32
   p = s * multiplier                      # exact
   q = p / 2^shift, rounded half to even   # exact
   y = min(max(q + zero_point, clamp_min), clamp_max)

Byte i of the 8-byte output is y. ReLU is clamp_min equal to the zero point.

**FP8 output.** In the FP8 modes the psum lanes are FP32 and channel k's
record holds bytes 0 to 3 bias and bytes 4 to 7 scale, both IEEE 754
binary32. A subnormal bias or scale is read as zero of the same sign, and
a subnormal psum keeps its value. The
clamp fields are FP8 values of the layer's format, decoded as under MAC
arithmetic and written ``lo`` and ``hi`` below. Lane i produces:

.. code-block:: text

   t = fl32(psum_i + bias)        # IEEE 754 binary32, ties to even
   u = fl32(t * scale)            # IEEE 754 binary32, ties to even
   if u < lo: u = lo              # by value, false when either is NaN
   if u > hi: u = hi
   y = fp8(u)

The two FP32 operations follow IEEE 754, subnormal results included, with
the special cases listed under MAC arithmetic (0 times infinity is NaN).
Because -0 and +0 compare equal, ReLU (``lo`` = 0x00) keeps a -0 as 0x80 and
turns every negative value into 0x00. ``fp8(u)`` is:

* 0x7F when u is NaN, in both formats;
* otherwise u rounded to the format's precision (3 fraction bits for E4M3, 2
  for E5M2, subnormal spacing 2^-9 and 2^-16) with ties to even, as if the
  exponent range had no upper end;
* when that magnitude exceeds the largest finite value (448 or 57,344), or u
  is infinite, the largest finite value with the sign of u, so an E5M2
  output is never infinity;
* a result of zero keeps the sign of u.

Byte i of the 8-byte output is y, as in the integer path.

**Pooling.** With descriptor word 1 bit 3 set, the post-processor pools the
tile's output block after its last output is in the GLB, and the tile ends
when the last pooled output is in the GLB. The block holds G = word 0
[10:8] + 1 channel groups of eight channels for W x H pixels, where W and H
are the input width and height from word 73. A pixel takes T = G units, or
T = 2G units when word 0 bit 11 is set, in which case its last G units are
neither read nor written (a node of eight channels that stores one pixel
per GLB row). Group g of pixel (y, x) is the 8-byte unit at ``out_base +
(y*W + x)*T + g``, so the output nest must write the block in this order.
Pooled output (yo, xo), for yo below the output height P and xo below the
output width Q, is written to ``pool_base + (yo*Q + xo)*T + g`` with
``pool_base = out_base + W*H*T``. Every address wraps at 13 bits and has
its bank bit flipped for half 1 when the output is streaming, as for the
output nest.

Byte lane i of a pooled unit pools byte lane i of the window's units. With
window k (2 or 3), stride s (1 to 3), top pad pt and left pad pl, the window
of (yo, xo) holds the rows ``yo*s - pt + r`` and columns ``xo*s - pl + c``
for r and c from 0 to k - 1, in that order with c innermost.

The pass reads only the valid extent of the block, the pixels that the
store keeps. The valid width is Wv = W - word 114 [23:16] at every tile.
The valid height Hv is H - word 114 [31:24] at the last row tile and H at
every other tile. A row outside 0 to Hv - 1 or a column outside 0 to
Wv - 1 is a padded element, so without word 1 bit 23 a window never reads
outside the tile's own block and padding applies at the edges of every
tile's valid extent. The columns of a short last strip and the rows of a
short last row tile hold partial sums of pad input, and the pass treats them
exactly as layer padding. The mapper then uses pooling without crossing row
tiles for windows that tile the rows of a tile (k equal to s, no top pad)
and for a layer of one row tile. Windows that cross row tiles are described
below.

The post-processor finds the row tile of a tile from the rank
``t0 + count0 * t1`` that comes with the tile start (Networks), so a resumed
layer finds the row tile of its first tile too. The pass runs at the last
tile of a reduction, so level 0 must hold one tile or tiles that reduce
(channel tiles). The first row tile is then the tile of rank count0 - 1 and
the last row tile the tile of rank ``count0 * count1 - 1``, both taken
modulo 256.

* Max ignores padded elements. The int8 result is the largest element. In
  the FP8 modes elements compare by value, the first element in window
  order wins a tie (so -0 and +0 keep the first one met), and any NaN
  element gives 0x7F. A window of padded elements only gives 0x00.
* Average takes n as the window size k*k when padded elements are counted
  (word 1 bit 7), or as the number of unpadded elements otherwise. In the
  integer modes, with zp the output zero point:

.. code-block:: text

   d = sum over unpadded elements of (y - zp)    # padded elements add 0
   q = (d * R[n]) / 2^15, rounded half to even   # exact
   out = min(max(q + zp, -128), 127)

``R[n]`` is a fixed table, ``R = [32768, 16384, 10923, 8192, 6554, 5461,
4681, 4096, 3641]`` for n from 1 to 9, so no divider is needed. A window
of padded elements only that does not count them has n = 0, and its result
is the zero point.

**FP8 average.** In the FP8 modes the average is formed exactly and rounded
once. Each element is the exact value of its byte in the layer's format,
and with the same n and ``R[n]``:

.. code-block:: text

   d = sum over unpadded elements of value(y)    # exact, padded elements add 0
   v = d * R[n] / 2^15                           # exact
   out = fp8(v)

``fp8`` is the output conversion above: ties to even at the format's
precision, saturation to the largest finite value with the sign of v, and
a zero that keeps the sign of v. An exact sum of zero is +0, so it gives
0x00 even when every element is -0, while a negative v too small for the
format gives 0x80. ``R[n] / 2^15`` is not exactly ``1/n`` for n of 3, 5, 6,
7 and 9 (3641 / 32768 for n = 9), so v can lie up to 6.1e-5 of its value
away from the true mean, and a mean that falls on a rounding tie can round
the other way. The result is that of v.

Special elements decide the result before any sum:

* any NaN element gives 0x7F;
* otherwise, in E5M2, infinities of both signs give 0x7F, and infinities of
  one sign give the largest finite value of that sign (0x7B or 0xFB);
* a window of padded elements only that does not count them (n = 0) gives
  0x00.

**Pooling across row tiles.** With word 1 bit 23 also set, a tile pools
the windows whose last row lies in its block, and rows above the block come
from the previous row tile. The layer must have one tile on level 0. The
output region must be streaming and every tile must drain to the
post-processor, so the previous row tile's block is the other half of the
region. Its rows are rows -H to -1 of the current block. The unit of a row y
below 0 is ``out_base + ((y + H)*W + x)*T + g`` with the bank bit of the
other half.

The top pad field pt is then the row origin of the first window of a tile,
and the window of pooled row j holds the rows ``j*s - pt + r``. Rows are
padded only at the edges of the layer:

* at the first row tile, rows below 0 are padded elements;
* at the last row tile, rows above Hv - 1 are padded elements;
* elsewhere every row from -H to H - 1 is read, and the mapper keeps every
  window inside them.

A tile pools the rows j from 0 to P - 1. The first row tile starts at j = a,
with a = word 0 [13:12], and the last row tile ends at P - 1 + b, with b =
word 0 [15:14]. Pooled row j is written at ``pool_base + (j*Q + xo)*T + g``
whatever a is, so the rows a first row tile leaves out are not written and
the last row tile needs room for P + b pooled rows. The store stream's
level 3 walks the pooled pixels of a tile, one element per pixel. At the
first row tile (tile index 0 at level 1) the store leaves out the first
``a*Q`` pixels, taking ``count3 - a*Q`` elements from ``glb_base + a*Q *
glb_stride3`` and ``dram_base + a*Q * stride3`` on, and at the last row
tile it walks ``b*Q`` more pixels. A layer of one row tile does both.

The mapper computes only the R output rows that the pooled windows read,
at most ``(P_out - 1) * s - pt + k``, where P_out is the pooled height of
the layer. It pools them in row tiles of Hr rows as follows, with pad pt of
the layer and ``c = k - 1 - pt``:

* a middle row tile pools ``P = Hr / s`` rows, so Hr must be a multiple of
  s, and its first window starts ``floor(c / s) * s + pt`` rows above the
  block, at most Hr;
* the first row tile leaves out ``a = floor(c / s)`` rows, whose windows
  lie above the layer, and a is below P so that its store has a pooled row;
* the last row tile adds ``b = P_out - tiles * P + a`` rows, and both a
  and b are 0 to 3;
* when Hr does not divide R, the last row tile is short, and word 114
  [31:24] gives the ``Hr - (R mod Hr)`` rows cut from its block.

A 3 x 3 stride-2 window with pt = 1 over row tiles of two rows gives P = 1,
an origin of 1 and a = b = 0 when R is even. A 3 x 3 stride-1 window with
pt = 1 gives P = 2, an origin of 2, a = 1 and b = 1. Over 19 rows the
3 x 3 stride-2 window with pt = 1 and a bottom pad gives ten row tiles, a
last one of one row and b = 0.

A layer that pools across row tiles is preempted at tile boundaries like
any other layer. The layers that run while it is preempted may overwrite the
previous row tile's block, which the pooling pass of its next tile reads, so
its resume rebuilds that block by computing it again. When the next tile
index of the record (Preemption) has t1 = t above 0, the resume first runs
the tile whose indices are those of the record with t1 = t - 1 (the
*recomputed tile*):

* it is the tile before the recorded one in the tile loop and uses that
  tile's half, (n - 1) mod 2 for recorded tile n, for its load, its output
  block and its pooling pass, so that tile t finds the block in the other
  half;
* its load, compute and pooling pass are those of an uninterrupted run of
  tile t - 1, and it ends as any tile does, but it has no store, so its
  first-row-tile and last-row-tile trims do not apply and the pooled rows
  it writes to the GLB are not written to DRAM again. Its pooling pass reads
  the other half as usual, whatever the other layers left there, and an
  uncorrectable row there faults the layer with ECC;
* it counts as a compute tile (TILES_DONE, PERF_TILES, PERF_BUSY and the
  cluster counters);
* tile t follows, with its first-row-tile and last-row-tile trims and its
  store as in an uninterrupted run.

A resume at t = 0 computes no tile again, because the first row tile reads
no previous block. The recomputed tile is not part of the tile loop of the
record: the next tile index stays t until tile t starts, so a layer
preempted again before then keeps its record and computes tile t - 1 again
at its next resume. The layer's output in DRAM is that of an uninterrupted
run. Such a layer has no channel tiles, so no psum is carried between tiles
and no save is made unless its psum writer is enabled.

Global buffer
-------------

The global buffer holds 16 banks of 2,048 rows of 16 bytes, two banks per
node. A global byte address is node [18:16], bank [15], row [14:4] and byte
[3:0]; a global row address drops the byte field and a local row address
also drops the node. Every lane of 32 bits has its own SECDED code (Hsiao
39,32), data in code bits [31:0] and check bits in [38:32].

ECC
~~~

Every read decodes the four lanes of its row. A single-bit error is
corrected in the returned data but not in the array. A read by a compute
requester or the DMA with at least one corrected lane adds one to
ECC_CORRECTED, and a read with an uncorrectable lane adds one to
ECC_UNCORRECTABLE, writes the global row to ECC_LAST_ROW and sets
IRQ_STATUS.ECC_UNCORRECTABLE. When several banks report an uncorrectable
read in one cycle, ECC_UNCORRECTABLE adds one and ECC_LAST_ROW takes the
row of the lowest bank (node, bank). An uncorrectable read used by a layer
faults the layer with ECC. The initialization sweep and the scrub never
change these three registers.

Error injection
~~~~~~~~~~~~~~~

Software tests the ECC path by writing an error into one row:

1. write the global row to ECC_INJECT_ROW;
2. write ECC_INJECT_CTRL with ARM = 1, the lane, BIT_A and, for a
   double-bit error, DOUBLE = 1 and BIT_B;
3. write the row (or let a layer, the DMA or the scrub write it).

The injection fires on the first write to that row that writes the chosen
lane, whatever its requester (compute, DMA, initialization sweep or scrub
write-back). The 39-bit code word stored for that lane has BIT_A, and with
DOUBLE also BIT_B, inverted. The other lanes of the write are stored
correctly. When BIT_B equals BIT_A only one bit flips. ARM then returns to
0, so one arming corrupts exactly one write. ARM reads 0 at most 8 cycles
after the firing write is granted. Writing ARM = 0 disarms without firing. A
write granted within 4 cycles of the arming register write may miss the
injection. The row address is compared while armed, so ECC_INJECT_ROW is
written before ARM. The injector is off after reset.

Scrub
~~~~~

The scrub walks the array and repairs single-bit errors before a second
error in the same lane makes the word uncorrectable. It runs while
SCRUB_CTRL.ENABLE and STATUS.GLB_READY are set.

A row visit of row index r reads local row r in both banks of every node,
16 rows in all. Each bank takes the scrub read in a cycle in which no
compute requester and no DMA access uses it, so the scrub never delays
another requester. Then, for each bank:

* every lane correct: nothing more;
* at least one corrected lane and no uncorrectable lane: the corrected row
  is written back, all four lanes, again in an idle cycle of the bank.
  SCRUB_CORRECTED adds one;
* an uncorrectable lane: the row is left as it is, SCRUB_UNCORRECTABLE adds
  one, SCRUB_LAST_ROW takes the global row and IRQ_STATUS.SCRUB_ERROR is
  set. A running layer is not affected unless it reads that row itself.

The write-back is dropped when any requester writes the same row between
the scrub read and the write-back, because the row then holds newer data.
The row is seen again on the next pass. A dropped write-back is not
counted.

The next visit starts when every bank has finished the visit of row r and
SCRUB_INTERVAL cycles have passed since its start. After row 2047 the walk
returns to row 0 and SCRUB_PASSES adds one. A pass therefore takes at least
2,048 times SCRUB_INTERVAL cycles, and longer when the banks are busy.

Clearing ENABLE pauses the walk once the visit in progress has finished,
and setting it again resumes at SCRUB_STATUS.ROW. A reset returns ROW to 0
and ENABLE to 0. The scrub does not run during the initialization sweep.

Store reads
~~~~~~~~~~~

A store reads each run from the GLB in row pairs, rows row + 2k and
row + 2k + 1 for k = 0, 1 and so on, the second row only when the run
reaches it. Run bytes 32k to 32k + 31 come from pair k. A *piece* is the
bytes of one element that fall into one 32-byte DRAM block. When the
elements of a run are contiguous in DRAM (DRAM stride 1 equals E), the run
is one span and a piece is the bytes of the run that fall into one block.
The pieces of a store are written in walk order (run by run, element by
element). A store in slice mode reads each element as a run of its own, and
two slices read together (Load and store streams) count as one element
whose second row is the row of the second slice.

When a row of a pair read by a store is uncorrectable, the first piece of
that store holding a byte from the failing pair and every later piece of
the store are not written. Every earlier piece is written. A burst that is
cut short by the failing piece is issued with the beats of the earlier
pieces only. The store still reads its remaining rows, and once every burst
it issued has its B response, its ring faults with ECC. FAULT_ADDR_LO holds
the global row of the uncorrectable row (the lower one when both rows of
the pair fail) and FAULT_ADDR_HI holds 0. Only the first failing pair of a
store is reported. When the same store also receives a write error, the
fault is ECC.

DMA jobs
--------

The command processor hands the DMA load jobs (one tile, the prologue or a
restore) and store jobs (one tile or one node's save). Load jobs report
``done`` in the order they were accepted, once their rows are in the GLB,
and store jobs report ``ack_done`` in their own order, once every write has
its B response.

A restore job walks ``restore_cfg`` and a save job walks ``save_cfg`` in
place of the layer's streams. The DRAM base and the GLB base row of that
configuration are taken when the job is accepted, so the command processor
can change them for the next node's job at once. It holds every other field
until the last job of the save or restore is done.

The early load commit of the Preemption section relies on ``write_hold``, a
level of 4 bits from the command processor, one per context (ring). While
bit r is set, no load job of context r writes a GLB row and none reports
``done``. Its reads are issued as usual and their beats wait in the reorder
buffer. When the bit is cleared, its rows are written and its ``done``
follows. The rules that go with the hold:

* The bit must be set no later than the cycle in which the first job of the
  context is accepted.
* Loads leave the reorder buffer in job order, so a job accepted after a
  held job waits as well, whatever its context.
* A discarded job drains without writing, held or not, and a read error of a
  held job is reported at once.
* A held job keeps its reorder-buffer slots, and reads stop when all 62 are
  taken. The old context never waits on them, because its loads are
  discarded, its stores and save use the write channels and command fetches
  use ARID 62 and 63.

Tensor layouts
--------------

The layouts below are the ones the project's mapper writes. Any layout that
a descriptor can walk is legal.

* Activations are NHWC int8 in DRAM. A tile of input rows is loaded with one
  element per pixel (E = C, or the node's channel slice) and one run per
  row.
* Convolution weights are blocked by eight output channels. Block m holds
  R x S x C entries in (r, s, c) order with c innermost, and entry (r, s, c)
  holds ``W[8m+i][c][r][s]`` in byte i.
* Fully connected weights are entries of eight output channels for one
  input. Consecutive 32-byte pieces go to consecutive nodes, so that the
  DMA writes two rows per cycle to two different banks.
* INT4 weights are packed two per byte, low nibble first. A row with an odd
  count leaves the last high nibble zero. Convolution weights are then
  blocked by 16 output channels, and entry (r, s, c) of block m holds
  ``W[16m+k][c][r][s]`` as weight k. Fully connected entries hold 16 output
  channels for one input. The nibbles of channels at or beyond the layer's
  channel count are zero, so an odd count leaves the last high nibble of
  each entry zero. An INT4 depthwise entry holds eight channels in bytes 0
  to 3 and zero in bytes 4 to 7.
* FP8 tensors use the same layouts as int8, one byte per element.

Faults
------

.. list-table::
   :header-rows: 1

   * - code
     - name
     - cause
   * - 1
     - FETCH
     - ring entry or descriptor read returned an error
   * - 2
     - DESC_INVALID
     - descriptor check failed, or an unsupported entry type
   * - 3
     - ROUTE_CONFLICT
     - routing tables need one router output twice
   * - 4
     - LOAD_ERROR
     - a tile load read returned an error
   * - 5
     - STORE_ERROR
     - an output write returned an error
   * - 6
     - ECC
     - uncorrectable error on a GLB read used by the layer, a store's
       reads included
   * - 7
     - WATCHDOG
     - a cluster made no progress for WATCHDOG_ACTIVE cycles
   * - 8
     - INPUT_TIMEOUT
     - a compute tile waited for its load longer than WATCHDOG_ACTIVE
   * - 9
     - SEMAPHORE
     - WAIT on a faulted semaphore
   * - 10
     - DISCARD_ERROR
     - a discarded read of a preempted context returned an error
   * - 11
     - TILE_ABORTED
     - a tile ran TILE_LIMIT_ACTIVE cycles while a preemption waited on it

A fault of a layer stops new loads and tiles of that layer. A running
compute tile is flushed in every node of the instance, not only those of
the node mask, because a word of the layer can still pass through the
router of a node outside the mask. Sources stop, words in links, buffers
and register files are discarded, sequencers, drains and post-processors
reset and all credits return, after which the tile is over. A flushed tile
does not count in TILES_DONE or PERF_TILES. Outstanding reads of the layer
return and are dropped; outstanding writes complete. A store not yet
started when the layer faults is not started. Then the ring becomes
FAULTED, its TAIL moves past the faulting entry, the fault record is written
and RING_FAULT is set. A faulted entry never sets RING_DONE. The record's
DRAM address is the ARADDR or AWADDR of the failing burst. Other rings keep running. A
FAULTED ring is served again once software writes RING_STATE bit 31.

Preemption
----------

A running layer gives way to a higher ring at a tile boundary. The
preemption starts in the cycle the scheduler sees that a ring with a lower
number than the running layer's ring has work (not WAITING, not FAULTED),
provided ``CTRL.ENABLE`` is 1 and ``CTRL.HALT`` is 0. Only LAYER entries
are preempted, and a layer whose every compute tile has already started
completes instead. A layer that pools across row tiles gives way like any
other and resumes one row tile early (Post-processor). Ring 0 is never
preempted.

Sequence
~~~~~~~~

We call the running layer the old context and the higher ring's entry the
new one. From the start of the preemption:

* No further load of the old context is issued, and its loads still in
  flight are discarded. Their reorder-buffer slots keep the old context and
  drain without writing the GLB.
* A compute tile already running finishes normally. A tile still waiting
  for its inputs does not start. The next tile index of the record is the
  index of the first tile that did not start.
* The front end reads the new entry and its descriptor at once, dropping
  any fetched entry of a lower ring.
* The store engine finishes the old context's stores of completed last
  tiles, then writes the save (below) with ordinary store bursts (AWID 0).
* The new layer's load group commits as soon as its descriptor is checked
  and the discarded reads have returned, so its first weight read overlaps
  the old tile and the save. This early commit is made for a LAYER entry
  that passed its checks. The load jobs it issues are the prologue and the
  first two tile loads. A resume with saved psums issues only its prologue
  early, and its restore and tile loads follow once the entry is taken.
* The new context's first GLB write (load data, psum restore or compute)
  and its first compute tile wait until the old tile has ended and the old
  stores and save have read every GLB row. This holds between any two
  contexts, of one ring or of different rings. The DMA keeps the new
  context's rows in its reorder buffer until then (``write_hold`` of the
  new ring), and the entry is taken once the old context has ended.
* The old context ends when its tile has ended, its stores and save have
  read every GLB row and its discarded reads have returned. The context
  record is written then. The B responses of its stores and save need not
  have arrived, so the new layer does not wait for them.
* The old ring reads RUNNING until the old context ends and YIELDING (5)
  from then on, while writes of the old context are outstanding. A YIELDING
  ring is not picked. When the last of those writes has its B response,
  TAIL of the old ring stays on the preempted entry and RING_STATE shows
  PREEMPTED (3). The preempted entry sets no RING_DONE and no interrupt. The
  new ring shows RUNNING once its entry starts, which can be before or after
  the old ring reads PREEMPTED.

The ring states of a preemption are:

.. list-table::
   :header-rows: 1

   * - from
     - to
     - when
   * - RUNNING
     - YIELDING
     - the old context ends
   * - RUNNING
     - FAULTED
     - the old context faults before it ends
   * - YIELDING
     - PREEMPTED
     - the last store or save write of the old context has its B response
   * - YIELDING
     - FAULTED
     - a store or save write of the old context fails (Errors and the tile
       limit)
   * - PREEMPTED
     - RUNNING
     - the resumed layer starts

Held loads
~~~~~~~~~~

A held context keeps its reorder-buffer slots. No other load needs one
while it is held, because the discarded reads of the old context have
returned before the early commit and the save uses the store engine only.
At most three jobs are held, fewer than the DMA's eight job entries, so a
job on offer is always taken. The following cases end a hold other than
by the end of the old context:

* A ring above the new one gets work. The front end drops the new entry,
  its loads are discarded and the hold stays on until the DMA has marked
  them, so none of their rows reaches the GLB. The higher ring's entry then
  commits early in the same way. The dropped entry is read again later and
  its ring never read RUNNING for it.
* The old context faults (a tile fault, TILE_ABORTED or an error on a
  store write). The new loads are discarded in the same
  way before the flush, and the new entry is taken after the old context
  has ended, as an entry that did not commit early.
* A read of a held load returns an error. The hold continues, and the new
  layer faults with LOAD_ERROR once it is taken, before its first tile.
  The old context is not affected.
* Reset clears the hold with the rest of the command processor and the
  DMA.

Save area
~~~~~~~~~

The save is made only when the psum writer of the old layer is enabled
(word 118 bit 15). Let N be the number of nodes in the node mask, W the
psum writer's word count (the product of its four counts) and ``base`` its
base row. The save rows of a node are rows ``base`` to ``base + W - 1`` of
both banks. The save area at RING_SAVE of the old ring holds:

.. list-table::
   :header-rows: 1

   * - byte offset
     - contents
   * - 32 (k W + j)
     - bank 0, row ``base + j`` of the k-th node of the mask (k = 0 for the
       lowest-numbered node), 16 bytes
   * - 32 (k W + j) + 16
     - bank 1, same row and node, 16 bytes

So each 32-byte block is one psum word, lanes 0 to 7 in order, and the area
is 32 N W bytes long. Nothing else is written to the save area. A layer
resumes exactly only if every psum word it carries between tiles, and every
row its psum reader reads, lies in the save rows, as when the reader and
writer walk the same rows.

A descriptor fails at decode with DESC_INVALID when its save plus one output
half is more than 65,536 bytes (2,048 cycles of GLB reads at 32 bytes per
cycle):

.. code-block:: text

   save = 32 * N * W          if the psum writer is enabled, else 0
   half = E * count1 * count2 * count3 of the store stream, if enabled, else 0
   reject when save + half > 65536, or when base + W > 2048 with the writer enabled

Context record
~~~~~~~~~~~~~~

The record of ring r is held in four read-only registers at
``0x180 + 0x10 r``. Ring 0 is never preempted and its record stays 0.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - reset
     - fields
   * - 0x180 + 0x10 r
     - CTX_DESC_LO
     - 0
     - descriptor address [31:0] of the preempted layer
   * - 0x184 + 0x10 r
     - CTX_DESC_HI
     - 0
     - [7:0] descriptor address [39:32]
   * - 0x188 + 0x10 r
     - CTX_TILE
     - 0
     - next tile index, level l in bits [8l+7:8l]
   * - 0x18C + 0x10 r
     - CTX_STATE
     - 0
     - [11:0] ring entry index (TAIL at the preemption). [16] VALID, a
       context is held. [17] SAVED, the save area holds its psum rows

VALID is cleared when the resumed layer completes or faults, and by reset.
The record keeps its values until the next preemption of the ring.

Skipping the save
~~~~~~~~~~~~~~~~~

A context that is preempted again is not saved when VALID and SAVED are set
and both the entry index and the next tile index equal its record, that is
when it has not finished a tile since it resumed. Its save area is still
current, its restore loads in flight are discarded, and the record is left
as it is. In every other case the save is made and the record rewritten.

Resume
~~~~~~

A PREEMPTED ring is picked like any ring with work, so preempted contexts
resume in priority order once no higher ring has work. The resume:

1. reads the entry at TAIL and its descriptor again and checks them
   (software must not change them while the ring is PREEMPTED);
2. runs the prologue again, all static load streams including the
   parameter region, because the other layers may have overwritten them;
3. restores the save rows from the save area with ordinary load bursts, in
   the layout above, once every write of the save has its B response. There
   is one load job per node of the mask, in node order, and the jobs are
   issued back to back, so the restore of eight nodes costs one read
   latency and not eight. The save is written the same way, one store job
   per node;
4. continues the tile loop at the next tile index of the record, the load
   pointer included. Tile n keeps half n mod 2. A layer that pools across
   row tiles first computes the tile before it again, without its store,
   when the record's row tile is not 0 (Post-processor), and its loads
   start at that tile.

Tiles, their order and every accumulation are those of an uninterrupted
run, the recomputed tile of a layer that pools across row tiles aside, so
the layer's output in DRAM is bit-exact. The entry and descriptor
may be read ahead while another layer runs. RING_STATE shows PREEMPTED until
the resumed layer starts and RUNNING from then on. A fault during a resume (a watchdog, an ECC error, a
load error on a restore read) faults the layer as usual and clears VALID.

Rings nest: with rings 3, 2 and 1 preempted in turn, three contexts are
held at once, one per ring and each in its own save area.

Errors and the tile limit
~~~~~~~~~~~~~~~~~~~~~~~~~

An error response on a discarded read of a preempted context faults that
context with DISCARD_ERROR (code 10). Its ring becomes FAULTED, TAIL moves
past the preempted entry, VALID is cleared, and the fault record names that
ring, its descriptor and the failing ARADDR, with RING_FAULT of that ring.
The running layer is not affected. An error on a store or save write of the
old context faults that context in the same way with STORE_ERROR, also when
the B response arrives after the new layer has started. The old ring then
goes from YIELDING to FAULTED without reading PREEMPTED.

When a higher ring has work while a compute tile of a lower ring's layer
has run for TILE_LIMIT_ACTIVE cycles or more (and TILE_LIMIT_ACTIVE is not
0), the tile is flushed and the layer faults with TILE_ABORTED (code 11)
instead of being preempted. This holds whether the work arrives before or
after the tile reaches the limit, and for the last tile of a layer too. Its ring becomes FAULTED with no context saved. The
aborted tile does not count as a TILE_OVERRUN. A tile that ends within
TILE_LIMIT_ACTIVE cycles is never aborted.

Latency
~~~~~~~

The target is at most TILE_LIMIT + 2,048 cycles from the priority-0
doorbell (AXI4-Lite write accepted) to the first weight-load AR handshake of
that job. The path does not include the old tile or the save, because the
new load group commits on its own. The worst case, with 62 old loads of 8
beats in flight and 400 cycles of read latency, is:

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - doorbell seen by the scheduler, ring picked
     - 4
   * - a lower ring's descriptor read already in flight returns behind the
       old load beats (400 + 62 x 8 + 16)
     - 912
   * - ring entry read
     - 401
   * - descriptor, two reads of 8 beats
     - 416
   * - checks and route derivation (45), 168 configuration words
     - 213
   * - load commit (old reads have returned), first AR
     - 8
   * - total
     - 1,954

The time to the new job's first GLB write is bounded by the rest of the old
tile (at most TILE_LIMIT_ACTIVE, or it is aborted) plus the old stores and
save, which the decode check keeps within 2,048 cycles of GLB reads, plus
one read of the new load when its data has not yet returned. With no
back-pressure on AW and W, PERF_FIRST_WRITE_MAX must stay at or below
TILE_LIMIT + 4,096 cycles.

A layer that pools across row tiles gives way at the end of its running
tile like any other layer. Its pooling pass is part of the tile, so
TILE_LIMIT covers it, and both bounds hold while such a layer runs. The tile
that its resume computes again adds to the resumed layer's time, not to the
new job's latency.

Release status
~~~~~~~~~~~~~~

This release builds preemption as specified above. Built and covered by
``unit-cmd``, ``unit-dma`` and the instance cases ``preempt_resume_static``,
``preempt_nest``, ``preempt_resume_psum``, ``preempt_during_restore``,
``preempt_restore_error``, ``preempt_restore_watchdog``,
``preempt_latency_early``, ``preempt_overwrite_save``, ``reset_mid_save``,
``reset_mid_restore``, ``preempt_conv_maxpool3x3_s2_rows``,
``preempt_conv_avgpool3x3_s1_rows``, ``preempt_pool_rows_stem`` and
``preempt_latency_pool_rows``:

* the preemption request at a tile boundary, the stop and discard of the old
  loads, the running tile finishing and no further tile starting;
* the early load commit of the new layer, with its GLB writes held in the
  DMA until the old context has ended, and the ends of a hold listed under
  Held loads;
* the YIELDING and PREEMPTED states with TAIL on the entry, the CTX_*
  registers with VALID and SAVED, and no RING_DONE for the preempted entry;
* the save of the psum writer's rows to the save area and their restore
  after the rerun prologue, with one store or load job per node of the mask
  in node order and the jobs issued back to back, so a layer with live psums
  gives way at the next tile boundary;
* the skip rule for a context preempted again before it finishes a tile;
* the resume with a fresh entry and descriptor read, the prologue run again
  and the tile loop continued at the recorded tile and half;
* the preemption of a layer that pools across row tiles, at row tile 0, at
  its first row tile boundary, in the middle, before its last row tile and
  again before its recomputed tile, and the resume with the recomputed tile
  (also in ``unit-ppu`` for the row tile taken from the rank);
* nesting of three contexts and resume in priority order;
* TILE_ABORTED, DISCARD_ERROR and the decode check of the save bound and the
  save rows;
* the per-ring write counts of SIGNAL and FENCE, the end of the old context
  before its B responses, the late STORE_ERROR of the old ring, and
  PERF_FIRST_WRITE_MAX.

The ends of a hold listed under Held loads are covered by ``unit-cmd`` and
by the instance cases ``reset_mid_hold``, ``preempt_hold_second``,
``preempt_hold_store_error``, ``preempt_hold_tile_aborted`` and
``preempt_hold_load_error`` and ``preempt_hold_save_error``.
``preempt_pool_across_tiles`` checks that a layer pooling across row tiles
gives way at the next tile boundary and resumes one row tile early.

Ordering and concurrent requests
--------------------------------

* Two rings with work: the lower-numbered ring's entry starts first. Entries
  of different rings are otherwise unordered.
* A doorbell and an entry completion in the same cycle: the doorbell is
  kept, and the ring is seen as having work at the next choice.
* Compute requesters and the DMA on one GLB bank: compute wins, in the
  order weight source 0, weight source 1, iact source 0, iact source 1, psum
  reader, psum writer, parameter reader, output writer, then the DMA. A DMA
  access can be delayed without bound by compute but never delays it.
* Two DMA writes to one row in flight: they reach the bank in the order the
  DMA issued them. Compute reads of rows loaded for a tile happen only after
  the load completed.
* A host register write and a layer commit in the same cycle: the commit
  takes the shadow value before the write.
* Two semaphore increments in one cycle (port and host): both are counted.
* A WAIT subtraction and an increment of the same semaphore in one cycle:
  both take effect. A WAIT subtraction and a SEM_CLEAR of the same
  semaphore in one cycle: the clear wins and the WAIT does not complete.
* A SIGNAL is sent after every earlier write of its ring has its B
  response. Outstanding writes of other rings never delay it. A WAIT orders
  nothing by itself, and the writes of the entries after it start only after
  it completes.
* A psum restore reads the save area only after every write of the save has
  its B response.
* A doorbell of a higher ring in the cycle a tile of a lower ring ends: the
  preemption takes effect at that boundary, and the next tile does not
  start.
