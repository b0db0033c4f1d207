// PE cluster of one node: input buffers, multicast fill, PEs in lockstep, sequencer and drain.
module cn_cluster
  import cn_pkg::*;
#(
    parameter int unsigned NODE        = 0,
    parameter int unsigned PES         = PES_PER_CLUSTER,
    parameter int unsigned IACT_DEPTH  = IACT_RF_DEPTH,
    parameter int unsigned WGT_DEPTH   = WGT_RF_DEPTH,
    parameter int unsigned PSUM_DEPTH  = PSUM_RF_DEPTH,
    parameter int unsigned DRAIN_DEPTH = DRAIN_QUEUE_DEPTH
) (
    input logic clk,
    input logic rst_n,

    cn_cfg_if.unit         cfg,
    cn_tile_if.unit        tile,
    cn_noc_port_if.cluster wgt       [2],
    cn_noc_port_if.cluster iact      [2],
    cn_noc_port_if.cluster psum_net,
    cn_psum_in_if.dst      glb_psum,
    cn_drain_if.src        drain_ppu,
    cn_drain_if.src        drain_pnoc,

    // the node has not ended the tile
    input logic node_tile_open,
    input logic node_progress,  // registered, another unit of the node moved a word

    // performance events
    output logic perf_step,
    output logic perf_stall_input,
    output logic perf_stall_drain
);

  localparam int unsigned WATCHDOG_W = 32;  // cn_tile_if watchdog_limit
  localparam bit IACT_DEPTH_OK = 2 ** $clog2(IACT_DEPTH) == IACT_DEPTH && IACT_DEPTH >= 2;
  localparam bit WGT_DEPTH_OK = 2 ** $clog2(WGT_DEPTH) == WGT_DEPTH && WGT_DEPTH >= 2;
  localparam bit PSUM_DEPTH_OK = 2 ** $clog2(PSUM_DEPTH) == PSUM_DEPTH;
  localparam bit DEPTHS_OK = IACT_DEPTH_OK && WGT_DEPTH_OK && PSUM_DEPTH_OK;
  localparam int unsigned RELEASE_W = 9;
  localparam int unsigned PLANES = 4;
  localparam int unsigned IACT_OFFSET_W = $clog2(IACT_DEPTH) + 1;
  localparam int unsigned WGT_OFFSET_W = $clog2(WGT_DEPTH) + 1;
  localparam int unsigned PSUM_ADDR_W = $clog2(PSUM_DEPTH);
  localparam int unsigned BYTE_SEL_W = $clog2(NOC_ENTRY_W / 8);

  typedef enum logic [1:0] {
    TILE_IDLE  = 2'd0,
    TILE_RUN   = 2'd1,
    TILE_FLUSH = 2'd2
  } tile_state_e;

  // CONFIGURATION
  logic            [PES_PER_CLUSTER-1:0]                                   enable_all;
  logic            [            PES-1:0]                                   pe_enable;
  cn_layer_flags_t                                                         flags;
  cn_cluster_cfg_t                                                         cluster;
  logic                                                                    psum_from_net;
  logic                                                                    psum_to_net;

  // TILE CONTROL
  tile_state_e                                                             state;
  logic                                                                    glb_in;
  logic                                                                    to_pnoc;
  logic                                                                    flushing;
  logic                                                                    tile_finished;
  logic                                                                    flush_finished;
  logic            [     WATCHDOG_W-1:0]                                   watchdog_left;
  logic                                                                    watchdog_fired;
  logic                                                                    watchdog_trip;
  logic                                                                    watchdog_counting;
  logic                                                                    cluster_progress;
  logic                                                                    progress;

  // FILL
  logic            [         PLANES-1:0]                                   port_valid;
  cn_noc_word_t    [         PLANES-1:0]                                   port_data;
  logic            [         PLANES-1:0]                                   port_credit;
  logic            [         PLANES-1:0]                                   buffer_empty;
  logic            [            PES-1:0][            1:0]                  iact_room;
  logic            [            PES-1:0][            1:0]                  wgt_room;
  logic            [            PES-1:0][            1:0]                  iact_write;
  logic            [            PES-1:0][            1:0]                  wgt_write;
  logic            [            PES-1:0][            1:0][NOC_ENTRY_W-1:0] iact_entry;
  logic            [            PES-1:0][            1:0][NOC_ENTRY_W-1:0] wgt_entry;

  // SEQUENCER
  logic            [            PES-1:0]                                   iact_held;
  logic            [            PES-1:0]                                   wgt_held;
  logic                                                                    issue;
  logic            [  IACT_OFFSET_W-1:0]                                   iact_offset;
  logic            [   WGT_OFFSET_W-1:0]                                   wgt_offset;
  logic            [      RELEASE_W-1:0]                                   iact_release;
  logic            [      RELEASE_W-1:0]                                   wgt_release;
  logic                                                                    read_valid;
  logic                                                                    mul_valid;
  logic            [     BYTE_SEL_W-1:0]                                   mul_byte;
  logic            [    PSUM_ADDR_W-1:0]                                   mul_entry;
  logic                                                                    acc_valid;
  logic                                                                    acc_init;
  logic                                                                    write_valid;
  logic            [    PSUM_ADDR_W-1:0]                                   write_entry;
  logic                                                                    write_drain;
  logic                                                                    write_high;
  logic                                                                    seq_busy;
  logic                                                                    seq_pipe_empty;
  logic            [            PES-1:0][PSUM_WORD_W-1:0]                  pe_psum;

  // DRAIN
  logic                                                                    drain_step_pop;
  logic                                                                    net_empty;
  logic                                                                    out_valid;
  logic            [                1:0]                                   out_word_valid;
  logic            [                1:0][PSUM_WORD_W-1:0]                  out_data;
  logic                                                                    out_ready;
  logic                                                                    drain_idle;

  // Register files wrap by address truncation and the drain tree halves the
  // PE count at every level, so every size must be a power of two.
  if (PES < 2 || PES > PES_PER_CLUSTER || 2 ** $clog2(PES) != PES) begin : g_bad_pes
    $error("cn_cluster: PES must be a power of two from 2 to %0d", PES_PER_CLUSTER);
  end
  if (!DEPTHS_OK) begin : g_bad_depth
    $error("cn_cluster: register file depths must be powers of two");
  end

  // An INT4 drain step pushes two words into every PE queue at once.
  if (DRAIN_DEPTH < 2) begin : g_bad_drain
    $error("cn_cluster: DRAIN_DEPTH must be at least 2");
  end

  // ==========================================================================
  // CONFIGURATION
  // ==========================================================================
  cn_cluster_cfg #(
      .NODE(NODE)
  ) u_cfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .pe_enable    (enable_all),
      .flags        (flags),
      .cluster      (cluster),
      .psum_from_net(psum_from_net),
      .psum_to_net  (psum_to_net)
  );

  assign pe_enable = enable_all[PES-1:0];

  // A reduced build ignores the enable bits of the PEs it leaves out.
  if (PES < PES_PER_CLUSTER) begin : g_unused_enable
    logic unused_enable;
    assign unused_enable = ^enable_all[PES_PER_CLUSTER-1:PES];
  end

  // ==========================================================================
  // TILE CONTROL
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= TILE_IDLE;
    end else if (tile.abort) begin
      state <= TILE_FLUSH;
    end else begin
      case (state)
        TILE_IDLE:  if (tile.start) state <= TILE_RUN;
        TILE_RUN:   if (tile_finished) state <= TILE_IDLE;
        TILE_FLUSH: if (flush_finished) state <= TILE_IDLE;
        default:    state <= TILE_IDLE;
      endcase
    end
  end

  // Sources start with the tile, so a word found outside a tile is left
  // over from an earlier one (an aborted tile, or entries no step read). It
  // is dropped with its credit, and the credits are full after every tile.
  assign flushing = state == TILE_FLUSH || (state == TILE_IDLE && !tile.start);
  assign tile_finished = state == TILE_RUN && !seq_busy && seq_pipe_empty && drain_idle;
  assign flush_finished = state == TILE_FLUSH && (&buffer_empty) && net_empty;

  // DRAIN ROUTING
  // Only the last cluster of a psum chain adds the GLB psums, so a chain adds
  // them once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      glb_in  <= 1'b0;
      to_pnoc <= 1'b0;
    end else if (tile.start) begin
      glb_in  <= (!tile.first || flags.psum_in_glb) && !psum_to_net;
      to_pnoc <= psum_to_net || !tile.last || flags.drain_dest == DRAIN_GLB;
    end
  end

  // WATCHDOG
  // The counter runs down from the limit, so no wide add sits before the
  // compare. It keeps counting after the sequencer and drain are idle for as
  // long as the node holds the tile open, so a post-processor or psum writer
  // that waits for words the drain never delivers faults the tile.
  // Words moved by the other units of the node arrive through a register in
  // the node. The cluster's own steps and drained words are registered too,
  // so every word is counted a cycle late and the fault is raised in the
  // cycle after the limit-th cycle without progress.
  assign watchdog_counting = state == TILE_RUN || (state == TILE_IDLE && node_tile_open);

  always_ff @(posedge clk) begin
    if (!rst_n) cluster_progress <= 1'b0;
    else cluster_progress <= issue || (out_valid && out_ready);
  end

  assign progress = cluster_progress || node_progress;
  assign watchdog_trip = watchdog_counting && !watchdog_fired && !progress && tile.watchdog_limit != '0
      && watchdog_left == 1;

  always_ff @(posedge clk) begin
    if (!rst_n || tile.start || tile.abort) begin
      watchdog_left  <= tile.watchdog_limit;
      watchdog_fired <= 1'b0;
    end else if (watchdog_counting) begin
      if (progress) watchdog_left <= tile.watchdog_limit;
      else if (watchdog_left != '0) watchdog_left <= watchdog_left - 1'b1;
      if (watchdog_trip) watchdog_fired <= 1'b1;
    end
  end

  // TILE STATUS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile.done <= 1'b0;
      tile.fault <= 1'b0;
      tile.fault_code <= FAULT_NONE;
    end else begin
      tile.done <= !tile.abort && (tile_finished || flush_finished);
      tile.fault <= watchdog_trip && !tile.abort;
      tile.fault_code <= (watchdog_trip && !tile.abort) ? FAULT_WATCHDOG : FAULT_NONE;
    end
  end

  assign tile.empty = (&buffer_empty) && net_empty;

  // ==========================================================================
  // FILL
  // ==========================================================================
  assign port_valid[PLANE_W0] = wgt[0].valid;
  assign port_valid[PLANE_W1] = wgt[1].valid;
  assign port_valid[PLANE_I0] = iact[0].valid;
  assign port_valid[PLANE_I1] = iact[1].valid;
  assign port_data[PLANE_W0] = cn_noc_word_t'(wgt[0].data);
  assign port_data[PLANE_W1] = cn_noc_word_t'(wgt[1].data);
  assign port_data[PLANE_I0] = cn_noc_word_t'(iact[0].data);
  assign port_data[PLANE_I1] = cn_noc_word_t'(iact[1].data);
  assign wgt[0].credit = port_credit[PLANE_W0];
  assign wgt[1].credit = port_credit[PLANE_W1];
  assign iact[0].credit = port_credit[PLANE_I0];
  assign iact[1].credit = port_credit[PLANE_I1];

  cn_cluster_fill #(
      .PES(PES)
  ) u_fill (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (state == TILE_RUN),
      .discard     (flushing),
      .port_valid  (port_valid),
      .port_data   (port_data),
      .port_credit (port_credit),
      .buffer_empty(buffer_empty),
      .pe_enable   (pe_enable),
      .cluster     (cluster),
      .iact_room   (iact_room),
      .wgt_room    (wgt_room),
      .iact_write  (iact_write),
      .iact_entry  (iact_entry),
      .wgt_write   (wgt_write),
      .wgt_entry   (wgt_entry)
  );

  // ==========================================================================
  // SEQUENCER
  // ==========================================================================
  cn_cluster_seq #(
      .PES        (PES),
      .IACT_DEPTH (IACT_DEPTH),
      .WGT_DEPTH  (WGT_DEPTH),
      .PSUM_DEPTH (PSUM_DEPTH),
      .DRAIN_DEPTH(DRAIN_DEPTH),
      .RELEASE_W  (RELEASE_W)
  ) u_seq (
      .clk         (clk),
      .rst_n       (rst_n),
      .level       (cluster.level),
      .pe_enable   (pe_enable),
      .start       (tile.start && !tile.abort),
      .clear       (tile.abort),
      .mac_mode    (flags.mac_mode),
      .elementwise (flags.elementwise),
      .iact_held   (iact_held),
      .wgt_held    (wgt_held),
      .drain_pop   (drain_step_pop),
      .issue       (issue),
      .iact_offset (iact_offset),
      .wgt_offset  (wgt_offset),
      .iact_release(iact_release),
      .wgt_release (wgt_release),
      .read_valid  (read_valid),
      .mul_valid   (mul_valid),
      .mul_byte    (mul_byte),
      .mul_entry   (mul_entry),
      .acc_valid   (acc_valid),
      .acc_init    (acc_init),
      .write_valid (write_valid),
      .write_entry (write_entry),
      .write_drain (write_drain),
      .write_high  (write_high),
      .busy        (seq_busy),
      .pipe_empty  (seq_pipe_empty),
      .stall_input (perf_stall_input),
      .stall_drain (perf_stall_drain)
  );

  assign perf_step = issue;

  // ==========================================================================
  // PROCESSING ELEMENTS
  // ==========================================================================
  // The register files latch their read address every cycle and take the
  // registered release of the step issued a cycle earlier, so the issue
  // decision fans out only in the sequencer.
  // A disabled PE receives no entries but would still take every release,
  // so its files are held clear. Otherwise a long tile would carry their
  // signed counts past the negative end and wrap them to full.
  for (genvar p = 0; p < PES; p++) begin : g_pe
    cn_pe #(
        .IACT_DEPTH(IACT_DEPTH),
        .WGT_DEPTH (WGT_DEPTH),
        .PSUM_DEPTH(PSUM_DEPTH),
        .RELEASE_W (RELEASE_W)
    ) u_pe (
        .clk         (clk),
        .rst_n       (rst_n),
        .clear       (tile.start || tile.abort || !pe_enable[p]),
        .mac_mode    (flags.mac_mode),
        .elementwise (flags.elementwise),
        .iact_write  (iact_write[p]),
        .iact_entry  (iact_entry[p]),
        .iact_room   (iact_room[p]),
        .wgt_write   (wgt_write[p]),
        .wgt_entry   (wgt_entry[p]),
        .wgt_room    (wgt_room[p]),
        .iact_offset (iact_offset),
        .wgt_offset  (wgt_offset),
        .iact_release(iact_release),
        .wgt_release (wgt_release),
        .iact_held   (iact_held[p]),
        .wgt_held    (wgt_held[p]),
        .read_valid  (read_valid),
        .mul_valid   (mul_valid),
        .mul_byte    (mul_byte),
        .mul_entry   (mul_entry),
        .acc_valid   (acc_valid),
        .acc_init    (acc_init),
        .write_valid (write_valid),
        .write_entry (write_entry),
        .write_high  (write_high),
        .psum        (pe_psum[p])
    );
  end

  // ==========================================================================
  // DRAIN
  // ==========================================================================
  cn_cluster_drain #(
      .PES        (PES),
      .DRAIN_DEPTH(DRAIN_DEPTH)
  ) u_drain (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (tile.abort),
      .discard       (flushing),
      .pe_enable     (pe_enable),
      .group_log2    (flags.group_log2),
      .float_mode    (flags.mac_mode[1]),
      .net_in        (psum_from_net),
      .glb_in        (glb_in),
      .push          (write_drain),
      .push_data     (pe_psum),
      .step_pop      (drain_step_pop),
      .net_valid     (psum_net.valid),
      .net_data      (psum_net.data),
      .net_credit    (psum_net.credit),
      .net_empty     (net_empty),
      .glb_valid     (glb_psum.valid),
      .glb_data      (glb_psum.data),
      .glb_ready     (glb_psum.ready),
      .out_valid     (out_valid),
      .out_word_valid(out_word_valid),
      .out_data      (out_data),
      .out_ready     (out_ready),
      .idle          (drain_idle)
  );

  assign drain_pnoc.valid      = out_valid && to_pnoc;
  assign drain_pnoc.word_valid = out_word_valid;
  assign drain_pnoc.data       = out_data;
  assign drain_ppu.valid       = out_valid && !to_pnoc;
  assign drain_ppu.word_valid  = out_word_valid;
  assign drain_ppu.data        = out_data;
  assign out_ready             = to_pnoc ? drain_pnoc.ready : drain_ppu.ready;

  // Only INT8 is built, so the MAC mode and the other layer flags are checked at decode.
  logic unused_flags;
  assign unused_flags = ^{flags, tile.half};

endmodule
