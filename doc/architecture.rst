Cenote-NPU architecture
=======================

Cenote-NPU is one accelerator instance with 1,024 INT8 multipliers, placed
four times on the SoC. It runs in one clock domain at 480 MHz (2.08 ns) and
connects to the SoC through a 256-bit AXI4 master, an AXI4-Lite register
slave, a level interrupt and a semaphore link to the other instances. The
interface seen by software and the SoC is specified in the Cenote-NPU interface specification.

We organise the array as the hierarchical mesh network of Efficient
Processing of Deep Neural Networks, Section 5.9.1, and express every mapping
as a loop nest in the sense of Sections 5.6 and 5.7. Eight identical nodes
form a 2 x 4 mesh. A node holds a slice of the global buffer (the source
cluster), one router per network plane (the router cluster), a PE cluster of
16 PEs and a post-processor. The command processor, the DMA and the control
and status unit sit beside the mesh.

.. code-block:: text

              AXI4-Lite      irq    semaphores          AXI4 256-bit
                  |           |         |                    |
              +---+-----------+---+  +--+-------+      +-----+-----+
              |  cn_csr           |--|  cn_cmd  |------|  cn_dma   |
              +-------------------+  +----+-----+      +-----+-----+
                   configuration bus, tile control           |
                                  |                    cn_glb_fabric
   +-----------+-----------+------+----+-----------+         |
   | node 0    | node 1    | node 2    | node 3    |<--------+
   | cn_glb    |           |           |           |
   | cn_wnoc   |  mesh links: weight x2, iact x2, psum x1     |
   | cn_inoc   |           |           |           |
   | cn_pnoc   |           |           |           |
   | cn_cluster|           |           |           |
   | cn_ppu    |           |           |           |
   +-----------+-----------+-----------+-----------+
   | node 4    | node 5    | node 6    | node 7    |
   +-----------+-----------+-----------+-----------+

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - modules
     - function
   * - command processor
     - ``cn_cmd``
     - rings, entry and descriptor fetch, decode and checks, route
       derivation, configuration bus, tile loop, faults
   * - DMA
     - ``cn_dma``
     - AXI4 master, command fetch, load engine with a 62-slot reorder
       buffer and realigner, store engine
   * - global buffer
     - ``cn_glb``, ``cn_glb_fabric``
     - two banks per node with SECDED, bank arbitration, ECC initialization,
       the DMA access fabric
   * - weight network
     - ``cn_wnoc``
     - per-node sources and routers of the two weight planes
   * - iact network
     - ``cn_inoc``
     - per-node sources and routers of the two iact planes
   * - psum network
     - ``cn_pnoc``
     - the 256-bit psum plane, psum reader and writer of the GLB psum region
   * - PE cluster
     - ``cn_cluster``
     - plane buffers, multicast fill, register files, six-level sequencer,
       drain with group sums
   * - MAC datapath
     - ``cn_mac``
     - eight lanes per PE, multiply and accumulate in separate stages
   * - post-processor
     - ``cn_ppu``
     - bias, requantization, clamp, output writes
   * - control and status
     - ``cn_csr``
     - AXI4-Lite registers, shadow copies, interrupts, fault record,
       counters, semaphores, with the AXI4-Lite channels
       (``cn_csr_axil``), the ring registers (``cn_csr_rings``) and the GLB
       injection and scrub registers (``cn_csr_glb``) in modules of their
       own

Shared code lives in ``rtl/common``: the package ``cn_pkg`` (widths,
encodings and the descriptor decoders), one interface with modports per unit
boundary, ``cn_fifo``, the loop-nest walker ``cn_loop_nest`` used by the DMA,
the network sources, the sequencer and the post-processor, and the RAM
wrappers ``cn_ram_sp`` and ``cn_ram_1r1w``. The mesh size, PEs per cluster,
register-file depths, drain-queue depth, post-processor lane words and DMA
queue depths are parameters, so the formal build runs at 2 x 2 and the
layout build at 1 x 2 with reduced sizes from the same RTL.

Data path budgets
-----------------

