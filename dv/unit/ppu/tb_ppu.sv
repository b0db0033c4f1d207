`include "cn_stop_on_fail.svh"

module tb_ppu #(
    parameter int unsigned LANE_WORDS = 2  // 1 for the reduced post-processor of the layout build
);
  import cn_pkg::*;
  import tb_ppu_ref_pkg::*;

  localparam int unsigned TB_NODE = 3;
  localparam int unsigned MEM_ROWS = 1 << GLB_LOCAL_W;
  localparam int unsigned DONE_TIMEOUT = 4000;

  // ==========================================================================
  // CLOCK, RESET AND DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  cn_cfg_if cfg ();
  cn_tile_if tile ();
  cn_drain_if drain ();
  cn_glb_port_if param_port ();
  cn_glb_port_if out_port ();

  cn_ppu #(
      .NODE      (TB_NODE),
      .LANE_WORDS(LANE_WORDS)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .tile      (tile),
      .drain     (drain),
      .param_port(param_port),
      .out_port  (out_port)
  );

  // ==========================================================================
  // RESULTS
  // ==========================================================================
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
      `CN_STOP_ON_FAIL(passed, failed)
    end
  endfunction

  // ==========================================================================
  // TEST CONFIGURATION
  // ==========================================================================
  // steps of the current tile
  bit        [ 12:0] step_addr                                                           [       $];
  bit        [  5:0] step_chan                                                           [       $];

  tile_cfg_t         tc;
  channel_t          channels                                                            [      64];
  bit                tile_half;
  bit                tile_last;
  bit        [  7:0] tile_rank;  // the tile's index on level 1, its row tile

  // ==========================================================================
  // GLOBAL-BUFFER MODEL
  // ==========================================================================
  logic      [127:0] mem                                                                 [MEM_ROWS];
  bit                error_row                                                           [MEM_ROWS];
  int                param_grant_percent = 100;
  int                out_grant_percent = 100;
  logic              param_roll;
  logic              out_roll;
  logic              read_valid_1;
  logic      [ 11:0] read_addr_1;
  write_t            expected_writes                                                     [       $];
  int                writes_seen;
  bit                writes_open;  // an aborted tile may write any prefix of its outputs
  int                param_reads;

  assign param_port.gnt = param_port.req && param_roll && rst_n;
  assign out_port.gnt = out_port.req && out_roll && rst_n;
  logic [GLB_RD_LATENCY-1:0] out_read_valid;
  logic [GLB_RD_LATENCY-1:0][11:0] out_read_row;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_read_valid <= '0;
    end else begin
      out_read_valid <= {out_read_valid[GLB_RD_LATENCY-2:0], out_port.req && out_port.gnt && !out_port.we};
      out_read_row <= {out_read_row[GLB_RD_LATENCY-2:0], out_port.addr};
    end
  end

  assign out_port.rvalid = out_read_valid[GLB_RD_LATENCY-1];
  assign out_port.rdata = out_read_valid[GLB_RD_LATENCY-1] ? mem[out_read_row[GLB_RD_LATENCY-1]] : 'x;
  bit pool_read_error = 1'b0;  // every pooling read returns an uncorrectable row
  assign out_port.rerr = out_read_valid[GLB_RD_LATENCY-1] && pool_read_error;

  always @(negedge clk) begin
    param_roll <= ($urandom % 100) < param_grant_percent;
    out_roll   <= ($urandom % 100) < out_grant_percent;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_1 <= 1'b0;
      param_port.rvalid <= 1'b0;
      param_port.rerr <= 1'b0;
    end else begin
      read_valid_1 <= param_port.req && param_port.gnt;
      read_addr_1 <= param_port.addr;
      param_port.rvalid <= read_valid_1;
      param_port.rdata <= read_valid_1 ? mem[read_addr_1] : 'x;
      param_port.rerr <= read_valid_1 && error_row[read_addr_1];
      if (param_port.req && param_port.gnt) param_reads++;
    end
  end

  // pooling reads granted in this tile, and grants from the abort on
  int pool_reads_granted;
  int grants_since_abort;
  bit abort_passed;

  always @(posedge clk) begin
    if (!rst_n || tile.start) begin
      pool_reads_granted <= 0;
      grants_since_abort <= 0;
      abort_passed <= 1'b0;
    end else begin
      if (out_port.req && out_port.gnt && !out_port.we) pool_reads_granted <= pool_reads_granted + 1;
      if ((tile.abort || abort_passed) && out_port.req && out_port.gnt) grants_since_abort <= grants_since_abort + 1;
      if (tile.abort) abort_passed <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_port.req && out_port.gnt && out_port.we) begin
      write_t got;
      got.row   = out_port.addr;
      got.lanes = out_port.lane_we;
      got.data  = out_port.wdata;
      writes_seen++;
      for (int l = 0; l < 4; l++) begin
        if (got.lanes[l]) mem[got.row][32*l+:32] = got.data[32*l+:32];
      end
      if (expected_writes.size() == 0) begin
        check(writes_open, $sformatf("unexpected write row %03h lanes %b", got.row, got.lanes));
      end else begin
        write_t want;
        bit data_ok;
        want = expected_writes.pop_front();
        data_ok = 1'b1;
        for (int l = 0; l < 4; l++) begin
          if (want.lanes[l] && got.data[32*l+:32] != want.data[32*l+:32]) data_ok = 1'b0;
        end
        check(got.row == want.row && got.lanes == want.lanes && data_ok, $sformatf(
              "write row %03h lanes %b data %032h, expected row %03h lanes %b data %032h",
              got.row,
              got.lanes,
              got.data,
              want.row,
              want.lanes,
              want.data
              ));
      end
    end
  end

  // ==========================================================================
  // DRAIN SOURCE
  // ==========================================================================
  psum_word_t drain_queue                                                                                 [$];
  int         drain_valid_percent = 100;
  int         drain_two_percent = 100;
  int         drain_overrun_percent = 0;  // a spare second word with the final one, which must be dropped
  int         words_accepted;
  int         ready_while_idle;
  int         ready_after_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain.valid <= 1'b0;
      drain.word_valid <= 2'b00;
    end else if (tile.abort) begin
      // the cluster flushes its drain on abort
      drain.valid <= 1'b0;
      drain.word_valid <= 2'b00;
      drain_queue.delete();
    end else begin
      bit keep;
      keep = drain.valid && !drain.ready;
      if (drain.valid && drain.ready) begin
        void'(drain_queue.pop_front());
        words_accepted++;
        if (drain.word_valid[1]) begin
          if (drain_queue.size() > 0) void'(drain_queue.pop_front());
          words_accepted++;
        end
      end
      if (!keep) begin
        if (drain_queue.size() > 0 && ($urandom % 100) < drain_valid_percent) begin
          bit two;
          two = drain_queue.size() > 1 && ($urandom % 100) < drain_two_percent ||
              drain_queue.size() == 1 && ($urandom % 100) < drain_overrun_percent;
          drain.valid <= 1'b1;
          drain.word_valid <= two ? 2'b11 : 2'b01;
          drain.data[0] <= drain_queue[0];
          drain.data[1] <= (drain_queue.size() > 1) ? drain_queue[1] : psum_word_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
        end else begin
          drain.valid <= 1'b0;
          drain.word_valid <= 2'b00;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) check(!drain.ready, "drain ready during reset");
  end

  // ==========================================================================
  // STIMULUS HELPERS
  // ==========================================================================
  task automatic load_params(input bit half);
    for (int k = 0; k < int'(tc.param_channels); k++) begin
      bit [11:0] row;
      bit [63:0] record;
      row = tc.param_base + 12'(k / 2);
      if (half && tc.param_streaming) row = row ^ 12'h800;
      record = {8'($urandom), 2'($urandom), channels[k].shift, channels[k].multiplier, channels[k].bias};
      if (tc.mac_mode[1]) record = {channels[k].scale, channels[k].bias};
      mem[row][64*(k%2)+:64] = record;
    end
  endtask

  task automatic commit_cfg();
    bit [31:0] words[12];
    int        addrs[12];
    addrs = '{DW_FLAGS, DW_ROUTE + PLANE_PSUM, DW_PPU, DW_PPU + 1, DW_PPU + 2, DW_PPU + 3, DW_PPU + 4, DW_PPU + 5,
              DW_HEADER, DW_CLUSTER + 1, DW_TILES, DW_PSUM_RD};
    words[0] = {tc.pad_left, tc.pad_top, 1'b0, tc.pool_stride_m1[1], tc.drain_dest, tc.pool_across,
                7'd0, tc.node_mask, tc.pool_count_pad, tc.pool_stride_m1[0], tc.pool_window3, tc.pool_average,
                tc.pool_enable, 1'b0, tc.mac_mode};
    words[8] = {16'($urandom), tc.extra_last, tc.skip_first, tc.pool_sparse, tc.groups_m1, 8'd1};
    words[10] = {16'($urandom), tc.row_tiles_m1, tc.level0_m1};
    words[11] = {tc.cut_rows, tc.cut_columns, 16'($urandom)};
    words[9] = {tc.out_height_m1, tc.out_width_m1, tc.in_height_m1, tc.in_width_m1};
    words[1] = tc.psum_route;
    words[2] = {tc.clamp_min, tc.zero_point, tc.enable, 1'b0, tc.out_streaming, tc.out_base};
    words[3] = tc.count_m1;
    words[4] = {tc.out_stride[1], tc.out_stride[0]};
    words[5] = {tc.out_stride[3], tc.out_stride[2]};
    words[6] = {2'd0, tc.chan_step, tc.chan_base};
    words[7] = {tc.clamp_max, 1'b0, tc.param_channels, 3'd0, tc.param_streaming, tc.param_base};
    for (int w = 0; w < 12; w++) begin
      cfg.valid <= 1'b1;
      cfg.addr  <= 8'(addrs[w]);
      cfg.data  <= words[w];
      @(posedge clk);
    end
    cfg.valid <= 1'b0;
    cfg.commit_compute <= 1'b1;
    @(posedge clk);
    cfg.commit_compute <= 1'b0;
  endtask

  // ==========================================================================
  // POOLING REFERENCE
  // ==========================================================================
  // E5M2 average windows with infinities of one sign and no NaN
  int pos_inf_windows = 0;
  int neg_inf_windows = 0;

  function automatic void count_infinities(input bit [7:0] values[$]);
    bit nan;
    bit pos_inf;
    bit neg_inf;
    nan = 1'b0;
    pos_inf = 1'b0;
    neg_inf = 1'b0;
    foreach (values[e]) begin
      nan |= values[e][6:0] > 7'h7C;
      pos_inf |= values[e] == 8'h7C;
      neg_inf |= values[e] == 8'hFC;
    end
    if (!nan && pos_inf && !neg_inf) pos_inf_windows++;
    if (!nan && neg_inf && !pos_inf) neg_inf_windows++;
  endfunction

  int cut_elements = 0;  // window elements past the valid extent, taken as padding

  // The block is read from a copy of the buffer with this tile's outputs applied.
  task automatic expect_pool(input bit half);
    logic [127:0] image[int];
    int k;
    int s;
    int groups;
    int pitch;
    int width;
    int height;
    int block;
    int valid_width;
    int valid_height;
    bit row_first;
    bit row_last;
    int first_row;
    int last_row;
    foreach (expected_writes[n]) begin
      write_t w;
      w = expected_writes[n];
      if (!image.exists(w.row)) image[w.row] = mem[w.row];
      for (int l = 0; l < 4; l++) if (w.lanes[l]) image[w.row][32*l+:32] = w.data[32*l+:32];
    end
    k = tc.pool_window3 ? 3 : 2;
    s = int'(tc.pool_stride_m1) + 1;
    groups = int'(tc.groups_m1) + 1;
    pitch = tc.pool_sparse ? 2 * groups : groups;
    width = int'(tc.in_width_m1) + 1;
    height = int'(tc.in_height_m1) + 1;
    block = width * height * pitch;

    // The pass runs at the last tile of level 0, so the row tiles have ranks
    // count0 - 1 + count0 * t1, and the valid height applies at the last.
    row_first = tile_rank == tc.level0_m1;
    row_last = tile_rank == 8'((int'(tc.level0_m1) + 1) * (int'(tc.row_tiles_m1) + 1) - 1);
    valid_width = width - int'(tc.cut_columns);
    valid_height = row_last ? height - int'(tc.cut_rows) : height;
    first_row = tc.pool_across && row_first ? int'(tc.skip_first) : 0;
    last_row = int'(tc.out_height_m1) + (tc.pool_across && row_last ? int'(tc.extra_last) : 0);
    for (int yo = first_row; yo <= last_row; yo++) begin
      for (int xo = 0; xo <= int'(tc.out_width_m1); xo++) begin
        for (int g = 0; g < groups; g++) begin
          bit [7:0] values[LANES][$];
          bit [63:0] pooled;
          int unit;
          write_t w;
          for (int r = 0; r < k; r++) begin
            for (int c = 0; c < k; c++) begin
              int y;
              int x;
              y = yo * s - int'(tc.pad_top) + r;
              x = xo * s - int'(tc.pad_left) + c;
              if (x >= valid_width && x < width || y >= valid_height && y < height) cut_elements++;
              if ((y >= 0 || (tc.pool_across && !row_first)) && (y < valid_height || (tc.pool_across && !row_last)) &&
                  x >= 0 && x < valid_width) begin
                logic [127:0] row_data;
                bit previous;
                previous = y < 0;
                unit = (int'(tc.out_base) + ((previous ? y + height : y) * width + x) * pitch + g) & 32'h1FFF;
                if ((half ^ previous) && tc.out_streaming) unit = unit ^ 32'h1000;
                row_data = image.exists(unit >> 1) ? image[unit>>1] : mem[unit>>1];
                for (int i = 0; i < LANES; i++) values[i].push_back(row_data[64*(unit%2)+8*i+:8]);
              end
            end
          end
          for (int i = 0; i < LANES; i++) begin
            pooled[8*i+:8] = pool_byte(tc, values[i], k * k);
            if (tc.pool_average && tc.mac_mode == 2'b11) count_infinities(values[i]);
          end
          unit = (int'(tc.out_base) + block + (yo * (int'(tc.out_width_m1) + 1) + xo) * pitch + g) & 32'h1FFF;
          if (half && tc.out_streaming) unit = unit ^ 32'h1000;
          w.row = 12'(unit >> 1);
          w.lanes = unit % 2 == 1 ? 4'b1100 : 4'b0011;
          w.data = '0;
          w.data[64*(unit%2)+:64] = pooled;
          expected_writes.push_back(w);
          if (!image.exists(w.row)) image[w.row] = mem[w.row];
          image[w.row][64*(unit%2)+:64] = pooled;
        end
      end
    end
  endtask

  // ==========================================================================
  // TILE RUNNER
  // ==========================================================================
  int tiles_run = 0;
  int aborts_seen = 0;
  int abort_at_pool_read = 0;  // abort once this many pooling reads are granted, 0 for never
  bit pool_abort_sent;

  always @(posedge clk) begin
    if (rst_n && tile.abort) aborts_seen++;
  end

  // psum_mode 0 random, 1 exact ties, 2 large magnitudes, 3 binary32 patterns, 4 FP8 ties,
  // 5 scale carry or bias overflow, 6 binary32 patterns without NaN
  task automatic run_tile(input int psum_mode, input int abort_after, input bit expect_fault);
    psum_word_t words         [$];
    bit         active;
    bit         fault_seen;
    bit         done_seen;
    int         cycles;
    int         reads_before;
    int         limit;
    int         aborts_before;
    active = tile_is_active(tc, tile_last, TB_NODE);
    walk_nest(tc, tile_half, step_addr, step_chan);
    if (active) begin
      load_params(tile_half);
      for (int j = 0; j < step_addr.size(); j++) begin
        psum_word_t w;
        for (int i = 0; i < 8; i++) begin
          channel_t ch;
          ch = channel_of(tc, channels, (int'(step_chan[j]) + i) % 64);
          case (psum_mode)
            1: w[i] = ($urandom % 4 == 0) ? random_psum() : tie_psum(ch);
            2: w[i] = ($urandom % 2 == 1) ? 32'h7FFF_0000 + $urandom % 65536 : 32'h8000_0000 + $urandom % 65536;
            3: w[i] = ($urandom % 4 == 0) ? random_psum() : random_psum_float(tc.mac_mode[0]);
            4: w[i] = fp8_tie_psum(tc.mac_mode[0]);
            5: w[i] = ch.bias[30:23] == 8'hFE ? {ch.bias[31], 8'hFE, 23'($urandom)} : carry_psum(ch.scale);
            6: w[i] = random_psum_finite(tc.mac_mode[0]);
            default: w[i] = random_psum();
          endcase
        end
        words.push_back(w);
      end
      expect_outputs(tc, channels, step_addr, step_chan, words, expected_writes);
      if (tc.pool_enable) expect_pool(tile_half);
      foreach (words[j]) drain_queue.push_back(words[j]);
    end
    writes_open = abort_after >= 0;
    writes_seen = 0;
    reads_before = param_reads;
    ready_while_idle = 0;

    tile.half  <= tile_half;
    tile.rank  <= tile_rank;
    tile.first <= 1'b1;
    tile.last  <= tile_last;
    tile.start <= 1'b1;
    @(posedge clk);
    tile.start <= 1'b0;

    fault_seen = 1'b0;
    done_seen = 1'b0;
    cycles = 0;
    limit = DONE_TIMEOUT + 40 * step_addr.size();
    aborts_before = aborts_seen;
    ready_after_last = 0;
    pool_abort_sent = 1'b0;
    while (!done_seen && cycles < limit) begin
      if (abort_at_pool_read > 0 && abort_after < 0 && pool_reads_granted >= abort_at_pool_read) begin
        abort_after = cycles;
        writes_open = 1'b1;
        pool_abort_sent = 1'b1;
      end
      tile.abort <= cycles == abort_after;
      @(posedge clk);
      cycles++;
      if (!active && drain.ready) ready_while_idle++;
      if (active && abort_after < 0 && drain_queue.size() == 0 && drain.ready) ready_after_last++;
      if (tile.fault) begin
        fault_seen = 1'b1;
        check(tile.fault_code == FAULT_ECC, "fault code is not ECC");
        // the command processor answers a fault with an abort
        if (abort_after < 0) begin
          abort_after = cycles + 1 + $urandom % 4;
          writes_open = 1'b1;
        end
      end
      done_seen = tile.done;
      check(tile.empty === 1'b1, "tile empty low");
    end
    tile.abort <= 1'b0;
    tiles_run++;
    check(aborts_seen - aborts_before == int'(abort_after >= 0 && abort_after < cycles),
          "abort pulse reached the post-processor");
    check(done_seen, $sformatf("tile %0d done within %0d cycles", tiles_run, limit));
    check(fault_seen == expect_fault, $sformatf("fault %0d, expected %0d", fault_seen, expect_fault));

    if (!active) begin
      check(cycles <= 2, $sformatf("empty tile took %0d cycles", cycles));
      check(param_reads == reads_before && writes_seen == 0, "empty tile touched the global buffer");
      check(ready_while_idle == 0, "drain ready in an empty tile");
    end else if (abort_after < 0) begin
      check(expected_writes.size() == 0, $sformatf("%0d expected writes missing", expected_writes.size()));
      check(drain_queue.size() == 0, $sformatf("%0d drain words not taken", drain_queue.size()));
      check(ready_after_last == 0, $sformatf("drain ready in %0d cycles after the last step", ready_after_last));
      check(param_reads - reads_before == (int'(tc.param_channels) + 1) / 2, "parameter row count");
    end

    // nothing may move once the tile is done
    repeat (4) begin
      @(posedge clk);
      check(!out_port.req && !param_port.req, "global-buffer request after tile done");
    end
    drain_queue.delete();
    expected_writes.delete();
    writes_open = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // ==========================================================================
  // SCENARIOS
  // ==========================================================================
  task automatic randomize_channels();
    for (int k = 0; k < 64; k++) begin
      channels[k] = random_channel();
      if (tc.mac_mode[1] && $urandom % 4 != 0) channels[k].bias = random_float(1'b1);
      // unit scale and zero bias put the psum's own boundaries at the output
      if (tc.mac_mode[1] && $urandom % 3 == 0) begin
        channels[k].scale = {1'($urandom), 31'h3F80_0000};
        channels[k].bias  = {1'($urandom), 31'd0};
      end
    end
  endtask

  task automatic scenario_dense(input int tiles);
    repeat (tiles) begin
      tc = random_cfg(TB_NODE);
      randomize_channels();
      tile_half = 1'($urandom);
      tile_last = 1'b1;
      commit_cfg();
      run_tile(0, -1, 1'b0);
    end
  endtask

  task automatic scenario_float(input int tiles);
    repeat (tiles) begin
      tc = random_float_cfg(TB_NODE);
      randomize_channels();
      tile_half = 1'($urandom);
      tile_last = 1'b1;
      commit_cfg();
      run_tile(3, -1, 1'b0);
    end
  endtask

  task automatic scenario_pool(input int tiles);
    repeat (tiles) begin
      tc = ($urandom % 3 == 0) ? random_float_cfg(TB_NODE) : random_cfg(TB_NODE);
      tc = random_pool_cfg(tc);
      randomize_channels();
      tile_half = 1'($urandom);
      tile_last = 1'b1;
      commit_cfg();
      run_tile(tc.mac_mode[1] ? 3 : 0, -1, 1'b0);
    end
  endtask

  // Every stride, window and kind with columns and rows cut from the block.
  // Level 0 holds up to three tiles, so the last row tile has rank
  // count0 * count1 - 1, and a middle row tile keeps its full height.
  task automatic scenario_pool_extent();
    int cut_before;
    cut_before = cut_elements;
    for (int variant = 0; variant < 24; variant++) begin
      repeat (3) begin
        int rows;
        tc = (variant % 3 == 0) ? random_float_cfg(TB_NODE) : random_cfg(TB_NODE);
        tc = random_pool_cfg(tc);
        tc.pool_stride_m1 = 2'(variant % 3);
        tc.pool_window3 = 1'(variant / 3 % 2);
        tc.pool_average = 1'(variant / 6 % 2);
        tc.pool_count_pad = 1'(variant / 12);
        tc.pad_top = 2'($urandom % (tc.pool_window3 ? 3 : 2));
        tc.pad_left = 2'($urandom % (tc.pool_window3 ? 3 : 2));
        tc.out_width_m1 = 8'((int'(tc.in_width_m1) + int'(tc.pad_left)) / (int'(tc.pool_stride_m1) + 1));
        tc.out_height_m1 = 8'((int'(tc.in_height_m1) + int'(tc.pad_top)) / (int'(tc.pool_stride_m1) + 1));
        tc.cut_columns = tc.in_width_m1 == 0 ? 8'd0 : 8'(1 + $urandom % int'(tc.in_width_m1));
        tc.cut_rows = tc.in_height_m1 == 0 ? 8'd0 : 8'(1 + $urandom % int'(tc.in_height_m1));
        tc.level0_m1 = 8'($urandom % 3);
        tc.row_tiles_m1 = 8'($urandom % 3);
        rows = int'(tc.row_tiles_m1) + 1;
        randomize_channels();
        tile_last = 1'b1;
        commit_cfg();
        for (int t = rows - 2; t < rows; t++) begin
          if (t < 0) continue;
          tile_rank = 8'(int'(tc.level0_m1) + (int'(tc.level0_m1) + 1) * t);
          tile_half = 1'($urandom);
          run_tile(tc.mac_mode[1] ? 3 : 0, -1, 1'b0);
        end
        tile_rank = '0;
      end
    end
    check(cut_elements > cut_before, "no pooling window met a column or row past the valid extent");
  endtask

  // Row tiles of one layer in alternate halves, over two sweeps, so that
  // every pass reads the block the one before it left in the other half.
  task automatic scenario_pool_rows(input int layers);
    repeat (layers) begin
      tc = ($urandom % 3 == 0) ? random_float_cfg(TB_NODE) : random_cfg(TB_NODE);
      tc = random_rows_cfg(tc);
      randomize_channels();
      tile_half = 1'($urandom);
      tile_last = 1'b1;
      commit_cfg();
      for (int t = 0; t < 2 * (int'(tc.row_tiles_m1) + 1); t++) begin
        tile_rank = 8'(t % (int'(tc.row_tiles_m1) + 1));
        run_tile(tc.mac_mode[1] ? 3 : 0, -1, 1'b0);
        tile_half = !tile_half;
      end
      tile_rank = '0;
    end
  endtask

  // A resumed layer starts at a random row tile, and one that does not start
  // at row tile 0 runs the row tile before it again first. The row tile comes
  // from the rank, whatever the tiles since the commit, so the first row tile
  // pads its top only when its rank is 0 and the last one pools its extra rows.
  task automatic scenario_pool_rows_resume(input int layers);
    int rows;
    int first;
    repeat (layers) begin
      tc = ($urandom % 3 == 0) ? random_float_cfg(TB_NODE) : random_cfg(TB_NODE);
      tc = random_rows_cfg(tc);
      randomize_channels();
      tile_last = 1'b1;
      commit_cfg();
      rows = int'(tc.row_tiles_m1) + 1;
      first = $urandom % rows;
      for (int t = first == 0 ? 0 : first - 1; t < rows; t++) begin
        tile_rank = 8'(t);
        tile_half = 1'(t);
        run_tile(tc.mac_mode[1] ? 3 : 0, -1, 1'b0);
      end
      tile_rank = '0;
    end
  endtask

  // aborts land in the output walk or in the pooling pass
  task automatic scenario_pool_abort(input int tiles);
    repeat (tiles) begin
      tc = random_pool_cfg(random_cfg(TB_NODE));
      randomize_channels();
      tile_half = 1'($urandom);
      tile_last = 1'b1;
      commit_cfg();
      run_tile(0, 20 + $urandom % 400, 1'b0);
    end
  endtask

  // The GLB port grants rarely, so the abort mostly meets a pooling request
  // still waiting for its grant. That request may complete and nothing after it.
  task automatic scenario_pool_abort_waiting(input int tiles);
    int landed;
    landed = 0;
    repeat (tiles) begin
      tc = random_pool_cfg(random_cfg(TB_NODE));
      randomize_channels();
      tile_half = 1'($urandom);
      tile_last = 1'b1;
      commit_cfg();
      abort_at_pool_read = 1 + $urandom % 6;
      run_tile(0, -1, 1'b0);
      abort_at_pool_read = 0;
      if (pool_abort_sent) begin
        landed++;
        check(grants_since_abort <= 1, $sformatf("pooling pass made %0d GLB accesses after the abort", grants_since_abort));
      end
    end
    check(landed >= tiles / 2, $sformatf("abort reached only %0d pooling passes", landed));
  endtask

  // A binary32 value exactly halfway between two neighbouring normal FP8
  // codes of the layer's format, below the top binade, of either parity.
  function automatic logic [31:0] fp8_tie_psum(input bit e5m2);
    int fraction_bits;
    int exponent;
    int mantissa;
    fraction_bits = e5m2 ? 2 : 3;
    exponent = e5m2 ? 1 + $urandom % 29 : 1 + $urandom % 14;
    mantissa = $urandom % (1 << fraction_bits);
    return {1'($urandom), 8'(exponent - (e5m2 ? 15 : 7) + 127), 23'((2 * mantissa + 1) << (22 - fraction_bits))};
  endfunction

  // FP8 outputs of exact ties with bias +0 and scale 1.0, inside the clamps
  task automatic scenario_float_ties();
    int active;
    active = 0;
    while (active < 4) begin
      tc = random_float_cfg(TB_NODE);
      if (!tile_is_active(tc, 1'b1, TB_NODE)) continue;
      active++;
      {tc.clamp_min, tc.clamp_max} = tc.mac_mode[0] ? {8'hFB, 8'h7B} : {8'hFE, 8'h7E};
      for (int k = 0; k < 64; k++) begin
        channels[k] = random_channel();
        channels[k].bias = 32'h0000_0000;
        channels[k].scale = 32'h3F80_0000;
      end
      tile_half = 1'($urandom);
      tile_last = 1'b1;
      commit_cfg();
      run_tile(4, -1, 1'b0);
    end
  endtask

  task automatic scenario_ties();
    repeat (6) begin
      tc = random_cfg(TB_NODE);
      tc.clamp_min = 8'h80;
      tc.clamp_max = 8'h7F;
      tc.zero_point = 8'($signed($urandom % 16) - 8);
      for (int k = 0; k < 64; k++) begin
        int s;
        s = (k % 4 == 0) ? 1 : (k % 4 == 1) ? 2 : 1 + $urandom % 40;
        channels[k].shift = 6'(s);
        channels[k].multiplier = 16'(1 << ((s - 1 > 15) ? 15 : s - 1));
        channels[k].bias = 32'd0;
      end
      tile_half = 1'($urandom);
      tile_last = 1'b1;
      commit_cfg();
      run_tile(1, -1, 1'b0);
    end
  endtask

  task automatic scenario_extremes();
    // shift 0 and 63, saturation at both ends, bias wrap, ReLU
    repeat (6) begin
      tc = random_cfg(TB_NODE);
      for (int k = 0; k < 64; k++) begin
        channels[k] = random_channel();
        case (k % 4)
          0: channels[k].shift = 6'd0;
          1: channels[k].shift = 6'd63;
          2: channels[k].bias = 32'h7FFF_FFF0 + 32'($urandom % 64);
          default: channels[k].multiplier = 16'hFFFF;
        endcase
      end
      tc.zero_point = 8'($urandom);
      tc.clamp_min  = tc.zero_point;  // ReLU
      tc.clamp_max  = ($signed(tc.zero_point) > 100) ? tc.zero_point : 8'd100;
      if ($urandom % 2 == 1) begin
        tc.clamp_min = 8'h80;
        tc.clamp_max = 8'h7F;
      end
      tile_half = 1'($urandom);
      tile_last = 1'b1;
      commit_cfg();
      run_tile(2, -1, 1'b0);
      commit_cfg();
      run_tile(0, -1, 1'b0);
    end
  endtask

  task automatic scenario_layouts();
    // merging, both halves, reverse pairs, stride 2, stride 0, channel wrap
    for (int kind = 0; kind < 8; kind++) begin
      tc = random_cfg(TB_NODE);
      randomize_channels();
      tc.count_m1 = {8'(1 + $urandom % 6), 8'd0, 8'($urandom % 4), 8'($urandom % 3)};  // level 3 first
      tc.out_base[0] = kind[0];
      case (kind / 2)
        0: tc.out_stride = {16'd1, 16'd0, 16'd32, 16'd8};
        1: tc.out_stride = {16'hFFFF, 16'd0, 16'd7, 16'hFFF0};
        2: tc.out_stride = {16'd2, 16'd0, 16'd0, 16'd1};
        default: tc.out_stride = {16'd0, 16'd0, 16'd1, 16'd3};
      endcase
      tc.chan_base = 6'd60 + 6'($urandom % 4);
      tc.chan_step = {6'd8, 6'd0, 6'h38, 6'd8};
      if (kind == 7) tc.param_channels = 7'(1 + $urandom % 63);
      tile_half = 1'($urandom);
      tile_last = 1'b1;
      commit_cfg();
      run_tile(0, -1, 1'b0);
    end
  endtask

  task automatic scenario_empty_tiles();
    for (int kind = 0; kind < 6; kind++) begin
      tc = random_cfg(TB_NODE);
      randomize_channels();
      tile_last = 1'b1;
      tile_half = 1'($urandom);
      case (kind)
        0: tc.enable = 1'b0;
        1: tc.node_mask[TB_NODE] = 1'b0;
        2: tc.drain_dest = 2'd2;
        3: tile_last = 1'b0;
        4: tc.psum_route = 32'h8 | 32'(TB_NODE) | (32'hF << 20);
        default: tc.psum_route = {4'h0, 4'h9, 4'h0, 4'hA, 4'h0, 4'h0, 4'h0, 4'hD};
      endcase
      commit_cfg();
      // a stray word offered in an empty tile is never taken
      if (kind != 5) drain_queue.push_back(psum_word_t'(0));
      run_tile(0, -1, 1'b0);
      if (kind != 5) begin
        bit done_seen;
        // an abort of an idle post-processor still answers with done
        tile.abort <= 1'b1;
        @(posedge clk);
        tile.abort <= 1'b0;
        done_seen = 1'b0;
        repeat (4) begin
          @(posedge clk);
          done_seen |= tile.done;
        end
        check(done_seen, "done after an abort while idle");
      end
    end
  endtask

  task automatic scenario_abort();
    repeat (12) begin
      tc = random_cfg(TB_NODE);
      tc.count_m1 = {8'd3, 8'd3, 8'd1, 8'd3};
      randomize_channels();
      tile_half = 1'($urandom);
      tile_last = 1'b1;
      commit_cfg();
      run_tile(0, ($urandom % 2 == 1) ? $urandom % 60 : 60 + $urandom % 400, 1'b0);
      // the next tile runs cleanly
      tc.count_m1 = {8'd0, 8'd1, 8'd2, 8'd3};
      commit_cfg();
      run_tile(0, -1, 1'b0);
    end
  endtask

  task automatic scenario_ecc();
    repeat (3) begin
      bit [11:0] row;
      tc = random_cfg(TB_NODE);
      randomize_channels();
      tile_half = 1'($urandom);
      tile_last = 1'b1;
      row = tc.param_base + 12'($urandom % 32);
      if (tile_half && tc.param_streaming) row = row ^ 12'h800;
      error_row[row] = 1'b1;
      commit_cfg();
      run_tile(0, -1, 1'b1);
      error_row[row] = 1'b0;
      commit_cfg();
      run_tile(0, -1, 1'b0);
    end
  endtask

  // An uncorrectable row read by the pooling pass faults the tile.
  task automatic scenario_pool_ecc(input int tiles);
    repeat (tiles) begin
      tc = random_pool_cfg(random_cfg(TB_NODE));
      randomize_channels();
      tile_half = 1'($urandom);
      tile_last = 1'b1;
      commit_cfg();
      pool_read_error = 1'b1;
      run_tile(0, -1, tile_is_active(tc, tile_last, TB_NODE));
      pool_read_error = 1'b0;
    end
  endtask

  // Two words of integer lanes take two drain words per cycle, and the FP8
  // lanes and a single integer word take one.
  task automatic scenario_throughput(input bit float_mode);
    int start_count;
    int cycles;
    tc = float_mode ? random_float_cfg(TB_NODE) : random_cfg(TB_NODE);
    randomize_channels();
    tc.count_m1 = {8'd15, 8'd15, 8'd3, 8'd0};  // level 3 first
    tc.out_base[0] = 1'b0;
    tc.out_stride = {16'd1, 16'd16, 16'd256, 16'd0};
    tile_half = 1'b0;
    tile_last = 1'b1;
    commit_cfg();
    param_grant_percent = 100;
    out_grant_percent = 100;
    drain_valid_percent = 100;
    drain_two_percent = 100;
    start_count = words_accepted;
    fork
      run_tile(float_mode ? 3 : 0, -1, 1'b0);
      begin
        cycles = 0;
        while (words_accepted == start_count && cycles < DONE_TIMEOUT) begin
          @(posedge clk);
          cycles++;
        end
        cycles = 0;
        while (words_accepted - start_count < 1024 && cycles < DONE_TIMEOUT) begin
          @(posedge clk);
          cycles++;
        end
      end
    join
    $display("throughput%s: 1024 words in %0d cycles", float_mode ? " FP8" : "", cycles);
    if (float_mode || LANE_WORDS < 2) begin
      check(cycles * 95 <= 1024 * 100 + 400, $sformatf("sustained one-word drain rate below 0.95 words per cycle (%0d cycles)",
                                                       cycles));
    end else begin
      check(cycles * 19 <= 1024 * 10 + 40, $sformatf("sustained drain rate below 1.9 words per cycle (%0d cycles)",
                                                     cycles));
    end
  endtask

  // The pass takes one cycle per window element and one per pooled unit.
  task automatic scenario_pool_rate(input bit float_mode);
    int cycles;
    int elements;
    tc = random_pool_cfg(float_mode ? random_float_cfg(TB_NODE) : random_cfg(TB_NODE));
    randomize_channels();
    tc.pool_window3 = 1'b1;
    tc.pool_stride_m1 = 2'd1;
    tc.pad_top = 2'd1;
    tc.pad_left = 2'd1;
    tc.in_width_m1 = 8'd9;
    tc.in_height_m1 = 8'd9;
    tc.groups_m1 = 3'd1;
    tc.out_width_m1 = 8'd4;
    tc.out_height_m1 = 8'd4;
    tc.count_m1 = {8'd1, 8'd9, 8'd9, 8'd0};
    tc.out_stride = {16'd1, 16'd2, 16'd20, 16'd0};
    tile_half = 1'b0;
    tile_last = 1'b1;
    commit_cfg();
    param_grant_percent = 100;
    out_grant_percent = 100;
    elements = 9 * 25 * 2;
    fork
      run_tile(float_mode ? 3 : 0, -1, 1'b0);
      begin
        cycles = 0;
        while (!(out_port.req && !out_port.we) && !tile.done) @(posedge clk);
        while (!tile.done && cycles < DONE_TIMEOUT) begin
          @(posedge clk);
          cycles++;
        end
      end
    join
    $display("pooling%s: %0d window elements and %0d units in %0d cycles", float_mode ? " FP8" : "", elements, 50,
             cycles);
    check(cycles <= elements + 50 + 24, $sformatf("pooling pass took %0d cycles for %0d elements and 50 units", cycles,
                                                  elements));
  endtask

  // Even channels scale a psum to a product that rounds up into the next
  // binade. Odd channels add a bias of the top binade to a psum of the same
  // sign, which overflows to infinity.
  task automatic scenario_float_carry(input int tiles);
    repeat (tiles) begin
      tc = random_float_cfg(TB_NODE);
      {tc.clamp_min, tc.clamp_max} = tc.mac_mode[0] ? {8'hFB, 8'h7B} : {8'hFE, 8'h7E};
      for (int k = 0; k < 64; k++) begin
        channels[k] = random_channel();
        if (k % 2 == 0) begin
          channels[k].scale = carry_scale();
          channels[k].bias  = {1'($urandom), 31'd0};
        end else begin
          channels[k].scale = {1'($urandom), 8'(112 + $urandom % 30), 23'($urandom)};
          channels[k].bias  = {1'($urandom), 8'hFE, 23'($urandom)};
        end
      end
      tile_half = 1'($urandom);
      tile_last = 1'b1;
      commit_cfg();
      run_tile(5, -1, 1'b0);
    end
  endtask

  // E5M2 average pools across row tiles whose windows reach into the row
  // tile before. Those rows are read from the buffer as they are, so lane 0
  // holds -inf there, lane 1 +inf, lane 2 either and the other lanes finite
  // values. The psums and parameters give no NaN.
  task automatic scenario_pool_infinities(input int layers);
    int pos_before;
    int neg_before;
    pos_before = pos_inf_windows;
    neg_before = neg_inf_windows;
    repeat (layers) begin
      int pitch;
      int block;
      do begin
        tc = random_float_cfg(TB_NODE);
        tc.mac_mode = 2'b11;
        tc = random_rows_cfg(tc);
      end while (tc.pad_top == 0 || tc.row_tiles_m1 == 0);
      tc.pool_average = 1'b1;
      {tc.clamp_min, tc.clamp_max} = {8'hFB, 8'h7B};
      for (int k = 0; k < 64; k++) begin
        channels[k] = random_channel();
        channels[k].scale = {1'($urandom), 8'(112 + $urandom % 30), 23'($urandom)};
        channels[k].bias  = {1'($urandom), 8'(100 + $urandom % 40), 23'($urandom)};
      end
      tile_half = 1'($urandom);
      tile_last = 1'b1;
      tile_rank = 8'(1 + $urandom % int'(tc.row_tiles_m1));
      commit_cfg();

      // previous block
      pitch = tc.pool_sparse ? 2 * (int'(tc.groups_m1) + 1) : int'(tc.groups_m1) + 1;
      block = (int'(tc.in_width_m1) + 1) * (int'(tc.in_height_m1) + 1) * pitch;
      for (int u = 0; u < block; u++) begin
        int unit;
        bit [63:0] bytes;
        unit = (int'(tc.out_base) + u) & 32'h1FFF;
        if (!tile_half) unit = unit ^ 32'h1000;
        bytes[7:0]   = 8'hFC;
        bytes[15:8]  = 8'h7C;
        bytes[23:16] = u % 2 == 1 ? 8'hFC : 8'h7C;
        for (int i = 3; i < LANES; i++) bytes[8*i+:8] = {1'($urandom), 7'($urandom % 8'h7C)};
        mem[unit>>1][64*(unit%2)+:64] = bytes;
      end
      run_tile(6, -1, 1'b0);
      tile_rank = '0;
    end
    check(pos_inf_windows > pos_before, "no E5M2 average window held +inf alone");
    check(neg_inf_windows > neg_before, "no E5M2 average window held -inf alone");
  endtask

  task automatic scenario_long(input int tiles);
    // deep nests with full queues behind a slow output port
    repeat (tiles) begin
      tc = random_cfg(TB_NODE);
      randomize_channels();
      for (int l = 0; l < 4; l++) tc.count_m1[l] = 8'($urandom % 8);
      tc.count_m1[3] = 8'($urandom % 24);
      tc.out_stride[3] = 16'($urandom % 3);
      tile_half = 1'($urandom);
      tile_last = 1'b1;
      commit_cfg();
      run_tile($urandom % 3, -1, 1'b0);
    end
  endtask

  task automatic scenario_reset();
    int cut;
    tc = random_cfg(TB_NODE);
    tc.count_m1 = {8'd3, 8'd3, 8'd3, 8'd3};
    randomize_channels();
    tile_half = 1'b0;
    tile_last = 1'b1;
    commit_cfg();
    walk_nest(tc, tile_half, step_addr, step_chan);
    load_params(tile_half);
    for (int j = 0; j < step_addr.size(); j++) begin
      drain_queue.push_back(psum_word_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
                            }));
    end
    writes_open = 1'b1;
    tile.start <= 1'b1;
    @(posedge clk);
    tile.start <= 1'b0;
    cut = 20 + $urandom % 80;
    repeat (cut) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    drain_queue.delete();
    repeat (3) begin
      @(posedge clk);
      check(!param_port.req && !out_port.req && !tile.done && !drain.ready, "quiet in reset");
    end
    rst_n <= 1'b1;
    writes_open = 1'b0;
    // configuration written in the first cycle after reset
    tc = random_cfg(TB_NODE);
    randomize_channels();
    tile_half = 1'($urandom);
    commit_cfg();
    run_tile(0, -1, 1'b0);
  endtask

  // ==========================================================================
  // MAIN
  // ==========================================================================
  // a hang still ends with a result line
  initial begin
    #(20_000_000);
    check(1'b0, "simulation time limit");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    cfg.valid = 1'b0;
    cfg.addr = '0;
    cfg.data = '0;
    cfg.commit_load = 1'b0;
    cfg.commit_compute = 1'b0;
    cfg.commit_store = 1'b0;
    tile.start = 1'b0;
    tile.abort = 1'b0;
    tile.half = 1'b0;
    tile.rank = '0;
    tile.first = 1'b0;
    tile.last = 1'b0;
    tile.watchdog_limit = '0;
    for (int r = 0; r < MEM_ROWS; r++) begin
      mem[r] = {$urandom, $urandom, $urandom, $urandom};
      error_row[r] = 1'b0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    scenario_dense(40);
    scenario_float(60);
    scenario_pool(60);
    scenario_ties();
    scenario_extremes();
    scenario_layouts();
    scenario_empty_tiles();
    scenario_throughput(1'b0);
    scenario_throughput(1'b1);
    scenario_pool_rate(1'b0);
    scenario_pool_rate(1'b1);
    scenario_long(4);

    // back-pressure and sparse drain from here on
    param_grant_percent = 40;
    out_grant_percent   = 35;
    drain_valid_percent = 60;
    drain_two_percent   = 50;
    scenario_dense(40);
    scenario_ties();
    scenario_extremes();
    scenario_layouts();
    scenario_abort();
    scenario_pool_abort(20);
    scenario_ecc();
    scenario_reset();
    out_grant_percent   = 10;
    drain_valid_percent = 100;
    drain_two_percent   = 100;
    scenario_long(4);
    scenario_abort();
    out_grant_percent = 90;
    drain_two_percent = 90;
    drain_overrun_percent = 50;
    scenario_dense(40);
    scenario_float(30);
    scenario_pool(30);
    scenario_layouts();

    // last, so that the random draws of the scenarios above stay as they were
    scenario_float_ties();

    out_grant_percent = 10;
    drain_two_percent = 100;
    drain_overrun_percent = 0;
    scenario_pool_abort_waiting(20);
    out_grant_percent = 60;
    scenario_pool_ecc(10);
    scenario_pool_rows(40);
    out_grant_percent = 100;
    drain_valid_percent = 100;
    scenario_pool_rows(40);
    scenario_pool_rows_resume(40);
    scenario_float_carry(4);
    scenario_pool_infinities(8);
    scenario_pool_extent();
    out_grant_percent = 40;
    scenario_pool_extent();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
