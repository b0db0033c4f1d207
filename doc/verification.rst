Cenote-NPU verification results
===============================

Cenote-NPU is checked by eleven unit testbenches, by the instance testbench on
the full 2 x 4 instance against the layer model, by random layers and
preemptions, by formal proofs of the three networks at 2 x 2 and by a table
of planted faults. Line, branch and functional coverage measure how much of
the design these checks reach. The testbenches, the case format and the
cover points are described in Cenote-NPU verification, the proofs in
Network delivery proofs and the planted faults in Mutant table. This note
gives what was run and what it measured.

Simulation models
-----------------

Every Verilator model is built the same way. Verilator writes the C++ in
many small files and a second make compiles them, sharing the job slots of
the calling make (``make -jN``) or taking ``-j$(JOBS)`` when that make runs
serially. The evaluation code is compiled at ``-O1`` and the initialization
code at ``-O0`` (``CXX_OPT``). When ccache is installed every object goes
through it with paths taken relative to the checkout, so a fresh clone or a
mutant copy reuses every object its change leaves alone.

A unit testbench run with ``PLUSARGS=+stop_on_fail`` prints its result line
at its first failing check and ends within that time step, so checks made
in the same step can add to the count. ``make mutants`` runs every unit row
that way. The instance testbench has a cycle limit and a progress watchdog
that ends a hung case (Cenote-NPU verification, section Instance
testbench). A mutant counts as killed only by a failing check or a watchdog
of the testbench, never by a build error or a time-out.

Tests
-----

``make test`` runs every unit testbench on seeds 1, 2 and 3 from one build
and every case under ``dv/tests/cases`` on seed 1. It also runs:

* the random layers and two random preemptions of ``make random`` (seed 1),
  with one layer of each of the 23 mapping kinds the mapper takes, FP8
  layers that may hold NaN among their special input bytes or put NaN and
  infinite inputs against zero weights, and preempted layers that may
  pool, within a row tile or across row tiles;
* the self-check of the reference model, which runs the transaction-level
  model against the layer model on every case it models;
* the onnxruntime cross-check, with ConvInteger and MatMulInteger exact,
  INT4 layers with the weights unpacked, QLinearConv within one LSB because
  it rounds in float, and MaxPool exact.
* the fully connected sweep of ``make fc-sweep``, which maps 300 random
  shapes of seed ``SEED`` within the specified bounds and their 32 corners
  in every number format, fails on any refusal, and fails unless six
  shapes one step past a bound are refused. It builds each descriptor and
  runs the decode, multicast and flow checks of the mapper, but counts no
  DMA bytes, so its utilization figures are the mapper's estimates.

The transaction-level model has no semaphore entries, preemption, ECC
injection or counters, so the 51 cases that carry a ``# not modelled:``
line and the random preemptions are checked on the instance against the
layer model only. It does model the resume of one layer. The self-check
resumes every layer that pools across row tiles at its row tiles 0, 1, the
middle one and the last one, with the global buffer overwritten in between,
and compares it with an uninterrupted run. The onnxruntime checks that are
not run are listed in Layer model and case generator, section
Cross-checks.

The ends of a held load other than the end of the old context (reset, a
second preemption, a fault of the old context by a store error or
TILE_ABORTED, and a read error on a held load) are checked by ``unit-cmd``
and by the instance cases ``reset_mid_hold``, ``preempt_hold_second``,
``preempt_hold_store_error``, ``preempt_hold_tile_aborted``,
``preempt_hold_load_error`` and ``preempt_hold_save_error``. We ran the
first five on seeds 1 to 5 and the last on seed 1.

Performance cases
-----------------

The figures below come from simulation of the full 2 x 4 instance with
DRAM latency random between 100 and 400 cycles and 10% random
back-pressure on every AXI channel, seed 1, measured by ``make top
JOBS=4 CASE_JOBS=4`` on commit 36eb3c7. Figures stated as earlier ones
come from earlier runs on older RTL and were not measured again.
Utilization and the measurement windows are defined in the Cenote-NPU
architecture, section Performance targets.

