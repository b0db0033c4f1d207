Cenote-NPU implementation
=========================

We implement Cenote-NPU with the OpenROAD reference flow on ASAP7 at
2.08 ns, from one configuration (``syn/config.mk``) and one SDC
(``syn/constraint.sdc``). Every input and output has 20% of the period as
its maximum delay and 5% as its minimum, and there are no timing
exceptions. Up to placement the port delays are taken from the clock at
the clock port, and from clock tree synthesis on from the clock at the
unit's own registers (section Port delays). The RAM wrappers, the macros
and the cells of a PE and a node are described in the Cenote-NPU
architecture, section Implementation, and the reduced sizes of the layout
build in its section Reduced sizes.

Synthesis
---------

The instance is too large to synthesize flat, so ``make synth`` synthesizes
its repeated parts once. ``cn_pe`` goes first and leaves a slow-corner
timing model of its ports. Mesh node 0 (``cn_node``) is then synthesized
with its 16 PEs linked in as that model, and the units outside the mesh
(``cn_dma``, ``cn_glb_fabric``, ``cn_cmd`` and ``cn_csr``) as their own
tops. Each run is timed on its own at the slow corner before placement,
against the port delays of the SDC:

* the register-to-register paths inside a PE are timed in the PE run, and
  every path through a PE port in the node run;
* paths from ``rst_n`` are timed like those of every other input and count
  in the worst slack, and their own worst slack is reported as the reset
  slack;
* paths between units are covered by the port delays only, except the link
  between the GLB fabric and the slices, which ``make synth-glb-link``
  times whole (section GLB link);
* node 0 stands for all eight nodes, which differ only in constants that
  depend on NODE (configuration addresses and route matches).

The instance figures are the runs times their instance counts, and a node
counts its 16 PEs with their own netlist. The area counts the macros (64
GLB banks and the PE register files). ``make synth`` and every ``synth-*``
target fail when a report is missing, when the worst slack or the reset
slack is negative, or when a design with ``rst_n`` reports no reset slack.

We ran ``make synth SYN_CORES=3`` on commit bffe25a, the RTL of the
cluster watchdog's node progress and of the first change to the GLB link,
in 1 h 5 min on a shared 8-core machine (peak 5.6 GB). The link then
changed once more, in ``cn_glb_fabric_node`` only, which no run but the
fabric's reads, so ``make synth-cn_glb_fabric SYN_CORES=2`` ran again on
commit 36eb3c7 and the instance report was written again from the six
reports (``syn/check_synth.sh``). Every run times the reset paths. The PE,
DMA, command-processor and register runs gave the same figures as on
commit caf2a63. The node's worst path is the same path as before, from
the PE enable bits into a level-1 binary32 drain adder, and lost 51.8 ps
in the buffering of the enable bits' fan-out, which the mends do not
touch.

The sequencer's release compare was changed after the run on commit
caf2a63, so that a 512-entry register file does not saturate every offset. A Yosys
equivalence check (``equiv_simple`` and ``equiv_induct``) of
``cn_cluster_seq`` before and after the change, at the shipped sizes and at
those of the 1 x 2 build, proved the two equivalent, and the guards added
with it stop elaboration of a drain depth or write-burst count below 2
without adding logic. We ran that check by hand, and it has no make target.

.. list-table::
   :header-rows: 1

   * - run
     - instances
     - cells each
     - area each (um2)
     - worst setup slack (ps, WC)
     - reset slack (ps, WC)
   * - ``make synth-cn_pe`` (register files as macros)
     - 128
     - 55,838
     - 7,934.7
     - +375.8
     - +1,492.4
   * - ``make synth-cn_node`` (the 16 PEs as the PE model)
     - 8
     - 1,886,100
     - 279,299.4
     - +21.8
     - +439.7
   * - ``make synth-cn_dma``
     - 1
     - 368,224
     - 61,572.5
     - +276.8
     - +1,338.5
   * - ``make synth-cn_glb_fabric``
     - 1
     - 146,532
     - 19,259.6
     - +1,020.5
     - +1,430.3
   * - ``make synth-cn_cmd``
     - 1
     - 48,549
     - 6,253.5
     - +392.7
     - +1,380.7
   * - ``make synth-cn_csr``
     - 1
     - 25,205
     - 3,485.5
     - +483.3
     - +1,078.8
   * - instance (``make synth``)
     -
     - 15,677,310 in all
     - 2,324,966.3 in all
     - +21.8
     - +439.7