.. list-table::
   :header-rows: 1

   * - path
     - per cycle
     - note
   * - AXI read
     - 32 B
     - up to 62 tile-load reads plus 2 command fetches in flight; 62 x 8
       beats cover 400 cycles of latency at full rate
   * - AXI write
     - 32 B
     - up to 64 bursts awaiting B
   * - DMA to GLB
     - 32 B
     - two rows per cycle when they fall in different banks
   * - GLB bank
     - one 128-bit row
     - one-port macros, 32-bit lane write enables
   * - iact or weight link
     - 128 bits and two tags per plane
     - two planes per network
   * - psum link
     - 256 bits
     - one plane
   * - cluster fill
     - one word per plane
     - multicast to the 16 PEs by tag
   * - PE
     - 8 INT8 MACs
     - 16 INT4 x INT8 MACs, or 4 FP8 MACs with FP32 accumulation
   * - cluster drain
     - two psum words
     - half a word per cycle through the GLB psum region
   * - post-processor
     - 16 integer or 8 FP8 values
     - per node

Global buffer
-------------

Each node owns two banks of 2,048 rows by 128 bits. A bank is four
``fakeram7_2048x39`` macros, one per 32-bit lane with its own (39,32) SECDED
code, so 32-bit lane writes never need a read-modify-write. The instance has
64 macros. Each bank has a fixed-priority arbiter: compute requesters in a
fixed order, then the DMA, then scrub. A DMA access can therefore never
delay compute, and the length of a compute tile does not depend on memory
latency.

The DMA reaches the banks through the access fabric beside the mesh
(``cn_glb_fabric``). Every path across the link between the fabric and a
slice starts at a register on one side and ends at a register on the
other, and none crosses it twice in a cycle:

* per bank, the fabric sends at most one request a cycle from the heads of
  its read and write queues, and a read or write that finds its queue empty
  is sent in the cycle it arrives;
* the request is registered in a three-deep DMA queue in the slice, and the
  fabric holds one credit for each entry;
* the arbiter takes the DMA request at the head of that queue, and the slice
  returns a registered credit for every granted request;
* the fabric decides to send on its own registers only, so a credit is
  spent the cycle after it arrives. Three entries cover that loop, and a
  bank that grants the DMA every cycle takes one DMA access a cycle;
* read data, ECC pulses and the scrub and injection signals also cross
  from registers, and the reads of a bank return in grant order, so the
  fabric matches them to their tags with a queue per bank.

A write counts as done for the DMA (``wr_idle``) once the slice has granted
it. With no compute traffic, ``wr_idle`` rises 4 cycles after the last
write is accepted, and a lone DMA read of idle banks is answered 5 cycles
after it is accepted (``make unit-glb``).

A descriptor carves each node's 64 KiB into regions. A static region is
loaded once per layer in the prologue. A streaming region has two halves in
the two banks of the node, selected by the tile's parity, so the DMA fills
one half while the cluster reads the other.

Networks
--------

Weights, iacts and psums travel on separate networks. A router is a set of
multiplexers: each output (north, south, east, west, local cluster) takes
one input (north, south, east, west, local source) or none, and every
output is registered, so a word moves one hop per cycle and words of one
source stay in order. Routers hold no buffers and no flow control.

The descriptor gives, for every plane, the source node that feeds each
destination cluster. The command processor derives the router selects by
dimension-ordered routing, row first, so each source's routes form a tree,
and it rejects a table in which two sources need the same router output.
The modes of Section 5.9.1 are patterns of this table: high bandwidth (each
source feeds its own cluster), broadcast (one source feeds all clusters),
grouped multicast (one source per group of clusters) and interleaved
multicast (the two planes carry different streams and the tags steer them
to different PEs).

Flow control is by credits at the cluster ports only. Every destination
port has a 16-word buffer, every source holds one counter per destination
it feeds and sends only when all of them are non-zero, and each destination
returns a registered credit pulse per popped word. The round trip is below
16 cycles, so a source streams at one word per cycle. A reduced build can
define a smaller depth (``CN_NOC_BUF_DEPTH``), which keeps the networks
correct but leaves the longer routes of the 2 x 4 mesh below one word per
cycle, because the round trip then exceeds the buffer.

