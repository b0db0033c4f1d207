// Random simulation of the network proof harnesses with their properties as concurrent assertions.
module tb_noc_props;
  import cn_pkg::*;

  localparam int unsigned NETWORKS = 2;
  localparam int unsigned PROPS = 9;
  localparam int unsigned PSUM_PROPS = 11;
  localparam int unsigned CHAIN_PROPS = 4;
  localparam int unsigned CHAIN_SEQ_W = 6;
  localparam int unsigned NODES = 4;
  localparam int unsigned PLANES = 2;

  int unsigned layers;
  int unsigned cycles;
  int unsigned seed;

  logic clk;
  logic rst_n;

  logic [NETWORKS-1:0][1:0][31:0] table_word;
  logic [NETWORKS-1:0][3:0] node_mask;
  logic [NETWORKS-1:0][1:0][31:0] source_word0;
  logic [NETWORKS-1:0][1:0][31:0] source_word1;
  logic [NETWORKS-1:0][1:0] track_node;
  logic [NETWORKS-1:0] track_plane;
  logic [NETWORKS-1:0][7:0] track_seq;
  logic [NETWORKS-1:0][NOC_WORD_W-1:0] track_data;
  logic [NETWORKS-1:0] tile_request;
  logic [NETWORKS-1:0] tile_half;
  logic [NETWORKS-1:0][3:0][1:0] glb_grant;
  logic [NETWORKS-1:0][3:0][1:0][NOC_WORD_W-1:0] glb_data;
  logic [NETWORKS-1:0][3:0][1:0] buffer_pop;
  logic [NETWORKS-1:0] legal;

  logic [31:0] psum_table;
  logic [3:0] psum_mask;
  logic [1:0] psum_track_node;
  logic [7:0] psum_track_seq;
  logic [PSUM_WORD_W-1:0] psum_track_data;
  logic drain_to_glb;
  logic psum_in_glb;
  logic reader_enable;
  logic writer_enable;
  logic [31:0] writer_counts;
  logic [3:0] psum_in_ready;
  logic psum_tile_request;
  logic psum_tile_first;
  logic psum_tile_last;
  logic [3:0] drain_valid;
  logic [3:0] drain_pair;
  logic [3:0][1:0][PSUM_WORD_W-1:0] drain_data;
  logic [3:0][1:0] psum_grant;
  logic [3:0] psum_pop;
  logic psum_legal;

  logic [31:0] chain_table;
  logic [3:0] chain_mask;
  logic [CHAIN_SEQ_W-1:0] chain_track_seq;
  logic [3:0] chain_drain_valid;
  logic [3:0] chain_drain_pair;
  logic chain_legal;
  int unsigned chain_rate[NODES];

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ==========================================================================
  // HARNESSES
  // ==========================================================================
  for (genvar k = 0; k < NETWORKS; k++) begin : g_net
    cn_noc_formal #(
        .NETWORK(k)
    ) u_harness (
        .clk         (clk),
        .rst_n       (rst_n),
        .table_word  (table_word[k]),
        .node_mask   (node_mask[k]),
        .source_word0(source_word0[k]),
        .source_word1(source_word1[k]),
        .track_node  (track_node[k]),
        .track_plane (track_plane[k]),
        .track_seq   (track_seq[k]),
        .track_data  (track_data[k]),
        .tile_request(tile_request[k]),
        .tile_half   (tile_half[k]),
        .glb_grant   (glb_grant[k]),
        .glb_data    (glb_data[k]),
        .buffer_pop  (buffer_pop[k]),
        .legal       (legal[k])
    );
  end

  cn_pnoc_formal u_psum (
      .clk          (clk),
      .rst_n        (rst_n),
      .table_word   (psum_table),
      .node_mask    (psum_mask),
      .track_node   (psum_track_node),
      .track_seq    (psum_track_seq),
      .track_data   (psum_track_data),
      .drain_to_glb (drain_to_glb),
      .psum_in_glb  (psum_in_glb),
      .reader_enable(reader_enable),
      .writer_enable(writer_enable),
      .writer_counts(writer_counts),
      .tile_request (psum_tile_request),
      .tile_first   (psum_tile_first),
      .tile_last    (psum_tile_last),
      .drain_valid  (drain_valid),
      .drain_pair   (drain_pair),
      .drain_data   (drain_data),
      .glb_grant    (psum_grant),
      .buffer_pop   (psum_pop),
      .psum_in_ready(psum_in_ready),
      .legal        (psum_legal)
  );

  cn_chain_formal #(
      .SEQ_W(CHAIN_SEQ_W)
  ) u_chain (
      .clk        (clk),
      .rst_n      (rst_n),
      .table_word (chain_table),
      .node_mask  (chain_mask),
      .track_seq  (chain_track_seq),
      .drain_valid(chain_drain_valid),
      .drain_pair (chain_drain_pair),
      .legal      (chain_legal)
  );

  // ==========================================================================
  // STIMULUS
  // ==========================================================================
  function automatic logic [NOC_WORD_W-1:0] random_word();
    logic [NOC_WORD_W-1:0] word;
    for (int i = 0; i < NOC_WORD_W / 32; i++) word[32*i+:32] = $urandom;
    return word;
  endfunction

  // Tables are drawn until the harness finds them legal. Most draws use
  // every node, so that broadcast and multicast trees are common.
  task automatic draw_layer(input int unsigned k);
    int unsigned tries;
    tries = 0;
    do begin
      node_mask[k] = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
      if (node_mask[k] == '0) node_mask[k] = 4'b0001 << $urandom_range(NODES - 1);
      for (int p = 0; p < PLANES; p++) begin
        int unsigned style;
        logic [1:0] root;
        style = $urandom_range(3);
        do root = 2'($urandom_range(NODES - 1)); while (!node_mask[k][root]);
        table_word[k][p] = '0;
        for (int d = 0; d < NODES; d++) begin
          logic [2:0] source;
          case (style)
            0: source = 3'(d);
            1: source = 3'(root);
            2: source = (d % 2 == 0) ? 3'(root) : 3'(d);
            default: source = 3'($urandom_range(NODES - 1));
          endcase
          if (!node_mask[k][source[1:0]]) source = 3'(root);
          table_word[k][p][4*d+:4] = {node_mask[k][d] && ($urandom_range(4) != 0), source};
        end
      end
      #1;
      tries++;
    end while (!legal[k] && tries < 1000);

    for (int p = 0; p < PLANES; p++) begin
      source_word0[k][p] = $urandom;
      source_word0[k][p][15] = ($urandom_range(7) != 0);
      source_word1[k][p] = '0;
      for (int l = 0; l < NEST_LEVELS; l++) source_word1[k][p][8*l+:8] = 8'($urandom_range(2));
    end
    track_node[k]  = 2'($urandom);
    track_plane[k] = 1'($urandom);
    track_seq[k]   = 8'($urandom_range(40));
    track_data[k]  = random_word();
  endtask

  // Psum tables are unicast. A random permutation of the nodes is cut into
  // pairs, and each pair feeds one way, both ways or not at all.
  task automatic draw_psum_layer();
    int unsigned tries;
    tries = 0;
    do begin
      psum_mask  = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
      psum_table = '0;
      for (int d = 0; d < NODES; d++) begin
        logic [2:0] source;
        source = 3'($urandom_range(NODES - 1));
        psum_table[4*d+:4] = {psum_mask[d] && ($urandom_range(2) != 0), source};
      end
      #1;
      tries++;
    end while (!psum_legal && tries < 1000);
    if (!psum_legal) psum_table = '0;

    drain_to_glb  = 1'($urandom);
    psum_in_glb   = 1'($urandom);
    reader_enable = ($urandom_range(3) != 0);
    writer_enable = ($urandom_range(3) != 0);
    writer_counts = '0;
    for (int l = 0; l < NEST_LEVELS; l++) writer_counts[8*l+:8] = 8'($urandom_range(2));

    psum_track_node = 2'($urandom);
    psum_track_seq  = 8'($urandom_range(40));
    for (int i = 0; i < PSUM_WORD_W / 32; i++) psum_track_data[32*i+:32] = $urandom;
  endtask

  // Chains follow a random order of the nodes, and each link is kept or cut
  // at random. Each node drains at its own rate, so that a slow member
  // backs its chain up.
  task automatic draw_chain_layer();
    int unsigned tries;
    int unsigned order [NODES];
    tries = 0;
    do begin
      chain_mask  = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
      chain_table = '0;
      for (int n = 0; n < NODES; n++) order[n] = n;
      order.shuffle();
      for (int i = 1; i < NODES; i++) begin
        if (chain_mask[order[i]] && chain_mask[order[i-1]] && $urandom_range(3) != 0) begin
          chain_table[4*order[i]+:4] = {1'b1, 3'(order[i-1])};
        end
      end
      #1;
      tries++;
    end while (!chain_legal && tries < 1000);
    if (!chain_legal) chain_table = '0;

    chain_track_seq = CHAIN_SEQ_W'($urandom_range((1 << CHAIN_SEQ_W) - 3));
    for (int n = 0; n < NODES; n++) chain_rate[n] = $urandom_range(5, 100);
  endtask

  int unsigned pop_rate;
  int unsigned grant_rate;

  task automatic drive_cycle();
    psum_tile_request = ($urandom_range(3) == 0);
    psum_tile_first = 1'($urandom);
    psum_tile_last = 1'($urandom);
    for (int n = 0; n < NODES; n++) begin
      drain_valid[n] = ($urandom_range(99) < grant_rate);
      drain_pair[n]  = 1'($urandom);
      for (int w = 0; w < 2; w++) begin
        for (int i = 0; i < PSUM_WORD_W / 32; i++) drain_data[n][w][32*i+:32] = $urandom;
      end
      psum_grant[n] = 2'($urandom);
      psum_pop[n] = ($urandom_range(99) < pop_rate);
      psum_in_ready[n] = ($urandom_range(99) < pop_rate);
    end
    for (int n = 0; n < NODES; n++) begin
      chain_drain_valid[n] = ($urandom_range(99) < chain_rate[n]);
      chain_drain_pair[n]  = 1'($urandom);
    end
    for (int k = 0; k < NETWORKS; k++) begin
      tile_request[k] = ($urandom_range(3) == 0);
      tile_half[k] = 1'($urandom);
      for (int n = 0; n < NODES; n++) begin
        for (int p = 0; p < PLANES; p++) begin
          glb_grant[k][n][p]  = ($urandom_range(99) < grant_rate);
          buffer_pop[k][n][p] = ($urandom_range(99) < pop_rate);
          glb_data[k][n][p]   = random_word();
        end
      end
    end
  endtask

  // ==========================================================================
  // RUN
  // ==========================================================================
  int unsigned fired[NETWORKS][PROPS];
  int unsigned failed[NETWORKS][PROPS];
  int unsigned passed_total;
  int unsigned failed_total;

  initial begin
    if (!$value$plusargs("layers=%d", layers)) layers = 200;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 400;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    drive_cycle();
    for (int layer = 0; layer < layers; layer++) begin
      @(negedge clk);
      rst_n = 1'b0;
      for (int k = 0; k < NETWORKS; k++) draw_layer(k);
      draw_psum_layer();
      draw_chain_layer();
      pop_rate   = ($urandom_range(1) == 0) ? 90 : $urandom_range(5, 60);
      grant_rate = $urandom_range(30, 100);
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      repeat (cycles) begin
        drive_cycle();
        @(negedge clk);
      end
    end

    // SUMMARY
    // A property whose condition never held counts as a failure.
    passed_total = 0;
    failed_total = 0;
    fired[0] = g_net[0].u_harness.fired;
    fired[1] = g_net[1].u_harness.fired;
    failed[0] = g_net[0].u_harness.failed;
    failed[1] = g_net[1].u_harness.failed;
    for (int k = 0; k < NETWORKS; k++) begin
      for (int i = 0; i < PROPS; i++) begin
        $display("network %0d property %0d: %0d checked, %0d failed", k, i, fired[k][i],
                 failed[k][i]);
        passed_total += fired[k][i] - failed[k][i];
        failed_total += failed[k][i];
        if (fired[k][i] == 0) begin
          $display("network %0d property %0d never exercised", k, i);
          failed_total++;
        end
      end
    end
    for (int i = 0; i < PSUM_PROPS; i++) begin
      $display("psum network property %0d: %0d checked, %0d failed", i, u_psum.fired[i],
               u_psum.failed[i]);
      passed_total += u_psum.fired[i] - u_psum.failed[i];
      failed_total += u_psum.failed[i];
      if (u_psum.fired[i] == 0) begin
        $display("psum network property %0d never exercised", i);
        failed_total++;
      end
    end
    for (int i = 0; i < CHAIN_PROPS; i++) begin
      $display("psum chain property %0d: %0d checked, %0d failed", i, u_chain.fired[i], u_chain.failed[i]);
      passed_total += u_chain.fired[i] - u_chain.failed[i];
      failed_total += u_chain.failed[i];
      if (u_chain.fired[i] == 0) begin
        $display("psum chain property %0d never exercised", i);
        failed_total++;
      end
    end
    $display("%0d passed, %0d failed", passed_total, failed_total);
    $finish;
  end

endmodule