Node timing
~~~~~~~~~~~

The node missed timing in three earlier runs of this release, each on a
path into the cluster drain:

* -125.4 ps (1,898,809 cells). The FP8 mode bit of the active
  configuration selected the word of every multiplexer of the drain tree,
  and synthesis buffered that net as a chain of 22 buffers. The drain now
  works from registered copies of the bit (Cenote-NPU architecture, section
  PE cluster and MAC datapath).
* -292.8 ps (1,864,886 cells) with the copies. The path ran from the
  ``tile.abort`` input through the psum network's flush, the drain's ready
  chain and the pop of its 16 PE queues, and the pop net drove 114 loads
  from one gate (475 ps).
* -15.4 ps (1,865,972 cells) with a skid register at the drain output,
  which stopped the ready of the psum network there. The same pop net was
  then reached from the valid of the GLB psum reader. The skid register
  also shifted the cycles of chained drains, so that one source of
  ``conv3x3_chain8_credit_out`` no longer ran out of credits and the case
  failed, and it was taken out again.

The 16 PE queues of the drain are pushed and popped together, so they are
now one queue under one set of pointers, with its storage kept as 16 arrays
of 256-bit words (the ``BANKS`` parameter of ``cn_fifo``), and the pop
drives a few flops. The node then met timing with +62.2 ps. On the present
RTL it has +21.8 ps, and its worst path still runs from the PE enable bits
of the configuration into the align stage of a level-1 binary32 drain adder
(42 cells), the path that the flat cluster run also reports. The
``tile.abort`` path now ends in the sequencer's drain count, with +292.3 ps.

GLB link
~~~~~~~~

The link between the fabric and each slice is timed whole by ``make
synth-glb-link``, because the fabric and node runs each budget a fifth of
the period for the other's part. Every path across it starts at a register
on one side and ends at one on the other (Cenote-NPU architecture, section
Global buffer): the fabric drives a request from its queue registers or
its output stage into the slice's DMA queue, and the slice returns grants,
credits and read data from registers. The run synthesizes
``cn_glb_fabric`` and the eight ``cn_glb`` slices under one top
(``syn/cn_glb_link.sv``), with the compute ports of every slice as top
ports, and keeps every module so that its report can list the worst path
across the link in each direction. Synthesis places no wires, so the link
slack is the time left for the wire between the fabric and the farthest
node.

.. list-table::
   :header-rows: 1

   * - figure of ``make synth-glb-link`` (commit 179b794)
     - value (WC)
   * - cells and area
     - 262,037, 251,654.1 um2 with the 64 bank macros
   * - worst setup slack
     - +809.3 ps, compute ``port_req`` to ``port_gnt`` through a bank
       arbiter
   * - reset slack
     - +822.9 ps
   * - worst path from the fabric into a slice
     - +1,302.5 ps, a node read-queue count into the slice's DMA queue
       (15 cells)
   * - worst path from a slice into the fabric
     - +1,412.7 ps, the slice's ``credit_write`` register into
       ``wr_idle`` (10 cells)

Of the files this run reads, commit 36eb3c7 changes only a comment.
In ``make synth-cn_glb_fabric`` against the port delays of the SDC, the
worst path out to a slice has +1,085.3 ps and the worst path in from a
slice +1,165.9 ps (the second from a timing query on that run's netlist,
because its report does not list slice inputs).

Other units
~~~~~~~~~~~

These units were synthesized as their own tops and are not part of ``make
synth``.

.. list-table::
   :header-rows: 1

   * - run
     - cells
     - area (um2)
     - worst setup slack (ps, WC)
   * - ``make synth-cn_ppu``
     - 265,512
     - 33,176.9
     - +436.3
   * - ``make synth-cn_glb`` (RAM macros included in the area)
     - 14,002
     - 28,943.4
     - +738.9
   * - ``make synth-cn_pnoc``
     - 29,488
     - 3,834.7
     - +1,096.9
   * - ``make synth-cn_noc_router``
     - 6,458
     - 844
     - +1,339.7
   * - ``make synth-cn_cluster-flat`` (the PEs as netlists)
     - 1,502,293
     - 204,051.2
     - +191.1

The post-processor and psum network runs are of this release's RTL before
its last merges, and the router run is of the previous release. The GLB run
is of the slice with its DMA queues and times the paths from ``rst_n``.
Its worst path, at +738.9 ps, runs from ``rst_n`` through the bank grant,
which is gated with it, into the write data of a macro, and that slack is
also its reset slack. The
worst path of the post-processor is the value decode of the pool lane from
the GLB read data (28 cells). ``cn_cluster`` and ``cn_pnoc`` synthesized as
their own tops take the default 144-bit width for the psum port interface.
The node run and the 1 x 2 build are not affected.