PE cluster and MAC datapath
---------------------------

The 16 PEs of a cluster run in lockstep under one six-level loop-nest
sequencer. Every address it produces is affine in the loop indices, so
weight stationary, row stationary, replication, folding, depthwise and
fully connected mappings are all loop bounds, strides, PE tags, reduction
groups and routing tables. There are no layer-type special cases.

Each PE has an iact and a weight register file of 32 entries of 64 bits,
both circular and filled in arrival order, and a psum file of 16 words of
eight 32-bit lanes, all in flops. The sequencer reads at offsets from the
heads and releases entries when a loop level completes. A read of an entry
that has not arrived stalls the cluster, which serves sliding windows and
streamed weights alike. A disabled PE takes no entries, so its register
files are held clear and ignore releases, and a tile can release any number
of entries without wrapping their counts. Fill follows the multicast
controller of Section 5.7.4: each 64-bit entry carries a row and column tag,
and goes to every PE whose IDs match.

A PE has eight lanes. In broadcast mode one iact byte meets a weight word of
eight output channels; in elementwise mode lane i multiplies byte i of both
words, for depthwise layers. The MAC pipeline is register-file read,
multiply, 32-bit accumulate and write back, each in its own stage. The
accumulate is a read-modify-write of the psum file, so a scoreboard stalls a
step that would read an entry still in flight.

Each lane multiplies the iact byte by the two nibbles of its weight byte
separately (8 x 4 and 8 x 5 signed products). INT8 recombines the two parts
in the multiply stage. With INT4 weights in broadcast mode they stay apart as
two products for two output channels, so 16 accumulators are updated per
step. The psum file then works as eight pairs of words, written together,
and a drain step hands out the second word of the pair one cycle after the
first. The sequencer keeps the cycle after an INT4 drain step free for it.

FP8 uses four multipliers, each forming the exact binary32 product of two
E4M3 or E5M2 bytes, and four binary32 adders. A step takes two cycles, lanes
0 to 3 and then lanes 4 to 7, so the sequencer issues FP8 steps at most
every other cycle. The adder (``cn_fp32_add``) has three stages: align,
add, and normalize with rounding. Its output goes into the psum word
register, so the read-to-write loop grows from two cycles to five and the
scoreboard watches five steps instead of two. The MAC and the drain
instantiate the adder without its subnormal path (``SUBNORMALS`` clear),
since accumulated FP8 products are never subnormal.

When a reduction ends, the drain sums the words of each reduction group in
PE order, then adds the psum-network input and the GLB psum-region input
where the layer routes them, and sends the result to the psum network, the
GLB psum region or the post-processor, at up to two words per cycle.

In the FP8 modes every add of the drain is a binary32 add on ``cn_fp32_add``,
eight adders per word. Each tree level, the psum-network add and the GLB
psum add has its own adders (``cn_cluster_float_add``), so a level takes
three stages instead of one. The adders cannot stall, so each is followed
by a small queue and takes a word only when the queue has room for it and
for the words still in its stages. Back-pressure from the psum network or
the post-processor therefore fills the queues and then stops the drain
queues, as in the integer modes, and no word is lost.

The FP8 mode bit reaches several thousand drain bits, and its buffer tree
together with the align logic does not fit in one cycle. We therefore keep
the mode out of the operand paths between binary32 adders:

* a tree level adds the binary32 words of the level below directly, and the
  mode only picks which level's words leave as group words;
* the psum-network sum goes through the integer psum-network register on its
  way to the GLB psum add, so the psum-network add takes one cycle more than
  the other binary32 adds;
* the drain works from registered copies of the mode bit, one for its valid
  and ready logic and one for each word multiplexer, so that no handshake
  waits behind the buffer tree. The copies follow the bit one cycle late,
  which is safe because the mode changes only at a compute commit, while
  the drain is idle. The cluster checker asserts this.

The psum-in adds keep their rate of one word per cycle with four-word
queues. The tree levels have three-word queues and take two steps in three
cycles, which is above the FP8 step rate of one every two cycles. Disabled
PEs feed -0 into the tree, which leaves every sum unchanged.