.. list-table::
   :header-rows: 1

   * - case
     - requirement
     - measured
   * - ``perf_conv3x3_56``, INT8 3x3 conv, C = M = 64, 56 x 56 output
     - at least 85% utilization
     - 90.2% (125,127 cycles)
   * - ``perf_depthwise3x3_28``, 3x3 depthwise, 128 channels
     - at least 60%
     - 63.0% over the compute window (1,400 cycles of BUSY_CYCLES, two
       tiles). BUSY_CYCLES counts only cycles in which a tile computes, so
       the wait for the input of the second band between the tiles is left
       out, as the input is taken as resident. End to end the layer runs at
       9.5% (9,306 cycles, was 6.4% before loads merged slice pairs and
       2.0% before slice-mode stores), against a DRAM bound of 7,181 cycles
       for its 229,792 bytes at 32 bytes per cycle, of which the run
       reaches 77.2%. Seeds 2 and 3 (``SEED=2`` and ``SEED=3``) have not
       run on this RTL. On the earlier RTL, which gave 76.6% (9,371 cycles)
       on seed 1, they gave 74.2% (9,674 cycles) and 74.4% (9,658 cycles)
   * - ``perf_depthwise3x3_28_c256``, 3x3 depthwise, 256 channels, 28 x
       28, two channel tiles of two bands each, ``"serial_loads": true``
     - at least 60%, the figure of the 128-channel target
     - 63.0% over the compute window (2,800 cycles of BUSY_CYCLES, four
       tiles), 8.1% end to end (21,786 cycles, 66.5% of the DRAM bound).
       Before loads merged slice pairs, the default mapping, whose next
       load overlaps the compute tile, reached 57.1% (3,088 cycles) and
       7.2% end to end (24,629 cycles), because the load writes both banks
       of every node while the tile computes
   * - ``perf_depthwise5x5_28``, 5x5 depthwise, 128 channels, 28 x 28, two
       blocks of 16 columns storing 14 each, default mapping
     - none
     - 55.6% over the compute window (4,405 cycles of BUSY_CYCLES, two
       tiles), 17.1% end to end (14,305 cycles). The blocks compute 32
       columns for 28. Before loads merged slice pairs, ``"serial_loads":
       true`` kept the window at 4,405 cycles while the layer took 24,887
       cycles
   * - ``perf_fc_bandwidth``, batch-1 fully connected
     - at least 90% of the read bound
     - 90.4% (1,082,144 bytes in 37,408 cycles), with no stall injected on
       R as the target specifies and 10% on the other channels. The case
       then runs the layer again with 10% on R too and prints 82.7%
       (40,913 cycles) beside it
   * - ``preempt_latency_tile``, ``preempt_latency``,
       ``preempt_latency_early``, ``preempt_latency_pool_rows``,
       ``preempt_latency_static``, priority-0 preemption latency
     - at most TILE_LIMIT + 2,048 cycles
     - 1,377 cycles to the first weight read, the worst of 21 doorbells
       near the start, the middle and the end of 3,744-cycle tiles of a
       conv with no live psums. The first weight data of the new job came
       at most 1,487 cycles after its doorbell, its first GLB write at most
       4,792 cycles (PERF_FIRST_WRITE_MAX), and the old ring read PREEMPTED
       at most 5,140 cycles after it. With a conv that carries psums across
       tiles the worst of 20 doorbells (14 across a tile, 3 during a save,
       3 during a restore) was 1,598 cycles, and PREEMPTED came at most
       5,145 cycles after the doorbell. With no back-pressure on AW and W
       the worst was 1,648 cycles, and a first weight read came before the
       last AW of the old save at 17 of 17 doorbells (PERF_FIRST_WRITE_MAX
       4,842, against TILE_LIMIT + 4,096). With a conv that pools across
       row tiles (3 x 3 stride-2 max pool, 2,891-cycle tiles) the worst of
       14 doorbells was 1,382 cycles, first weight data 1,576 cycles,
       PREEMPTED 3,551 cycles and PERF_FIRST_WRITE_MAX 3,193. With a conv
       without a psum region, which needs no save, the worst of 20
       doorbells was 1,230 cycles and PREEMPTED came at most 2,125 cycles
       after the doorbell
   * - ``perf_conv3x3_56_int4``, the INT8 conv shape with INT4 weights
     - at least 85% of 2,048 MACs per cycle
     - 85.4% (66,086 cycles), as a row split into two bands on the mesh
       rows with one block of 16 channels per column, the two iact planes
       of a band on separate banks and the bands sent from nodes that send
       no weights (was 82.8% with both planes on one bank, 75.8% as four
       psum chains of two)
   * - ``perf_conv3x3_56_e4m3``, the INT8 conv shape in E4M3
     - at least 85% of 512 MACs per cycle
     - 95.0% (237,739 cycles)
   * - ``perf_fc_bandwidth_int4``, batch-1 fully connected with INT4
       weights
     - at least 90% of the read bound
     - 91.3%
   * - ``perf_fc_k4096_n4096``, batch-1 fully connected, K = N = 4,096
     - at least 90% of the read bound
     - 97.9% (17,039,904 bytes in 543,688 cycles), on eight nodes of two
       PEs in 32 N tiles and 4 K tiles of 1,024. Against the 16,814,080
       bytes of the weights, input and parameters alone the run reaches
       96.6%, because the input and the parameters are read again for
       every tile
   * - ``perf_fc_k1280_n1000``, batch-1 fully connected, K = 1,280, N =
       1,000
     - at least 90% of the read bound
     - 90.3% (1,332,768 bytes in 46,142 cycles), on eight nodes of four
       PEs in 4 overlapping N tiles and 2 K tiles of 640. Against the
       1,289,280 bytes of the tensors alone it reaches 87.3%, because 24
       outputs are computed twice. The same layer on seven nodes of six
       PEs, the mapper's earlier choice, reached 79.8%, and on seven nodes
       of eight PEs 82.4%
   * - ``perf_conv3x3_56_maxpool``, the INT8 conv shape with a fused 3 x 3
       stride-2 max pool (pad 1)
     - at most 10% more cycles than the convolution alone (137,816)
     - 132,606 cycles, 6.0% more than ``perf_conv3x3_56``
   * - ``perf_grouped3x3_28``, 3x3 grouped conv, 28 x 28
     - none
     - 46.1% end to end (15,294 cycles), 68.4% over the compute window
       (10,318 cycles), with the two iact planes on separate banks and
       merged slice pairs on loads (was 37.7% with single slices, and 36.9%
       and 61.2% with both planes on one bank)
   * - ``perf_conv3x3_c512_chain``, 3x3 conv, C = 512, M = 8, 14 x 14, one
       psum chain of eight
     - none
     - 39.7% end to end (17,751 cycles), 53.9% over the compute window
       (13,090 cycles). The clusters wait on a psum entry for 32,200 of
       their 64,512 MAC steps (PERF_STALL_DRAIN), because strips of two
       pixels update one psum entry every second step
   * - ``perf_conv3x3_38_c64``, INT8 3x3 conv, C = M = 64, 38 x 38 output
       (strips of 5, the last one past the edge)
     - at least 70%
     - 82.0% (63,429 cycles)
   * - ``perf_conv3x3_90x160_c64``, INT8 3x3 conv, C = M = 64, 90 x 160
       output in two width tiles
     - at least 70%
     - 87.9% (590,059 cycles)
   * - ``perf_conv3x3_19_c128``, INT8 3x3 conv, C = M = 128, 19 x 19
       output in 7 strips of 3
     - at least 70%
     - 43.4% (119,653 cycles) in seven strips, on the RTL with disabled
       PEs holding their register files clear (Design review, S6 and S13).
       Before that fix ``cn_pe_rf_checker`` stopped the run. With every PE
       enabled
       (``mapping_conv3x3_19_c128_eight_strips``) it reaches 41.9% (124,012
       cycles), reloading the weights of both output-channel tiles for every
       tile. With resident weights in seven strips
       (``mapping_conv3x3_19_c128_resident``, the planner's choice) it
       reaches 62.4% (83,369 cycles against 69,120 MAC cycles, 75.2% ideal),
       the best figure, below the target. In eight strips, in an earlier
       run, it reached 62.1% (83,733 cycles)
   * - ``perf_conv3x3_28_c256_maxpool``, INT8 3x3 conv, C = M = 256, 28 x 28
       output, 2 x 2 stride-2 max pool, output-channel and channel tiles
     - at least 70%
     - 64.6% (698,838 cycles) in 7 strips of 4, on the RTL with disabled
       PEs holding their register files clear. With every PE enabled
       (``mapping_conv3x3_28_c256_maxpool_eight_strips``) it reaches 61.9%
       (729,478 cycles against 516,096 MAC cycles, 87.5% ideal), below the
       target. Two channel tiles keep the weights out of the GLB, so every
       tile loads its own
   * - ``perf_stem_conv3x3_s2_c3_112``, 3x3 stride-2 conv, C = 3, M = 32,
       112 x 112 output
     - none
     - 4.0% (266,137 cycles) in INT8. Three channels fill 3 of the 16
       channels of an iact entry and 32 output channels half the lanes of
       eight nodes
   * - ``perf_stem_conv3x3_s2_c3_112_e4m3``, the stem in E4M3, mapped by
       the planner
     - none
     - 6.9% of 512 MACs per cycle (305,004 cycles), in 112 tiles of 2,016
       MAC cycles (9.4% estimated)
   * - ``preempt_restore_eight``, psum save and restore of eight nodes
       (32 KiB)
     - none
     - save at most 2,369 cycles (first AW to last B), restore at most
       2,380 cycles (first AR to last R beat), over three preemptions

The known issues of the release that concern performance show in the
measured cases as follows:

* The input load of ``perf_depthwise3x3_28`` is walked two 16-byte slices
  a cycle as merged pairs, and the slice-rate test of ``unit-dma`` reads
  the same pattern at 0.892, 0.883 and 0.896 R beats a cycle on seeds 1 to
  3 (0.46 with single slices). The layer still takes 9,306 cycles end to
  end against the 7,181 cycles of its DRAM traffic. We have not measured
  where the remaining cycles go. Slice stores other than 16-byte slices
  with an even slice count form full bursts at one GLB row a cycle.
* A depthwise tile computes more slowly while the next tile's load writes
  the GLB. Over the four tiles of ``perf_depthwise3x3_28_c256`` this cost
  288 cycles (3,088 against 2,800) with the default mapping before loads
  merged slice pairs, which is why that case holds each load until the
  compute tile before it ends.
* In the depthwise compute window the iact reads of every strip, with their
  halo of S - 1 pixels, and one write per output pixel come to about one
  access per bank and cycle, and each tile starts by filling R - 1 rows
  before its first output row.
* The small chain cases run at about 5% to 33% end to end, because their
  few short tiles are dominated by loads, fill and drain, although the iact
  planes of chains and groups read separate banks. In
  ``perf_conv3x3_c512_chain`` (14 x 14 output in strips of 2) a PE adds
  into the same psum entry every second step, so the clusters wait for the
  entry on about half of their MAC steps.
* With an even stride, plane 1 of a chain or group reads a copy of its
  kernel rows, so every tile loads ``(R - 1) * dilation + 1 - stride``
  input rows more. A row split with an even stride, or with an odd ``band *
  stride``, still reads both planes from one bank of each node, at half
  rate. Where its planes do use separate banks, every node loads the
  weights of its block with its parameters, so the prologue of a short row
  split grows. The small row-split cases take up to 3% more cycles than
  with both planes on one bank (``int4_conv3x3_padded_row_split``, 14,647
  cycles against 14,322 in an earlier run).
* The pooling pass runs after the last output of a tile and before the
  tile ends, on every node at once, so its cycles add to every tile. It
  adds 7,479 cycles to the 28 tiles of ``perf_conv3x3_56_maxpool``. It
  halves its work by pooling only the unit of a pixel that holds the eight
  channels of the node.
* A layer that pools across row tiles resumes by computing the row tile
  before its recorded one again, which costs one tile (2,891 cycles in
  ``preempt_latency_pool_rows``) at every resume at a row tile other
  than 0.
* With 4 or 8 channels per group a node reads 16 input channels for its 8
  output channels, so half or more of its MACs meet zero weights
  (``conv3x3_groups32`` at 2.7% and ``conv3x3_groups16`` at 5.4% end to
  end).
* Row stationary runs a kernel taller than its group in passes with zero
  weights in the rows past R. A trimmed last band or strip computes its
  whole size and stores only its own rows or pixels, and the other loop's
  last tile overlaps the one before, so its PEs spend cycles on padding or
  on outputs computed twice. A grouped layer runs dense with zero weights
  outside each group, so its utilization falls with the group count
  (``conv3x3_row_stationary_groups32`` at an estimated 1.8% in the mapping
  report of ``make cases``), and a channel share that does not fill its
  blocks leaves their other lanes idle. Resident weights are read from the
  GLB for every tile, so only the DRAM reload is saved, and a folded layer
  whose weights do not fit the GLB still reloads them for every strip and
  band. The static load of resident weights holds back the first tile, so
  the mapper keeps them resident only where per-tile reloads would show
  (``conv5x5_row_stationary_folded`` takes 42,418 cycles with reloads in
  ``make top``, and took 45,588 forced resident in an earlier run).

Network modes
-------------

The network mode of each plane in the layer cases is read from the routing
tables of the descriptors each case runs, by the mode table of the Networks
section of the specification. ``make modes-check`` reads the table below
and fails when a case named in a row has no counted layer with the modes of
that row, and when a counted layer shows a combination of modes that no row
lists. It also fails when one of the four modes has no checked layer, when
the weight or the iact planes do not use all four, or when a plane uses
only one mode. Only layers of two or more nodes whose outputs the case
checks, and whose case is not a known issue, are counted, because the
single table entry of a one-node layer is high bandwidth whatever the
mapping. Where the two weight or iact planes are both used they have the
same mode.

.. list-table::
   :header-rows: 1

   * - case
     - layer
     - weight
     - iact
     - psum
   * - ``conv3x3_eight_clusters``, ``conv3x3_m256_tiled``, ``perf_conv3x3_56``
     - conv, 8 nodes
     - high bandwidth
     - broadcast
     - own
   * - ``fc_batch16``, ``fc_batch16_k37``, ``fc_batch1_k200``
     - fully connected, 2 or 3 nodes
     - high bandwidth
     - broadcast (plane 0)
     - own
   * - ``fc_batch5_n200``
     - fully connected, 4 nodes, N not a multiple of 16
     - high bandwidth
     - broadcast (plane 0)
     - own
   * - ``conv3x3_groups2``
     - grouped conv, 2 groups of 4 nodes
     - high bandwidth
     - grouped multicast
     - own
   * - ``conv3x3_groups4``, ``conv3x3_groups8``, ``conv3x3_groups16``,
       ``conv3x3_groups32``, ``conv3x3_groups16_stride2``,
       ``int4_conv3x3_groups32``, ``fp8_e4m3_conv3x3_groups16``
     - grouped conv, one node per group or several groups per node
     - high bandwidth
     - high bandwidth
     - own
   * - ``conv3x3_groups4_m48``
     - grouped conv run dense, 6 nodes
     - high bandwidth
     - broadcast
     - own
   * - ``depthwise3x3_small``, ``int4_depthwise``, ``depthwise3x3_stride2``,
       ``depthwise3x3_stride2_odd_pad``
     - depthwise, 2 and 4 nodes
     - high bandwidth
     - high bandwidth
     - own
   * - ``conv1x1_m4_row_split``, ``conv3x3_valid_row_split``
     - conv, row split over 8 and 4 nodes
     - broadcast
     - high bandwidth
     - own
   * - ``conv3x3_row_split_m16``
     - conv, row split over 8 nodes, one block of 8 channels per mesh row
     - grouped multicast
     - grouped multicast
     - own
   * - ``conv3x3_row_split_weight_interleaved``,
       ``conv1x1_row_split_weight_interleaved``
     - conv, row split over 8 nodes, the two blocks of 8 channels on
       alternate nodes
     - interleaved multicast
     - grouped multicast
     - own
   * - ``conv3x3_padded_row_split``, ``conv1x1_row_split_m24``,
       ``int4_conv3x3_padded_row_split_broadcast``
     - conv, row split over 8 nodes, with top and bottom padding (INT8 and
       INT4), and with three output-channel tiles
     - broadcast
     - high bandwidth
     - own
   * - ``conv3x3_padded_row_split_m16``, ``int4_conv3x3_padded_row_split``
     - conv, padded row split into 4 bands, one block per mesh row (INT8,
       and INT4 with two output-channel tiles)
     - grouped multicast
     - grouped multicast
     - own
   * - ``conv3x3_stride2_padded_row_split_weight_interleaved``,
       ``int4_conv3x3_row_split_weight_interleaved``
     - conv, stride 2, padded row split into 4 bands, blocks on alternate
       nodes (INT8, and INT4 with blocks of 16 channels)
     - interleaved multicast
     - grouped multicast
     - own
   * - ``conv3x3_padded_row_split_m32``, ``conv3x3_padded_row_split_m64``,
       ``int4_conv3x3_padded_row_split_columns``, ``perf_conv3x3_56_int4``
     - conv, padded row split into 2 bands on the mesh rows, one block per
       column (M = 64 in two output-channel tiles), the bands sent from
       nodes 4 and 7 of row 1
     - grouped multicast
     - interleaved multicast
     - own
   * - ``conv3x3_row_stationary_m32``, ``conv4x4_row_stationary``,
       ``conv3x3_row_stationary_strips``, ``conv3x3_row_stationary_c_split``,
       ``conv5x5_row_stationary``, ``conv5x5_row_stationary_folded``,
       ``conv7x7_stride2_row_stationary``,
       ``conv1x1_row_stationary_blocks4``,
       ``conv2x2_row_stationary_replicated_folded``,
       ``conv3x3_row_stationary_dilation2``, ``conv3x3_row_stationary_30rows``,
       ``conv5x5_row_stationary_resident``, ``conv5x5_row_stationary_reloaded``
     - conv, row stationary, 2 and 4 nodes
     - high bandwidth
     - broadcast
     - own
   * - ``conv3x3_chain2``, ``conv3x3_chain8``
     - conv, one chain of 2 and of 8
     - high bandwidth
     - high bandwidth
     - one chain
   * - ``conv3x3_chain2_grouped``, ``conv3x3_chain2_backpressure``
     - conv, four chains of 2
     - high bandwidth
     - grouped multicast
     - four chains
   * - ``conv3x3_chain4_grouped``, ``conv3x3_chain2_c_split_psum``,
       ``conv3x3_groups2_chain2_dense``
     - conv, two chains of 4 and of 2 (the last a grouped conv run dense)
     - high bandwidth
     - grouped multicast
     - two chains
   * - ``conv3x3_chain2_interleaved``
     - conv, four chains of 2
     - high bandwidth
     - interleaved multicast
     - four chains

Every one of the four modes is used by a real layer on the weight planes
and on the iact planes. The psum plane has the two modes of the Psum chains
section of the specification, no table (``own``, the psum network carries
nothing) and chains, and uses both. ``conv3x3_chain2_credit_out`` (four
chains of 2) fails unless every psum source of its chains ran out of
credits at least once (``expect_psum_credit_out`` with the mask of the
source nodes, 0x0F).

Coverage
--------

``make coverage`` builds the unit testbenches and the instance testbench a
second time with Verilator's line coverage (``--coverage-line``) under
``build/cov``, runs every unit testbench and every instance case on seed 1,
merges the data with ``verilator_coverage`` and counts the points in
``rtl/`` only. Verilator places a line point on every statement of a
procedural block, including each ``case`` item, and a branch point on both
arms of every ``if`` and conditional operator. Continuous assignments carry
no points. Branches are counted once per instance of a module, so a branch
of a node counts eight times, and Verilator places a point on every line of
its statement, so a three-line arm counts three times.

Exclusions are listed with their reasons in ``dv/coverage/exclusions.txt``:

* the bound checker modules;
* the default arms of nine state machines that no reset or arm can enter;
* the arms of ``cn_fp32_add`` that the ``SUBNORMALS`` parameter holds
  constant;
* three Verilator 5.052 artifacts that we checked on small modules.
  Verilator never counts a case item or an ``if`` arm of a function that
  ends in a return (the reciprocal table of the average pool lane, the
  clamp comparison of the float lane and the FP8 subnormal decode), and it
  repeats every point inside a generate loop on the line of the loop (the
  bank and lane loops of ``cn_glb``), where the copy is excluded and the
  point itself is still counted.

A line exclusion names its lines by their source text, not by number, and
the report finds them in the file by that text, so an exclusion follows its
line when an RTL edit moves it. A line exclusion cannot name an instance, so
it also drops the points on that line that other instances or the other arm
reach. The target fails below 90% of lines or of branches in any folder or
in total, when a unit testbench or case left no coverage data, when a file
of ``rtl/cn_top.f`` with procedural code has no coverage data, when the text
of a line exclusion is missing from its file or found there more than once,
or when an exclusion matches nothing. Figures are rounded down. The points
never reached are listed in ``build/cov/merged.info.missed``.

We ran ``make coverage JOBS=4 CASE_JOBS=4`` on commit caf2a63, the RTL of
the mends to the discarded loads, the tile loop, the drain count, the
open-tile watchdog, the fault records and the GLB link, in a clean clone
on the shared 8-core machine beside synthesis, layout and ``make top``
runs. It took 2 h 16 min 47 s. It built every model, ran the twelve unit
testbenches and started all 372 instance cases on seed 1, and merged 384 data
files. Every unit testbench passed. Of the cases 361 passed and the 11
known issues failed as listed. The line and branch report passed, and
every folder meets the 90% target for lines and for branches.

.. list-table::
   :header-rows: 1

   * - ``rtl/`` folder
     - lines
     - branches
   * - ``cluster``
     - 100% (297 of 297)
     - 99.3% (1,904 of 1,917)
   * - ``cmd``
     - 100% (931 of 931)
     - 90.4% (4,614 of 5,103)
   * - ``common``
     - 100% (128 of 128)
     - 99.6% (2,347 of 2,355)
   * - ``csr``
     - 100% (444 of 444)
     - 99.2% (1,088 of 1,096)
   * - ``dma``
     - 100% (1,109 of 1,109)
     - 96.8% (3,284 of 3,392)
   * - ``glb``
     - 100% (323 of 323)
     - 97.3% (3,744 of 3,845)
   * - ``mac``
     - 100% (108 of 108)
     - 99.3% (576 of 580)
   * - ``noc``
     - 100% (288 of 288)
     - 99.3% (4,297 of 4,327)
   * - ``ppu``
     - 100% (789 of 789)
     - 99.7% (3,767 of 3,777)
   * - top (``cn_top``, ``cn_node``)
     - 100% (71 of 71)
     - 100% (342 of 342)
   * - total
     - 100% (4,488 of 4,488)
     - 97.1% (25,963 of 26,734)

The report misses 771 branch points that have neither a test nor an
exclusion. We read ``build/cov/merged.dat`` by hand for the points on those
lines, and each of them is reached in at least one other instance of its
module, so no branch is missed in every instance. Most of the misses lie
in the command processors of the unit testbenches ``tb_cmd`` (which also
builds a second processor of four nodes) and ``tb_cmd_reduced``, each
counted as instances of their own, so the ``cmd`` folder has the least
margin. The rest are mostly in the GLBs of the instance and in the DMA
walks of the instance and of ``tb_dma``.

The functional report of that run failed on the logs of the six pooling
cases that ``make cases`` leaves ungenerated (Known issues of the README).
Each printed its cover points twice, because the testbench printed its
result both at the abort for the missing script and at the end of the
empty script in the same time step. The testbench now prints it once. We
rebuilt the coverage model of the instance with that change, ran the six
cases on it again (``scripts/run_cases.sh`` with ``COVERAGE=1``), and ``make
cov-report`` then passed over the 384 data files with the figures above and
those below. The commits after caf2a63 also add the ``cluster_deep`` unit
testbench and the eight random boundary cases, which were not part of the
run.

Functional cover points
-----------------------

The instance testbench counts the functional cover points of the test plan
(Cenote-NPU verification, section Functional coverage) from what it sees at
the ports and loads. Every case log carries them, so the normal instance
model of ``make top`` counts them as well as the coverage model, and ``make
coverage`` prints each with its count. It fails on a point that was never
hit unless ``dv/coverage/holes.txt`` lists it with its reason.

Over the 372 case logs of the coverage report above,
``scripts/functional_coverage.py`` counted:

.. list-table::
   :header-rows: 1

   * - points
     - hit
     - listed holes
     - missed
   * - 214
     - 124
     - 90
     - 0

Besides the crosses of the test plan, the testbench adds the two ``idle``
contexts of the ECC injections (``error.ecc_single.idle`` and
``error.ecc_double.idle``) when they are first hit. Every hole is listed in
``dv/coverage/holes.txt`` with the reason no case can reach it. Most are
combinations of layer kind, format and network mode that the reference
mapper never produces, and the file says so where the limit is the
mapper's rather than the specification's. The preemption instant ``drain``
cannot be told from ``compute`` at the ports and stays a listed hole.

Formal proofs
-------------

``make formal`` proves at 2 x 2 clusters, by bounded model check, that a
tracked word reaches every destination its routing table names exactly
once, in order and intact, and nowhere else, with credits in range. A
second psum proof configures the GLB psum reader and writer. It shows that
a node the psum table names as a source never uses a GLB port or offers a
psum-in word, and that the writer stores the tracked word at most once, in
order and intact. The chain proof takes every legal psum table without a
cycle and shows that the sum a chain end hands on holds the contribution
of every member exactly once. The abort proof (``abc pdr``, unbounded)
shows that no credit of an aborted word is still on its way when the
network stops end their hold of full credit counters. A proof that fails,
times out (one hour) or ends undecided fails the target.

Each depth covers the longest path of a tracked word plus the return of its
credit, which Network delivery proofs, section Results, derives for every
proof. We ran the six proofs on the released RTL three at a time (``make
-j3 formal-cn_wnoc ... formal-cn_flush``), on the shared 8-core machine
beside other builds, so the wall times are upper bounds. Every proof
passed, and the six took 6 min 48 s together (35 min 7 s on the previous
RTL at a load average of 8 to 28). ``make formal`` as a whole was not timed
from start to end.

.. list-table::
   :header-rows: 1

   * - proof
     - engine
     - depth (cycles)
     - result
     - wall time
   * - ``make formal-cn_wnoc``
     - smtbmc bitwuzla
     - 24
     - PASS
     - 3 min 22 s
   * - ``make formal-cn_inoc``
     - smtbmc bitwuzla
     - 24
     - PASS
     - 3 min 32 s
   * - ``make formal-cn_pnoc`` (reader and writer disabled)
     - smtbmc bitwuzla
     - 13
     - PASS
     - 4 min 31 s
   * - ``make formal-cn_pnoc_glb`` (reader and writer enabled)
     - smtbmc bitwuzla
     - 14
     - PASS
     - 2 min 35 s
   * - ``make formal-cn_chain``
     - abc bmc3
     - 20
     - PASS
     - 3 min 14 s
   * - ``make formal-cn_flush``
     - abc pdr
     - unbounded
     - PASS
     - 1 min 46 s

The bounded properties also run as SVA in a Verilator simulation (``make
formal-sim``), which passed in the release's ``.ci/run`` with 1,294,289
checks passed and 0 failed on seed 1, 48,627 of them chain checks.

Mutant table
------------

``make mutants`` runs every row of the mutant table (``dv/mutants``), the
93 unit rows beside the six instance rows of ``cn_node`` and ``cn_top``,
and proves again the rows accepted as equivalent. Each row is a deliberate
test bug applied to a copy of the tree. The table has 99 rows: the first
30 and two drawn in place of rows whose lines went away, 63 drawn with seed
4 over every unit by fault kind, two drawn with seed 5 for the pooling pass
after its rewrite removed the lines of rows 80 and 82, and six (rows 98 to
100 and 102 to 104) in the logic that pools across row tiles, with row 104
in place of row 101. Each of the five rows that left had been killed before
its line went away, so none came back.

On the current RTL 95 rows are killed, rows 27, 73 and 84 are proved
equivalent, and row 45 is the one waiver, because its equivalence holds
only in simulation, where an out-of-range select reads X. No row is open.
The stage passed with these results in the release's ``.ci/run``, and a
full ``make mutants JOBS=2`` on commit 942edf9 gave the same results in
5,311 s, niced on eight cores shared with other runs. The commits after it
moved rows of the pooling pass and the command decode to new lines, and
CI runs the rows of those units again. The
proofs, the waiver, the results per unit and the times of each run are in
Mutant table, sections Proofs and waivers and Results.

Limits of the checks
--------------------

The checks above leave these gaps:

* ``unit-dma`` clears word 1 bit 23 in the words it drives for other units,
  because its reference does not model the store trim of pooling across row
  tiles. The trim is checked only by the instance cases.
* A load stream reads no 32-byte block that lies wholly at or above its
  read limit, but the block that holds the last byte of the tensor is read
  whole, so the readable regions of the testbench cannot see an over-read
  inside that block.
* Every slice-mode load that the mapper emits has slices of a multiple of
  16 bytes, where the slice walk writes the same GLB rows as the ordinary
  walk, so the instance cases cannot tell the two apart. Other slice sizes
  are checked by ``unit-dma`` only.
* The instance cases reach the row step of the realigner only through the
  merged slice pairs of their mapped loads. ``unit-dma`` drives a second realigner with random data and padding runs
  of 1 to 64 bytes at steps of one row, one bank, one node and others, and
  checks that 32-byte runs for two nodes pass at one chunk a cycle (at
  least 0.95). Its random pair loads walk 16-byte slices side by side with
  padded pixels, padded rows, read limits and element pad bytes, at slice
  steps of one node and of other row counts.
* The own-ring half of ``sem_signal_ring_order`` and
  ``sem_fence_ring_order`` always holds, because a layer completes only
  after its B responses, so only the other-ring half tells per-ring counts
  from global ones.
* A finite FP8 product cannot overflow a binary32 sum, so the overflow case
  gets its infinities from E5M2 infinite inputs.
* The direct-rate check of ``unit-dma`` (at least 0.95 R beats a cycle)
  depends on the DRAM model's random latencies. The rate tests of
  ``unit-dma`` now draw from a seed of their own, because the element pad
  bytes of the random loads had moved the direct rate at seed 1 from 0.962
  to 0.947. With their own draws, seeds 1 to 16 give 0.947 to 0.978, and
  the check fails at seed 13 (0.947). Seeds 1, 2 and 3 of ``make test``
  give 0.962, 0.970 and 0.968.
* Element pad bytes meet zero weights, so an integer case gives the same
  outputs with or without them. The instance sees them only in
  ``fp8_e4m3_conv3x3_c5_nan_neighbours``, whose next pixels hold NaN bytes,
  and ``unit-dma`` checks the GLB rows and reads of random pad counts.
* Of the reduced sizes of the layout build, only the single post-processor
  lane word runs in a testbench (``unit-ppu``). The drain queues of 2 and
  the 8 reorder-buffer slots and 8-deep queues of the DMA are covered by
  lint and elaboration only. Network buffers of depth 4 or 8
  (``CN_NOC_BUF_DEPTH``) pass ``unit-cluster`` and the functional checks of
  ``unit-noc`` but miss its full-rate checks (0.58 to 0.89 words a cycle
  against 0.95), so the layout build keeps depth 16.
* The network proofs were cut from depth 28 to 24 (weight and iact) and
  from 14 and 15 to 13 and 14 (psum) so that they decide in time. The
  depths still cover the longest path of a word and the return of its
  credit, but the first word of a second tile arrives in cycle 26, so tile
  boundaries are checked only in ``formal-sim``. The chain proof runs with
  network buffers of two words, carries lane 0 only and leaves out the GLB
  psum reader, so the GLB add of the chain end is not in it. No proof
  covers progress.
* After an abort the network stops hold their credit counters full for the
  buffer depth plus 8 cycles. ``make formal-cn_flush`` proves that no
  credit of an aborted word is still on its way when the hold ends, with 6
  cycles to spare, but its cluster tile state is a copy of the logic of the
  cluster rather than the module, and routes longer than one hop are
  argued, not modelled.
* Verilator 5.052 can drop a second non-blocking write to one signal made
  in the same time step across a task's clock wait. Every testbench was
  audited for it. Most drive their inputs with blocking writes on the
  falling edge. ``tb_ppu`` and ``tb_noc_mesh`` drive from tasks with
  non-blocking writes, and there no signal is written twice in one time
  step, so neither was changed. Small tests of back-to-back pulse tasks did
  not show the drop, so the exact trigger is not known.
* Hierarchical Verilation of ``cn_pe``, which would compile the PE once
  instead of 128 times, does not run on the instance testbench with
  Verilator 5.052. The PE build sees the delays of the testbench package
  and stops (``--lib-create`` with ``--timing`` and delays is unsupported),
  and ``--top`` is passed on to it as well.

Run times
---------

The times of the last ``.ci/run`` and ``make coverage`` runs are given in
the Cenote-NPU README. CI on two cores misses its aims of ten minutes
for lint, test and elaboration and half an hour with coverage, formal and
mutants, and it does not fit the 120-minute limit:

* We ran ``.ci/run`` with ``JOBS=2`` on two pinned cores (``taskset -c
  6,7``) from a clean clone of the RTL before the last merges of the
  release, with an empty ``HOME`` and a cold ccache, while other builds ran
  on the other six cores. After 2 h 41 min it was still in its first stage,
  with 164 of the 204 instance cases run, and it was stopped. The instance
  cases alone took about 126 min of CPU in the last full ``make top``.
* The last two-core run that ended, of an earlier release, took
  143 min 48 s, and the mutant stage has since grown by six instance
  builds.
* The mutant stage builds an instance model for each of the six instance
  rows. On two cores shared with other runs ``make mutants`` was stopped
  after 101 min with 53 of the 99 rows run, and the other rows were run
  apart. Mutant table, section Results, gives the build and run time of
  each instance row.