The PE model gives its setup times as single values, independent of the
input transition, so a slow transition at a PE input is not charged inside
the PE. ``make synth-cn_cluster-flat`` therefore synthesizes the cluster the
same way and times it with the PE netlists linked in. On the released drain
it meets timing with +191.1 ps, at the PE enable fan-out into the align
stage of a level-1 drain adder (39 cells), the same path as in the node
run. On the drain before this release's changes it had +93.8 ps on that
path. The worst path through a PE port had +332.6 ps on that earlier RTL,
from the sequencer's iact release into a PE with a 461 ps input transition
and back out to the drain stall counter. That figure comes from an OpenSTA
query on the same netlists rather than a make target. The query was not
repeated on the released drain, where the report of the flat run puts the
endpoint of that path, the drain stall counter, at +330.8 ps.

Area
~~~~

The DMA is 367,338 cells (``make synth-cn_dma``), after the element pad
bytes, the realigner row step and the paired slice loads. It was 359,800
before them, 346,728 before the
slice stores and read limits and 336,133 before slice mode and the context
hold. In the 346,728-cell run the parts were:

.. list-table::
   :header-rows: 1

   * - part of cn_dma
     - cells
   * - reorder buffer
     - 83,031
   * - stream set-up (three)
     - 21,589 each
   * - W FIFO
     - 19,147
   * - configuration shadow
     - 17,845
   * - acknowledge FIFO
     - 13,136
   * - walker (three)
     - about 12,900 each

It was not made smaller. Two reductions were tried and withdrawn:

* one shared multiplier for the set-up products stretched a set-up from 13
  to 37 cycles and put ``perf_fc_bandwidth`` at 90.0%, below its target;
* removing the per-bank skid buffers of the reorder buffer, or cutting them
  to two entries, lowered its R rate to 0.899 (0.865) a cycle.

The post-processor grew from 222,625 to 270,097 cells with the pooling
lanes and the subnormal path of its bias add, and the cluster carries about
150 binary32 adders for the FP8 drain.

Layout
------

``make pnr`` first takes the 1 x 2 build (``SYN_LAYOUT_SIZES`` in
``syn/flow.mk``: two clusters of 2 PEs, register files 8, 8 and 4 deep,
drain queues of 2, one word of post-processor lanes, 8 reorder-buffer slots
and DMA queues of 8) and then the units of ``PNR_UNITS`` one by one.
``cn_noc_router``, ``cn_csr`` and ``cn_glb`` keep their shipped sizes. ``cn_pe`` and ``cn_cmd`` take the 1 x 2 values of their
own parameters (register files 8, 8 and 4 deep, and a 1 x 2 mesh of two
nodes) and are synthesized as ``cn_pe_1x2`` and ``cn_cmd_1x2``. Each build
reports setup and hold slack at both corners, unrouted nets and routing DRC
violations.

Detailed routing of 60,000 ASAP7 cells takes 18 GB of the 24 GB of a build
machine, so a netlist of more than 60,000 cells stops after global routing
and is signed off on its global routes: cells, utilization, the global
router's usage and overflow, and setup and hold slack at both corners with
global-route parasitics. Such a build passes with no overflow and no
negative slack, and it is not detail-routed. Every unit is placed at 40%
core utilization except the router, which has 1,468 ports for about 6,500
cells and is placed at 10% so that its die edge has room for the pins.

Port delays
~~~~~~~~~~~

A port of a unit faces a register of a neighbouring unit or of the SoC, and
on the SoC both registers are clocked from balanced trees, so the far
register sees the clock about as late as the near one. Before clock tree
synthesis the clock is ideal and the port delays are taken from the clock
port. After it, the registers and macros of a unit receive the clock
hundreds of picoseconds after the port, and a delay still taken from the
port turns every input path into a hold violation of that size and takes
the same time off every output path.

The flow therefore takes the port delays again once the clock tree is
built, in front of the setup and hold repair of clock tree synthesis
(``syn/cts.tcl``, run through the ``PRE_CTS_TCL`` hook of the flow), and
the sign-off script does the same on the routed tree. The budgets stay at
20% and 5% of the period. Each port delay is referenced to the clock pin
of a register or macro that the port meets (``-reference_pin`` of
``set_input_delay`` and ``set_output_delay``):