Post-processor
--------------

The post-processor adds the per-channel bias, multiplies by a 16-bit
multiplier, shifts right with round half to even, adds the output zero point
and clamps to the activation range, which also saturates to INT8. The
parameters of up to 64 channels are read from the GLB at tile start.

FP8 layers go through a separate lane per channel (``cn_ppu_float_lane``):
a binary32 bias add, a binary32 scale multiply split into two 24 x 12
products, the clamp and the conversion to FP8 with saturation. The bias add
is the MAC's adder (``cn_fp32_add``) with ``SUBNORMALS`` set, because a
psum of the post-processor can be any binary32 pattern. A subnormal psum
enters with exponent 1 and no hidden bit, and a sum below 2^-126 is exact.
The lane takes the sum from the adder's exponent and significand outputs,
which give it normalized with an exponent of zero or below, so the scale
multiply needs no normalizing step. Taking a subnormal psum as zero, as the
MAC instances do, gave -0 plus +0 = +0 where the exact sum is the negative
psum, and the wrong sign survived the scale into a zero output. It has seven stages against six for the integer lane, so the
integer result takes one extra register and both kinds leave together. A
scaled value that binary32 rounds to a non-zero subnormal is kept as the
smallest normal of its sign, which converts and compares against FP8 bounds
exactly as the subnormal would. Values that round to zero become zero.

The integer lanes take both drain words of a cycle, but only the lanes of
word 0 have an FP8 lane beside them, because FP8 outputs are needed at eight
values per cycle. When an FP8 tile takes two words, the drain is closed for
the next cycle and the second word follows the first through word 0. This
saves eight FP8 lanes per node and leaves every output unchanged.

Pooling (``cn_ppu_pool``) runs after the last output write of a tile, on the
same GLB port. It walks the windows in (row, column, group) order and their
elements in window order, one element per cycle, and issues a read for each
unpadded one. Every element, read or padded, enters a delay line as long as
the GLB read latency, so it meets its read data there and the windows stay
in order without a tag. Eight byte lanes (``cn_ppu_pool_lane``) keep the
running maximum or the sum, and a finished window goes through seven stages:
decode, accumulate, the reciprocal product, integer rounding or the FP8
magnitude, the leading one, the FP8 shift and the packing.

The pooled units wait in an 8-entry queue and take the port ahead of the
reads, so a window of k x k elements costs k*k + 1 port cycles and the
windows overlap in the pipeline. At most 8 windows may be open between their
last read and their write, so the queue never fills. A 3 x 3 window costs 10
cycles per 8 channels, against about 14 before the pass was pipelined.

The FP8 average sums exact element values in units of 2^-16 (37 bits hold
nine E5M2 values), multiplies by the reciprocal and converts the product, a
multiple of 2^-31, to FP8 in one rounding. The leading one picks the step of
the result, which is never below the subnormal step of the format, so one
right shift gives the code with its guard and sticky bits.

DMA
---

The DMA runs 4-D strided load and store streams with per-tile offsets. A
load may start and end at any byte. Every run starts on a GLB row and its
tail is filled with the pad value, and padding outside the tensor is
inserted without a DRAM read. Reads are split into bursts of up to 256
bytes that never cross 4 KiB; each takes one of 62 reorder-buffer slots,
whose number is its ARID and which is tagged with its context. Beats are
written to the slot in any order. A burst whose every block fills two whole
GLB rows, at rows spaced evenly, is written to the GLB straight from its
slot as soon as all its beats are in, in any order of bursts. The other
bursts drain to the realigner in issue order, and the realigner counts the
direct bursts' rows as they pass, so a slot is freed once its data has left
and one slow read no longer holds the completed ones behind it. The reorder
buffer is banked one-port RAM with a skid buffer per bank. Command fetches
use ARID 62 and 63 and a buffer of their own.

Load and store are separate engines with their own configuration. An error
response marks its slot and context: the DMA stops issuing for that context,
drops its returning data and reports the fault, leaving other contexts
alone. A context can also be held: its reads go out and fill their slots,
but the drain and the realigner write none of its rows until the command
processor releases it.

