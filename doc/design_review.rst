Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported only faults they could show. A second reading of the plan added
cases S1 to S4, and our review of fully connected layers of any size added
S5 to S8, and our review of depthwise node bands and pooling across tiles
added S20 and S21. Faults found in testing after the release, each with
its failing case, added S24 to S33. Each row gives the failing case, its severity, the fix now
in the design, and the test or run that covers it. Where that test does not
exist yet, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 26 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A preempted conv keeps its weights in a static region that the
       preempting layer overwrites. Resuming with only the psum region
       restored computes the remaining tiles with the wrong weights.
     - serious
     - Resume reruns the layer prologue (static and parameter regions)
       before the psum restore.
     - Instance cases ``preempt_conv_resume`` and ``preempt_resume_static``:
       the preempting conv loads its own weights and parameters into the
       static rows of the preempted conv, which resumes bit-exact.
       ``preempt_resume_fc`` does the same for a fully connected layer.
       ``unit-cmd`` counts the second prologue of the resumed layer.
   * - R2
     - One commit pulse for all units made the early first load of a
       preempting job impossible, so the latency path grew past
       TILE_LIMIT + 2,048.
     - serious
     - Configuration commits in three groups (load, compute, store) and the
       DMA has separate load and store engines.
     - The three commit groups are built; ``unit-cmd`` checks them on every
       layer (``three-pointer tile loop``). The load group of a preempting
       layer commits as soon as the discarded reads are back, and
       ``unit-cmd`` (``preempting layer loads while the old tile and save
       finish``) checks that its first load is taken inside the old tile.
       ``preempt_latency_early`` requires a first weight AR before the last
       AW of the old save (17 of its 17 points in ``make top`` on commit
       36eb3c7). ``preempt_latency_tile``
       (21 doorbells across a tile, worst 1,377 cycles) and
       ``preempt_latency`` (20 doorbells with live psums, during saves and
       restores too, worst 1,598 cycles) measure the bound of 6,144
       cycles.
   * - R3
     - Held reorder-buffer data of a new layer drains into a region that
       overlaps an output half still being stored, and the old layer's
       output in DRAM is overwritten.
     - serious
     - A context's first GLB write and first compute tile wait until the
       previous context's stores and save have read every row.
     - The DMA holds the rows of the new context (``write_hold``) until the
       old context has ended. ``preempt_overwrite_save`` has a new layer
       whose regions cover every row of a psum layer preempt it at four
       points inside a tile. At each point the new load data returns
       before the last AW of the old save, and both outputs are checked.
       ``unit-cmd`` (``preempting layer loads while the old tile and save
       finish``) checks that a held load completes only after the old tile
       and the save reads, and the command-processor checker asserts that
       no tile starts and no compute group commits while a load is held.
       Instance case ``preempt_store_overlap`` rings the doorbell at the
       first output write of the old layer, with the new layer's input
       rows over the output half being stored, and checks both outputs.
   * - R4
     - A ring preempted again during its psum restore saves a half-restored
       region over the only good copy.
     - serious
     - A context preempted before it finishes a tile since its resume is not
       saved again, subject to S2.
     - Instance case ``preempt_during_restore`` preempts the resumed layer
       during its restore and checks the output bit for bit. ``unit-cmd``
       (``preempted again during the restore``) checks that the save area
       is left alone.
   * - R5
     - An error on an old read dropped the new layer's reads too, and its
       first tile waited for ever.
     - serious
     - Reorder-buffer slots carry their context, errors and discards apply
       to that context only, and a tile that waits for inputs past the
       watchdog faults.
     - ``unit-dma`` (an error on one context with another in flight, and a
       discard). Instance case ``slverr_weight_load``. ``unit-cmd`` (error on
       a discarded read during a preemption) checks that only the preempted
       context faults, with DISCARD_ERROR, and the preempting layer
       completes. Instance case ``preempt_reads_in_flight_error``: at least
       60 reads in flight at the doorbell and SLVERR on one old read; the old
       context faults with DISCARD_ERROR and the new layer's output is
       correct. With the early load commit the new loads start only after
       the discarded reads have returned. ``unit-cmd`` (``second preemption
       while the early loads are held``, ``old tile faults while the early
       loads are held``) checks that the held loads are discarded and that
       the other layers complete.
   * - R6
     - After a reset in mid-traffic, stale beats and responses of the
       interconnect corrupt new transactions.
     - serious
     - ``rst_n`` is ARESETn of both AXI links and the semaphore link.
       CTRL.HALT and STATUS.IDLE give software a clean stop.
     - Instance cases ``reset_traffic`` (reset in mid-traffic, a register
       access in the first cycle after reset) and ``reset_mid_layer`` (reset
       during a layer, then a full layer).
   * - R7
     - With bank above row in the GLB address, a DMA run sits in one bank
       and fills at 16 B per cycle, capping a batch-1 fully connected layer
       at half the read bound.
     - serious
     - DMA GLB strides can step the node and bank fields, streaming halves
       sit in different banks and the fabric writes two rows per cycle.
     - ``unit-glb`` measures two rows per cycle. The DMA walks one run per
       cycle, so the fully connected mapping uses 32-byte runs that change
       node every run. ``perf_fc_bandwidth`` reaches 90.4% of the bound.
   * - R8
     - Full-size register files make a two-cluster layout about a million
       cells.
     - serious
     - RF depths and PEs per cluster are parameters; the layout build runs
       at reduced sizes.
     - ``make pnr`` (not run in this release, see Cenote-NPU
       implementation, section Layout).
   * - R9
     - Scrub writes back stale corrected data over a newer write.
     - serious
     - The write-back is cancelled when any write reached the row in
       between.
     - ``unit-glb``: a write landing between a scrub read and its
       write-back, with the stale write-back cancelled and the row retried
       on the next pass. Instance case ``ecc_scrub_layer`` corrects rows
       while a layer runs on the same bank.
   * - R10
     - 16 writes awaiting B cover only 10 B per cycle at 400 cycles.
     - minor
     - Up to 64 write bursts await B.
     - ``unit-dma`` (W at 0.999 beats per cycle with 100 to 400 cycles of
       latency).
   * - R11
     - GLB psum accumulation needs four row accesses per word.
     - minor
     - Specified at half a word per cycle.
     - Mapper budget check (``make cases``).
   * - R12
     - The depthwise target cannot be met end to end from DRAM.
     - minor
     - Measured over the compute window with data resident; the end-to-end
       figure is reported beside it.
     - ``perf_depthwise3x3_28`` reports both figures: 63.0% over the
       compute window and 9.5% end to end (``make top``).
   * - R13
     - Two one-port reorder-buffer banks cannot take a write and a read
       every cycle with interleaved IDs.
     - minor
     - Banked with a skid buffer per bank.
     - ``unit-dma`` with interleaved R beats at full rate.
   * - R14
     - 64 tile loads plus two fetches exceed 64 reads in flight.
     - minor
     - Tile loads use ARID 0 to 61, fetches 62 and 63.
     - The DRAM model asserts at most 64 reads outstanding in every instance
       case, and the DMA checker asserts the ARID ranges.
   * - R15
     - A PE fed from both planes can see its entries reordered.
     - minor
     - Each PE register file is bound to one plane per layer.
     - The plane binding is a single bit per PE in the descriptor, so a
       PE cannot name two planes. ``unit-cluster``.
   * - R16
     - The last cluster of a psum chain could not add a GLB partial sum.
     - minor
     - Drain order: group sum, network psum-in, GLB psum-in.
     - ``unit-cluster`` (psum-in from the network and the GLB). Instance
       case ``conv3x3_c_split_psum`` carries a reduction across tiles
       through the GLB. Chains of two, four and eight clusters run in
       ``conv3x3_chain2``, ``conv3x3_chain4_grouped`` and
       ``conv3x3_chain8``, and ``conv3x3_chain2_c_split_psum`` adds GLB
       psums at the chain ends across tiles.
   * - R17
     - A semaphore at 255 drops an increment and a WAIT blocks for ever.
     - minor
     - Overflow marks the semaphore faulted, and a WAIT on it faults.
     - ``unit-csr`` and instance case ``semaphore`` (saturation and fault).
       ``unit-cmd`` (WAIT on a faulted semaphore, and a blocked WAIT whose
       semaphore faults) and instance case ``entry_invalid`` (WAIT on a
       saturated semaphore faults with SEMAPHORE).
   * - R18
     - The plan's conv tile exceeded the 4,096-cycle TILE_LIMIT with fill
       and drain.
     - minor
     - The mapper keeps tiles within TILE_LIMIT and splits C in the
       preemption test.
     - The mapper refuses a mapping whose tile estimate exceeds the
       case's TILE_LIMIT. ``conv3x3_c_split_psum`` runs the split mapping,
       and it and the five ``preempt_latency*`` cases run with TILE_LIMIT
       4,096 and expect TILE_OVERRUNS to read 0 at the end.
   * - R19
     - A 19 x 19 conv in strips of 7, 7 and 5 with a fused 3 x 3 stride-2
       pool (pad 1). The last strip computes columns 19 and 20 on pad
       input, and the pooling pass reads them before the store trims them,
       so pooled column 9 takes the maximum over a partial sum that is not
       padding. A short last row tile does the same at the bottom.
     - serious
     - The pooling pass takes the valid width and height of the block,
       the extent the store keeps (descriptor word 114, Post-processor),
       and treats the columns and rows past it as pool padding. The strips
       run 7, 7 and 5, and the last row tile of one row is cut the same way.
     - Instance cases ``conv_maxpool3x3_s2_q19_strips`` and
       ``conv_avgpool3x3_s1_q19_strips`` (19 x 19 output in strips of 7,
       7 and 5, ten row tiles with a short last one, padded 3 x 3 pools at
       strides 2 and 1), ``conv_maxpool2x2_s2_short_rows``,
       ``conv_avgpool2x2_s2_c_tiles_short_rows`` and
       ``conv_avgpool3x3_s1_one_short_row``, the valid-extent scenario of
       the post-processor testbench (``make unit-ppu``) and the mapping
       checks of ``make model-check``.
   * - R22
     - An FP8 zero weight meets a NaN or infinite iact. IEEE 754 gives NaN
       (0 x NaN), so the byte that a padded channel, lane or group reads
       decides the sum, and a sparse PE that never forms the product would
       give a finite value for the same layer.
     - serious
     - In the FP8 modes a product with a zero weight of either sign is -0
       whatever the iact. A zero weight then never changes a sum, and FP8
       takes any channel count and group count.
     - ``unit-mac`` puts zero weights of both signs against NaN, infinite,
       zero, subnormal and normal iacts in E4M3 and E5M2 and checks
       hand-written results. Instance case ``fp8_e5m2_conv3x3_c5_inf_nan``
       (C = 5, M = 5) runs in CI, and ``fp8_e4m3_conv3x3_c5_nan``,
       ``fp8_e4m3_conv3x3_c24_nan``, ``fp8_e5m2_conv3x3_c24_inf_nan``,
       ``fp8_e5m2_conv3x3_groups32``, ``fp8_e4m3_conv3x3_groups4_c80``,
       ``fp8_e5m2_conv3x3_groups2_dense``, ``fp8_e5m2_conv3x3_chain2_c40``,
       ``fp8_e4m3_conv5x5_row_stationary_c12`` and
       ``fp8_e5m2_fc_k20_batch3`` in make top. ``make model-check`` fails
       each of them unless its output changes when the zero-weight
       products are formed as IEEE 754 does. Sparse layers are not built
       yet, so their half of the row has no test.
   * - S1
     - With 256 KiB of live psums, a priority-0 job meets the first-read
       target but cannot write the GLB for over 12,000 cycles, and a
       million-cycle tile delays it without bound.
     - serious
     - Specified for the preemption release: a tile that reaches TILE_LIMIT
       while a higher ring waits is flushed and its layer faults, and a
       descriptor whose psum save plus pending stores exceed 2,048 cycles is
       rejected at decode.
     - Both rules are built. ``unit-cmd`` checks TILE_ABORTED and the save
       bound at decode. ``perf_depthwise3x3_28`` splits its store over two
       tiles to stay under it. ``preempt_latency_tile`` reads
       PERF_FIRST_WRITE_MAX, the worst time from a doorbell to the new
       job's first GLB write (4,792 cycles), and checks it against
       TILE_LIMIT + 4,096 cycles.
   * - S2
     - Skipping the second save after a resume loses a whole layer when the
       ring has moved to the next entry.
     - serious
     - The save is skipped only when the ring's current entry and next tile
       index equal the stored record.
     - Built with the save. ``unit-cmd`` (``preempted again during the
       restore``) and the instance cases ``preempt_during_restore`` and
       ``preempt_latency`` (its save doorbells come after a finished tile,
       so the save cannot be skipped).
   * - S3
     - After a watchdog fault the tile never ends and the networks never
       empty, so no other ring can run.
     - serious
     - A fault flushes the running tile. Sources stop, buffers and the iact
       and weight register files are emptied, credits return, and the tile
       is over without counting in TILES_DONE.
     - Instance case ``psum_cycle_watchdog``: a cyclic psum route faults
       with WATCHDOG, then a layer on ring 0 completes with correct output.
   * - S4
     - FENCE had no defined meaning, and a cross-ring reading deadlocks with
       preemption.
     - serious
     - FENCE waits only for its own ring's earlier writes. Rings are ordered
       with each other only through semaphores.
     - Built as specified, with a count of outstanding writes per ring.
       Instance cases ``sem_fence`` (FENCE alone and after a layer) and
       ``sem_fence_ring_order`` (a FENCE on ring 0 completes while the B
       responses of ring 3's psum save are held), ``unit-cmd`` (SIGNAL and
       FENCE of ring 0 pass the outstanding save of ring 3).
   * - S5
     - N = 10 on eight nodes has no even split, so node blocks overlap, and
       two nodes store the same outputs. If the two copies differed, the
       stored byte would depend on the order of the writes.
     - serious
     - Overlapping blocks hold the same outputs with the same K tiles and
       the same add order, so the copies are equal bytes. The
       specification leaves the order of overlapping store writes free,
       and the mapper overlaps only equal bytes.
     - Instance cases ``fc_k37_n3_batch7``, ``int4_fc_n10_batch16``
       (overlapping batch tiles too), ``perf_fc_k1280_n1000`` and
       ``fp8_e4m3_fc_n1001``, each checked against the layer model.
   * - S6
     - A K tile of 1,280 releases 1,280 weight entries in every PE, and
       the register file of a disabled PE, which receives none, wraps its
       signed 11-bit entry count. The count then reads as full and the
       occupancy assertion fires. Iact releases past 1,024 do the same.
     - serious
     - The register files of a disabled PE are held clear, so they ignore
       releases. The checker also fires when a count falls below -512,
       which no single release of an enabled PE can reach. The mapper still
       chooses K tiles of at most 1,024 releases per register file.
     - ``unit-cluster`` (two fully connected tiles of 1,280 releases per
       file with disabled PEs). Instance cases ``fc_k_tile_1280`` and
       ``fc_batch12_k1024`` with explicit K tiles.
   * - S7
     - A padded K tile at batch above 1 moves its padding test by the
       coordinate 2 step of the K tile level, a signed byte, so a tile of
       more than 1,016 k would read the next rows' bytes in place of pad.
     - minor
     - The mapper keeps such K tiles at or below 1,016.
     - Instance case ``preempt_resume_fc_k_tiles`` (K = 1,000 in four
       padded K tiles, batch 8, preempted between K tiles and resumed
       bit-exact). ``make fc-sweep`` maps the largest padded tiles.
   * - S8
     - FP8 with K not a multiple of 8 at batch above 1 pads the last
       element of each batch row with the next row's first bytes, which
       meet zero weights. A NaN or infinite byte there makes the output
       NaN.
     - serious
     - Open. It needs FP8 products of zero weights to be -0, which the
       specification does not state yet. The mapper accepts the shape.
     - No case. ``fp8_e5m2_fc_k37_n3_batch7`` runs the shape on finite
       bytes only.
   * - S9
     - A depthwise layer whose channels, rows or columns do not divide into
       its tiles (C = 144 in slices of 16 on eight nodes, a 19-row plane in
       bands of 7, Q = 22 in blocks of 16 columns). A short last tile would
       read and write past the tensor, and the store shortens only count2
       on one tile level.
     - serious
     - Slices, bands and column blocks that do not divide the layer overlap
       their neighbours and never pass the tensor. The overlapping outputs
       are written twice with the same bytes.
     - ``depthwise3x3_19x19``, ``depthwise3x3_c144``,
       ``depthwise3x3_c576_s2``, ``depthwise5x5_s1``, ``depthwise5x5_s2``
       and ``make depthwise-sweep``.
   * - S10
     - The reference model ran the loads of every layer two tiles ahead,
       also when a per-tile load stream has one copy, where the tile loop
       holds the load until the compute tile before it ends. A depthwise
       layer with ``"serial_loads": true`` then failed in the model and
       passed on the instance.
     - minor
     - The model holds the load as the tile loop specifies. Its hazard check
       now reads one half of a double-buffered input region.
     - ``perf_depthwise3x3_28_c256`` in ``make model-check``, and the
       hazard checks of ``test_model.py``.
   * - S11
     - A depthwise layer of fewer than 16 channels, or with lanes past C,
       multiplies bytes of the next pixel, which can be NaN in FP8.
     - minor
     - Elementwise lanes never add across channels, and the store writes
       only the C bytes of a pixel, so those lanes are never stored.
     - ``fp8_e5m2_depthwise_c5`` and ``fp8_e4m3_depthwise_c21``, with NaN
       input bytes.
   * - S12
     - A pooled depthwise layer whose last strip computes columns past Q
       would pool partial sums of padding, as in R19.
     - minor
     - The mapper ends the pooled block at Q with overlapping strips, or
       computes whole windows only when the windows tile the plane, and
       refuses the layer where neither holds.
     - The strip check of ``test_model.py`` (``make model-check``), and
       the 19-column case of the depthwise cases in ``make top``.
   * - S13
     - A PE outside the enabled strips still counts the releases of its
       register files. A 3 x 3 conv with 128 channels per tile on 7 strips
       releases 1,152 weight entries a tile, the 11-bit count of the
       disabled PE 15 wraps, and ``cn_pe_rf_checker`` stops the run.
     - serious
     - The register files of a disabled PE are held clear (S6), so the
       planner no longer keeps every PE enabled for tiles of 1,024 releases
       or more, and it maps the 19 x 19 C = 128 layer in seven strips.
     - Instance cases ``perf_conv3x3_19_c128`` and
       ``perf_conv3x3_28_c256_maxpool`` (known issues) and their
       ``_eight_strips`` copies, which pass.
   * - S14
     - A layer whose M does not split into equal shares of 8 over the
       nodes and tiles (M = 1,271) gets overlapping shares of a few
       channels, and its estimated utilization drops to 10.7%. With INT4
       weights M = 368 (23 blocks of 16) reaches 28.3%, below the sweep
       floor, in ``make shapes SEED=3``.
     - minor
     - Where equal shares need more output-channel tiles than whole blocks
       do, the nodes keep whole shares and the last output-channel tile
       overlaps the one before (``channel_tiles``). M = 368 then takes
       three tiles of 8 x 16 channels and reaches 85.0% (``make shapes
       SEED=3``), and M = 1,271 reaches 50.2% (``SEED=1``). The sweep floor
       still covers M in whole blocks of 8 only.
     - ``make shapes`` prints the utilization of every layer.
   * - S15
     - The planner ranks options by MAC cycles alone. A layer whose reads
       approach its compute (the 19 x 19 C = 128 target reads for 57,665
       cycles against 69,120 MAC cycles) can rank above a faster option.
     - minor
     - Open. The end-to-end perf cases measure the chosen mapping.
     - Perf cases of the layer shapes in ``make top``.
   * - S16
     - A row-stationary band now holds up to 15 output rows (one kernel
       row and one block per group). With 25 output rows in bands of 15,
       the last band has 10 rows, which the store's 3-bit short count
       cannot express, so the rows past the tensor would be written.
     - serious
     - The mapper lowers the band until the last one is at most 7 rows
       short (bands of 12 for 25 rows), or trims the strips instead.
     - The mapper check of ``make model-check``, and the instance case
       conv1x1_row_stationary_25rows of make top.
   * - S17
     - A channel share that does not fill a node's blocks (M = 40 with
       INT4 weights on two nodes, 20 channels in two blocks of 16) cannot
       be stored from pixels packed 32 bytes apart, because every store
       element of 20 bytes starts at byte 0 of a GLB row.
     - serious
     - Each pixel of such a block takes whole GLB rows, and the store
       walks it in slice mode, one element per pixel and node.
     - Instance case ``int4_conv3x3_row_stationary_m40``.
   * - S18
     - M of at most one block on several nodes without a row split (M = 8
       on eight nodes) gives the other nodes blocks past M. The weight load
       reads their parts past the packed image, outside every readable
       region, and the planner chose such options at equal estimates.
     - serious
     - The mapper refuses the mapping and the planner leaves such options
       out, so the layer runs on one node or in a row split.
     - Mapper refusal check of ``test_model.py`` (``make model-check``).
   * - S19
     - A row split over two mesh rows with partial channel shares (M = 24
       in shares of 6) packed the pixels eight bytes apart in the GLB while
       the store read elements of six bytes back to back, so every pixel
       after the first was stored shifted.
     - serious
     - With shares below the lanes the output block keeps one pixel per GLB
       row and the store walks it in slice mode, as the four-column form
       does.
     - Instance case ``conv3x3_row_split_m24``.
   * - S20
     - A depthwise layer of one slice on node bands stored its output in
       slice mode, which walks the nodes innermost, so every pixel of C
       bytes went to another band in a burst of its own. The C = 8 layer of
       56 x 56 took 29,606 cycles on eight nodes against 14,787 on one.
     - minor
     - The mapper stores a full-width band pixel by pixel within each
       node's band (slice 0, one element a run), and the layer takes 14,353
       cycles (``depthwise3x3_c8_56_row_split``, ``make top``). Node bands
       cut its MAC cycles from 4,032 to 486, but the end to end time of
       such small layers is set by their loads, stores and DRAM latency (a
       C = 16 copy took 13,088 cycles against 14,475 on one node).
     - The store-walk check of ``test_model.py`` (``make model-check``).
   * - S21
     - A depthwise layer that pools across row tiles can have channel
       tiles, on the level above the row tiles. Its resume computes again
       the previous row tile of the recorded channel tile, which no case
       preempted.
     - minor
     - The tile before the recorded one in the tile loop is that row tile
       whenever the recorded row tile is above 0, because level 0 holds one
       tile. No psum is carried, because depthwise channel tiles do not
       reduce.
     - Instance case ``preempt_depthwise_pool_rows`` (preempted before row
       tile 1 of channel tile 1) and the resume checks of ``make
       model-check`` on it and on ``depthwise3x3_c64_28_maxpool3x3_s2``.
   * - S22
     - The reference model planned the FP8 reduction order of an
       auto-planned row-stationary layer without its pooling record. A
       pooled 5 x 5 layer that pools across bands maps as one pass of a
       group of 8, while the layer without pooling plans five passes of one
       kernel row, so the expected outputs were summed in another order.
     - serious
     - The planner behind the reduction order takes the pooling record, so
       the model and the mapper choose the same option.
     - Instance case ``fp8_e4m3_conv5x5_avgpool3x3_s1_row_stationary_auto``,
       whose partial sums cancel. With the pooling record left out, the
       model run of the case differs from the expected output in 1,518
       bytes.
   * - S23
     - A row-stationary layer pools only the columns of one strip. The
       pooling pass applies the left pad and the cut columns of word 114
       [23:16] at every tile, so windows that cross strips would read pad
       where the previous strip holds outputs. The 19 x 19 layer of R19
       with a 3 x 3 stride-2 pool (pad 1) needs two strips in row
       stationary and is refused.
     - minor
     - Open for the RTL. The mapper refuses such a layer with its reason,
       and ``make shapes`` lists it as a known refusal. Weight stationary
       maps the same layer.
     - Mapper refusal checks of ``test_model.py`` (``make model-check``).
   * - S24
     - A load job poisoned in the middle of an unaligned run (a read error,
       an uncorrectable GLB read of a source, or a discard at a preemption)
       leaves the unfinished row of that run in the realigner, and the next
       layer's first run ORs those bytes into its first GLB row.
     - serious
     - A run's first chunk merges no carried row, and a poisoned chunk and
       the end of a job clear the partial row.
     - Instance cases ``discard_load_error``, ``discard_ecc_compute``,
       ``discard_preempt_unaligned`` and ``discard_preempt_elem_pad``, and
       the cut-run test of ``unit-dma``.
   * - S25
     - A preemption that starts in the cycle the last compute tile starts
       records tile 0, so the resumed layer computes and stores every tile
       again.
     - serious
     - No compute tile starts while a preemption is requested, so the record
       names the first tile that did not start.
     - Instance cases ``tile_last_start_preempt_window`` (doorbells 8 to 22
       cycles after the last tile's input) and ``tile_last_start_preempt``
       (1 to 36, ``make top``), and the last-tile test of ``unit-cmd``.
   * - S26
     - An output with one copy (a plain output region, or the GLB psum region
       as the final destination) is overwritten by the next compute tile
       before its store has read it.
     - serious
     - Compute tile n waits for the store of tile n-1 wherever the output has
       one copy (interface specification, Tile loop).
     - Instance cases ``tile_plain_output_slow_store`` and
       ``tile_glb_psum_slow_store``, the one-copy test of ``unit-cmd`` and
       the model check of the tile order.
   * - S27
     - At a drain depth of 2 the sequencer's drain space count wraps on a
       two-word INT4 step, which then issues into a full drain queue.
     - serious
     - The count has room for the depth plus one step.
     - ``unit-cluster_reduced``, the cluster testbench at the sizes of the
       1 x 2 build.
   * - S28
     - A tile whose post-processor or psum writer waits for a word the drain
       never delivers hangs, because the cluster watchdog stops counting once
       its sequencer and drain are idle.
     - serious
     - The watchdog counts for as long as the node holds the tile open.
     - Instance cases ``watchdog_ppu_nest_extra_step`` and
       ``watchdog_pool_no_pe``, and the open-tile test of ``unit-cluster``.
   * - S29
     - A FETCH fault on a descriptor beat records the beat's address, not the
       ARADDR of the failing burst. A 1 x 2 build accepts a sequencer release
       deeper than its register files.
     - minor
     - The record takes the address of the failing 256-byte read, and the
       release check uses the build's depths.
     - Instance cases ``fetch_fault_desc_first`` and
       ``fetch_fault_desc_second``, the fetch-error test of ``unit-cmd`` and
       the release-depth test of ``unit-cmd_reduced``.
   * - S30
     - The DMA link between the GLB fabric and each slice was a combinational
       request, grant and pop across two synthesis tops, timed by no run, and
       synthesis cut every path from ``rst_n``.
     - serious
     - The link is registered with credits and a slice queue of three per
       bank, and reset paths are timed and fail ``make synth`` when
       negative.
     - ``make synth-glb-link`` (fabric with its slices), ``unit-glb`` and
       the synthesis reports of ``make synth``.
   * - S31
     - With iact or weight files of 512 entries, a depth the cluster accepts,
       the sequencer compares each release with the depth cast to the
       nine-bit release width, which is zero. Every offset then saturates and
       the first step of a tile never issues.
     - minor
     - The releases compare with the depths at 32 bits.
     - ``unit-cluster_deep``, the cluster testbench with four PEs and
       512-entry iact and weight files.
   * - S32
     - A legal pooled layer whose pooling pass runs longer than
       WATCHDOG_ACTIVE cycles after the cluster's last drained word faults
       with WATCHDOG, because the cluster counted only its own steps and
       drained words as progress while the node held the tile open.
     - serious
     - Every word moved by a unit of the node counts as progress: a source
       word sent, a post-processor GLB access and a psum writer write, as
       well as the cluster's steps and drained words.
     - Instance cases ``watchdog_pool_pass_static`` and
       ``watchdog_pool_pass_conv`` (WATCHDOG 2,000), and the node-progress
       test of ``unit-cluster`` and ``unit-cluster_reduced``.
   * - S33
     - With the GLB link registered, every load completed three cycles
       later, because its last write waited in a send register and in the
       slice queue and the grant came back through two registers before
       ``wr_idle`` rose. Layers whose tiles wait for their loads slowed by up
       to 1%.
     - minor
     - The fabric drives the link from its queue heads into the slice
       queue, a read or write reaching an empty queue leaves at once, and
       ``wr_idle`` counts the credit of the same cycle.
     - Instance case ``tile_load_wait_depthwise`` (cycles of a 196-tile
       layer and of its last tile), the completion and read latency tests
       of ``unit-glb`` and ``make synth-glb-link``.