* an input is referenced to the latest of the registers it feeds;
* an output is referenced to the earliest of the registers that drive it;
* where another of those registers is later (input) or earlier (output) in
  the other corner, the maximum delay grows by the difference;
* the minimum delay shares the reference pin, because OpenSTA keeps one
  reference a port, and is lowered by the spread from that pin to the
  register at the other extreme (the earliest for an input, the latest for
  an output) in the worst corner.

Every setup and hold check across a port is then at least as hard as with
the neighbour clocked like any register or macro of the unit that the port
meets, and the skew between that range and the neighbour's own tree is
left to the SoC clock tree. Paths inside a unit see its
own skew as before. The sign-off report lists the ports referenced, the
range of their reference clocks and the clock latency of the unit at each
corner, so that the integration can compare them with its own tree.

The change applies to every layout from clock tree synthesis on. The
synthesis runs time an ideal clock and are not affected. The global-route
runs of ``cn_pe`` and ``cn_cmd`` below were made with the delays taken from
the clock port.

1 x 2 build
~~~~~~~~~~~

The 1 x 2 build has two PEs per cluster, the smallest cluster that
``cn_cluster`` accepts. With four PEs per cluster ``make synth-layout`` ran
for 3 h and was stopped in the technology mapping. The other reduced sizes
are unchanged, so the PE and the command processor are still routed as
units at the sizes of the build (below). Smaller DMA queues and drain
depths were not tried.

We ran ``make synth-layout SYN_CORES=4`` on commit aa9c84d (the RTL of
4848bbf) at a load average of 11 to 42 on 8 cores. It took 57 min 40 s, of
which Yosys took 51 min 48 s (35 min in ABC, 3.5 GB peak) and the timing
step the rest.

.. list-table::
   :header-rows: 1

   * - run
     - cells
     - area (um2)
     - worst setup slack (ps, WC)
   * - ``make synth-layout`` (two PEs per cluster)
     - 1,563,454
     - 270,610.5
     - +84.3

The worst path runs from a register of the DMA store control into the byte
counts of its set-up (38 cells). Paths from ``rst_n`` have +769.4 ps.

The hierarchy of the netlist shows where the cells go. The two nodes are
566,412 and 567,565 cells, and their parts differ by less than 2,000 cells,
so node 0 stands for both below.

.. list-table::
   :header-rows: 1

   * - part
     - instances
     - cells each
   * - post-processor
     - 2
     - 214,978
   * - cluster drain
     - 2
     - 108,710
   * - weight, iact and psum network stops
     - 2
     - 90,612
   * - two PEs
     - 2
     - 81,280
   * - cluster fill
     - 2
     - 50,020
   * - cluster configuration, sequencer and glue
     - 2
     - 10,835
   * - GLB slice
     - 2
     - 9,977
   * - DMA
     - 1
     - 315,788
   * - command processor
     - 1
     - 46,281
   * - GLB fabric
     - 1
     - 41,950
   * - registers
     - 1
     - 25,241

The post-processor alone is more than three times the 60,000-cell limit of
detailed routing and has no size parameter left, so the 1 x 2 build can
only be signed off on its global routes.

We then ran the layout steps of ``make pnr-layout SYN_CORES=4`` on that
netlist, without repeating its synthesis and timing steps. The build is
over the cell limit, so the target takes it to global route. It was
stopped after 1 h 15 min in the first timing-driven pass of global
placement, because the time set aside for the run had run out. The build
therefore has no placement, clock tree or global route, and its
utilization after placement, routing overflow and setup and hold slack at
both corners are not measured. The steps took:

.. list-table::
   :header-rows: 1

   * - step
     - wall time
     - peak memory
     - result
   * - netlist read (``1_synth``)
     - 1 min 8 s
     - 4.4 GB
     -
   * - floorplan (``2_1_floorplan``)
     - 30 min
     - 8.0 GB
     - 77,367 unused cells removed, 1,486,087 instances, core of
       806 x 806 um at 40%, no setup violation to repair
   * - macro placement, tap cells and power grid
     - 2 min 7 s
     - 3.7 GB
     - 24 macros placed
   * - global placement without I/O pins
     - 13 min 12 s
     - 5.2 GB
     - ended at iteration 487
   * - I/O placement
     - 17 s
     - 3.0 GB
     -
   * - global placement (stopped)
     - 27 min
     - 12.9 GB when stopped
     - overflow 0.634 at iteration 312, then in the repair of 1,363,450
       nets of its first timing-driven pass