In slice mode the walker steps through the slices of each element before
moving to the next element, and every slice starts a run of its own. A
tensor loaded in channel slices, one per node, is then read pixel by pixel
in full bursts. Every slice passes the walker and the realigner as one
chunk, and both handle one chunk a cycle, so 16-byte slices are written at
16 bytes per cycle.

Every chunk carries the GLB row step of its run (``row_step_m1``), and the
realigner writes row k of a run at row + k * step. A 32-byte run with the
node step puts its rows in nodes 2j and 2j + 1, which use different write
ports, so two 16-byte slices merged into one run are written in one cycle.
The stream setup merges slices 2j and 2j + 1 of a load as it does for a
store, when the slices are 16 bytes, lie side by side in DRAM and come in
an even count. Such a run carries the slice step as its row step, and its
blocks never take the direct path of the reorder buffer because their two
rows are not adjacent. Every other run has a step of one.

Slices with element pad bytes are not merged. Each of them ends in pad
bytes of its own, which a 32-byte run with one data span and one pad span
cannot express, so such a load stays at one slice every two cycles.

A store in slice mode walks the same order. The GLB reader steps through the
slices of each element as runs of their own, one row pair each, and the
write side merges the pieces of consecutive slices into beats and bursts.
Slices of 16 bytes that lie side by side in DRAM are taken two at a time,
the two rows of a pair request coming from the two nodes, so a depthwise
output of 16-byte slices leaves at one W beat per cycle in 8-beat bursts.

The walker compares every data span with the stream's read limit. A span at
or above the limit becomes padding, and a span across it is cut at the limit
and followed by a padding span of the bytes above it. A run with a limit
still goes out as one span when its elements are contiguous, so the limit
costs a cycle only at the one span that crosses it.

Command processor
-----------------

Four rings in DRAM, one per priority, hold LAYER, SIGNAL, WAIT and FENCE
entries. A layer is a tile loop of up to four levels. Three tile pointers
run it: load (the DMA fills the next halves), compute (every cluster and
post-processor) and store (the DMA drains finished output halves). A compute
tile starts only when its inputs are resident and its output space is free,
and once started it never waits for memory, so its duration is fixed by the
descriptor. The command processor measures each tile against TILE_LIMIT.

The layer sequencer (``cn_cmd_layer``) takes each entry, commits its
configuration, gives way to a higher ring, keeps the context records and
ends the entry. Three parts of it are modules of their own: the group
commits (``cn_cmd_commit``), the context records with the resume point of a
taken entry (``cn_cmd_context``), and the semaphore requests and ends of
SIGNAL, WAIT and FENCE entries (``cn_cmd_sync``). The load and compute
pointers run in the tile loop (``cn_cmd_tiles``), which also flushes the
nodes and detects the faults of the running layer. The store pointer and the
write counts of each ring sit in ``cn_cmd_store``.

Configuration travels on a pipelined bus into shadow registers in every
unit and commits in three groups, load, compute and store, each when its
engine is idle. The next entry and descriptor are fetched and checked while
a layer runs.

A SIGNAL waits for the B responses of its ring's earlier writes and then
hands one increment to the semaphore unit. A WAIT that finds its count short
parks its ring in WAITING; the scheduler keeps the semaphore index and count
and offers the ring again once the count is reached or the semaphore
faults, and the entry is read once more.

A FENCE ends without waiting, because its ring can have no write without a
B response by the time the FENCE is taken. The writes of a ring are the
tile stores and psum saves of its own layers, and each way a layer ends
leaves none of them open to a later entry of the ring:

* a layer that completes does so only after the B responses of all its
  stores;
* a layer that gives way leaves its ring YIELDING until its last store or
  save has its B response. The scheduler does not pick a YIELDING ring, and
  the front end drops an entry of that ring fetched ahead, because TAIL
  stays on the preempted layer;
* a layer that faults ends only when the store engine is idle, so with no
  write of any ring outstanding, and its ring stays FAULTED until software
  clears it.

