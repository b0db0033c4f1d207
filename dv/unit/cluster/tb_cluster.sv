`include "cn_stop_on_fail.svh"

module tb_cluster
  import cn_pkg::*;
#(
    // The mappings need 32-entry iact and weight files and 8 psum entries,
    // and run with any PE count from 4 up. REDUCED runs the mappings sized
    // for the 1 x 2 build in their place.
    parameter int unsigned NODE        = 2,
    parameter int unsigned PES         = PES_PER_CLUSTER,
    parameter int unsigned IACT_DEPTH  = IACT_RF_DEPTH,
    parameter int unsigned WGT_DEPTH   = WGT_RF_DEPTH,
    parameter int unsigned PSUM_DEPTH  = PSUM_RF_DEPTH,
    parameter int unsigned DRAIN_DEPTH = DRAIN_QUEUE_DEPTH,
    parameter bit          REDUCED     = 1'b0
);

  localparam int unsigned PLANES = 4;
  localparam int unsigned PORTS = 5;  // four fill planes and the psum network
  localparam int unsigned LANE_W = PSUM_WORD_W / LANES;
  localparam int unsigned TILE_TIMEOUT = 40000;
  localparam int unsigned NORMAL_WATCHDOG = 3000;
  localparam logic [31:0] NEGATIVE_ZERO = 32'h8000_0000;
  localparam int unsigned LONG_K = 1280;  // releases per file, past the 1,024 of an 11-bit count

  import "DPI-C" function int tb_fp8_lane(
    input int e5m2,
    input int x,
    input int w,
    input int old,
    input int init
  );
  import "DPI-C" function int unsigned tb_fp32_add(
    input int unsigned a,
    input int unsigned b
  );

  typedef logic [NOC_ENTRY_W-1:0] entry_t;
  typedef logic [PSUM_WORD_W-1:0] psum_word_t;

  // ==========================================================================
  // DESIGN UNDER TEST
  // ==========================================================================
  logic clk;
  logic rst_n;

  cn_cfg_if cfg ();
  cn_tile_if tile ();
  cn_noc_port_if wgt[2] ();
  cn_noc_port_if iact[2] ();
  cn_noc_port_if #(.WIDTH(PSUM_WORD_W)) psum_net ();
  cn_psum_in_if glb_psum ();
  cn_drain_if drain_ppu ();
  cn_drain_if drain_pnoc ();
  logic node_tile_open;
  logic node_progress;

  cn_cluster #(
      .NODE       (NODE),
      .PES        (PES),
      .IACT_DEPTH (IACT_DEPTH),
      .WGT_DEPTH  (WGT_DEPTH),
      .PSUM_DEPTH (PSUM_DEPTH),
      .DRAIN_DEPTH(DRAIN_DEPTH)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .tile          (tile),
      .wgt           (wgt),
      .iact          (iact),
      .psum_net      (psum_net),
      .glb_psum      (glb_psum),
      .drain_ppu     (drain_ppu),
      .drain_pnoc    (drain_pnoc),
      .node_tile_open(node_tile_open),
      .node_progress (node_progress)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // CHECK COUNTERS
  // ==========================================================================
  int passed;
  int failed;

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, message);
      `CN_STOP_ON_FAIL(passed, failed)
    end
  endtask

  // ==========================================================================
  // SCENARIO
  // ==========================================================================
  logic         [31:0] desc              [DESC_WORDS];
  cn_noc_word_t        plane_words       [    PLANES] [$];
  psum_word_t          expected_words    [         $];
  bit                  expected_to_pnoc;
  psum_word_t          net_words         [         $];
  psum_word_t          glb_words         [         $];
  string               scenario_name;

  // traffic knobs
  int unsigned         gap_percent;
  int unsigned         ready_percent;

  // MAC mode of the next mapping, which also shapes its random operands
  cn_mac_mode_e        layer_mode;

  // ==========================================================================
  // NETWORK AND SINK MODELS
  // ==========================================================================
  cn_noc_word_t        send_queue        [    PLANES] [$];
  psum_word_t          net_send_queue    [         $];
  psum_word_t          glb_send_queue    [         $];
  int                  credits           [     PORTS];
  psum_word_t          received          [         $];
  bit                  received_pnoc     [         $];
  int                  done_count;
  int                  fault_count;
  cn_fault_e           last_fault_code;
  longint              cycle;
  longint              last_output_cycle;
  longint              fault_cycle;

  // the node keeps the tile open after the cluster's done
  bit                  hold_open;

  always @(posedge clk) cycle <= cycle + 1;

  // Drivers act on the falling edge and handshakes are sampled just before the
  // rising edge, after the design's combinational ready has settled.
  for (genvar q = 0; q < 2; q++) begin : g_sources
    initial begin
      wgt[q].valid  = 1'b0;
      wgt[q].data   = '0;
      iact[q].valid = 1'b0;
      iact[q].data  = '0;
      forever begin
        @(negedge clk);
        if (wgt[q].credit) credits[PLANE_W0+q]++;
        if (iact[q].credit) credits[PLANE_I0+q]++;
        wgt[q].valid  = 1'b0;
        iact[q].valid = 1'b0;
        if (send_queue[PLANE_W0+q].size() > 0 && credits[PLANE_W0+q] > 0 && $urandom_range(0, 99) >= gap_percent) begin
          wgt[q].valid = 1'b1;
          wgt[q].data  = send_queue[PLANE_W0+q].pop_front();
          credits[PLANE_W0+q]--;
        end
        if (send_queue[PLANE_I0+q].size() > 0 && credits[PLANE_I0+q] > 0 && $urandom_range(0, 99) >= gap_percent) begin
          iact[q].valid = 1'b1;
          iact[q].data  = send_queue[PLANE_I0+q].pop_front();
          credits[PLANE_I0+q]--;
        end
      end
    end
  end

  initial begin
    psum_net.valid = 1'b0;
    psum_net.data  = '0;
    forever begin
      @(negedge clk);
      if (psum_net.credit) credits[PLANE_PSUM]++;
      psum_net.valid = 1'b0;
      if (net_send_queue.size() > 0 && credits[PLANE_PSUM] > 0 && $urandom_range(0, 99) >= gap_percent) begin
        psum_net.valid = 1'b1;
        psum_net.data  = net_send_queue.pop_front();
        credits[PLANE_PSUM]--;
      end
    end
  end

  // GLB PSUM READER
  initial begin
    bit taken;
    taken = 1'b0;
    glb_psum.valid = 1'b0;
    glb_psum.data = '0;
    forever begin
      @(negedge clk);
      if (taken) glb_psum.valid = 1'b0;
      taken = 1'b0;
      if (!glb_psum.valid && glb_send_queue.size() > 0 && $urandom_range(0, 99) >= gap_percent) begin
        glb_psum.valid = 1'b1;
        glb_psum.data  = glb_send_queue[0];
      end
      #2;
      if (glb_psum.valid && glb_psum.ready) begin
        void'(glb_send_queue.pop_front());
        taken = 1'b1;
      end
    end
  end

  // DRAIN SINKS
  initial begin
    drain_ppu.ready  = 1'b0;
    drain_pnoc.ready = 1'b0;
    forever begin
      @(negedge clk);
      drain_ppu.ready  = $urandom_range(0, 99) < ready_percent;
      drain_pnoc.ready = $urandom_range(0, 99) < ready_percent;
      #2;
      if (drain_ppu.valid && drain_ppu.ready) begin
        last_output_cycle = cycle;
        for (int w = 0; w < 2; w++) begin
          if (drain_ppu.word_valid[w]) begin
            received.push_back(drain_ppu.data[w]);
            received_pnoc.push_back(1'b0);
          end
        end
      end
      if (drain_pnoc.valid && drain_pnoc.ready) begin
        last_output_cycle = cycle;
        for (int w = 0; w < 2; w++) begin
          if (drain_pnoc.word_valid[w]) begin
            received.push_back(drain_pnoc.data[w]);
            received_pnoc.push_back(1'b1);
          end
        end
      end
    end
  end

  // TILE STATUS
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && tile.done) begin
        done_count++;
        if (!hold_open) node_tile_open = 1'b0;
      end
      if (rst_n && tile.fault) begin
        fault_count++;
        last_fault_code = tile.fault_code;
        fault_cycle = cycle;
      end
    end
  end

  // ==========================================================================
  // DESCRIPTOR HELPERS
  // ==========================================================================
  task automatic clear_descriptor();
    for (int w = 0; w < DESC_WORDS; w++) desc[w] = '0;
    desc[DW_HEADER] = 32'h0000_0001;
    for (int k = 0; k < SEQ_LEVELS; k++) set_level(k, 1, 0, 0, 0, 0, 0, 0);
    for (int q = 0; q < PLANES; q++) plane_words[q].delete();
  endtask

  task automatic set_header(input logic [15:0] pe_mask, input bit elementwise, input int group_log2,
                            input logic [1:0] drain_dest, input bit psum_in_glb);
    desc[DW_HEADER] = {pe_mask, 8'h00, 8'h01};
    desc[DW_FLAGS] = '0;
    desc[DW_FLAGS][1:0] = layer_mode;
    desc[DW_FLAGS][2] = elementwise;
    desc[DW_FLAGS][15:8] = 8'hFF;
    desc[DW_FLAGS][22:20] = 3'(group_log2);
    desc[DW_FLAGS][25:24] = drain_dest;
    desc[DW_FLAGS][27] = psum_in_glb;
  endtask

  task automatic set_psum_route(input int destination, input int source);
    desc[DW_ROUTE+PLANE_PSUM][4*destination+:4] = {1'b1, 3'(source)};
  endtask

  task automatic set_level(input int k, input int count, input int iact_stride, input int wgt_stride,
                           input int psum_stride, input int iact_release, input int wgt_release, input bit reduce);
    desc[DW_CLUSTER+10+2*k] = {8'(psum_stride), 8'(wgt_stride), 8'(iact_stride), 8'(count - 1)};
    desc[DW_CLUSTER+11+2*k] = {15'd0, reduce, 2'd0, 6'(wgt_release), 2'd0, 6'(iact_release)};
  endtask

  task automatic set_pe(input int p, input bit iact_plane, input bit wgt_plane, input int iact_row, input int iact_col,
                        input int wgt_row, input int wgt_col);
    desc[DW_CLUSTER][p] = iact_plane;
    desc[DW_CLUSTER][16+p] = wgt_plane;
    desc[DW_CLUSTER+2+p/2][16*(p%2)+:16] = {4'(wgt_col), 4'(wgt_row), 4'(iact_col), 4'(iact_row)};
  endtask

  function automatic bit float_layer();
    return layer_mode == MAC_E4M3 || layer_mode == MAC_E5M2;
  endfunction

  // FP8 bytes are finite but for one in 1,024, so most sums stay finite.
  function automatic logic [7:0] random_fp8();
    logic [7:0] value;
    value = 8'($urandom);
    if ($urandom_range(0, 1023) == 0) return value;
    if (layer_mode == MAC_E4M3 && value[6:0] == 7'h7F) value[0] = 1'b0;
    if (layer_mode == MAC_E5M2 && value[6:2] == 5'h1F) value[6] = 1'b0;
    return value;
  endfunction

  function automatic entry_t random_entry();
    entry_t entry;
    if (!float_layer()) return {$urandom, $urandom};
    for (int i = 0; i < NOC_ENTRY_W / 8; i++) entry[8*i+:8] = random_fp8();
    return entry;
  endfunction

  // Binary32 psum-in lanes: mostly values of the size the products reach,
  // with zeros, subnormals, values near the top of the range, infinities
  // and NaNs mixed in.
  function automatic logic [31:0] random_float_lane();
    logic [31:0] value;
    value = $urandom;
    case ($urandom_range(0, 19))
      0: return {value[31], 31'd0};
      1: return {value[31], 8'd0, value[22:0]};
      2: return {value[31], 8'hFF, 23'd0};
      3: return {value[31], 8'hFF, value[22:0] | 23'h40_0000};
      4, 5: return {value[31], 8'($urandom_range(250, 254)), value[22:0]};
      6: return {value[31], 8'($urandom_range(1, 3)), value[22:0]};
      default: return {value[31], 8'($urandom_range(100, 150)), value[22:0]};
    endcase
  endfunction

  function automatic psum_word_t random_psum();
    psum_word_t w;
    for (int i = 0; i < LANES; i++) w[LANE_W*i+:LANE_W] = float_layer() ? random_float_lane() : $urandom;
    return w;
  endfunction

  function automatic psum_word_t add_words(input psum_word_t a, input psum_word_t b);
    psum_word_t sum;
    for (int i = 0; i < LANES; i++) begin
      if (float_layer()) sum[LANE_W*i+:LANE_W] = tb_fp32_add(a[LANE_W*i+:LANE_W], b[LANE_W*i+:LANE_W]);
      else sum[LANE_W*i+:LANE_W] = a[LANE_W*i+:LANE_W] + b[LANE_W*i+:LANE_W];
    end
    return sum;
  endfunction

  // Pairs a tagged entry stream into network words. An odd stream ends with
  // an entry whose tag matches no PE of these mappings.
  task automatic pack_plane(input int q, input entry_t entries[$], input cn_tag_t tags[$]);
    while (entries.size() > 0) begin
      cn_noc_word_t word;
      word.data[0+:NOC_ENTRY_W] = entries.pop_front();
      word.tag[0] = tags.pop_front();
      if (entries.size() > 0) begin
        word.data[NOC_ENTRY_W+:NOC_ENTRY_W] = entries.pop_front();
        word.tag[1] = tags.pop_front();
      end else begin
        word.data[NOC_ENTRY_W+:NOC_ENTRY_W] = random_entry();
        word.tag[1] = '{row: 4'd14, col: 4'd14};
      end
      plane_words[q].push_back(word);
    end
  endtask

  // Merges per-destination streams in a random order that keeps each
  // stream's own order.
  typedef struct {
    entry_t  entries[$];
    cn_tag_t tag;
  } stream_t;

  task automatic merge_streams(ref stream_t streams[$], ref entry_t entries[$], ref cn_tag_t tags[$]);
    int left;
    left = 0;
    foreach (streams[s]) left += streams[s].entries.size();
    while (left > 0) begin
      int s;
      s = $urandom_range(0, streams.size() - 1);
      if (streams[s].entries.size() == 0) continue;
      entries.push_back(streams[s].entries.pop_front());
      tags.push_back(streams[s].tag);
      left--;
    end
  endtask

  task automatic pack_streams(input int q, stream_t streams[$]);
    entry_t  entries[$];
    cn_tag_t tags   [$];
    merge_streams(streams, entries, tags);
    pack_plane(q, entries, tags);
  endtask

  // ==========================================================================
  // REFERENCE MODEL
  // ==========================================================================
  function automatic bit id_match(input logic [3:0] id, input logic [3:0] tag);
    return id == 4'hF || id == tag;
  endfunction

  // Computes the words the drain emits for the current descriptor, plane
  // words and tile flags, drawing network and GLB psum words as needed.
  task automatic compute_expected(input bit first, input bit last);
    cn_cluster_cfg_t                             cluster;
    logic            [PES_PER_CLUSTER-1:0]       pe_enable;
    cn_layer_flags_t                             flags;
    logic            [  CLUSTER_WORDS-1:0][31:0] words;
    entry_t                                      iact_stream [       PES] [         $];
    entry_t                                      wgt_stream  [       PES] [         $];
    int                                          iact_head   [       PES];
    int                                          wgt_head    [       PES];
    logic            [         LANE_W-1:0]       psum        [       PES] [PSUM_DEPTH] [LANES];
    int                                          count       [SEQ_LEVELS];
    int                                          index       [SEQ_LEVELS];
    int                                          total_steps;
    int                                          group;
    bit                                          from_net;
    bit                                          to_net;
    bit                                          glb_in;
    psum_word_t                                  group_words [         $];
    bit                                          pairs;

    for (int w = 0; w < CLUSTER_WORDS; w++) words[w] = desc[DW_CLUSTER+w];
    cluster   = decode_cluster(words);
    pe_enable = desc[DW_HEADER][31:16];
    flags     = decode_flags(desc[DW_FLAGS]);

    // fill
    for (int q = 0; q < PLANES; q++) begin
      foreach (plane_words[q][n]) begin
        for (int e = 0; e < 2; e++) begin
          for (int p = 0; p < PES; p++) begin
            if (!pe_enable[p]) continue;
            if (q < 2 && cluster.wgt_plane[p] == q[0] && id_match(
                    cluster.wgt_row_id[p], plane_words[q][n].tag[e].row
                ) && id_match(
                    cluster.wgt_col_id[p], plane_words[q][n].tag[e].col
                )) begin
              wgt_stream[p].push_back(plane_words[q][n].data[NOC_ENTRY_W*e+:NOC_ENTRY_W]);
            end
            if (q >= 2 && cluster.iact_plane[p] == q[0] && id_match(
                    cluster.iact_row_id[p], plane_words[q][n].tag[e].row
                ) && id_match(
                    cluster.iact_col_id[p], plane_words[q][n].tag[e].col
                )) begin
              iact_stream[p].push_back(plane_words[q][n].data[NOC_ENTRY_W*e+:NOC_ENTRY_W]);
            end
          end
        end
      end
    end

    // sequencer and MAC
    total_steps = 1;
    for (int k = 0; k < SEQ_LEVELS; k++) begin
      count[k] = int'(cluster.level[k].count_m1) + 1;
      index[k] = 0;
      total_steps *= count[k];
    end
    for (int p = 0; p < PES; p++) begin
      iact_head[p] = 0;
      wgt_head[p]  = 0;
    end
    group = (int'(flags.group_log2) > $clog2(PES)) ? $clog2(PES) : int'(flags.group_log2);
    pairs = layer_mode == MAC_INT4W && !flags.elementwise;

    for (int step = 0; step < total_steps; step++) begin
      int address;
      int wgt_offset;
      int entry;
      bit init;
      bit drain;
      address = 0;
      wgt_offset = 0;
      entry = 0;
      init = 1'b1;
      drain = 1'b1;
      for (int k = 0; k < SEQ_LEVELS; k++) begin
        address += index[k] * int'($signed(cluster.level[k].iact_stride));
        wgt_offset += index[k] * int'($signed(cluster.level[k].wgt_stride));
        entry += index[k] * int'($signed(cluster.level[k].psum_stride));
        if (cluster.level[k].reduce) begin
          init &= index[k] == 0;
          drain &= index[k] == count[k] - 1;
        end
      end
      entry = entry & (PSUM_DEPTH - 1);
      if (pairs) entry = entry % (PSUM_DEPTH / 2);

      for (int p = 0; p < PES; p++) begin
        entry_t iact_word;
        entry_t wgt_word;
        if (!pe_enable[p]) continue;
        if (iact_head[p] + address / 8 >= iact_stream[p].size() || wgt_head[p] + wgt_offset >= wgt_stream[p].size())
          begin
          $display("FAIL model: %s step %0d reads past the stream of PE %0d", scenario_name, step, p);
          failed++;
          return;
        end
        iact_word = iact_stream[p][iact_head[p]+address/8];
        wgt_word  = wgt_stream[p][wgt_head[p]+wgt_offset];
        for (int i = 0; i < LANES; i++) begin
          int x;
          int product;
          x = flags.elementwise ? int'($signed(iact_word[8*i+:8])) : int'($signed(iact_word[8*(address%8)+:8]));
          if (pairs) begin
            // accumulator 8h + i sits in lane i of word 2e + h
            for (int h = 0; h < 2; h++) begin
              product = x * int'($signed(wgt_word[4*(8*h+i)+:4]));
              psum[p][2*entry+h][i] = init ? LANE_W'(product) : psum[p][2*entry+h][i] + LANE_W'(product);
            end
          end else if (layer_mode == MAC_INT4W) begin
            product = x * int'($signed(wgt_word[4*i+:4]));
            psum[p][entry][i] = init ? LANE_W'(product) : psum[p][entry][i] + LANE_W'(product);
          end else if (float_layer()) begin
            psum[p][entry][i] =
                tb_fp8_lane(layer_mode == MAC_E5M2, x & 8'hFF, int'(wgt_word[8*i+:8]), psum[p][entry][i], init);
          end else begin
            product = x * int'($signed(wgt_word[8*i+:8]));
            psum[p][entry][i] = init ? LANE_W'(product) : psum[p][entry][i] + LANE_W'(product);
          end
        end
      end

      // drain groups, summed as a balanced tree in PE order
      for (int h = 0; drain && h < (pairs ? 2 : 1); h++) begin
        for (int j = 0; j < (PES >> group); j++) begin
          psum_word_t tree[$];
          bit         any;
          any = 1'b0;
          for (int p = j << group; p < ((j + 1) << group); p++) begin
            psum_word_t word;
            for (int i = 0; i < LANES; i++) begin
              if (pe_enable[p]) word[LANE_W*i+:LANE_W] = psum[p][pairs ? 2*entry+h : entry][i];
              else word[LANE_W*i+:LANE_W] = float_layer() ? NEGATIVE_ZERO : '0;
            end
            any |= pe_enable[p];
            tree.push_back(word);
          end
          while (tree.size() > 1) begin
            psum_word_t level[$];
            for (int n = 0; n < tree.size(); n += 2) level.push_back(add_words(tree[n], tree[n+1]));
            tree = level;
          end
          if (any) group_words.push_back(tree[0]);
        end
      end

      // releases
      for (int k = 0; k < SEQ_LEVELS; k++) begin
        bit inner_last;
        inner_last = 1'b1;
        for (int j = k + 1; j < SEQ_LEVELS; j++) inner_last &= index[j] == count[j] - 1;
        if (inner_last) begin
          for (int p = 0; p < PES; p++) begin
            iact_head[p] += int'(cluster.level[k].iact_release);
            wgt_head[p] += int'(cluster.level[k].wgt_release);
          end
        end
      end

      // advance
      for (int k = SEQ_LEVELS - 1; k >= 0; k--) begin
        if (index[k] < count[k] - 1) begin
          index[k]++;
          break;
        end
        index[k] = 0;
      end
    end

    // psum-in and destination
    from_net = desc[DW_ROUTE+PLANE_PSUM][4*NODE+3];
    to_net   = 1'b0;
    for (int d = 0; d < MAX_NODES; d++) begin
      if (desc[DW_ROUTE+PLANE_PSUM][4*d+3] && desc[DW_ROUTE+PLANE_PSUM][4*d+:3] == 3'(NODE)) to_net = 1'b1;
    end
    // a psum source hands its words on unsummed, and its psum reader does not run
    glb_in = (!first || flags.psum_in_glb) && !to_net;
    expected_to_pnoc = to_net || !last || flags.drain_dest == DRAIN_GLB;

    expected_words.delete();
    net_words.delete();
    glb_words.delete();
    foreach (group_words[n]) begin
      psum_word_t word;
      word = group_words[n];
      if (from_net) begin
        psum_word_t extra;
        extra = random_psum();
        net_words.push_back(extra);
        word = add_words(word, extra);
      end
      if (glb_in) begin
        psum_word_t extra;
        extra = random_psum();
        glb_words.push_back(extra);
        word = add_words(word, extra);
      end
      expected_words.push_back(word);
    end
  endtask

  // ==========================================================================
  // SEQUENCES
  // ==========================================================================
  // Starts writing in the current cycle, so a call right at reset release
  // writes in the first cycle after reset.
  task automatic configure();
    int addresses[$];
    addresses = {DW_HEADER, DW_FLAGS, DW_TILES, DW_ROUTE + PLANE_PSUM, DW_ROUTE};
    for (int w = 0; w < CLUSTER_WORDS; w++) addresses.push_back(DW_CLUSTER + w);
    addresses.push_back(DW_SRC);
    addresses.shuffle();
    foreach (addresses[n]) begin
      cfg.valid = 1'b1;
      cfg.addr  = CFG_ADDR_W'(addresses[n]);
      cfg.data  = desc[addresses[n]];
      @(negedge clk);
    end
    cfg.valid = 1'b0;
    cfg.commit_compute = 1'b1;
    @(negedge clk);
    cfg.commit_compute = 1'b0;
    for (int q = 0; q < PORTS; q++) credits[q] = NOC_BUF_DEPTH;
  endtask

  // Writes the shadow copy of the next layer while a tile runs; the active
  // copy must not change.
  task automatic scribble_shadow();
    for (int w = 0; w < CLUSTER_WORDS; w++) begin
      @(negedge clk);
      cfg.valid = 1'b1;
      cfg.addr  = CFG_ADDR_W'(DW_CLUSTER + w);
      cfg.data  = $urandom;
    end
    @(negedge clk);
    cfg.valid = 1'b0;
  endtask

  task automatic wait_credits_home(input string what);
    int waited;
    bit home;
    waited = 0;
    do begin
      @(negedge clk);
      #3;
      home = tile.empty;
      for (int q = 0; q < PORTS; q++) home &= credits[q] == NOC_BUF_DEPTH;
      waited++;
    end while (!home && waited < 200);
    check(home, $sformatf(
          "%s: credits %0d %0d %0d %0d %0d, empty %0b",
          what,
          credits[0],
          credits[1],
          credits[2],
          credits[3],
          credits[4],
          tile.empty
          ));
  endtask

  task automatic start_tile(input bit first, input bit last, input int watchdog_limit);
    received.delete();
    received_pnoc.delete();
    done_count  = 0;
    fault_count = 0;
    for (int q = 0; q < PLANES; q++) send_queue[q] = plane_words[q];
    net_send_queue = net_words;
    glb_send_queue = glb_words;
    @(negedge clk);
    tile.first = first;
    tile.last = last;
    tile.half = 1'($urandom);
    tile.watchdog_limit = 32'(watchdog_limit);
    tile.start = 1'b1;
    @(negedge clk);
    tile.start = 1'b0;
    node_tile_open = 1'b1;
  endtask

  // A quarter of the expected FP8 lanes must be finite and non-zero, or the
  // binary32 adds would go untested.
  task automatic report_float_lanes();
    int finite;
    int zero;
    int infinite;
    int nan;
    finite   = 0;
    zero     = 0;
    infinite = 0;
    nan      = 0;
    foreach (expected_words[n]) begin
      for (int i = 0; i < LANES; i++) begin
        logic [31:0] lane;
        lane = expected_words[n][LANE_W*i+:LANE_W];
        if (lane[30:23] == 8'hFF && lane[22:0] != '0) nan++;
        else if (lane[30:23] == 8'hFF) infinite++;
        else if (lane[30:0] == '0) zero++;
        else finite++;
      end
    end
    $display("%s: lanes %0d finite, %0d zero, %0d infinite, %0d NaN", scenario_name, finite, zero, infinite, nan);
    check(4 * finite >= finite + zero + infinite + nan, $sformatf("%s: too few finite FP8 lanes", scenario_name));
  endtask

  task automatic run_tile(input bit first, input bit last, input bit scribble);
    int    waited;
    string destination;
    compute_expected(first, last);
    start_tile(first, last, NORMAL_WATCHDOG);
    if (scribble) scribble_shadow();
    waited = 0;
    while (done_count == 0 && waited < TILE_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    destination = expected_to_pnoc ? "psum network" : "post-processor";
    $display("%s: %0d words to the %s in %0d cycles", scenario_name, expected_words.size(), destination, waited);
    if (float_layer()) report_float_lanes();
    check(done_count == 1, $sformatf("%s: tile done seen %0d times", scenario_name, done_count));
    check(fault_count == 0, $sformatf("%s: %0d unexpected faults", scenario_name, fault_count));
    check(received.size() == expected_words.size(), $sformatf(
          "%s: %0d words drained, %0d expected", scenario_name, received.size(), expected_words.size()));
    foreach (expected_words[n]) begin
      if (n >= received.size()) break;
      check(received[n] === expected_words[n], $sformatf(
            "%s: word %0d is %h, expected %h", scenario_name, n, received[n], expected_words[n]));
      check(received_pnoc[n] == expected_to_pnoc, $sformatf(
            "%s: word %0d went to the %s", scenario_name, n, received_pnoc[n] ? "psum network" : "post-processor"));
    end
    repeat (10) @(negedge clk);
    check(done_count == 1, $sformatf("%s: done pulsed again after the tile", scenario_name));
    check(glb_send_queue.size() == 0 && net_send_queue.size() == 0, $sformatf(
          "%s: psum-in words left over", scenario_name));
    wait_credits_home(scenario_name);
  endtask

  // ==========================================================================
  // MAPPINGS
  // ==========================================================================
  // Weight-stationary 3 x 3 convolution. Each PE owns a strip of four output
  // pixels over two output rows (levels t, r, c, s, q) with eight input
  // channels per iact entry and eight output channels in the lanes. Iacts
  // are tagged per PE and weights are broadcast with match-all IDs; the
  // weight block of one filter row is released after the row, so 144
  // entries stream through the 32-entry weight file.
  task automatic map_conv(input logic [15:0] pe_mask, input int group_log2, input bit split_iact, input bit split_wgt);
    stream_t iact_streams[2] [$];
    entry_t  weights     [$];
    cn_tag_t wgt_tags    [$];
    clear_descriptor();
    set_header(pe_mask, 1'b0, group_log2, DRAIN_PPU, 1'b0);
    set_level(0, 2, 0, 0, 4, 6, 0, 1'b0);
    set_level(1, 3, 48, 0, 0, 0, 24, 1'b1);
    set_level(2, 8, 1, 3, 0, 0, 0, 1'b1);
    set_level(3, 3, 8, 1, 0, 0, 0, 1'b1);
    set_level(4, 4, 8, 0, 1, 0, 0, 1'b0);
    for (int p = 0; p < PES; p++) begin
      stream_t s;
      bit      plane;
      plane = split_iact ? p[0] : 1'b0;
      set_pe(p, plane, split_wgt ? p[1] : 1'b0, p / 4, p % 4, 15, 15);
      s.tag = '{row: 4'(p / 4), col: 4'(p % 4)};
      for (int n = 0; n < 24; n++) s.entries.push_back(random_entry());
      iact_streams[plane].push_back(s);
    end
    for (int q = 0; q < 2; q++) pack_streams(PLANE_I0 + q, iact_streams[q]);
    for (int n = 0; n < 144; n++) begin
      weights.push_back(random_entry());
      wgt_tags.push_back('{row: 4'($urandom), col: 4'($urandom)});
    end
    pack_plane(PLANE_W0, weights, wgt_tags);
    if (split_wgt) plane_words[PLANE_W1] = plane_words[PLANE_W0];
  endtask

  // Fully connected layer with the input channels spread over the PEs: each
  // PE holds a 16-channel slice of two batch items and the matching weights,
  // and a reduction group of 16 PEs sums the slices. With the batch level
  // innermost, steps reuse a psum entry every second step and stall on it.
  task automatic map_fc(input logic [15:0] pe_mask, input bit batch_inner, input logic [1:0] drain_dest,
                        input bit psum_in_glb);
    stream_t iact_streams[2][$];
    stream_t wgt_streams [2][$];
    clear_descriptor();
    set_header(pe_mask, 1'b0, 4, drain_dest, psum_in_glb);
    if (batch_inner) begin
      set_level(0, 2, 8, 8, 0, 0, 0, 1'b1);
      set_level(1, 8, 1, 1, 0, 0, 0, 1'b1);
      set_level(2, 2, 16, 0, 1, 0, 0, 1'b0);
    end else begin
      set_level(0, 2, 16, 0, 1, 0, 0, 1'b0);
      set_level(1, 2, 8, 8, 0, 0, 0, 1'b1);
      set_level(2, 8, 1, 1, 0, 0, 0, 1'b1);
    end
    for (int p = 0; p < PES; p++) begin
      stream_t s;
      bit      iact_plane;
      bit      wgt_plane;
      iact_plane = 1'($urandom);
      wgt_plane  = 1'($urandom);
      set_pe(p, iact_plane, wgt_plane, p / 4, p % 4, p / 4, p % 4);
      s.tag = '{row: 4'(p / 4), col: 4'(p % 4)};
      for (int n = 0; n < 4; n++) s.entries.push_back(random_entry());
      iact_streams[iact_plane].push_back(s);
      s.entries.delete();
      for (int n = 0; n < 16; n++) s.entries.push_back(random_entry());
      wgt_streams[wgt_plane].push_back(s);
    end
    for (int q = 0; q < 2; q++) begin
      pack_streams(PLANE_I0 + q, iact_streams[q]);
      pack_streams(PLANE_W0 + q, wgt_streams[q]);
    end
  endtask

  // Elementwise three-tap filter with multicast on both planes: PEs of one
  // column share iacts (row ID 15) and PEs of one row share weights (column
  // ID 15). Entries of a word often go to different PE sets.
  task automatic map_multicast(input logic [15:0] pe_mask, input int group_log2);
    stream_t iact_streams[$];
    stream_t wgt_streams [$];
    clear_descriptor();
    set_header(pe_mask, 1'b1, group_log2, DRAIN_PPU, 1'b0);
    set_level(0, 4, 8, 0, 1, 0, 0, 1'b0);
    set_level(1, 3, 8, 1, 0, 0, 0, 1'b1);
    for (int p = 0; p < PES; p++) set_pe(p, 1'b0, 1'b0, 15, p % 4, p / 4, 15);
    for (int k = 0; k < 4; k++) begin
      stream_t s;
      s.tag = '{row: 4'($urandom_range(0, 13)), col: 4'(k)};
      for (int n = 0; n < 6; n++) s.entries.push_back(random_entry());
      iact_streams.push_back(s);
      s.entries.delete();
      s.tag = '{row: 4'(k), col: 4'($urandom_range(0, 13))};
      for (int n = 0; n < 3; n++) s.entries.push_back(random_entry());
      wgt_streams.push_back(s);
    end
    pack_streams(PLANE_I0, iact_streams);
    pack_streams(PLANE_W0, wgt_streams);
  endtask

  // Fully connected K tile of 1,280 k in groups of eight, which releases
  // 1,280 entries of each register file. Iacts are broadcast on both planes,
  // and weight plane q carries the stream of the PEs with column ID q.
  task automatic map_long_k(input logic [15:0] pe_mask, input int group_log2);
    stream_t wgt_streams[2][$];
    entry_t  iacts      [$];
    cn_tag_t iact_tags  [$];
    clear_descriptor();
    set_header(pe_mask, 1'b0, group_log2, DRAIN_PPU, 1'b0);
    set_level(0, LONG_K / 8, 0, 0, 0, 8, 8, 1'b1);
    set_level(1, 8, 8, 1, 0, 0, 0, 1'b1);
    for (int p = 0; p < PES; p++) set_pe(p, p[1], p[0], 15, 15, 15, p % 2);

    for (int q = 0; q < 2; q++) begin
      stream_t s;
      s.tag = '{row: 4'($urandom), col: 4'(q)};
      for (int n = 0; n < LONG_K; n++) s.entries.push_back(random_entry());
      wgt_streams[q].push_back(s);
      pack_streams(PLANE_W0 + q, wgt_streams[q]);
    end

    for (int n = 0; n < LONG_K; n++) begin
      iacts.push_back(random_entry());
      iact_tags.push_back('{row: 4'($urandom), col: 4'($urandom)});
    end
    pack_plane(PLANE_I0, iacts, iact_tags);
    plane_words[PLANE_I1] = plane_words[PLANE_I0];
  endtask

  // ==========================================================================
  // REDUCED-SIZE MAPPINGS
  // ==========================================================================
  // One PE with a reduction of two on level 2 and a plain level of three
  // with psum stride 0 on level 4, so each of the last three steps drains.
  // In INT4 every drain step pushes a word pair.
  task automatic map_drain_run(input logic [15:0] pe_mask);
    entry_t  iacts    [$];
    cn_tag_t iact_tags[$];
    entry_t  weights  [$];
    cn_tag_t wgt_tags [$];
    clear_descriptor();
    set_header(pe_mask, 1'b0, 0, DRAIN_PPU, 1'b0);
    set_level(2, 2, 1, 1, 0, 0, 0, 1'b1);
    set_level(4, 3, 8, 0, 0, 0, 0, 1'b0);
    for (int p = 0; p < PES; p++) set_pe(p, 1'b0, 1'b0, 15, 15, 15, 15);
    for (int n = 0; n < 3; n++) begin
      iacts.push_back(random_entry());
      iact_tags.push_back('{row: 4'($urandom), col: 4'($urandom)});
    end
    for (int n = 0; n < 2; n++) begin
      weights.push_back(random_entry());
      wgt_tags.push_back('{row: 4'($urandom), col: 4'($urandom)});
    end
    pack_plane(PLANE_I0, iacts, iact_tags);
    pack_plane(PLANE_W0, weights, wgt_tags);
  endtask

  // Channel tile of a 1 x 1 convolution: 16 input channels, a strip of two
  // pixels and every PE enabled. Iacts are broadcast and PE p holds the
  // weights of its own output channels, released after each channel entry
  // so that they fit an 8-entry file. The weight streams are interleaved
  // entry by entry, because a word that waits for room in one full file
  // would otherwise hold back the entries another PE needs first. The pixel
  // level is innermost, so the two drain steps of a strip follow each other.
  task automatic map_channel_tile(input int group_log2, input logic [1:0] drain_dest, input bit psum_in_glb);
    entry_t  iacts    [$];
    cn_tag_t iact_tags[$];
    entry_t  weights  [$];
    cn_tag_t wgt_tags [$];
    clear_descriptor();
    set_header(16'((1 << PES) - 1), 1'b0, group_log2, drain_dest, psum_in_glb);
    set_level(0, 2, 8, 0, 0, 0, 8, 1'b1);
    set_level(1, 8, 1, 1, 0, 0, 0, 1'b1);
    set_level(2, 2, 16, 0, 1, 0, 0, 1'b0);
    for (int p = 0; p < PES; p++) set_pe(p, 1'b0, 1'b0, 15, 15, p, 0);
    for (int n = 0; n < 16; n++) begin
      for (int p = 0; p < PES; p++) begin
        weights.push_back(random_entry());
        wgt_tags.push_back('{row: 4'(p), col: 4'd0});
      end
    end
    for (int n = 0; n < 4; n++) begin
      iacts.push_back(random_entry());
      iact_tags.push_back('{row: 4'($urandom), col: 4'($urandom)});
    end
    pack_plane(PLANE_I0, iacts, iact_tags);
    pack_plane(PLANE_W0, weights, wgt_tags);
  endtask

  // Both shapes at full rate and under back-pressure, mostly with INT4
  // weights, whose word pairs fill a two-word drain queue in one step.
  task automatic run_reduced();
    for (int n = 0; n < 8; n++) begin
      case (n % 4)
        2: layer_mode = MAC_INT8;
        3: layer_mode = (n == 3) ? MAC_E4M3 : MAC_E5M2;
        default: layer_mode = MAC_INT4W;
      endcase
      gap_percent   = n == 0 ? 0 : $urandom_range(0, 40);
      ready_percent = n == 0 ? 100 : $urandom_range(20, 100);

      scenario_name = $sformatf("drain on three last steps %0d", n);
      map_drain_run(16'd1);
      configure();
      run_tile(1'b1, 1'b1, 1'b0);

      // two channel tiles through the GLB psum input
      scenario_name = $sformatf("channel tile 0 of 2, %0d", n);
      map_channel_tile(n % 2, DRAIN_PPU, 1'b0);
      configure();
      run_tile(1'b1, 1'b0, 1'b0);
      scenario_name = $sformatf("channel tile 1 of 2, %0d", n);
      map_channel_tile(n % 2, DRAIN_PPU, 1'b0);
      run_tile(1'b0, 1'b1, 1'b0);

      // second node of a psum chain
      scenario_name = $sformatf("channel tile from the psum network %0d", n);
      map_channel_tile(n % 2, DRAIN_PPU, 1'b0);
      set_psum_route(NODE, NODE ^ 1);
      configure();
      run_tile(1'b1, 1'b1, 1'b0);
    end
    layer_mode = MAC_INT8;
  endtask

  // ==========================================================================
  // ABORT AND WATCHDOG
  // ==========================================================================
  task automatic abort_tile(input string what);
    int waited;
    @(negedge clk);
    tile.abort = 1'b1;
    node_tile_open = 1'b0;
    for (int q = 0; q < PLANES; q++) send_queue[q].delete();
    net_send_queue.delete();
    glb_send_queue.delete();
    done_count = 0;
    @(negedge clk);
    tile.abort = 1'b0;
    waited = 0;
    while (done_count == 0 && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    check(done_count == 1, $sformatf("%s: no done after abort", what));
    repeat (10) @(negedge clk);
    check(done_count == 1, $sformatf("%s: done pulsed %0d times after abort", what, done_count));
    wait_credits_home(what);
  endtask

  task automatic run_abort(input int after_cycles);
    scenario_name = $sformatf("abort after %0d cycles", after_cycles);
    map_conv(16'hFFFF, 0, 1'b1, 1'b0);
    configure();
    compute_expected(1'b1, 1'b1);
    start_tile(1'b1, 1'b1, NORMAL_WATCHDOG);
    repeat (after_cycles) @(negedge clk);
    abort_tile(scenario_name);
    check(fault_count == 0, $sformatf("%s: fault during abort", scenario_name));
  endtask

  // Reset in mid-tile with the network models reset alongside, then the
  // configuration is written from the first cycle after reset.
  task automatic run_reset(input int after_cycles);
    bit quiet;
    scenario_name = $sformatf("reset after %0d cycles", after_cycles);
    map_conv(16'hFFFF, 0, 1'b1, 1'b1);
    configure();
    compute_expected(1'b1, 1'b1);
    start_tile(1'b1, 1'b1, NORMAL_WATCHDOG);
    repeat (after_cycles) @(negedge clk);
    rst_n = 1'b0;
    node_tile_open = 1'b0;
    for (int q = 0; q < PLANES; q++) send_queue[q].delete();
    net_send_queue.delete();
    glb_send_queue.delete();
    quiet = 1'b1;
    repeat (4) begin
      @(negedge clk);
      quiet &= !drain_ppu.valid && !drain_pnoc.valid && !glb_psum.ready && !tile.done && !tile.fault;
      quiet &= !wgt[0].credit && !wgt[1].credit && !iact[0].credit && !iact[1].credit && !psum_net.credit;
    end
    check(quiet, "outputs active during reset");
    check(tile.empty, "buffers not empty during reset");
    scenario_name = "conv after reset";
    map_conv(16'hFFFF, 1, 1'b0, 1'b1);
    rst_n = 1'b1;
    configure();
    run_tile(1'b1, 1'b1, 1'b0);
  endtask

  // The last PE is enabled but its iact IDs match no tag, so the sequencer waits
  // for ever and only the watchdog can end the tile.
  task automatic run_watchdog(input int limit);
    int waited;
    scenario_name = $sformatf("watchdog limit %0d", limit);
    map_conv(16'hFFFF, 0, 1'b0, 1'b0);
    set_pe(PES - 1, 1'b0, 1'b0, 13, 13, 15, 15);
    configure();
    start_tile(1'b1, 1'b1, limit);
    waited = 0;
    while (fault_count == 0 && waited < 4 * limit + 2000) begin
      @(negedge clk);
      waited++;
    end
    if (limit == 0) begin
      check(fault_count == 0, "watchdog fired while disabled");
    end else begin
      check(fault_count == 1, $sformatf("%s: watchdog did not fire", scenario_name));
      check(last_fault_code == FAULT_WATCHDOG, $sformatf("%s: fault code %0d", scenario_name, last_fault_code));
      check(waited >= limit - 1 && waited <= limit + 1, $sformatf(
            "%s: fired %0d cycles after start", scenario_name, waited));
      check(fault_cycle - last_output_cycle >= longint'(limit), $sformatf(
            "%s: fired %0d cycles after drain output", scenario_name, fault_cycle - last_output_cycle));
      repeat (3 * limit) @(negedge clk);
      check(fault_count == 1, $sformatf("%s: watchdog fired %0d times", scenario_name, fault_count));
    end
    check(done_count == 0, $sformatf("%s: stuck tile reported done", scenario_name));
    abort_tile(scenario_name);
  endtask

  // Runs the mapped tile to its done while the node holds it open.
  task automatic run_held_tile(input int limit);
    int waited;
    configure();
    compute_expected(1'b1, 1'b1);
    hold_open = 1'b1;
    start_tile(1'b1, 1'b1, limit);
    waited = 0;
    while (done_count == 0 && waited < TILE_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(done_count == 1, $sformatf("%s: cluster done seen %0d times", scenario_name, done_count));
    check(received.size() == expected_words.size(), $sformatf(
          "%s: %0d words drained, %0d expected", scenario_name, received.size(), expected_words.size()));
    check(fault_count == 0, $sformatf("%s: fault before the cluster's done", scenario_name));
  endtask

  // The node keeps the tile open after the cluster's done, as it does for a
  // post-processor that waits for more words than the drain delivers. The
  // watchdog must fault the tile the limit-th cycle after the last drained
  // word, and must not fault it when the node ends the tile before then.
  task automatic run_watchdog_open(input int limit, input bit ends_early);
    int     waited;
    longint quiet;
    scenario_name = ends_early ? $sformatf("node ends the tile under watchdog limit %0d", limit) :
        $sformatf("node holds the tile open, watchdog limit %0d", limit);
    map_multicast(16'hFFFF, 2);
    run_held_tile(limit);
    if (ends_early) begin
      repeat (limit / 2) @(negedge clk);
      node_tile_open = 1'b0;
      repeat (2 * limit) @(negedge clk);
      check(fault_count == 0, $sformatf("%s: watchdog fired after the tile ended", scenario_name));
    end else begin
      waited = 0;
      while (fault_count == 0 && waited < 2 * limit) begin
        @(negedge clk);
        waited++;
      end
      check(fault_count == 1, $sformatf("%s: watchdog did not fire", scenario_name));
      check(last_fault_code == FAULT_WATCHDOG, $sformatf("%s: fault code %0d", scenario_name, last_fault_code));
      quiet = fault_cycle - last_output_cycle;
      check(quiet >= longint'(limit) && quiet <= longint'(limit + 2), $sformatf(
            "%s: fired %0d cycles after drain output", scenario_name, quiet));
      repeat (2 * limit) @(negedge clk);
      check(fault_count == 1, $sformatf("%s: watchdog fired %0d times", scenario_name, fault_count));
    end
    check(done_count == 1, $sformatf("%s: done pulsed again", scenario_name));
    hold_open = 1'b0;
    abort_tile(scenario_name);
  endtask

  // After the cluster's done the node holds the tile open while another of
  // its units moves a word every few cycles, as a pooling pass does, for
  // much longer than the limit. The watchdog must stay quiet until those
  // words stop and then fault the tile within the limit.
  task automatic run_watchdog_progress(input int limit);
    int     waited;
    longint last_pulse_cycle;
    longint quiet;
    scenario_name = $sformatf("node units move words, watchdog limit %0d", limit);
    if (REDUCED) map_drain_run(16'd1);
    else map_multicast(16'hFFFF, 2);
    run_held_tile(limit);

    // pulses for ten limits
    last_pulse_cycle = cycle;
    waited = 0;
    while (waited < 10 * limit) begin
      int gap;
      gap = $urandom_range(1, limit / 4);
      repeat (gap - 1) @(negedge clk);
      node_progress = 1'b1;
      last_pulse_cycle = cycle;
      @(negedge clk);
      node_progress = 1'b0;
      waited += gap;
    end
    check(fault_count == 0, $sformatf("%s: watchdog fired while words moved", scenario_name));

    // pulses stop
    waited = 0;
    while (fault_count == 0 && waited < 2 * limit) begin
      @(negedge clk);
      waited++;
    end
    check(fault_count == 1, $sformatf("%s: watchdog did not fire", scenario_name));
    check(last_fault_code == FAULT_WATCHDOG, $sformatf("%s: fault code %0d", scenario_name, last_fault_code));
    quiet = fault_cycle - last_pulse_cycle;
    check(quiet >= longint'(limit) && quiet <= longint'(limit + 2), $sformatf(
          "%s: fired %0d cycles after the last word", scenario_name, quiet));
    repeat (2 * limit) @(negedge clk);
    check(fault_count == 1, $sformatf("%s: watchdog fired %0d times", scenario_name, fault_count));
    check(done_count == 1, $sformatf("%s: done pulsed again", scenario_name));
    hold_open = 1'b0;
    abort_tile(scenario_name);
  endtask

  // ==========================================================================
  // TEST
  // ==========================================================================
  initial begin
    int unsigned seed;
    passed = 0;
    failed = 0;
    cycle = 0;
    last_output_cycle = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    gap_percent = 20;
    ready_percent = 70;
    layer_mode = MAC_INT8;

    cfg.valid = 1'b0;
    cfg.addr = '0;
    cfg.data = '0;
    cfg.commit_load = 1'b0;
    cfg.commit_compute = 1'b0;
    cfg.commit_store = 1'b0;
    tile.start = 1'b0;
    tile.abort = 1'b0;
    tile.first = 1'b1;
    tile.last = 1'b1;
    tile.half = 1'b0;
    tile.watchdog_limit = '0;
    node_tile_open = 1'b0;
    node_progress = 1'b0;
    hold_open = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check(tile.empty == 1'b1, "buffers not empty after reset");
    check(!drain_ppu.valid && !drain_pnoc.valid, "drain valid after reset");

    if (REDUCED) begin
      run_watchdog_progress(200);
      run_reduced();
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end

    // weight-stationary convolution to the post-processor, full rate
    scenario_name = "conv to ppu";
    gap_percent   = 0;
    ready_percent = 100;
    map_conv(16'hFFFF, 0, 1'b1, 1'b0);
    configure();
    run_tile(1'b1, 1'b1, 1'b1);

    // slow fill, so most steps wait for their operands
    scenario_name = "conv with slow fill";
    gap_percent   = 85;
    ready_percent = 100;
    map_conv(16'hFFFF, 2, 1'b1, 1'b1);
    configure();
    run_tile(1'b1, 1'b1, 1'b0);

    // same layer as a two-tile GLB reduction with back-pressure
    scenario_name = "conv tile 0 of 2";
    gap_percent   = 30;
    ready_percent = 50;
    map_conv(16'hFFFF, 0, 1'b0, 1'b1);
    configure();
    run_tile(1'b1, 1'b0, 1'b0);
    scenario_name = "conv tile 1 of 2";
    map_conv(16'hFFFF, 0, 1'b0, 1'b1);
    run_tile(1'b0, 1'b1, 1'b0);

    // groups of two, PEs disabled, psum-in from the network and the GLB
    scenario_name = "conv groups of 2 with psum-in";
    map_conv(16'(($urandom | 32'h0000_0101) & 32'h0000_7F7D), 1, 1'b1, 1'b1);
    set_psum_route(NODE, 6);
    set_psum_route(6, 1);
    configure();
    run_tile(1'b0, 1'b0, 1'b1);

    // fully connected, reduction group of 16, GLB destination
    scenario_name = "fc group 16 to glb";
    gap_percent   = 10;
    ready_percent = 80;
    map_fc(16'hFFFF, 1'b0, DRAIN_GLB, 1'b1);
    configure();
    run_tile(1'b1, 1'b1, 1'b0);

    scenario_name = "fc batch innermost";
    map_fc(16'($urandom | 1), 1'b1, DRAIN_PPU, 1'b0);
    configure();
    run_tile(1'b1, 1'b1, 1'b0);

    // long K tiles, where every disabled PE must stay clear of releases
    scenario_name = "fc k tile 1280, last PE disabled";
    gap_percent   = 0;
    ready_percent = 100;
    map_long_k(16'hFFFF >> (PES_PER_CLUSTER - PES + 1), 4);
    configure();
    run_tile(1'b1, 1'b1, 1'b0);

    scenario_name = "fc k tile 1280, random PEs disabled";
    gap_percent   = 15;
    ready_percent = 70;
    map_long_k(16'(($urandom | 1) & ~(1 << (PES - 1))), $urandom_range(0, 4));
    configure();
    run_tile(1'b1, 1'b1, 1'b0);

    // multicast fill, elementwise lanes, this node feeds the psum network
    scenario_name = "multicast elementwise";
    gap_percent   = 40;
    ready_percent = 30;
    map_multicast(16'hFFFF, 2);
    set_psum_route(4, NODE);
    configure();
    run_tile(1'b1, 1'b1, 1'b0);

    scenario_name = "multicast pairs";
    gap_percent   = 5;
    ready_percent = 90;
    map_multicast(16'($urandom | 2), 1);
    configure();
    run_tile(1'b1, 1'b1, 1'b0);

    // abort in mid-tile, then a clean tile
    gap_percent   = 20;
    ready_percent = 60;
    run_abort($urandom_range(20, 400));
    scenario_name = "conv after abort";
    map_conv(16'hFFFF, 0, 1'b1, 1'b0);
    configure();
    run_tile(1'b1, 1'b1, 1'b0);
    run_abort(3);

    // reset in mid-tile
    run_reset($urandom_range(30, 500));

    // watchdog on a PE that never gets data
    run_watchdog(300);
    run_watchdog(0);

    // watchdog while only the node holds the tile
    run_watchdog_open(300, 1'b0);
    run_watchdog_open(300, 1'b1);
    run_watchdog_progress(300);
    scenario_name = "conv after watchdog";
    map_conv(16'hFFFF, 0, 1'b0, 1'b0);
    configure();
    run_tile(1'b1, 1'b1, 1'b0);

    // FP8 reduction groups of every size with binary32 psum-in words
    scenario_name = "e4m3 conv groups of 2 with psum-in";
    layer_mode    = MAC_E4M3;
    gap_percent   = 20;
    ready_percent = 60;
    map_conv(16'(($urandom | 32'h0000_0101) & 32'h0000_7F7D), 1, 1'b1, 1'b1);
    set_psum_route(NODE, 6);
    set_psum_route(6, 1);
    configure();
    run_tile(1'b0, 1'b0, 1'b0);

    scenario_name = "e5m2 conv groups of 8, glb psum-in";
    layer_mode    = MAC_E5M2;
    map_conv(16'($urandom | 1), 3, 1'b0, 1'b1);
    configure();
    run_tile(1'b0, 1'b1, 1'b0);

    scenario_name = "e4m3 multicast groups of 4 from the network";
    layer_mode    = MAC_E4M3;
    gap_percent   = 10;
    ready_percent = 90;
    map_multicast(16'hFFFF, 2);
    set_psum_route(NODE, 3);
    configure();
    run_tile(1'b1, 1'b1, 1'b0);

    scenario_name = "e5m2 fc group 16 to glb";
    layer_mode    = MAC_E5M2;
    gap_percent   = 30;
    ready_percent = 40;
    map_fc(16'hFFFF, 1'b0, DRAIN_GLB, 1'b1);
    set_psum_route(NODE, 5);
    configure();
    run_tile(1'b1, 1'b1, 1'b0);

    scenario_name = "e4m3 fc batch innermost, chain source";
    layer_mode    = MAC_E4M3;
    map_fc(16'($urandom | 1), 1'b1, DRAIN_PPU, 1'b0);
    set_psum_route(1, NODE);
    configure();
    run_tile(1'b0, 1'b1, 1'b0);

    scenario_name = "e4m3 conv pairs at full rate";
    gap_percent   = 0;
    ready_percent = 100;
    map_conv(16'hFFFF, 0, 1'b1, 1'b0);
    configure();
    run_tile(1'b1, 1'b1, 1'b0);

    // abort in an FP8 tile, then a clean one with every adder in use
    gap_percent   = 20;
    ready_percent = 60;
    layer_mode    = MAC_E5M2;
    run_abort($urandom_range(20, 400));
    scenario_name = "e5m2 fc after abort";
    map_fc(16'hFFFF, 1'b0, DRAIN_PPU, 1'b1);
    set_psum_route(NODE, 0);
    configure();
    run_tile(1'b0, 1'b1, 1'b0);
    layer_mode = MAC_INT8;

    // random traffic on every mapping
    for (int n = 0; n < 12; n++) begin
      case ($urandom_range(0, 3))
        0: layer_mode = MAC_E4M3;
        1: layer_mode = MAC_E5M2;
        default: layer_mode = MAC_INT8;
      endcase
      gap_percent   = $urandom_range(0, 60);
      ready_percent = $urandom_range(20, 100);
      case (n % 3)
        0: begin
          scenario_name = $sformatf("random conv %0d", n);
          map_conv(16'($urandom | 1), $urandom_range(0, 5), 1'($urandom), 1'($urandom));
        end
        1: begin
          scenario_name = $sformatf("random fc %0d", n);
          map_fc(16'($urandom | 1), 1'($urandom), ($urandom_range(0, 1) == 1) ? DRAIN_GLB : DRAIN_PPU, 1'($urandom));
        end
        default: begin
          scenario_name = $sformatf("random multicast %0d", n);
          map_multicast(16'($urandom | 1), $urandom_range(0, 4));
        end
      endcase
      if ($urandom_range(0, 1) == 1) set_psum_route(NODE, 0);
      if ($urandom_range(0, 2) == 0) set_psum_route(7, NODE);
      configure();
      run_tile(1'($urandom), 1'($urandom), 1'($urandom));
    end

    // INT4 weights, where psum entries e and e + 8 are one word pair and the
    // inner batch level below steps between them
    layer_mode = MAC_INT4W;
    for (int n = 0; n < 4; n++) begin
      gap_percent   = n == 0 ? 0 : $urandom_range(0, 60);
      ready_percent = n == 0 ? 100 : $urandom_range(20, 100);
      scenario_name = $sformatf("int4 fc on aliased entries %0d", n);
      map_fc(n == 0 ? 16'hFFFF : 16'($urandom | 1), 1'b1, DRAIN_PPU, 1'b0);
      set_level(2, 2, 16, 0, 8, 0, 0, 1'b0);
      configure();
      run_tile(1'b0, 1'b1, 1'b0);
      scenario_name = $sformatf("int4 conv %0d", n);
      map_conv(16'($urandom | 1), $urandom_range(0, 5), 1'($urandom), 1'($urandom));
      configure();
      run_tile(1'b0, 1'b1, 1'b0);
      scenario_name = $sformatf("int4 elementwise %0d", n);
      map_multicast(16'($urandom | 1), $urandom_range(0, 4));
      configure();
      run_tile(1'b0, 1'b1, 1'b0);
    end
    layer_mode = MAC_INT8;

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