Unit layouts
~~~~~~~~~~~~

The synthesis of the two reduced units, on this release's RTL, gave:

.. list-table::
   :header-rows: 1

   * - run
     - cells
     - area (um2)
     - worst setup slack (ps, WC)
   * - synthesis of ``make pnr-cn_pe`` (``cn_pe_1x2``)
     - 39,276
     - 5,029.4
     - +378.9
   * - synthesis of ``make pnr-cn_cmd`` (``cn_cmd_1x2``)
     - 46,032
     - 5,866.5
     - +377.3

The ``cn_pe_1x2`` row comes from the synthesis and timing steps of ``make
pnr-cn_pe``, run without the layout steps, and the ``cn_cmd_1x2`` row from
the synthesis step of the ``make pnr-cn_cmd`` run below.

.. list-table::
   :header-rows: 1

   * - run
     - cells
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - route DRC
   * - ``make pnr-cn_noc_router``, 10% utilization
     - 7,409
     - +811.2 / +1,204.8
     - +104.2 / +51.6
     - 0, no unrouted net
   * - ``make pnr-cn_csr``, 40% utilization
     - 25,463
     - +184.3 / +793.7
     - +74.7 / +35.4
     - 0, no unrouted net
   * - ``make pnr-cn_glb``, 40% utilization, global route
     - 17,464
     - +93.5 / +593.3
     - +82.1 / +0.1
     - not finished, 5,305 violations open in the second iteration
   * - ``make pnr-cn_pe`` (``cn_pe_1x2``), 40% utilization, global route
     - 39,536
     - +240.8 / not reported
     - no violation at WC / not reported
     - detailed route not finished
   * - ``make pnr-cn_cmd PNR_STAGE=grt`` (``cn_cmd_1x2``), 40% utilization,
       global route
     - 49,320
     - +19.1 / +668.3
     - +67.8 / +43.2
     - not detail-routed

``cn_noc_router`` and ``cn_csr`` are routed and signed off under the port
delays of section Port delays. The runs behind the table were:

* ``cn_noc_router``. ``make pnr-cn_noc_router SYN_CORES=2`` ran on commit
  69b2161, whose router is that of the present RTL, in 55 minutes, of which
  the detailed route took 49 minutes at a peak of 7.5 GB. The router is
  placed at 10%, because at 40% an earlier run left 3,962 violations after
  the first pass of its detailed route. The sign-off reports 1,467 ports
  referenced to register clocks that arrive 147.3 to 172.6 ps after the
  clock port at WC.
* ``cn_csr``. ``make pnr-cn_csr SYN_CORES=3`` ran on commit 69b2161, whose
  registers are those of the present RTL, in 1 h 3 min, of which the
  detailed route took 46 minutes at a peak of 8.8 GB. The sign-off
  references 1,393 ports. The other 46 ports meet no register of the
  unit, so their delays stay taken from the clock port.
* ``cn_glb``. ``make pnr-cn_glb SYN_CORES=2`` ran on the slice with its
  DMA queues and the port delays of section Port delays (commit 6f89b5e).
  The slice has changed only in comments since. Floorplan, placement, clock tree and global route took 29 minutes and
  added 256 hold buffers in all. The detailed route peaked at 19.8 GB,
  more than the 18 GB given above for 60,000 cells. Its first iteration
  took 37 minutes and left 6,592 violations, and we stopped the build by
  hand after 56 minutes, 40% into the second iteration with 5,305
  violations open, to leave the machine to the CI run. The slice therefore
  has no routed sign-off, DRC count or unrouted-net count, and the figures
  of its row come from the sign-off script on the global route of that
  build. That build took its minimum port delays at the same registers as
  the maximum delays, without the spread of section Port delays. The
  sign-off script with the spread gave the same figures on its global
  route, apart from +82.1 ps of hold at WC (+91.9 ps without it), and
  +3.2 ps of hold at BC on the worst path from a port. The runs before the
  change are described in section GLB timing.