The bound checker of ``cn_cmd`` asserts at every FENCE that the write count
of its ring is zero and its store queue empty. A SIGNAL still tests the same
condition before it sends its increment, as the interface specification
requires (section Rings and entries), although the argument above applies
to it as well.

A ring above the running layer's ring with work asks the layer to give way.
The layer sequencer stops issuing loads, discards those in flight, lets the
running tile and its stores finish and then ends the entry as preempted:
TAIL stays, the ring shows YIELDING until the B responses of its stores
and save are in and PREEMPTED after that, and its context record
(descriptor, entry index, next tile and half) is kept in the command
processor. The new layer does not wait for this. Its entry is fetched and
checked at once, and as soon as the discarded reads are back its load group
commits and its loads start (``cn_cmd_early``). The DMA keeps their rows in
the reorder buffer (``write_hold``) until the old tile has ended and the old
stores and save have read the GLB, so the two contexts never meet in the
GLB. The
resume is an ordinary pick of that ring; the record turns the refetched
layer into a start at the recorded tile, after its prologue. A layer with
live partial sums in the GLB saves them to its ring's save area, one DMA
store job per node of its mask, and the resume loads them back after the
prologue and before the first tile (``cn_cmd_save``). The flush of a faulting layer goes to every node
and waits for each to report done, because words of the layer can sit in
routers outside its node mask.

Faults
------

A fault of a layer flushes its running tile, drops its outstanding reads,
lets its writes finish, marks the ring FAULTED, moves the tail past the
entry and writes the fault record. Other rings keep running. The cluster
watchdog and the input watchdog turn a bad descriptor into a fault, never a
hang.

Preemption latency budget
-------------------------

The target is TILE_LIMIT + 2,048 cycles from the priority-0 doorbell to the
new job's first weight read. Because the load engine commits on its own,
the first load does not wait for the tile boundary, and the path is the
fetch chain alone:

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - doorbell seen by the scheduler
     - 8
   * - ring entry read behind up to 62 x 8 beats of old loads, at up to
       400 cycles of latency
     - 920
   * - descriptor, two reads, old loads stopped
     - 420
   * - decode, route check, first load issued
     - 64
   * - total
     - about 1,410

Performance targets
-------------------

Utilization is useful MACs (C x R x S x M x P x Q per group and batch,
padded taps included) divided by 1,024 times the cycles of the window.

.. list-table::
   :header-rows: 1

   * - target
     - figure
     - window
   * - INT8 3x3 stride-1 conv, C = M = 64, 56 x 56 output
     - at least 85%
     - layer start to last output write acknowledged
   * - 3x3 depthwise, 128 channels
     - at least 60%
     - first to last compute tile, input and output resident
   * - batch-1 fully connected
     - at least 90% of the read bound
     - layer start to end, against bytes read / 32
   * - priority-0 preemption
     - at most TILE_LIMIT + 2,048 cycles
     - doorbell to first weight read, TILE_LIMIT = 4,096

Implementation
--------------

The flow is the OpenROAD reference flow on ASAP7 at 2.08 ns with the
fakeram macros behind the RAM wrappers (``CN_ASAP7_MACROS``). The wrappers
map an array of more than 4,096 bits to a macro and keep a smaller one in
flops, except a 64-bit register file of 16 entries or more (see Storage and
macros). The figures below are synthesized cells and area before placement,
each from the make target named with it.

Where the cells go
~~~~~~~~~~~~~~~~~~

A PE is 54,593 cells (7,493 um2, ``make synth-cn_pe``), and 128 of them make
up most of the instance. Its three register files hold 8,192 bits in flops.
ASAP7 has no enable flop, so every stored bit also carries a hold
multiplexer, and the two appends per cycle put a source select and an
address compare on every entry.

.. list-table::
   :header-rows: 1

   * - part of cn_pe
     - contents
     - cells
     - area (um2)
   * - iact register file (``cn_pe_rf``)
     - 32 x 64 bits, two appends and one read per cycle
     - 12,700
     - 1,733
   * - weight register file (``cn_pe_rf``)
     - 32 x 64 bits, two appends and one read per cycle
     - 12,626
     - 1,729
   * - psum file and read register (``cn_pe``)
     - 16 x 256 bits, one read and one write per cycle
     - 22,078
     - 3,152
   * - MAC (``cn_mac``)
     - eight 8 x 8 multipliers and 32-bit accumulators
     - 7,189
     - 878

