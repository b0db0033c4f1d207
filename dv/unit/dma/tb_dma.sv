`include "cn_stop_on_fail.svh"

module tb_dma;
  import cn_pkg::*;

  typedef struct {
    bit enable;
    bit is_static;
    bit streaming;
    bit slice;
    int pad;
    int elem;
    int elem_pad;  // pad bytes that end every element of a load
    longint base;
    int glb_base;
    longint limit;
    int count1;
    int count2;
    int count3;
    int gstride2;
    int gstride3;
    int tile_stride3;  // 256-byte units
    int stride1;
    int stride2;
    int stride3;
    int origin1;
    int extent1;
    int origin2;
    int extent2;
    int coord2_stride3;
    int coord1[4];
    int coord2[4];
    int tile_stride[3];
  } stream_t;

  typedef struct {
    bit prologue;
    int tile[4];
    bit half;
    int ctx;
  } job_t;

  typedef struct {
    int ctx;
    bit error;
  } done_t;

  typedef struct {
    bit error;
    longint addr;
    cn_fault_e code;
  } ack_t;

  localparam longint ADDR_MASK = (64'd1 << AXI_ADDR_W) - 1;
  localparam int STORE_ROWS = 7 * 4096;  // node 7, clear of the load streams

  logic clk;
  logic rst_n;
  int   seed;
  int   passed;
  int   failed;

  cn_axi_if axi ();
  cn_fetch_if fetch ();
  cn_load_if load ();
  cn_store_if store ();
  cn_cfg_if cfg ();
  cn_glb_dma_if glb ();

  cn_dma u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi),
      .fetch(fetch),
      .load (load),
      .store(store),
      .cfg  (cfg),
      .glb  (glb)
  );

  tb_dma_axi_mem u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi)
  );

  tb_dma_glb u_glb (
      .clk  (clk),
      .rst_n(rst_n),
      .glb  (glb)
  );

  // REALIGNER ALONE
  // A second realigner takes chunks and beats straight from the testbench, so runs with a row step other than one
  // reach it whatever the walker sends. Its side draws random numbers only during its own tests, so the other tests
  // keep their stimulus.
  cn_glb_dma_if solo_glb ();
  logic solo_chunk_valid;
  cn_dma_pkg::cn_chunk_t solo_chunk;
  logic solo_chunk_pop;
  logic solo_beat_valid;
  logic [AXI_DATA_W-1:0] solo_beat_data;
  logic solo_beat_pop;
  logic solo_job_end;
  cn_dma_pkg::cn_chunk_t solo_chunks[$];
  logic [AXI_DATA_W-1:0] solo_beats[$];
  logic [GLB_ROW_BITS-1:0] solo_expected[int];
  int solo_beat_pct = 100;
  bit solo_active = 0;
  int solo_pops = 0;
  int solo_ends = 0;
  longint solo_cycle = 0;
  longint solo_first_pop;
  longint solo_last_pop;
  logic [AXI_DATA_W-1:0] solo_block;  // beat of the last data chunk
  int solo_fill;  // bytes of that block taken, 0 when there is none

  cn_dma_realign u_solo_realign (
      .clk           (clk),
      .rst_n         (rst_n),
      .chunk_valid   (solo_chunk_valid),
      .chunk         (solo_chunk),
      .chunk_pop     (solo_chunk_pop),
      .beat_valid    (solo_beat_valid),
      .beat_data     (solo_beat_data),
      .beat_skip     (1'b0),
      .beat_pop      (solo_beat_pop),
      .direct_valid  (1'b0),
      .direct_data   ('0),
      .direct_row    ('0),
      .direct_pop    (),
      .poison        ('0),
      .hold          ('0),
      .job_busy      ('0),
      .end_allowed   (1'b1),
      .job_end       (solo_job_end),
      .glb_wr_valid  (solo_glb.wr_valid),
      .glb_wr_ready  (solo_glb.wr_ready),
      .glb_wr_addr   (solo_glb.wr_addr),
      .glb_wr_data   (solo_glb.wr_data),
      .glb_wr_lane_we(solo_glb.wr_lane_we),
      .glb_wr_idle   (solo_glb.wr_idle)
  );

  assign solo_glb.rd_valid = 1'b0;
  assign solo_glb.rd_row_valid = '0;
  assign solo_glb.rd_addr = '0;

  tb_dma_glb u_solo_glb (
      .clk  (clk),
      .rst_n(rst_n),
      .glb  (solo_glb)
  );

  always @(posedge clk) begin
    solo_cycle++;
    if (solo_chunk_valid && solo_chunk_pop) begin
      if (solo_chunk.kind != cn_dma_pkg::SPAN_END) begin
        if (solo_pops == 0) solo_first_pop = solo_cycle;
        solo_last_pop = solo_cycle;
        solo_pops++;
      end
      void'(solo_chunks.pop_front());
    end
    if (solo_beat_valid && solo_beat_pop) void'(solo_beats.pop_front());
    if (solo_job_end) solo_ends++;
  end

  always @(negedge clk) begin
    solo_chunk_valid <= rst_n && solo_chunks.size() != 0;
    solo_chunk <= solo_chunks.size() != 0 ? solo_chunks[0] : '0;
    solo_beat_valid <= rst_n && solo_beats.size() != 0 && solo_active && $urandom_range(99) < solo_beat_pct;
    solo_beat_data <= solo_beats.size() != 0 ? solo_beats[0] : '0;
  end

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // CHECKS
  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", message);
      `CN_STOP_ON_FAIL(passed, failed)
    end
  endfunction

  // MONITORS
  done_t done_log[$];
  done_t error_log[$];
  longint error_addr_log[$];
  ack_t ack_log[$];
  int read_done_count;
  int fetch_taken;
  int glb_writes;
  int glb_reads;
  longint cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (load.done) done_log.push_back('{int'(load.done_ctx), load.done_error});
      if (load.error) begin
        error_log.push_back('{int'(load.error_ctx), 1'b1});
        error_addr_log.push_back(longint'(load.error_addr));
      end
      if (store.read_done) read_done_count++;
      if (fetch.req_valid && fetch.req_ready) fetch_taken++;
      if (store.ack_done) ack_log.push_back('{store.ack_error, longint'(store.error_addr), store.error_code});
      for (int p = 0; p < 2; p++) if (glb.wr_valid[p] && glb.wr_ready[p]) glb_writes++;
      if (glb.rd_valid && glb.rd_ready) glb_reads++;
    end
  end

  // The first chunk of every run must find the realigner's partial row empty.
  int stale_starts = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_realign.pack && u_dut.u_realign.stage_first && u_dut.u_realign.partial != '0) begin
      if (stale_starts == 0) $display("run started on the partial row %h", u_dut.u_realign.partial);
      stale_starts <= stale_starts + 1;
    end
  end

  // REFERENCE MODEL
  logic [GLB_ROW_BITS-1:0] expected_rows[int];
  logic [7:0] expected_dram[longint];
  longint expected_ars[$];  // address and length packed as addr * 8 + len

  function automatic longint tile_offset(stream_t s, int tile[4]);
    longint offset;
    offset = longint'(tile[3]) * longint'(s.tile_stride3) * 256;
    for (int l = 0; l < 3; l++) offset += longint'(tile[l]) * longint'(s.tile_stride[l]);
    return offset;
  endfunction

  function automatic int tile_coord(int coord[4], int tile[4]);
    int sum;
    sum = 0;
    for (int l = 0; l < 4; l++) sum += tile[l] * coord[l];
    return sum;
  endfunction

  function automatic int run_row(stream_t s, int i2, int i3, bit half);
    int row;
    row = (s.glb_base + i2 * s.gstride2 + i3 * s.gstride3) & 32'h7fff;
    if (s.streaming && half) row ^= 1 << GLB_BANK_BIT;
    return row;
  endfunction

  // one job's blocks, deduplicated, then merged into bursts
  longint job_blocks[$];

  function automatic void note_block(longint block);
    if (job_blocks.size() == 0 || job_blocks[$] != block) job_blocks.push_back(block);
  endfunction

  function automatic void close_job_blocks();
    longint start;
    int len;
    bit open;
    open = 0;
    foreach (job_blocks[i]) begin
      longint b;
      b = job_blocks[i];
      if (open && b == start + len + 1 && len < 7 && b % 128 != 0) begin
        len++;
      end else begin
        if (open) expected_ars.push_back(start * 32 * 8 + len);
        open  = 1;
        start = b;
        len   = 0;
      end
    end
    if (open) expected_ars.push_back(start * 32 * 8 + len);
    job_blocks.delete();
  endfunction

  // one element's bytes, the pad value where it lies outside the extents
  function automatic void add_element(stream_t s, int i1, int i2, int i3, longint toff, int tc1, int tc2,
                                      ref byte unsigned run[$]);
    int c1;
    int c2;
    bit pad;
    longint a;
    c1  = s.origin1 + i1 + tc1;
    c2  = s.origin2 + i2 + tc2 + (s.slice ? 0 : i3 * s.coord2_stride3);
    pad = (s.extent1 != 0 && !(c1 >= 0 && c1 < s.extent1)) || (s.extent2 != 0 && !(c2 >= 0 && c2 < s.extent2));
    a   = (s.base + longint'(i1) * s.stride1 + longint'(i2) * s.stride2 + longint'(i3) * s.stride3 + toff) & ADDR_MASK;

    // bytes at or above the limit, and the element pad bytes, are padding
    for (int k = 0; k < s.elem; k++) begin
      bit past;
      past = (s.limit != 0 && a + k >= s.limit) || k >= s.elem - s.elem_pad;
      run.push_back(pad || past ? byte'(s.pad) : u_mem.read_byte(a + k));
      if (!pad && !past) note_block((a + k) >> 5);
    end
  endfunction

  // a run padded to whole rows from row on
  function automatic void add_run_rows(stream_t s, byte unsigned run[$], int row);
    while (run.size() % GLB_ROW_BYTES != 0) run.push_back(byte'(s.pad));
    for (int r = 0; r < run.size() / GLB_ROW_BYTES; r++) begin
      logic [GLB_ROW_BITS-1:0] data;
      for (int i = 0; i < GLB_ROW_BYTES; i++) data[8*i+:8] = run[GLB_ROW_BYTES*r+i];
      expected_rows[(row+r)&32'h7fff] = data;
    end
  endfunction

  function automatic void model_load_stream(stream_t s, int tile[4], bit half);
    longint toff;
    int tc1;
    int tc2;
    toff = tile_offset(s, tile);
    tc1  = tile_coord(s.coord1, tile);
    tc2  = tile_coord(s.coord2, tile);
    for (int i3 = 0; i3 < s.count3; i3++) begin
      for (int i2 = 0; i2 < s.count2; i2++) begin
        byte unsigned run[$];
        for (int i1 = 0; i1 < s.count1; i1++) add_element(s, i1, i2, i3, toff, tc1, tc2, run);
        add_run_rows(s, run, run_row(s, i2, i3, half));
      end
    end
  endfunction

  // level 3 innermost, every element a run of its own
  function automatic void model_slice_stream(stream_t s, int tile[4], bit half);
    longint toff;
    int tc1;
    int tc2;
    int elem_rows;
    toff = tile_offset(s, tile);
    tc1 = tile_coord(s.coord1, tile);
    tc2 = tile_coord(s.coord2, tile);
    elem_rows = (s.elem + GLB_ROW_BYTES - 1) / GLB_ROW_BYTES;
    for (int i2 = 0; i2 < s.count2; i2++) begin
      for (int i1 = 0; i1 < s.count1; i1++) begin
        for (int i3 = 0; i3 < s.count3; i3++) begin
          byte unsigned run[$];
          add_element(s, i1, i2, i3, toff, tc1, tc2, run);
          add_run_rows(s, run, run_row(s, i2, i3, half) + i1 * elem_rows);
        end
      end
    end
  endfunction

  function automatic void model_load_job(stream_t s[3], job_t j);
    for (int i = 0; i < 3; i++) begin
      if (s[i].enable && s[i].is_static == j.prologue) begin
        if (s[i].slice) model_slice_stream(s[i], j.tile, j.half);
        else model_load_stream(s[i], j.tile, j.half);
      end
    end
    close_job_blocks();
  endfunction

  function automatic void model_store_job(stream_t s, job_t j);
    longint toff;
    if (!s.enable) return;
    if (s.slice) begin
      model_slice_store(s, j);
      return;
    end
    toff = tile_offset(s, j.tile);
    for (int i3 = 0; i3 < s.count3; i3++) begin
      for (int i2 = 0; i2 < s.count2; i2++) begin
        int row;
        row = run_row(s, i2, i3, j.half);
        for (int i1 = 0; i1 < s.count1; i1++) begin
          longint a;
          a = (s.base + longint'(i1) * s.stride1 + longint'(i2) * s.stride2 + longint'(i3) * s.stride3 + toff) &
              ADDR_MASK;
          for (int k = 0; k < s.elem; k++) begin
            int offset;
            logic [GLB_ROW_BITS-1:0] data;
            offset = i1 * s.elem + k;
            data = u_glb.read_row((row + offset / GLB_ROW_BYTES) & 32'h7fff);
            expected_dram[a+k] = data[8*(offset%GLB_ROW_BYTES)+:8];
          end
        end
      end
    end
  endfunction

  // level 3 innermost, every element from byte 0 of rows of its own
  function automatic void model_slice_store(stream_t s, job_t j);
    longint toff;
    int elem_rows;
    toff = tile_offset(s, j.tile);
    elem_rows = (s.elem + GLB_ROW_BYTES - 1) / GLB_ROW_BYTES;
    for (int i2 = 0; i2 < s.count2; i2++) begin
      for (int i1 = 0; i1 < s.count1; i1++) begin
        for (int i3 = 0; i3 < s.count3; i3++) begin
          int row;
          longint a;
          row = run_row(s, i2, i3, j.half) + i1 * elem_rows;
          a = (s.base + longint'(i1) * s.stride1 + longint'(i2) * s.stride2 + longint'(i3) * s.stride3 + toff) &
              ADDR_MASK;
          for (int k = 0; k < s.elem; k++) begin
            logic [GLB_ROW_BITS-1:0] data;
            data = u_glb.read_row((row + k / GLB_ROW_BYTES) & 32'h7fff);
            expected_dram[a+k] = data[8*(k%GLB_ROW_BYTES)+:8];
          end
        end
      end
    end
  endfunction

  // A store that reads an uncorrectable row writes its pieces in walk order up
  // to the first piece holding a byte of the failing row pair. A piece is one
  // span (an element, or the whole run when stride 1 equals the element size)
  // cut at 32-byte DRAM blocks. Returns 1 when the job is cut.
  function automatic bit model_store_job_ecc(stream_t s, job_t j, int bad_row);
    longint toff;
    bit contiguous;
    int run_bytes;
    contiguous = s.stride1 == s.elem;
    run_bytes = s.count1 * s.elem;
    toff = tile_offset(s, j.tile);
    for (int i3 = 0; i3 < s.count3; i3++) begin
      for (int i2 = 0; i2 < s.count2; i2++) begin
        int row;
        row = run_row(s, i2, i3, j.half);
        for (int i1 = 0; i1 < (contiguous ? 1 : s.count1); i1++) begin
          longint a;
          int span;
          int k;
          a = (s.base + longint'(i1) * s.stride1 + longint'(i2) * s.stride2 + longint'(i3) * s.stride3 + toff) &
              ADDR_MASK;
          span = contiguous ? run_bytes : s.elem;
          k = 0;
          while (k < span) begin
            int piece;
            bit bad;
            piece = 32 - int'((a + k) % 32);
            if (piece > span - k) piece = span - k;
            bad = 0;
            for (int b = k; b < k + piece; b++) begin
              int offset;
              int pair;
              offset = i1 * s.elem + b;
              pair   = offset / 32;
              if (((row + 2 * pair) & 32'h7fff) == bad_row) bad = 1;
              if (((row + 2 * pair + 1) & 32'h7fff) == bad_row && run_bytes > 32 * pair + 16) bad = 1;
            end
            if (bad) return 1;
            for (int b = k; b < k + piece; b++) begin
              int offset;
              logic [GLB_ROW_BITS-1:0] data;
              offset = i1 * s.elem + b;
              data = u_glb.read_row((row + offset / GLB_ROW_BYTES) & 32'h7fff);
              expected_dram[a+b] = data[8*(offset%GLB_ROW_BYTES)+:8];
            end
            k += piece;
          end
        end
      end
    end
    return 0;
  endfunction

  // DESCRIPTOR WORDS
  function automatic logic [15:0][31:0] encode(stream_t s);
    logic [15:0][31:0] w;
    w = '0;
    w[0] = {16'(s.elem), 8'(s.pad), 4'(s.elem_pad), s.slice, s.streaming, s.is_static, s.enable};
    w[1] = s.base[31:0];
    w[2] = {8'(s.coord2_stride3), 1'b0, 15'(s.glb_base), s.base[39:32]};
    w[3] = {16'(s.count2), 16'(s.count1)};
    w[4] = {16'(s.gstride2), 16'(s.count3)};
    w[5] = {16'(s.tile_stride3), 16'(s.gstride3)};
    w[6] = s.stride1;
    w[7] = s.stride2;
    w[8] = s.stride3;
    w[9] = {16'(s.extent1), 16'(s.origin1)};
    w[10] = {16'(s.extent2), 16'(s.origin2)};
    for (int l = 0; l < 4; l++) begin
      w[11][8*l+:8] = 8'(s.coord1[l]);
      w[12][8*l+:8] = 8'(s.coord2[l]);
    end
    w[13] = s.tile_stride[0];
    w[14] = s.tile_stride[1];
    w[15] = s.tile_stride[2];
    return w;
  endfunction

  // DRIVERS
  task automatic configure(stream_t loads[3], stream_t st, bit do_load, bit do_store);
    logic [15:0][31:0] w;
    for (int i = 0; i < 4; i++) begin
      w = encode(i < 3 ? loads[i] : st);
      if (i == 3) begin
        // the read limits of the load streams
        for (int k = 0; k < 3; k++) w[9+k] = loads[k].limit[31:0];
        w[12] = {8'b0, loads[2].limit[39:32], loads[1].limit[39:32], loads[0].limit[39:32]};
      end
      for (int k = 0; k < 16; k++) begin
        @(negedge clk);
        cfg.valid = 1'b1;
        cfg.addr  = CFG_ADDR_W'(DW_LOAD_W + 16 * i + k);
        cfg.data  = w[k];
      end
    end
    // the rest of the bus carries other units' words, which the DMA must ignore
    for (int a = 0; a < CFG_WORDS; a++) begin
      if (a < DW_LOAD_W || a >= DW_STORE + STREAM_WORDS) begin
        @(negedge clk);
        cfg.valid = 1'b1;
        cfg.addr  = CFG_ADDR_W'(a);
        cfg.data  = $urandom();
        // pooling across row tiles would trim the store, which this testbench does not model
        if (a == DW_FLAGS) cfg.data[23] = 1'b0;
      end
    end
    @(negedge clk);
    cfg.valid = 1'b0;
    cfg.commit_load = do_load;
    cfg.commit_store = do_store;
    @(negedge clk);
    cfg.commit_load  = 1'b0;
    cfg.commit_store = 1'b0;
  endtask

  task automatic push_load(job_t j);
    @(negedge clk);
    load.job_valid = 1'b1;
    load.job_prologue = j.prologue;
    for (int l = 0; l < 4; l++) load.job_tile[l] = 8'(j.tile[l]);
    load.job_half = j.half;
    load.job_ctx  = RING_ID_W'(j.ctx);
    while (!load.job_ready) @(negedge clk);
    @(negedge clk);
    load.job_valid = 1'b0;
  endtask

  task automatic push_store(job_t j);
    @(negedge clk);
    store.job_valid = 1'b1;
    for (int l = 0; l < 4; l++) store.job_tile[l] = 8'(j.tile[l]);
    store.job_half = j.half;
    store.job_ctx  = RING_ID_W'(j.ctx);
    while (!store.job_ready) @(negedge clk);
    @(negedge clk);
    store.job_valid = 1'b0;
  endtask

  task automatic wait_loads(int count, int limit, string what);
    int waited;
    waited = 0;
    while (done_log.size() < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(done_log.size() >= count, $sformatf("%s: %0d of %0d load jobs done", what, done_log.size(), count));
  endtask

  task automatic wait_acks(int count, int limit, string what);
    int waited;
    waited = 0;
    while (ack_log.size() < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(ack_log.size() >= count, $sformatf("%s: %0d of %0d store jobs acknowledged", what, ack_log.size(), count));
  endtask

  task automatic wait_idle(int limit, string what);
    int waited;
    waited = 0;
    while (!(load.idle && store.idle) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    check(load.idle && store.idle, $sformatf("%s: engines idle", what));
  endtask

  function automatic void clear_expected();
    expected_rows.delete();
    expected_dram.delete();
    expected_ars.delete();
    done_log.delete();
    error_log.delete();
    error_addr_log.delete();
    ack_log.delete();
    read_done_count = 0;
    u_mem.clear_stats();
    u_glb.touched.delete();
  endfunction

  function automatic void check_rows(string what);
    int bad;
    bad = 0;
    foreach (expected_rows[r]) begin
      if (u_glb.read_row(r) !== expected_rows[r]) begin
        if (bad < 4) $display("%s: row %h is %h, expected %h", what, r, u_glb.read_row(r), expected_rows[r]);
        bad++;
      end
    end
    check(bad == 0, $sformatf("%s: %0d of %0d GLB rows differ", what, bad, expected_rows.size()));
  endfunction

  function automatic void check_no_stray_rows(string what);
    int stray;
    stray = 0;
    foreach (u_glb.touched[r]) begin
      if (!expected_rows.exists(r)) begin
        if (stray < 4) $display("%s: stray write to row %h", what, r);
        stray++;
      end
    end
    check(stray == 0, $sformatf("%s: %0d GLB rows written outside the streams", what, stray));
  endfunction

  function automatic void check_ars(string what);
    int bad;
    bad = 0;
    if (u_mem.tile_ars.size() != expected_ars.size()) bad++;
    foreach (expected_ars[i]) begin
      if (i < u_mem.tile_ars.size()) begin
        if (u_mem.tile_ars[i].addr * 8 + u_mem.tile_ars[i].len != expected_ars[i]) begin
          if (bad < 4)
            $display(
                "%s: burst %0d is %h+%0d, expected %h+%0d",
                what,
                i,
                u_mem.tile_ars[i].addr,
                u_mem.tile_ars[i].len,
                expected_ars[i] / 8,
                expected_ars[i] % 8
            );
          bad++;
        end
      end
    end
    check(bad == 0, $sformatf(
          "%s: %0d tile bursts, %0d expected, %0d differ", what, u_mem.tile_ars.size(), expected_ars.size(), bad));
  endfunction

  function automatic void check_dram(string what);
    int bad;
    int stray;
    bad   = 0;
    stray = 0;
    foreach (expected_dram[a]) begin
      if (u_mem.read_byte(a) !== expected_dram[a]) begin
        if (bad < 4) $display("%s: byte %h is %h, expected %h", what, a, u_mem.read_byte(a), expected_dram[a]);
        bad++;
      end
    end
    foreach (u_mem.written[a]) begin
      if (!expected_dram.exists(a)) begin
        if (stray < 4) $display("%s: stray write to %h", what, a);
        stray++;
      end
    end
    check(bad == 0, $sformatf("%s: %0d of %0d DRAM bytes differ", what, bad, expected_dram.size()));
    check(stray == 0, $sformatf("%s: %0d bytes written outside the elements", what, stray));
  endfunction

  // RANDOM STREAMS
  function automatic int range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic stream_t idle_stream();
    stream_t s;
    s = '{default: 0, coord1: '{0, 0, 0, 0}, coord2: '{0, 0, 0, 0}, tile_stride: '{0, 0, 0}};
    s.elem = 1;
    s.count1 = 1;
    s.count2 = 1;
    s.count3 = 1;
    return s;
  endfunction

  // blocks of two whole rows, one node apart, that leave the reorder buffer out of order
  function automatic stream_t direct_stream(int count3, longint base, int tile_stride);
    stream_t s;
    s = idle_stream();
    s.enable = 1;
    s.streaming = 1;
    s.elem = 8;
    s.count1 = 4;
    s.stride1 = 8;
    s.count2 = 8;
    s.stride2 = 32;
    s.gstride2 = 4096;
    s.count3 = count3;
    s.stride3 = 256;
    s.gstride3 = 2;
    s.base = base;
    s.tile_stride[0] = tile_stride;
    return s;
  endfunction

  function automatic stream_t random_load(int index);
    stream_t s;
    int rows;
    s = idle_stream();
    s.enable = 1;
    s.is_static = $urandom_range(3) == 0;
    s.streaming = $urandom_range(1);
    s.pad = range(0, 255);
    s.elem = $urandom_range(3) == 0 ? range(17, 70) : range(1, 16);
    if (s.elem > 1 && $urandom_range(2) == 0) s.elem_pad = range(1, s.elem > 16 ? 15 : s.elem - 1);
    s.count1 = range(1, 12);
    s.count2 = range(1, 5);
    s.count3 = range(1, 3);
    case ($urandom_range(
        3
    ))
      0: s.stride1 = s.elem;
      1: s.stride1 = s.elem * range(2, 3);
      2: s.stride1 = range(-40, 40);
      default: s.stride1 = s.elem + range(0, 9);
    endcase
    s.stride2 = $urandom_range(3) == 0 ? range(-600, 600) : s.count1 * s.stride1 + range(0, 70);
    s.stride3 = range(-3000, 3000);
    s.base = 64'h10_0000 + longint'(index) * 64'h4_0000 + longint'($urandom_range(8191));
    for (int l = 0; l < 3; l++) s.tile_stride[l] = range(-700, 700);
    s.tile_stride3 = range(-2, 2);
    if ($urandom_range(1)) begin
      s.extent1 = range(1, 14);
      s.origin1 = range(-4, 3);
      for (int l = 0; l < 4; l++) s.coord1[l] = range(-2, 2);
    end
    if ($urandom_range(2) == 0) begin
      s.extent2 = range(1, 5);
      s.origin2 = range(-2, 2);
      for (int l = 0; l < 4; l++) s.coord2[l] = range(-1, 1);
      if ($urandom_range(1)) s.coord2_stride3 = range(-3, 3);
    end
    rows = (s.count1 * s.elem + 15) / 16;
    s.gstride2 = $urandom_range(1) ? rows + range(0, 2) : 2048 + range(0, 3);
    s.gstride3 = s.count2 * (rows + 3) + range(0, 4);
    s.glb_base = index * 4096 + range(0, 300);
    return s;
  endfunction

  // stores never overlap in DRAM, so the order of their bytes does not matter
  function automatic stream_t random_store();
    stream_t s;
    int rows;
    s = idle_stream();
    s.enable = 1;
    s.streaming = $urandom_range(1);
    s.elem = $urandom_range(3) == 0 ? range(17, 70) : range(1, 16);
    s.count1 = range(1, 12);
    s.count2 = range(1, 5);
    s.count3 = range(1, 3);
    s.stride1 = $urandom_range(1) ? s.elem : s.elem + range(1, 9);
    s.stride2 = s.count1 * s.stride1 + range(0, 70);
    s.stride3 = s.count2 * s.stride2 + range(0, 200);
    s.base = 64'h80_0000 + longint'($urandom_range(8191));
    s.tile_stride[0] = s.count3 * s.stride3 + range(0, 100);
    s.tile_stride[1] = 4 * s.tile_stride[0];
    s.tile_stride[2] = 4 * s.tile_stride[1];
    s.tile_stride3 = 0;
    rows = (s.count1 * s.elem + 15) / 16;
    s.gstride2 = rows + range(0, 2);
    s.gstride3 = s.count2 * s.gstride2 + range(0, 3);
    s.glb_base = STORE_ROWS + range(0, 300);
    return s;
  endfunction

  function automatic job_t random_job(bit prologue, int ctx);
    job_t j;
    j.prologue = prologue;
    for (int l = 0; l < 4; l++) j.tile[l] = prologue ? 0 : range(0, 3);
    j.half = $urandom_range(1);
    j.ctx  = ctx;
    return j;
  endfunction

  function automatic void fill_glb(int first, int count);
    for (int r = first; r < first + count; r++) begin
      logic [GLB_ROW_BITS-1:0] data;
      for (int i = 0; i < 4; i++) data[32*i+:32] = $urandom;
      u_glb.rows[r&32'h7fff] = data;
    end
  endfunction

  function automatic void set_pressure(int percent);
    u_mem.ar_pct = percent;
    u_mem.r_pct  = percent;
    u_mem.aw_pct = percent;
    u_mem.w_pct  = percent;
    u_mem.b_pct  = percent;
    u_glb.wr_pct = percent;
    u_glb.rd_pct = percent;
  endfunction

  // TESTS
  task automatic test_directed();
    stream_t s[3];
    stream_t st;
    job_t j;
    clear_expected();
    s[0] = idle_stream();
    s[1] = idle_stream();
    s[2] = idle_stream();
    st = idle_stream();

    // aligned rows, then a stride-2 gather with padding on the odd right edge
    s[0].enable = 1;
    s[0].elem = 16;
    s[0].count1 = 4;
    s[0].count2 = 3;
    s[0].stride1 = 16;
    s[0].stride2 = 64;
    s[0].base = 64'h2_0000;
    s[0].gstride2 = 4;
    s[0].glb_base = 100;
    s[1].enable = 1;
    s[1].elem = 3;
    s[1].pad = 8'h5A;
    s[1].count1 = 5;
    s[1].count2 = 4;
    s[1].count3 = 2;
    s[1].stride1 = 6;
    s[1].stride2 = 7 * 3 * 2;
    s[1].stride3 = 7 * 3 * 2 * 4;
    s[1].origin1 = -1;
    s[1].extent1 = 7;
    s[1].origin2 = -1;
    s[1].extent2 = 7;
    s[1].coord1[0] = 8;
    s[1].coord2[1] = 4;
    s[1].tile_stride[0] = 8 * 3;
    s[1].tile_stride[1] = 4 * 7 * 3;
    s[1].base = 64'h3_0000 - 3 - 21;
    s[1].gstride2 = 1;
    s[1].gstride3 = 2048 + 8;
    s[1].glb_base = 4096 + 17;
    configure(s, st, 1, 1);
    for (int t = 0; t < 2; t++) begin
      j = '{prologue: 0, tile: '{t, t, 0, 0}, half: 0, ctx: 0};
      model_load_job(s, j);
      push_load(j);
    end
    wait_loads(2, 20000, "directed");
    check(done_log.size() == 2 && !done_log[0].error && !done_log[1].error, "directed: clean completions");
    wait_idle(2000, "directed");
    check_rows("directed");
    check_ars("directed");
  endtask

  task automatic test_random_loads(int rounds, int pressure);
    for (int round = 0; round < rounds; round++) begin
      stream_t s[3];
      stream_t st;
      job_t jobs[$];
      string name;
      name = $sformatf("random load %0d", round);
      clear_expected();
      set_pressure(pressure);
      for (int i = 0; i < 3; i++) s[i] = $urandom_range(3) == 0 ? idle_stream() : random_load(i);
      st = idle_stream();
      configure(s, st, 1, 0);
      jobs.push_back(random_job(1, 1));
      for (int n = range(1, 4); n > 0; n--) jobs.push_back(random_job(0, 1));
      foreach (jobs[i]) model_load_job(s, jobs[i]);
      foreach (jobs[i]) push_load(jobs[i]);
      wait_loads(jobs.size(), 100000, name);
      check(done_log.size() == jobs.size(), $sformatf("%s: one done per job", name));
      foreach (done_log[i]) check(done_log[i].ctx == 1 && !done_log[i].error, $sformatf("%s: done fields", name));
      wait_idle(5000, name);
      check_rows(name);
      check_no_stray_rows(name);
      check_ars(name);
    end
  endtask

  // loads of two contexts and stores together, with back-pressure everywhere
  task automatic test_mixed(int rounds);
    for (int round = 0; round < rounds; round++) begin
      stream_t s[3];
      stream_t st;
      job_t loads[$];
      job_t stores[$];
      string name;
      name = $sformatf("mixed %0d", round);
      clear_expected();
      set_pressure(range(40, 90));
      for (int i = 0; i < 3; i++) s[i] = random_load(i);
      st = random_store();
      fill_glb(STORE_ROWS, 4096);
      configure(s, st, 1, 1);
      loads.push_back(random_job(1, 0));
      for (int n = range(2, 6); n > 0; n--) loads.push_back(random_job(0, $urandom_range(1)));
      for (int n = range(1, 3); n > 0; n--) stores.push_back(random_job(0, 2));
      foreach (loads[i]) model_load_job(s, loads[i]);
      foreach (stores[i]) model_store_job(st, stores[i]);
      fork
        foreach (loads[i]) push_load(loads[i]);
        foreach (stores[i]) push_store(stores[i]);
      join
      wait_loads(loads.size(), 200000, name);
      wait_acks(stores.size(), 200000, name);
      foreach (done_log[i]) begin
        check(done_log[i].ctx == loads[i].ctx && !done_log[i].error, $sformatf("%s: done %0d in job order", name, i));
      end
      check(read_done_count == stores.size(), $sformatf("%s: one read_done per store", name));
      wait_idle(5000, name);
      check_rows(name);
      check_no_stray_rows(name);
      check_ars(name);
      check_dram(name);
    end
  endtask

  task automatic test_random_stores(int rounds, int pressure);
    for (int round = 0; round < rounds; round++) begin
      stream_t s[3];
      stream_t st;
      job_t jobs[$];
      string name;
      name = $sformatf("random store %0d", round);
      clear_expected();
      set_pressure(pressure);
      for (int i = 0; i < 3; i++) s[i] = idle_stream();
      st = random_store();
      fill_glb(STORE_ROWS, 4096);
      configure(s, st, 0, 1);
      for (int n = range(1, 3); n > 0; n--) jobs.push_back(random_job(0, 2));
      foreach (jobs[i]) model_store_job(st, jobs[i]);
      foreach (jobs[i]) push_store(jobs[i]);
      wait_acks(jobs.size(), 100000, name);
      check(read_done_count == jobs.size(), $sformatf("%s: one read_done per job", name));
      foreach (ack_log[i]) check(!ack_log[i].error, $sformatf("%s: no write error", name));
      wait_idle(5000, name);
      check_dram(name);
    end
  endtask

  // A save and a restore walk the stream given with the job, whatever the
  // committed streams of the layer. Both banks of a node's rows go to one
  // 32-byte block per row, as the save area does. The jobs of several nodes
  // go back to back, and the bases of the given stream change right after
  // each accept.
  task automatic test_save_restore(int rounds);
    for (int round = 0; round < rounds; round++) begin
      stream_t s[3];
      stream_t st;
      stream_t area[$];
      stream_t other;
      job_t j;
      string name;
      int words;
      int nodes;
      longint base;
      name = $sformatf("save and restore %0d", round);
      clear_expected();
      set_pressure(50);
      for (int i = 0; i < 3; i++) s[i] = random_load(i);
      st = random_store();
      configure(s, st, 1, 1);
      words = range(1, 40);
      nodes = range(1, 3);
      base = 64'h90_0000 + 32 * longint'($urandom_range(1023));
      for (int n = 0; n < nodes; n++) begin
        stream_t a;
        a = idle_stream();
        a.enable = 1;
        a.elem = 16;
        a.count2 = 2;
        a.count3 = words;
        a.stride1 = 16;
        a.stride2 = 16;
        a.stride3 = 32;
        a.gstride2 = 2048;
        a.gstride3 = 1;
        a.base = base + longint'(32 * words * n);
        a.glb_base = (2 * n + round % 2) * 4096 + range(0, 2047 - words);
        fill_glb(a.glb_base, words);
        fill_glb(a.glb_base + 2048, words);
        area.push_back(a);
      end
      other = area[0];
      other.base = 64'hF0_0000;
      other.glb_base = 7 * 4096;
      j = random_job(0, 3);
      j.tile = '{0, 0, 0, 0};
      j.half = 1'b0;

      // save
      foreach (area[n]) model_store_job(area[n], j);
      @(negedge clk);
      store.job_save = 1'b1;
      foreach (area[n]) begin
        store.save_cfg = decode_stream(encode(area[n]));
        push_store(j);
      end
      store.save_cfg = decode_stream(encode(other));
      wait_acks(nodes, 100000, name);
      store.job_save = 1'b0;
      check(read_done_count == nodes && ack_log.size() == nodes, $sformatf("%s: one save job per node", name));
      foreach (ack_log[i]) check(!ack_log[i].error, $sformatf("%s: save without error", name));
      wait_idle(5000, name);
      check_dram(name);

      // restore into cleared rows
      foreach (area[n]) begin
        for (int w = 0; w < words; w++) begin
          u_glb.rows[(area[n].glb_base+w)&32'h7fff] = '0;
          u_glb.rows[(area[n].glb_base+2048+w)&32'h7fff] = '0;
        end
      end
      u_glb.touched.delete();
      foreach (area[n]) begin
        model_load_stream(area[n], j.tile, 1'b0);
        close_job_blocks();
      end
      @(negedge clk);
      load.job_restore = 1'b1;
      foreach (area[n]) begin
        load.restore_cfg = decode_stream(encode(area[n]));
        push_load(j);
      end
      load.restore_cfg = decode_stream(encode(other));
      wait_loads(nodes, 100000, name);
      load.job_restore = 1'b0;
      check(done_log.size() == nodes, $sformatf("%s: one restore per node", name));
      foreach (done_log[i]) check(done_log[i].ctx == 3 && !done_log[i].error, $sformatf("%s: restore done", name));
      wait_idle(5000, name);
      check_rows(name);
      check_no_stray_rows(name);
      check_ars(name);
    end
  endtask

  // R beats of tile loads per cycle from the first to the last
  function automatic real tile_read_rate();
    return real'(u_mem.tile_beats) / real'(u_mem.last_tile_beat - u_mem.first_tile_beat + 1);
  endfunction

  // loads and stores together at full rate
  task automatic test_rate();
    stream_t s[3];
    stream_t st;
    real r_rate;
    real w_rate;
    clear_expected();
    // The rate tests start from draws of their own, so their figures do not move with the tests before
    // them.
    void'($urandom(seed * 4 + 1));
    set_pressure(100);
    for (int i = 0; i < 3; i++) s[i] = idle_stream();
    s[0].enable = 1;
    s[0].elem = 64;
    s[0].count2 = 2;
    s[0].count3 = 512;
    s[0].stride1 = 64;
    s[0].stride2 = 64;
    s[0].stride3 = 128;
    s[0].gstride2 = 2048;
    s[0].gstride3 = 4;
    s[0].base = 64'h40_0000;
    s[0].tile_stride[0] = 65536;
    st = s[0];
    st.base = 64'h100_0000;
    st.glb_base = 4096;
    fill_glb(4096, 4096);
    configure(s, st, 1, 1);
    for (int t = 0; t < 8; t++) begin
      job_t j;
      j = '{prologue: 0, tile: '{t, 0, 0, 0}, half: 0, ctx: 0};
      model_load_job(s, j);
      model_store_job(st, j);
    end
    fork
      for (int t = 0; t < 8; t++) push_load('{prologue: 0, tile: '{t, 0, 0, 0}, half: 0, ctx: 0});
      for (int t = 0; t < 8; t++) push_store('{prologue: 0, tile: '{t, 0, 0, 0}, half: 0, ctx: 0});
    join
    wait_loads(8, 200000, "rate");
    wait_acks(8, 200000, "rate");
    wait_idle(5000, "rate");
    r_rate = tile_read_rate();
    w_rate = real'(u_mem.w_beats) / real'(u_mem.last_w_beat - u_mem.first_w_beat + 1);
    $display("rate: %0d R beats at %0.3f per cycle, %0d W beats at %0.3f per cycle, %0d reads in flight at most",
             u_mem.tile_beats, r_rate, u_mem.w_beats, w_rate, u_mem.max_outstanding);
    check(r_rate >= 0.9, "rate: R beats per cycle at least 0.9");
    check(w_rate >= 0.9, "rate: W beats per cycle at least 0.9");
    check(u_mem.max_outstanding >= 32, "rate: reads overlap");
    check(u_mem.interleaves > 0, "rate: R beats of different IDs interleaved");
    check_rows("rate");
    check_dram("rate");
    check_ars("rate");
  endtask

  // Blocks that each fill two whole rows, one node apart, go from the reorder buffer straight to the GLB, so a
  // slow read holds up only its own slot.
  task automatic test_rate_direct();
    stream_t s[3];
    stream_t st;
    real r_rate;
    clear_expected();
    void'($urandom(seed * 4 + 2));
    set_pressure(100);
    for (int i = 0; i < 3; i++) s[i] = idle_stream();
    s[0] = direct_stream(128, 64'h80_0000, 32768);
    st = idle_stream();
    configure(s, st, 1, 0);
    for (int t = 0; t < 8; t++) model_load_job(s, '{prologue: 0, tile: '{t, 0, 0, 0}, half: t % 2, ctx: 0});
    for (int t = 0; t < 8; t++) push_load('{prologue: 0, tile: '{t, 0, 0, 0}, half: t % 2, ctx: 0});
    wait_loads(8, 200000, "direct rate");
    wait_idle(5000, "direct rate");
    r_rate = tile_read_rate();
    $display("direct rate: %0d R beats at %0.3f per cycle, %0d reads in flight at most", u_mem.tile_beats, r_rate,
             u_mem.max_outstanding);
    check(r_rate >= 0.95, "direct rate: R beats per cycle at least 0.95");
    check_rows("direct rate");
    check_no_stray_rows("direct rate");
    check_ars("direct rate");
  endtask

  // an error on one context while another context's reads are in flight
  task automatic test_read_error();
    stream_t s[3];
    stream_t st;
    job_t good;
    job_t bad;
    longint error_block;
    longint burst_addr;
    clear_expected();
    set_pressure(80);
    for (int i = 0; i < 3; i++) s[i] = idle_stream();
    s[0].enable = 1;
    s[0].streaming = 1;
    s[0].elem = 32;
    s[0].count1 = 2;
    s[0].count2 = 16;
    s[0].count3 = 2;
    s[0].stride1 = 32;
    s[0].stride2 = 64;
    s[0].stride3 = 1024;
    s[0].gstride2 = 4;
    s[0].gstride3 = 64;
    s[0].base = 64'h60_0000;
    s[0].tile_stride[0] = 8192;
    st = idle_stream();
    configure(s, st, 1, 0);
    bad = '{prologue: 0, tile: '{0, 0, 0, 0}, half: 0, ctx: 1};
    good = '{prologue: 0, tile: '{1, 0, 0, 0}, half: 1, ctx: 2};
    error_block = (64'h60_0000 + 1024 + 5 * 64) >> 5;
    u_mem.error_lo.push_back(error_block * 32);
    u_mem.error_hi.push_back(error_block * 32 + 32);
    model_load_job(s, bad);
    expected_rows.delete();
    model_load_job(s, good);
    burst_addr = -1;
    foreach (expected_ars[i]) begin
      longint a;
      a = expected_ars[i] / 8;
      if (a <= error_block * 32 && error_block * 32 < a + 32 * (expected_ars[i] % 8 + 1)) burst_addr = a;
    end
    fork
      push_load(bad);
      begin
        repeat (20) @(posedge clk);
        push_load(good);
      end
    join
    wait_loads(2, 50000, "read error");
    check(error_log.size() == 1, $sformatf("read error: %0d error pulses, expected one", error_log.size()));
    if (error_log.size() != 0) begin
      check(error_log[0].ctx == 1, "read error: error names context 1");
      check(error_addr_log[0] == burst_addr, $sformatf(
            "read error: address %h, expected burst %h", error_addr_log[0], burst_addr));
    end
    if (done_log.size() == 2) begin
      check(done_log[0].ctx == 1 && done_log[0].error, "read error: failing job done with done_error");
      check(done_log[1].ctx == 2 && !done_log[1].error, "read error: other context done cleanly");
    end
    check(u_mem.interleaves > 0, "read error: R beats of different IDs interleaved");
    wait_idle(5000, "read error");
    check_rows("read error, other context");
    u_mem.error_lo.delete();
    u_mem.error_hi.delete();
  endtask

  // discard of a context with reads in flight, followed by a job of another context
  task automatic test_discard();
    stream_t s[3];
    stream_t st;
    job_t victim;
    job_t next;
    int in_flight;
    clear_expected();
    set_pressure(90);
    for (int i = 0; i < 3; i++) s[i] = idle_stream();
    s[0].enable = 1;
    s[0].elem = 64;
    s[0].count2 = 64;
    s[0].count3 = 2;
    s[0].stride1 = 64;
    s[0].stride2 = 64;
    s[0].stride3 = 4096;
    s[0].gstride2 = 4;
    s[0].gstride3 = 256;
    s[0].base = 64'h70_0000;
    s[0].tile_stride[0] = 16384;
    s[0].glb_base = 2 * 4096;
    st = idle_stream();
    configure(s, st, 1, 0);
    victim = '{prologue: 0, tile: '{0, 0, 0, 0}, half: 0, ctx: 3};
    next   = '{prologue: 0, tile: '{1, 0, 0, 0}, half: 0, ctx: 0};

    // the victim's first read fails, before or after the discard, and is reported against context 3 only
    u_mem.error_lo.push_back(64'h70_0000);
    u_mem.error_hi.push_back(64'h70_0020);
    push_load(victim);
    victim.tile[0] = 2;
    push_load(victim);
    repeat (150) @(posedge clk);
    in_flight = u_mem.outstanding;
    @(negedge clk);
    load.discard = 1'b1;
    load.discard_ctx = 2'd3;
    @(negedge clk);
    load.discard = 1'b0;
    check(in_flight > 0, "discard: reads in flight at the discard");
    model_load_job(s, next);
    push_load(next);
    wait_loads(1, 50000, "discard");
    repeat (500) @(posedge clk);
    check(done_log.size() == 1, $sformatf("discard: %0d done pulses, expected only the new job", done_log.size()));
    if (done_log.size() != 0) check(done_log[0].ctx == 0 && !done_log[0].error, "discard: new job done cleanly");
    check(error_log.size() == 1 && error_log[0].ctx == 3 && error_addr_log[0] == 64'h70_0000, $sformatf(
          "discard: %0d error pulses, expected one for context 3", error_log.size()));
    wait_idle(5000, "discard");
    check_rows("discard, new job");
    u_mem.error_lo.delete();
    u_mem.error_hi.delete();
  endtask

  // CUT RUNS
  // A layer's loads are poisoned in the middle of unaligned runs, by a read error or by a discard of its context,
  // and a load of a new layer follows on the same engine. Rows of the new layer must hold its own bytes only.
  function automatic stream_t cut_stream(bit wide, longint base);
    stream_t s;
    int rows;
    s = idle_stream();
    s.enable = 1;
    s.streaming = 1;
    s.pad = range(0, 255);
    if (wide) begin
      s.elem = 23;
      s.stride1 = 23 + range(0, 4);
      s.count1 = 5;
      s.count2 = range(4, 12);
    end else begin
      s.elem = 16;
      s.stride1 = 16 + range(0, 4);
      s.count1 = range(2, 5);
      s.count2 = 2;
    end
    s.count3 = 2;
    s.stride2 = s.count1 * s.stride1 + range(0, 40);
    s.stride3 = s.count2 * s.stride2 + range(0, 100);
    s.base = base + longint'(range(1, 15)) + 16 * longint'($urandom_range(1));
    s.tile_stride[0] = s.count3 * s.stride3 + range(0, 64);
    rows = (s.count1 * s.elem + 15) / 16;
    s.gstride2 = rows;
    s.gstride3 = s.count2 * rows;
    s.glb_base = range(0, 8);
    return s;
  endfunction

  task automatic test_cut_runs(int rounds);
    for (int round = 0; round < rounds; round++) begin
      stream_t s[3];
      stream_t st;
      job_t jobs[$];
      job_t fresh;
      bit discard;
      bit wide;
      int tiles;
      int victim;
      longint error_addr;
      string cause;
      string name;
      discard = round % 2;
      wide = (round / 2) % 2;
      cause = discard ? "discard" : "read error";
      name = $sformatf("cut run %0d (%s, %0d-byte elements)", round, cause, wide ? 23 : 16);
      clear_expected();
      set_pressure(80);
      st = idle_stream();

      // OLD LAYER
      // a streaming unaligned stream per tile and a static one of 14-byte elements
      for (int i = 0; i < 3; i++) s[i] = idle_stream();
      s[0] = cut_stream(wide, 64'h20_0000);
      s[1].enable = 1;
      s[1].is_static = 1;
      s[1].elem = 14;
      s[1].count1 = range(2, 5);
      s[1].stride1 = 14 + range(0, 3);
      s[1].count2 = 2;
      s[1].stride2 = s[1].count1 * s[1].stride1 + range(0, 20);
      s[1].base = 64'h28_0000 + longint'(range(1, 31));
      s[1].gstride2 = (s[1].count1 * 14 + 15) / 16;
      s[1].glb_base = 256 + range(0, 8);
      configure(s, st, 1, 0);
      tiles = range(2, 4);
      jobs.push_back('{prologue: 1, tile: '{0, 0, 0, 0}, half: 0, ctx: 2});
      for (int t = 0; t < tiles; t++) jobs.push_back('{prologue: 0, tile: '{t, 0, 0, 0}, half: t % 2, ctx: 2});

      // the failing block lies inside an element of a run of one tile
      victim = range(0, tiles - 1);
      error_addr = (s[0].base + longint'(victim) * s[0].tile_stride[0] +
                    longint'(range(0, s[0].count1 - 1)) * s[0].stride1 + longint'(range(0, 1)) * s[0].stride2 +
                    longint'(range(0, 1)) * s[0].stride3 + longint'(range(0, s[0].elem - 1))) & ~longint'(31);
      if (!discard) begin
        u_mem.error_lo.push_back(error_addr);
        u_mem.error_hi.push_back(error_addr + 32);
      end
      foreach (jobs[i]) push_load(jobs[i]);
      if (discard) begin
        int held;
        held = 0;

        // the discard lands while the realigner waits with part of a row
        repeat (range(100, 1500)) @(posedge clk);
        for (int waited = 0; waited < 5000 && held < 2; waited++) begin
          @(posedge clk);
          held = u_dut.u_realign.fill != '0 ? held + 1 : 0;
        end
        @(negedge clk);
        load.discard = 1'b1;
        load.discard_ctx = 2'd2;
        @(negedge clk);
        load.discard = 1'b0;
      end else begin
        wait_loads(jobs.size(), 100000, name);
        check(error_log.size() == 1 && error_log[0].ctx == 2, $sformatf("%s: one error pulse, for context 2", name));
        wait_idle(5000, name);
        u_mem.error_lo.delete();
        u_mem.error_hi.delete();
        clear_expected();
      end

      // NEW LAYER
      // unaligned elements with pad bytes into row 0, then 16-byte rows from aligned addresses
      for (int i = 0; i < 3; i++) s[i] = idle_stream();
      s[0].enable = 1;
      s[0].is_static = 1;
      s[0].pad = range(0, 255);
      if ($urandom_range(1)) begin
        s[0].elem = 23;
        s[0].elem_pad = range(0, 5);
      end else begin
        s[0].elem = 11;
        s[0].elem_pad = 3;
      end
      s[0].count1 = 3;
      s[0].stride1 = s[0].elem + range(0, 5);
      s[0].base = 64'h30_0000 + longint'(range(1, 31));
      s[1].enable = 1;
      s[1].is_static = 1;
      s[1].elem = 16;
      s[1].count2 = 12;
      s[1].stride2 = 16;
      s[1].gstride2 = 1;
      s[1].base = 64'h31_0000;
      s[1].glb_base = 16;
      configure(s, st, 1, 0);
      fresh = '{prologue: 1, tile: '{0, 0, 0, 0}, half: 0, ctx: 0};
      model_load_job(s, fresh);
      push_load(fresh);
      begin
        int waited;
        waited = 0;
        while (!(done_log.size() != 0 && done_log[$].ctx == 0) && waited < 100000) begin
          @(posedge clk);
          waited++;
        end
      end
      check(done_log.size() != 0 && done_log[$].ctx == 0 && !done_log[$].error, $sformatf(
            "%s: new layer done cleanly", name));
      wait_idle(5000, name);
      check_rows(name);
    end
  endtask

  task automatic test_random_slice_loads(int rounds, int pressure);
    for (int round = 0; round < rounds; round++) begin
      stream_t s[3];
      string name;
      name = $sformatf("random slice load %0d", round);
      clear_expected();
      set_pressure(pressure);
      for (int i = 0; i < 3; i++) begin
        int rows;
        s[i] = random_load(i);
        s[i].slice = $urandom_range(3) != 0;
        if (s[i].slice) begin
          rows = s[i].count1 * ((s[i].elem + 15) / 16);
          s[i].gstride2 = rows + range(0, 2);
          s[i].gstride3 = $urandom_range(1) ? s[i].count2 * (rows + 3) + range(0, 4) : 4096;
        end
      end
      run_load_jobs(s, name);
    end
  endtask

  // One context-1 job and one or two more on the given streams, checked row by row
  task automatic run_load_jobs(stream_t s[3], string name);
    stream_t st;
    job_t jobs[$];
    st = idle_stream();
    configure(s, st, 1, 0);
    jobs.push_back(random_job(1, 1));
    for (int n = range(1, 3); n > 0; n--) jobs.push_back(random_job(0, 1));
    foreach (jobs[i]) model_load_job(s, jobs[i]);
    foreach (jobs[i]) push_load(jobs[i]);
    wait_loads(jobs.size(), 100000, name);
    foreach (done_log[i]) check(done_log[i].ctx == 1 && !done_log[i].error, $sformatf("%s: done fields", name));
    wait_idle(5000, name);
    check_rows(name);
    check_no_stray_rows(name);
    check_ars(name);
  endtask

  // Input rows of a 3 x 3 depthwise layer with 128 channels in 16-byte slices, one slice per node and one padded
  // pixel on either side. Each pixel is read once, and the reads are full bursts.
  task automatic test_slice_rate();
    stream_t s[3];
    stream_t st;
    int beats;
    real r_rate;
    clear_expected();
    void'($urandom(seed * 4 + 3));
    set_pressure(100);
    for (int i = 0; i < 3; i++) s[i] = idle_stream();
    s[1].enable = 1;
    s[1].streaming = 1;
    s[1].slice = 1;
    s[1].elem = 16;
    s[1].pad = 8'hFD;
    s[1].count1 = 30;
    s[1].stride1 = 128;
    s[1].origin1 = -1;
    s[1].extent1 = 28;
    s[1].count2 = 6;
    s[1].stride2 = 28 * 128;
    s[1].gstride2 = 30;
    s[1].origin2 = -1;
    s[1].extent2 = 28;
    s[1].coord2[0] = 4;
    s[1].count3 = 8;
    s[1].stride3 = 16;
    s[1].gstride3 = 4096;
    s[1].base = 64'hD0_0000 - 128 - 28 * 128;
    s[1].tile_stride[0] = 4 * 28 * 128;
    s[1].glb_base = 64;
    st = idle_stream();
    configure(s, st, 1, 0);
    for (int t = 0; t < 7; t++) model_load_job(s, '{prologue: 0, tile: '{t, 0, 0, 0}, half: t % 2, ctx: 0});
    for (int t = 0; t < 7; t++) push_load('{prologue: 0, tile: '{t, 0, 0, 0}, half: t % 2, ctx: 0});
    wait_loads(7, 200000, "slice rate");
    wait_idle(5000, "slice rate");
    beats = 0;
    foreach (u_mem.tile_ars[i]) beats += u_mem.tile_ars[i].len + 1;
    r_rate = tile_read_rate();
    $display("slice rate: %0d R beats in %0d bursts at %0.3f per cycle", u_mem.tile_beats, u_mem.tile_ars.size(),
             r_rate);
    check(beats == 7 * 6 * 28 * 4 - 2 * 28 * 4, $sformatf("slice rate: %0d beats read, each block once", beats));
    check(beats >= 7 * u_mem.tile_ars.size(), $sformatf(
          "slice rate: %0d bursts for %0d beats, at least 7 beats each on average", u_mem.tile_ars.size(), beats));
    check_rows("slice rate");
    check_no_stray_rows("slice rate");
    check_ars("slice rate");
  endtask

  // REALIGNER ROW STEP
  // Runs are cut into chunks at block bounds as the walker cuts them, and a short run may continue in the block of
  // the run before it.
  task automatic solo_run(int row, int step, int bytes, bit pad, byte pad_value, bit aligned);
    byte run_bytes[$];
    int done;
    cn_dma_pkg::cn_chunk_t c;

    done = 0;
    while (done < bytes) begin
      int offset;
      int piece;
      c = '0;
      c.kind = pad ? cn_dma_pkg::SPAN_PAD : cn_dma_pkg::SPAN_DATA;
      offset = 0;
      if (!pad) begin
        if (done == 0 && solo_fill != 0 && solo_fill < 32 && $urandom_range(1) == 0) begin
          offset = solo_fill;
        end else begin
          offset = done == 0 && !aligned ? range(0, 31) : 0;
          c.new_block = 1'b1;
          for (int i = 0; i < AXI_DATA_W / 32; i++) solo_block[32*i+:32] = $urandom;
          solo_beats.push_back(solo_block);
        end
      end
      piece = bytes - done < 32 - offset ? bytes - done : 32 - offset;
      for (int i = 0; i < piece; i++) run_bytes.push_back(pad ? pad_value : solo_block[8*(offset+i)+:8]);
      if (!pad) solo_fill = offset + piece;

      c.offset = cn_dma_pkg::OFFSET_W'(offset);
      c.bytes = cn_dma_pkg::BYTES_W'(piece);
      c.run_first = done == 0;
      c.run_last = done + piece == bytes;
      c.row = GLB_GROW_W'(row);
      c.pad_value = pad_value;
      c.job = 3'd1;
      c.row_step_m1 = GLB_GROW_W'(step - 1);
      solo_chunks.push_back(c);
      done += piece;
    end

    for (int r = 0; r < (bytes + 15) / 16; r++) begin
      logic [GLB_ROW_BITS-1:0] data;
      for (int i = 0; i < 16; i++) data[8*i+:8] = 16 * r + i < bytes ? run_bytes[16*r+i] : pad_value;
      solo_expected[row+r*step] = data;
    end
  endtask

  task automatic solo_finish(string what);
    cn_dma_pkg::cn_chunk_t c;
    int waited;
    int bad;
    int stray;

    c = '0;
    c.kind = cn_dma_pkg::SPAN_END;
    c.job = 3'd1;
    solo_chunks.push_back(c);
    waited = 0;
    while (solo_ends == 0 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(solo_ends == 1, $sformatf("%s: one job end", what));
    check(solo_chunks.size() == 0 && solo_beats.size() == 0, $sformatf("%s: every chunk and beat taken", what));

    bad = 0;
    foreach (solo_expected[r]) begin
      if (u_solo_glb.read_row(r) !== solo_expected[r]) begin
        if (bad < 4) $display("%s: row %h is %h, expected %h", what, r, u_solo_glb.read_row(r), solo_expected[r]);
        bad++;
      end
    end
    check(bad == 0, $sformatf("%s: %0d of %0d rows wrong", what, bad, solo_expected.size()));
    stray = 0;
    foreach (u_solo_glb.touched[r]) if (!solo_expected.exists(r)) stray++;
    check(stray == 0, $sformatf("%s: %0d stray rows", what, stray));
    solo_active = 0;
    u_solo_glb.draw = 0;
  endtask

  function automatic void solo_clear(int pressure);
    solo_expected.delete();
    u_solo_glb.rows.delete();
    u_solo_glb.touched.delete();
    u_solo_glb.wr_pct = pressure;
    solo_beat_pct = pressure;
    solo_pops = 0;
    solo_ends = 0;
    solo_fill = 0;
    solo_active = 1;
    u_solo_glb.draw = 1;
  endfunction

  // Random runs of 1 to 64 bytes, data and padding, with row steps of one row, one bank, one node and others.
  task automatic test_realign_steps(int rounds, int pressure);
    for (int round = 0; round < rounds; round++) begin
      bit used[int];
      string name;
      name = $sformatf("realign steps %0d", round);
      solo_clear(pressure);
      for (int n = range(20, 60); n > 0; n--) begin
        int step;
        int bytes;
        int row;
        int rows;
        bit clash;
        case ($urandom_range(4))
          0: step = 1;
          1: step = 2048;
          2: step = 4096;
          3: step = 8192;
          default: step = range(2, 700);
        endcase
        case ($urandom_range(3))
          0: bytes = 32;
          1: bytes = 16;
          2: bytes = range(1, 32);
          default: bytes = range(33, 64);
        endcase
        rows = (bytes + 15) / 16;
        do begin
          row = range(0, 32767 - (rows - 1) * step);
          clash = 0;
          for (int r = 0; r < rows; r++) clash |= used.exists(row + r * step);
        end while (clash);
        for (int r = 0; r < rows; r++) used[row+r*step] = 1;
        solo_run(row, step, bytes, $urandom_range(5) == 0, byte'($urandom), 1'b0);
      end
      solo_finish(name);
    end
  endtask

  // Input pixels of 128 channels as merged pairs of 16-byte slices, each pair one block for two nodes. The
  // realigner takes a pair every cycle, 32 bytes.
  task automatic test_realign_pair_rate();
    real rate;
    solo_clear(100);
    for (int pixel = 0; pixel < 32; pixel++) begin
      for (int pair = 0; pair < 4; pair++) begin
        solo_run(64 + pixel + 8192 * pair, 4096, 32, 1'b0, 8'hFD, 1'b1);
      end
    end
    solo_finish("realign pair rate");
    rate = real'(solo_pops) / real'(solo_last_pop - solo_first_pop + 1);
    $display("realign pair rate: %0d chunks at %0.3f per cycle", solo_pops, rate);
    check(solo_pops == 128, "realign pair rate: one chunk per pair");
    check(rate >= 0.95, $sformatf("realign pair rate: %0.3f chunks per cycle, at least 0.95", rate));
  endtask

  // READ LIMIT
  task automatic test_random_limit_loads(int rounds, int pressure);
    for (int round = 0; round < rounds; round++) begin
      stream_t s[3];
      string name;
      name = $sformatf("random limit load %0d", round);
      clear_expected();
      set_pressure(pressure);
      for (int i = 0; i < 3; i++) begin
        int rows;
        s[i] = random_load(i);
        if ($urandom_range(4) != 0) s[i].limit = s[i].base + longint'(range(-400, 2500));
        s[i].slice = $urandom_range(2) == 0;
        if (s[i].slice) begin
          rows = s[i].count1 * ((s[i].elem + 15) / 16);
          s[i].gstride2 = rows + range(0, 2);
          s[i].gstride3 = s[i].count2 * (rows + 3) + range(0, 4);
        end
      end
      run_load_jobs(s, name);
    end
  endtask

  // Slices of 16 bytes side by side in DRAM, which the walker merges in pairs unless they carry element pad
  // bytes. Padded pixels, padded rows and read limits fall anywhere in a pair.
  task automatic test_random_pair_loads(int rounds, int pressure);
    for (int round = 0; round < rounds; round++) begin
      stream_t s[3];
      string name;
      name = $sformatf("random pair load %0d", round);
      clear_expected();
      set_pressure(pressure);
      for (int i = 0; i < 3; i++) begin
        s[i] = random_load(i);
        s[i].slice = 1;
        s[i].elem = 16;
        s[i].elem_pad = $urandom_range(3) == 0 ? range(1, 15) : 0;
        s[i].count3 = 2 * range(1, 4);
        s[i].stride3 = 16;
        s[i].stride1 = $urandom_range(1) ? 16 * s[i].count3 : 16 * s[i].count3 + range(1, 40);
        s[i].stride2 = s[i].count1 * s[i].stride1 + range(0, 70);
        if ($urandom_range(2) != 0) s[i].limit = s[i].base + longint'(range(-100, s[i].count2 * s[i].stride2 + 100));
        s[i].gstride2 = s[i].count1 + range(0, 2);
        if ($urandom_range(1)) begin
          s[i].gstride3 = 4096;
          s[i].glb_base = i * 200 + range(0, 100);
        end else begin
          s[i].gstride3 = s[i].count2 * (s[i].count1 + 3) + range(0, 4);
        end
      end
      run_load_jobs(s, name);
    end
  endtask

  // the highest byte any tile read touched
  function automatic longint last_read_byte();
    longint top;
    top = 0;
    foreach (u_mem.tile_ars[i]) begin
      longint end_byte;
      end_byte = u_mem.tile_ars[i].addr + 32 * (u_mem.tile_ars[i].len + 1) - 1;
      if (end_byte > top) top = end_byte;
    end
    return top;
  endfunction

  // Two tensors that end at a 4 KiB page end, each read with elements that reach past it: a 5 x 4 x 3 input in
  // elements of 16 channels with one padded pixel around it, and five rows of K = 37 in 8-byte pieces.
  task automatic test_limit_edge();
    stream_t s[3];
    stream_t st;
    longint image_end;
    longint fc_end;
    clear_expected();
    set_pressure(70);
    for (int i = 0; i < 3; i++) s[i] = idle_stream();
    image_end = 64'h60_0000;
    s[1].enable = 1;
    s[1].pad = 8'h11;
    s[1].elem = 16;
    s[1].limit = image_end;
    s[1].count1 = 6;
    s[1].stride1 = 3;
    s[1].origin1 = -1;
    s[1].extent1 = 4;
    s[1].count2 = 7;
    s[1].stride2 = 12;
    s[1].origin2 = -1;
    s[1].extent2 = 5;
    s[1].gstride2 = 6;
    s[1].base = image_end - 60 - 3 - 12;
    s[1].glb_base = 4096 + 40;
    fc_end = 64'h62_0000;
    s[2].enable = 1;
    s[2].elem = 8;
    s[2].limit = fc_end;
    s[2].count1 = 6;
    s[2].stride1 = 37;
    s[2].extent1 = 5;
    s[2].count2 = 6;
    s[2].stride2 = 8;
    s[2].extent2 = 5;
    s[2].gstride2 = 3;
    s[2].base = fc_end - 5 * 37;
    s[2].glb_base = 2 * 4096 + 8;
    st = idle_stream();
    configure(s, st, 1, 0);
    model_load_job(s, '{prologue: 0, tile: '{0, 0, 0, 0}, half: 0, ctx: 0});
    push_load('{prologue: 0, tile: '{0, 0, 0, 0}, half: 0, ctx: 0});
    wait_loads(1, 50000, "limit edge");
    wait_idle(5000, "limit edge");
    check(last_read_byte() < fc_end, $sformatf(
          "limit edge: reads reach %h, past the tensor end %h", last_read_byte(), fc_end));
    foreach (u_mem.tile_ars[i]) begin
      longint first_byte;
      first_byte = u_mem.tile_ars[i].addr;
      check(first_byte >= image_end || first_byte + 32 * (u_mem.tile_ars[i].len + 1) <= image_end, $sformatf(
            "limit edge: burst %h+%0d crosses the input end %h", first_byte, u_mem.tile_ars[i].len, image_end));
    end
    check_rows("limit edge");
    check_no_stray_rows("limit edge");
    check_ars("limit edge");
  endtask

  // ELEMENT PAD
  // Input of a convolution with C rounded up to 8 or 16 channels, one pixel per element, or in channel slices
  // rounded up to 16. The tensor ends on a random byte with no read limit in half of the rounds, and the walk must
  // still read no block past the one that holds its last byte.
  task automatic test_element_pad(int rounds, int pressure);
    for (int round = 0; round < rounds; round++) begin
      stream_t s[3];
      stream_t st;
      job_t jobs[$];
      string name;
      int channels;
      int lanes;
      int slices;
      int height;
      int width;
      int tiles;
      longint tensor_end;
      name = $sformatf("element pad %0d", round);
      clear_expected();
      set_pressure(pressure);
      for (int i = 0; i < 3; i++) s[i] = idle_stream();
      slices = $urandom_range(2) == 0 ? range(2, 4) : 1;
      lanes = slices > 1 || $urandom_range(1) ? 16 : 8;
      channels = range(1, 40);
      if (channels % lanes == 0) channels++;
      height = range(1, 5);
      width = range(1, 9);
      s[1].enable = 1;
      s[1].streaming = $urandom_range(1);
      s[1].pad = range(0, 255);
      s[1].count1 = width + 2;
      s[1].stride1 = channels * slices;
      s[1].origin1 = -1;
      s[1].extent1 = width;
      s[1].count2 = height + 2;
      s[1].stride2 = width * channels * slices;
      s[1].origin2 = -1;
      s[1].extent2 = height;
      s[1].coord2[0] = range(0, 2);
      s[1].tile_stride[0] = s[1].coord2[0] * s[1].stride2;
      s[1].elem = (channels + lanes - 1) / lanes * lanes;
      s[1].elem_pad = s[1].elem - channels;
      s[1].base = 64'h70_0000 + longint'($urandom_range(4095)) - s[1].stride1 - s[1].stride2;
      tensor_end = s[1].base + s[1].stride1 + s[1].stride2 + longint'(height * s[1].stride2);
      if ($urandom_range(1)) s[1].limit = tensor_end;
      if (slices > 1) begin
        s[1].slice = 1;
        s[1].count3 = slices;
        s[1].stride3 = channels;
        s[1].gstride2 = s[1].count1 * ((s[1].elem + 15) / 16);
        s[1].gstride3 = 4096;
      end else begin
        s[1].gstride2 = (s[1].count1 * s[1].elem + 15) / 16 + range(0, 1);
      end
      s[1].glb_base = 4096 + range(0, 200);
      st = idle_stream();
      configure(s, st, 1, 0);
      tiles = range(1, 3);
      for (int t = 0; t < tiles; t++) jobs.push_back('{prologue: 0, tile: '{t, 0, 0, 0}, half: t % 2, ctx: 1});
      foreach (jobs[i]) model_load_job(s, jobs[i]);
      foreach (jobs[i]) push_load(jobs[i]);
      wait_loads(jobs.size(), 100000, name);
      foreach (done_log[i]) check(done_log[i].ctx == 1 && !done_log[i].error, $sformatf("%s: done fields", name));
      wait_idle(5000, name);
      check(last_read_byte() <= ((tensor_end - 1) | 31), $sformatf(
            "%s: C = %0d in %0d bytes, reads reach %h past the block of the tensor end %h", name, channels,
            s[1].elem, last_read_byte(), tensor_end));
      check_rows(name);
      check_no_stray_rows(name);
      check_ars(name);
    end
  endtask

  // ROW BANDS
  // Input of a 3 x 3 layer with pads of 1 on a 12 x 4 x 16 tensor, split into four bands of three output rows, one
  // band per node and one output row per tile. Only the top row of band 0 and the bottom row of band 3 are padded.
  task automatic test_row_bands();
    stream_t s[3];
    stream_t st;
    longint image;
    int beats;
    logic [GLB_ROW_BITS-1:0] pad_row;
    pad_row = {GLB_ROW_BYTES{8'h3C}};
    clear_expected();
    set_pressure(70);
    for (int i = 0; i < 3; i++) s[i] = idle_stream();
    image = 64'h70_0000;
    s[1].enable = 1;
    s[1].streaming = 1;
    s[1].pad = 8'h3C;
    s[1].elem = 16;
    s[1].limit = image + 12 * 4 * 16;
    s[1].count1 = 6;
    s[1].stride1 = 16;
    s[1].origin1 = -1;
    s[1].extent1 = 4;
    s[1].count2 = 3;
    s[1].stride2 = 4 * 16;
    s[1].origin2 = -1;
    s[1].extent2 = 12;
    s[1].coord2[1] = 1;
    s[1].tile_stride[1] = 4 * 16;
    s[1].count3 = 4;
    s[1].stride3 = 3 * 4 * 16;
    s[1].coord2_stride3 = 3;
    s[1].base = image - 16 - 4 * 16;
    s[1].gstride2 = 6;
    s[1].gstride3 = 4096;
    s[1].glb_base = 200;
    st = idle_stream();
    configure(s, st, 1, 0);
    for (int t = 2; t >= 0; t--) model_load_job(s, '{prologue: 0, tile: '{0, t, 0, 0}, half: t == 2, ctx: 0});
    for (int t = 2; t >= 0; t--) push_load('{prologue: 0, tile: '{0, t, 0, 0}, half: t == 2, ctx: 0});
    wait_loads(3, 50000, "row bands");
    wait_idle(5000, "row bands");

    // 36 input rows walked, two of them padding, two blocks per row
    beats = 0;
    foreach (u_mem.tile_ars[i]) begin
      beats += u_mem.tile_ars[i].len + 1;
      check(u_mem.tile_ars[i].addr >= image && u_mem.tile_ars[i].addr + 32 * (u_mem.tile_ars[i].len + 1) <=
            s[1].limit, $sformatf("row bands: burst %h+%0d outside the tensor", u_mem.tile_ars[i].addr,
                                  u_mem.tile_ars[i].len));
    end
    check(beats == 34 * 2, $sformatf("row bands: %0d beats read, 68 expected", beats));
    // tile 0 in bank 0 and tile 2 in bank 1, pixel 0 of each row
    check(expected_rows[201] == pad_row, "row bands: top row of band 0 padded");
    check(expected_rows[4096+201] != pad_row, "row bands: top row of band 1 read");
    check(expected_rows[3*4096+2048+213] == pad_row, "row bands: bottom row of band 3 padded");
    check(expected_rows[2*4096+2048+213] != pad_row, "row bands: bottom row of band 2 read");
    check_rows("row bands");
    check_no_stray_rows("row bands");
    check_ars("row bands");
  endtask

  // BANK CROSSING
  // Each run starts on the last row of a bank, on an odd row, so that its first
  // beat carries that row and row 0 of the next bank. Node 0 goes from bank
  // parity 0 to 1 and node 1 from 1 to 0.
  task automatic test_bank_crossing();
    stream_t s[3];
    stream_t st;
    job_t j;
    clear_expected();
    set_pressure(100);
    for (int i = 0; i < 3; i++) s[i] = idle_stream();
    st = idle_stream();
    s[0].enable = 1;
    s[0].elem = 16;
    s[0].count1 = 6;
    s[0].stride1 = 16;
    s[0].count2 = 2;
    s[0].stride2 = 6 * 16;
    s[0].gstride2 = 4096;
    s[0].base = 64'h5_0000;
    s[0].glb_base = 2047;
    configure(s, st, 1, 0);
    j = '{prologue: 0, tile: '{0, 0, 0, 0}, half: 0, ctx: 0};
    model_load_job(s, j);
    push_load(j);
    wait_loads(1, 20000, "bank crossing");
    check(done_log.size() == 1 && !done_log[0].error, "bank crossing: clean completion");
    wait_idle(2000, "bank crossing");
    check(expected_rows.exists(2048) && expected_rows.exists(4096 + 2048), "bank crossing: runs reach the next bank");
    check_rows("bank crossing");
    check_no_stray_rows("bank crossing");
    check_ars("bank crossing");
  endtask

  // SLICE STORES
  task automatic test_random_slice_stores(int rounds, int pressure);
    for (int round = 0; round < rounds; round++) begin
      stream_t s[3];
      stream_t st;
      job_t jobs[$];
      string name;
      int rows;
      name = $sformatf("random slice store %0d", round);
      clear_expected();
      set_pressure(pressure);
      for (int i = 0; i < 3; i++) s[i] = idle_stream();
      st = random_store();
      st.slice = 1;
      if ($urandom_range(1)) begin
        // the slices of one element side by side, as a channel-sliced tensor, often 16 bytes each
        if ($urandom_range(1)) st.elem = 16;
        st.count3 = range(1, 4);
        st.stride3 = st.elem;
        st.stride1 = st.count3 * st.elem + range(0, 1) * range(1, 9);
        st.stride2 = st.count1 * st.stride1 + range(0, 70);
        st.tile_stride[0] = st.count2 * st.stride2 + range(0, 100);
        st.tile_stride[1] = 4 * st.tile_stride[0];
        st.tile_stride[2] = 4 * st.tile_stride[1];
      end
      rows = st.count1 * ((st.elem + 15) / 16);
      st.gstride2 = rows + range(0, 2);
      st.gstride3 = st.count2 * st.gstride2 + range(0, 3);
      fill_glb(STORE_ROWS, 4096);
      configure(s, st, 0, 1);
      for (int n = range(1, 3); n > 0; n--) jobs.push_back(random_job(0, 2));
      foreach (jobs[i]) model_store_job(st, jobs[i]);
      foreach (jobs[i]) push_store(jobs[i]);
      wait_acks(jobs.size(), 100000, name);
      check(read_done_count == jobs.size(), $sformatf("%s: one read_done per job", name));
      foreach (ack_log[i]) check(!ack_log[i].error, $sformatf("%s: no write error", name));
      wait_idle(5000, name);
      check_dram(name);
    end
  endtask

  // Output of a depthwise layer with 128 channels, 16 per node and one pixel per GLB row: four rows of 28 pixels
  // leave as whole 8-beat bursts at a beat per cycle.
  task automatic test_slice_store_bursts();
    stream_t s[3];
    stream_t st;
    int full;
    int beats;
    real w_rate;
    clear_expected();
    set_pressure(100);
    for (int i = 0; i < 3; i++) s[i] = idle_stream();
    st = idle_stream();
    st.enable = 1;
    st.streaming = 1;
    st.slice = 1;
    st.elem = 16;
    st.count1 = 4 * 28;
    st.stride1 = 128;
    st.count3 = 8;
    st.stride3 = 16;
    st.gstride3 = 4096;
    st.base = 64'hA0_0000;
    st.tile_stride[0] = 4 * 28 * 128;
    st.glb_base = 1 << GLB_BANK_BIT;
    for (int n = 0; n < 8; n++) fill_glb(n * 4096 + (1 << GLB_BANK_BIT), 4 * 28);
    configure(s, st, 0, 1);
    model_store_job(st, '{prologue: 0, tile: '{1, 0, 0, 0}, half: 0, ctx: 0});
    push_store('{prologue: 0, tile: '{1, 0, 0, 0}, half: 0, ctx: 0});
    wait_acks(1, 100000, "slice store bursts");
    wait_idle(5000, "slice store bursts");
    full  = 0;
    beats = 0;
    foreach (u_mem.aw_log[i]) begin
      beats += u_mem.aw_log[i].len + 1;
      if (u_mem.aw_log[i].len == 7) full++;
    end
    w_rate = real'(u_mem.w_beats) / real'(u_mem.last_w_beat - u_mem.first_w_beat + 1);
    $display("slice store bursts: %0d W beats in %0d bursts at %0.3f per cycle", beats, u_mem.aw_log.size(), w_rate);
    check(w_rate >= 0.9, "slice store bursts: W beats per cycle at least 0.9");
    check(beats == 4 * 28 * 4, $sformatf("slice store bursts: %0d beats, expected one per block", beats));
    check(full == u_mem.aw_log.size(), $sformatf(
          "slice store bursts: %0d of %0d bursts have 8 beats", full, u_mem.aw_log.size()));
    check(ack_log.size() == 1 && !ack_log[0].error, "slice store bursts: store acknowledged without error");
    check_dram("slice store bursts");
  endtask

  // A held context's reads go out and return while a discarded context drains ahead of it, but none of its rows
  // reach the GLB and it does not complete until the hold is cleared. A context that is not held goes first. The
  // two streams write disjoint rows, because the order of rows written twice by one job is not specified.
  task automatic test_hold();
    stream_t s[3];
    stream_t st;
    job_t first;
    job_t victim;
    job_t held;
    int first_bursts;
    int waited;
    int quiet;
    int writes;
    bit issued;
    clear_expected();
    set_pressure(80);
    for (int i = 0; i < 3; i++) s[i] = idle_stream();
    s[0] = direct_stream(4, 64'hC0_0000, 4096);
    s[1] = random_load(1);
    s[1].is_static = 0;
    s[1].gstride2 = (s[1].count1 * s[1].elem + 15) / 16 + 1;
    s[1].gstride3 = s[1].count2 * s[1].gstride2;
    s[1].glb_base = 4096 + 16;
    st = idle_stream();
    configure(s, st, 1, 0);
    first  = '{prologue: 0, tile: '{0, 0, 0, 0}, half: 0, ctx: 0};
    victim = '{prologue: 0, tile: '{1, 1, 0, 0}, half: 1, ctx: 3};
    held   = '{prologue: 0, tile: '{2, 2, 0, 0}, half: 1, ctx: 2};
    model_load_job(s, first);
    first_bursts = expected_ars.size();
    model_load_job(s, held);

    @(negedge clk);
    load.write_hold = 4'b0100;
    push_load(first);
    push_load(victim);
    @(negedge clk);
    load.discard = 1'b1;
    load.discard_ctx = 2'd3;
    @(negedge clk);
    load.discard = 1'b0;
    push_load(held);
    wait_loads(1, 50000, "hold");
    writes = glb_writes;

    // every issued read returns and the GLB stays untouched
    waited = 0;
    quiet = 0;
    while (quiet < 300 && waited < 50000) begin
      @(posedge clk);
      waited++;
      quiet = u_mem.outstanding == 0 ? quiet + 1 : 0;
    end
    repeat (500) @(posedge clk);
    issued = 0;
    foreach (u_mem.tile_ars[i]) begin
      if (u_mem.tile_ars[i].addr * 8 + u_mem.tile_ars[i].len == expected_ars[first_bursts]) issued = 1;
    end
    check(issued, "hold: the held job's first burst was issued");
    check(quiet >= 300, "hold: every read returned while held");
    check(glb_writes == writes, $sformatf("hold: %0d GLB writes while held", glb_writes - writes));
    check(done_log.size() == 1 && done_log[0].ctx == 0 && !done_log[0].error, $sformatf(
          "hold: %0d done pulses while held, expected only context 0", done_log.size()));
    check(!load.idle, "hold: the held job keeps the engine busy");

    // release
    @(negedge clk);
    load.write_hold = '0;
    wait_loads(2, 50000, "hold release");
    if (done_log.size() == 2) check(done_log[1].ctx == 2 && !done_log[1].error, "hold: held job done on release");
    wait_idle(5000, "hold");
    check_rows("hold");
    check_no_stray_rows("hold");
  endtask

  // command fetches overtake a full reorder buffer
  task automatic test_fetch();
    stream_t s[3];
    stream_t st;
    int waited;
    longint issued;
    longint taken;
    logic [AXI_DATA_W-1:0] beats[$];
    bit errors[$];
    int count;
    clear_expected();
    set_pressure(100);
    u_mem.lat_min = 300;
    u_mem.lat_max = 400;
    for (int i = 0; i < 3; i++) s[i] = idle_stream();
    s[0].enable = 1;
    s[0].elem = 32;
    s[0].count1 = 8;
    s[0].count2 = 40;
    s[0].stride1 = 64;
    s[0].stride2 = 512;
    s[0].gstride2 = 16;
    s[0].base = 64'h90_0000;
    st = idle_stream();
    configure(s, st, 1, 0);
    model_load_job(s, '{prologue: 0, tile: '{0, 0, 0, 0}, half: 0, ctx: 0});
    push_load('{prologue: 0, tile: '{0, 0, 0, 0}, half: 0, ctx: 0});
    waited = 0;
    while (u_mem.outstanding < 62 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(u_mem.outstanding >= 62, "fetch: reorder buffer full of tile reads");
    u_mem.error_lo.push_back(64'hA0_0100);
    u_mem.error_hi.push_back(64'hA0_0120);
    for (int f = 0; f < 2; f++) begin
      @(negedge clk);
      fetch.req_valid = 1'b1;
      fetch.req_addr = f == 0 ? 40'hA0_0000 : 40'hA0_0100;
      fetch.req_beats = f == 0 ? 4'd8 : 4'd1;
      fetch.req_id = 1'(f);
      issued = cycle;
      count = fetch_taken;
      while (fetch_taken == count) @(negedge clk);
      fetch.req_valid = 1'b0;
      taken = cycle;
      check(taken - issued <= 3, $sformatf("fetch %0d: AR request accepted after %0d cycles", f, taken - issued));
    end
    waited = 0;
    while (beats.size() < 9 && waited < 3000) begin
      @(posedge clk);
      waited++;
      if (fetch.rsp_valid) begin
        beats.push_back(fetch.rsp_data);
        errors.push_back(fetch.rsp_error);
        if (fetch.rsp_id == 1'b0 && beats.size() > 9) break;
      end
    end
    check(beats.size() == 9, $sformatf("fetch: %0d response beats, expected 9", beats.size()));
    check(u_mem.fetch_ars.size() == 2 && u_mem.fetch_ars[0].len == 7, "fetch: two fetch bursts with ARID 62 and 63");
    begin
      int good;
      int bad;
      good = 0;
      bad  = 0;
      foreach (beats[i]) begin
        if (errors[i]) bad++;
        else if (beats[i] == u_mem.read_block((64'hA0_0000 >> 5) + good)) good++;
      end
      check(good == 8 && bad == 1, $sformatf("fetch: %0d good beats, %0d error beats", good, bad));
    end
    wait_loads(1, 50000, "fetch");
    wait_idle(5000, "fetch");
    check_rows("fetch, tile load");
    u_mem.error_lo.delete();
    u_mem.error_hi.delete();
    u_mem.lat_min = 100;
    u_mem.lat_max = 400;
  endtask

  // a write error reported with its job
  task automatic test_write_error();
    stream_t s[3];
    stream_t st;
    job_t j;
    longint first_error;
    clear_expected();
    set_pressure(90);
    for (int i = 0; i < 3; i++) s[i] = idle_stream();
    st = idle_stream();
    st.enable = 1;
    st.elem = 48;
    st.count1 = 2;
    st.count2 = 8;
    st.stride1 = 48;
    st.stride2 = 100;
    st.base = 64'hB0_0010;
    st.gstride2 = 6;
    st.glb_base = STORE_ROWS;
    fill_glb(STORE_ROWS, 64);
    configure(s, st, 0, 1);
    u_mem.error_lo.push_back(64'hB0_0010 + 300);
    u_mem.error_hi.push_back(64'hB0_0010 + 301);
    j = '{prologue: 0, tile: '{0, 0, 0, 0}, half: 0, ctx: 0};
    model_store_job(st, j);
    push_store(j);
    push_store(j);
    wait_acks(2, 50000, "write error");
    first_error = -1;
    foreach (u_mem.aw_log[i]) begin
      if (first_error < 0 && u_mem.in_error(u_mem.aw_log[i].addr, u_mem.aw_log[i].len))
        first_error = u_mem.aw_log[i].addr;
    end
    if (ack_log.size() == 2) begin
      check(ack_log[0].code == FAULT_STORE_ERROR, "write error: reported as a store error");
      check(ack_log[0].error && ack_log[0].addr == first_error, $sformatf(
            "write error: first job error %0d at %h, expected %h", ack_log[0].error, ack_log[0].addr, first_error));
      check(ack_log[1].error, "write error: second job also hit the error");
    end
    wait_idle(5000, "write error");
    check_dram("write error");
    u_mem.error_lo.delete();
    u_mem.error_hi.delete();
  endtask

  // A job of a disabled store stream reads no row and writes nothing, and is still read and acknowledged.
  task automatic test_store_disabled();
    stream_t s[3];
    stream_t st;
    job_t j;
    int reads_before;
    clear_expected();
    set_pressure(70);
    for (int i = 0; i < 3; i++) s[i] = idle_stream();
    st = idle_stream();
    configure(s, st, 0, 1);
    reads_before = glb_reads;
    for (int t = 0; t < 3; t++) begin
      j = '{prologue: 0, tile: '{t, 0, 0, 0}, half: t % 2, ctx: t};
      push_store(j);
    end
    wait_acks(3, 5000, "disabled store");
    check(read_done_count == 3, $sformatf("disabled store: %0d of 3 jobs read", read_done_count));
    foreach (ack_log[i]) check(!ack_log[i].error, $sformatf("disabled store: job %0d acknowledged without error", i));
    check(u_mem.aw_log.size() == 0 && u_mem.w_beats == 0, "disabled store: no write burst");
    check(glb_reads == reads_before, "disabled store: no GLB row read");
    wait_idle(2000, "disabled store");
  endtask

  // An uncorrectable row read by a store cuts that store and faults it with
  // ECC. The next job of the same stream is written in full.
  task automatic test_store_ecc(int rounds, int pressure);
    for (int round = 0; round < rounds; round++) begin
      stream_t s[3];
      stream_t st;
      job_t first;
      job_t second;
      int bad_row;
      int run;
      int offset;
      bit cut;
      string name;
      name = $sformatf("store ECC %0d", round);
      clear_expected();
      set_pressure(pressure);
      for (int i = 0; i < 3; i++) s[i] = idle_stream();
      st = random_store();
      if (round % 3 == 0) st.stride1 = st.elem;
      fill_glb(STORE_ROWS, 4096);
      configure(s, st, 0, 1);
      first = random_job(0, 1);
      second = first;
      second.tile[0] = (first.tile[0] + 1) % 4;

      // a row inside one run of the first job, its first, last or any
      run = range(0, st.count2 * st.count3 - 1);
      offset = round % 4 == 0 ? 0 : round % 4 == 1 ? st.count1 * st.elem - 1 : range(0, st.count1 * st.elem - 1);
      bad_row = (run_row(st, run % st.count2, run / st.count2, first.half) + offset / GLB_ROW_BYTES) & 32'h7fff;
      u_glb.bad_rows[bad_row] = 1;

      cut = model_store_job_ecc(st, first, bad_row);
      check(cut, $sformatf("%s: the model reads the bad row %h", name, bad_row));
      push_store(first);
      wait_acks(1, 100000, name);
      u_glb.bad_rows.delete();
      model_store_job(st, second);
      push_store(second);
      wait_acks(2, 100000, name);
      check(read_done_count == 2, $sformatf("%s: both jobs read every row", name));
      if (ack_log.size() == 2) begin
        check(ack_log[0].error && ack_log[0].code == FAULT_ECC && ack_log[0].addr == longint'(bad_row), $sformatf(
              "%s: first job error %0d code %0d row %h, expected ECC at row %h",
              name,
              ack_log[0].error,
              ack_log[0].code,
              ack_log[0].addr,
              bad_row
              ));
        check(!ack_log[1].error, $sformatf("%s: the next job is clean", name));
      end
      wait_idle(5000, name);
      check_dram(name);
    end
  endtask

  // reset in the middle of traffic, then a clean job right after
  task automatic test_reset();
    stream_t s[3];
    stream_t st;
    job_t j;
    clear_expected();
    set_pressure(90);
    for (int i = 0; i < 3; i++) s[i] = random_load(i);
    for (int i = 0; i < 3; i++) s[i].is_static = 0;
    st = random_store();
    fill_glb(STORE_ROWS, 4096);
    configure(s, st, 1, 1);
    j = random_job(0, 1);
    push_load(j);
    push_store(j);
    repeat (range(50, 300)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    check(!axi.ar_valid && !axi.aw_valid && !axi.w_valid && load.idle && store.idle, "reset: quiet after reset");
    clear_expected();
    fill_glb(STORE_ROWS, 4096);
    configure(s, st, 1, 1);
    j = random_job(0, 2);
    model_load_job(s, j);
    model_store_job(st, j);
    push_load(j);
    push_store(j);
    wait_loads(1, 50000, "reset");
    wait_acks(1, 50000, "reset");
    wait_idle(5000, "reset");
    check_rows("reset");
    check_dram("reset");
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    u_solo_glb.draw = 0;
    cfg.valid = 1'b0;
    cfg.addr = '0;
    cfg.data = '0;
    cfg.commit_load = 1'b0;
    cfg.commit_compute = 1'b0;
    cfg.commit_store = 1'b0;
    load.job_valid = 1'b0;
    load.job_prologue = 1'b0;
    load.job_tile = '0;
    load.job_half = 1'b0;
    load.job_ctx = '0;
    load.job_restore = 1'b0;
    load.restore_cfg = '0;
    load.discard = 1'b0;
    load.discard_ctx = '0;
    load.write_hold = '0;
    store.job_valid = 1'b0;
    store.job_tile = '0;
    store.job_half = 1'b0;
    store.job_ctx = '0;
    store.job_save = 1'b0;
    store.save_cfg = '0;
    fetch.req_valid = 1'b0;
    fetch.req_addr = '0;
    fetch.req_beats = '0;
    fetch.req_id = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    test_directed();
    test_random_loads(12, 70);
    test_random_stores(10, 70);
    test_random_loads(4, 100);
    test_mixed(6);
    test_rate();
    test_rate_direct();
    test_read_error();
    test_discard();
    test_cut_runs(64);
    test_hold();
    test_fetch();
    test_write_error();
    test_store_disabled();
    test_store_ecc(12, 70);
    test_store_ecc(4, 100);
    test_save_restore(8);
    test_random_slice_loads(10, 70);
    test_slice_rate();
    test_random_limit_loads(10, 70);
    test_random_pair_loads(12, 70);
    test_limit_edge();
    test_element_pad(16, 70);
    test_row_bands();
    test_bank_crossing();
    test_random_slice_stores(8, 70);
    test_slice_store_bursts();
    test_realign_steps(10, 70);
    test_realign_steps(4, 100);
    test_realign_pair_rate();
    test_reset();

    check(stale_starts == 0, $sformatf("%0d runs started on a partial row of another run", stale_starts));
    check(u_mem.fails == 0, $sformatf("memory model saw %0d protocol faults", u_mem.fails));
    check(u_glb.fails == 0, $sformatf("GLB model saw %0d protocol faults", u_glb.fails));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // WATCHDOG
  initial begin
    #40_000_000;
    $display("timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule

bind cn_fifo cn_fifo_checker #(
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .count(count)
);