* ``cn_pe``. ``make pnr-cn_pe`` ran on this release's RTL through global
  route: 39,536 cells after synthesis, 5,208 um2 of cells at 42%
  utilization, 13.8% routing usage with no overflow, and a worst setup
  slack of +240.8 ps with no hold violation at WC, with global-route
  parasitics, as the global-route report of the flow gives them. Its
  detailed route was stopped at 90%, after 72 min at 10.2 GB, with 5,877
  violations still open in that pass, so the sign-off script did not run
  and the row has no BC figures and no DRC count. ``make pnr-cn_pe
  SYN_CORES=4`` ran again on commit 4848bbf, whose PE differs from the
  release only in the removed ``issue`` input. Synthesis, placement, clock
  tree and global route took about 15 minutes, and the detailed route was
  killed by the kernel for lack of memory four times beside layouts and
  builds of other units, the furthest at 70% of its first iteration with
  3,780 violations open at 9.5 GB.
* ``cn_cmd``. ``make pnr-cn_cmd PNR_STAGE=grt`` ran on this release's RTL
  through global route in 1 h 2 min on one core: 48,290 cells with the
  buffers of placement and clock tree, 42.9% utilization, 15.8% routing
  usage with no overflow, and no negative setup or hold slack at either
  corner with global-route parasitics. Its detailed route, continued on the
  netlist and global route of that run with ``make pnr-cn_cmd``, ran
  2 h 49 min with two threads pinned to one core beside other runs. The
  first routing iteration took 1 h 42 min and left 11,433 violations at a
  peak of 13 GB, and the run was stopped at 20% of the second, so
  ``cn_cmd`` has no routed figures and no DRC count. ``make pnr-cn_cmd
  PNR_STAGE=grt SYN_CORES=2`` ran again on the RTL of the tile-loop and
  front-end mends (commit 770459a) in about 50 minutes, and its row gives
  that run: 43.1% utilization, 16.2% routing usage with no overflow and no
  negative slack with global-route parasitics. As a run stopped after
  global route, its sign-off step reports FAIL.

GLB timing
~~~~~~~~~~

On the RTL of the release before the DMA queues, ``make pnr-cn_glb
PNR_STAGE=grt`` (commit 4848bbf) missed 25.8 ps of setup at WC and 20.1 ps
of hold at BC. The clock reached a lane macro 479 ps (WC) and 358 ps (BC)
after the clock port, while every input had a minimum delay of 104 ps taken
from the port, so the hold repair padded each path from an input to a
macro pin up to the macro insertion delay. The netlist held 4,061 hold
buffers in its 18,283 cells, and the worst setup path, from
``port[3].req`` through the bank 1 grant, the write data mux and the
check-bit encoder into ``wd_in[38]`` of a lane macro, carried about 25 of
them. These figures come from OpenSTA queries on that database, not from
a make target. With the DMA queues (commit 1a9a91c) the same repair ran
into the buffer limit of the resizer (RSZ-0060) at -284.4 ps. An earlier
try at encoding the write data and matching the injection and scrub rows
ahead of arbitration gained 193 ps in synthesis (+931.3 ps, 13,553 cells)
but stopped the same way at -101.6 ps, because shorter input paths need
more padding, and it was not kept.

The hold repair stops at a share of the cells of the design
(``-max_buffer_percent`` of ``repair_timing``, which the flow does not
expose). Raising it would keep the padding, which grows with the insertion
delay of every unit, and we did not try it. Nor does a lower insertion
delay remove the cause. We ran clock tree synthesis on the placed slice
outside the make targets with a shorter buffer distance, smaller sink
clusters and level balancing. The latest register came at most 51 ps
earlier (616 against 667 ps at WC) and stayed 270 to 290 ps behind the
earliest macro. The port delays are now referenced to the unit's own clock
tree instead (section Port delays), and the RTL is unchanged.

``make pnr-cn_glb SYN_CORES=2`` on commit 6f89b5e gave:

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - cells after synthesis
     - 14,002 (+738.9 ps at WC before placement)
   * - clock latency after clock tree synthesis
     - 368 to 667 ps (WC), 223 to 499 ps (BC), from a lane macro to the
       fabric read data registers
   * - hold buffers
     - 3 in clock tree synthesis, 253 in global routing
   * - global route
     - 17,464 cells, 40.8% utilization, 9.46% routing usage, no overflow,
       setup +93.5 / +593.3 ps and hold +82.1 / +0.1 ps (WC / BC)
   * - detailed route
     - stopped after 56 minutes at 19.8 GB, 40% into the second iteration
       with 5,305 violations open

The global-route row comes from the sign-off script run on the global
route of the same build with ``PNR_SIGNOFF_SCOPE=global``, outside the
make target. The hold buffers of global routing sit on paths from the scrub
data registers into the write data of the macros. The macros are clocked
about 100 ps after those registers at BC and hold their data 50 ps, which
is skew inside the slice rather than at its ports.