The table is of the INT8 PE. With the INT4 and FP8 lanes the PE is 80,118
cells (10,380 um2, ``make synth-cn_pe``) with its iact and weight register
files in flops, and 56,349 cells (8,013 um2) with those files banked into
four ``fakeregfile_64x64`` macros.

A mesh node is 1,342,027 cells (``make synth-cn_node``, with its 16 PEs
counted at 54,593 cells each). The PEs take two thirds of it, and the
cluster around them and the post-processor most of the rest.

.. list-table::
   :header-rows: 1

   * - part of cn_node
     - largest contents
     - cells
   * - 16 PEs
     - register files
     - 873,488
   * - cluster drain
     - 16 queues of 4 x 256 bits (85,696), psum-network buffer of
       16 x 256 bits (21,165), adder tree and output (60,097)
     - 166,958
   * - cluster fill
     - four input buffers of 16 x 144 bits (48,508)
     - 61,031
   * - cluster sequencer, configuration and glue
     - loop nest and address generators
     - 10,819
   * - post-processor
     - 16 lanes (80,432), parameter file of 64 x 54 bits with two
       eight-channel read ports (32,250)
     - 133,520
   * - weight, iact and psum network stops
     - routers and return buffers
     - 87,559
   * - GLB slice
     - eight ``fakeram7_2048x39`` macros, SECDED and arbitration
     - 8,526

Eight nodes make 10,736,216 cells. The units outside the mesh add about
475,000 more from their own runs: the DMA (298,932, ``make synth-cn_dma``
before the change that gave its submodules separate GLB and fetch ports),
the GLB fabric (133,437, ``make synth-cn_glb_fabric``), the command
processor (35,072, ``make synth-cn_cmd``) and the registers (7,027,
``make synth-cn_csr``).

Storage and macros
~~~~~~~~~~~~~~~~~~

The platform register files (``fakeregfile_64x64``, ``fakeregfile_128x64``
and ``fakeregfile_32x46``) have one write and one synchronous read port.
``fakeregfile_64x64`` is 8.36 x 28.0 um (234 um2) for 4,096 bits, against
about 1,730 um2 of flops and logic for the 2,048 bits of one PE input
register file. We list each large storage with the macro question below.

.. list-table::
   :header-rows: 1

   * - storage
     - bits
     - access
     - macro
   * - PE iact and weight register files (``cn_pe_rf``)
     - 2 x 32 x 64 per PE
     - two appends (tail and tail + 1) and one read per cycle, read
       address registered a cycle ahead
     - Used. Each file is split into an even and an odd bank, because two
       consecutive appends always land in different banks. Each bank is a
       ``cn_ram_1r1w`` of 16 x 64, which the wrapper maps to a
       ``fakeregfile_64x64`` with 16 of its 64 rows in use. The synchronous
       read replaces the registered read word.
   * - PE psum file (``cn_pe``)
     - 16 x 256 per PE
     - one read in the multiply stage into a register, one write in
       write-back
     - Flops are kept. An INT4 step reads and writes an even and an odd
       word together, so the file would split into two banks of 8 x 256,
       each four ``fakeregfile_64x64`` with 8 of 64 rows in use. The macro
       does not define a read of the entry written in the same cycle, and
       the multiply stage reads an odd word it does not use in INT8 steps,
       so the split needs its own hazard proof.
   * - cluster drain queue (``cn_cluster_drain``)
     - 4 x 4,096 per cluster (16 Kbit), the words of the 16 PEs side by
       side under one set of pointers
     - all 16 words pushed in one step, the head read into the adder tree
       without a clock
     - Flops are kept. A macro would be 4,096 bits wide and four entries
       deep, 64 ``fakeregfile_64x64`` with 94% of their rows empty.
   * - cluster fill buffers and psum-network buffer
     - 4 x 16 x 144 and 16 x 256 per cluster
     - one push and one pop per cycle, head read without a clock
     - Each array is 4,096 bits or fewer, so the wrapper keeps flops. A
       macro would need a prefetch register for its synchronous read.
   * - post-processor channel parameters (``cn_ppu_param``)
     - 64 x 54 per node
     - two words of eight consecutive channels read per cycle at any start
       channel
     - Flops are kept. Sixteen reads per cycle need sixteen read ports.
   * - DMA reorder buffer (``cn_dma_rob``)
     - 8 banks x 64 x 256
     - one beat written and one read per cycle, in different banks or the
       same one
     - Already eight ``fakeram7_64x256``. They are one-port, so every bank
       carries a three-entry skid buffer (8 x 3 x 265 bits in flops) for a
       beat that meets a read.
   * - DMA write data and acknowledge queues (``cn_dma_write``)
     - 12 x 289 and 64 x 36
     - one push and one pop per cycle, head read without a clock
     - Each array is 4,096 bits or fewer, so the wrapper keeps flops.
   * - global buffer banks (``cn_glb``)
     - 2 x 4 x 2,048 x 39 per node
     - one access per bank and cycle
     - ``fakeram7_2048x39``, one per bank and lane.

The PE register files are where macros pay. The wrapper maps a 64-bit
``cn_ram_1r1w`` of 16 to 63 entries to a ``fakeregfile_64x64`` with its
upper rows unused, because the macro (229 um2) takes about a quarter of the
area of the flops and hold multiplexers of a 16-entry bank. Smaller files
stay in flops, so the register files of the 1 x 2 layout build (banks of
four entries) have no macros.

A bank of ``cn_pe_rf`` is never read and written at the same row in one
cycle, which the PE register-file checker asserts. The read of a step comes
in the cycle after its issue, and a release frees an entry only at the end
of that cycle, so an append can reach the row of a read entry at the
earliest one cycle after the read.

Reduced sizes
~~~~~~~~~~~~~

The layout build and the unit layouts take smaller values of the size
parameters of ``cn_top`` (``SYN_LAYOUT_SIZES`` in ``syn/flow.mk``). Every
reduced value is a parameter of the shipped RTL, and the shipped instance
takes the defaults below.

.. list-table::
   :header-rows: 1

   * - parameter
     - shipped
     - 1 x 2 build
     - what it sizes
   * - ``MESH_ROWS`` x ``MESH_COLS``
     - 2 x 4
     - 1 x 2
     - nodes, and ``NODES`` of the command processor and GLB fabric
   * - ``PES``
     - 16
     - 2
     - PEs per cluster
   * - ``IACT_DEPTH``, ``WGT_DEPTH``, ``PSUM_DEPTH``
     - 32, 32, 16
     - 8, 8, 4
     - PE register files
   * - ``DRAIN_DEPTH``
     - 4
     - 2
     - drain queue words per PE
   * - ``PPU_LANE_WORDS``
     - 2
     - 1
     - words of eight integer post-processor lanes
   * - ``ROB_SLOTS``
     - 62
     - 8
     - DMA reorder-buffer slots, one per outstanding tile-load read
   * - ``ROB_ORDER_DEPTH``
     - 64
     - 8
     - reads waiting in issue order in the DMA reorder buffer
   * - ``WRITE_BURSTS``
     - 64
     - 8
     - DMA write bursts awaiting B

``DRAIN_DEPTH`` and ``WRITE_BURSTS`` must be at least 2, because an INT4
drain step pushes two words into each PE queue and the DMA write side keeps
two acknowledgement entries in reserve. Elaboration stops with an error
below that.

With one lane word the post-processor takes one drain word per cycle, as in
FP8 mode, and its unit testbench passes at that size when built with
``-GLANE_WORDS=1``. The 1 x 2 build is not simulated. Only ``make lint`` and
``make elab`` check it, and it is not meant to meet the throughput targets.

A unit layout (``make pnr-UNIT``) takes the 1 x 2 values of the parameters
its unit has and is synthesized as ``UNIT_1x2``, apart from the shipped unit.
The PE takes the register-file depths, the command processor the mesh size
and two nodes, and the DMA its slots and queue depths.
