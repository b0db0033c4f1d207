module tb_dma_axi_mem
  import cn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    cn_axi_if.slave axi
);

  typedef struct {
    int id;
    longint addr;
    int len;
    int beat;
    longint ready_at;
    bit error;
  } read_t;

  typedef struct {
    longint addr;
    int len;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    bit last;
  } beat_t;

  typedef struct {
    longint ready_at;
    bit error;
  } resp_t;

  // KNOBS
  int lat_min = 100;
  int lat_max = 400;
  int ar_pct = 100;
  int r_pct = 100;
  int aw_pct = 100;
  int w_pct = 100;
  int b_pct = 100;
  longint error_lo[$];
  longint error_hi[$];

  // STATE AND STATISTICS
  logic [AXI_DATA_W-1:0] blocks[longint];
  bit written[longint];
  read_t pending[64][$];
  burst_t tile_ars[$];
  burst_t fetch_ars[$];
  burst_t aw_queue[$];
  burst_t aw_log[$];
  beat_t w_queue[$];
  resp_t b_queue[$];
  longint cycle;
  int outstanding;
  int max_outstanding;
  int fails;
  int interleaves;
  int tile_beats;
  longint first_tile_beat;
  longint last_tile_beat;
  int w_beats;
  longint first_w_beat;
  longint last_w_beat;
  int open_id;

  function automatic logic [7:0] pattern(longint addr);
    longint h;
    h = (addr * 64'd2654435761) ^ (addr >> 7);
    return h[15:8];
  endfunction

  function automatic logic [7:0] read_byte(longint addr);
    longint block;
    block = addr >> 5;
    if (blocks.exists(block)) return blocks[block][8*(addr&31)+:8];
    return pattern(addr);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_block(longint block);
    logic [AXI_DATA_W-1:0] data;
    for (int i = 0; i < 32; i++) data[8*i+:8] = read_byte(block * 32 + i);
    return data;
  endfunction

  function automatic bit in_error(longint addr, int len);
    for (int i = 0; i < error_lo.size(); i++) begin
      if (addr < error_hi[i] && addr + 32 * (len + 1) > error_lo[i]) return 1;
    end
    return 0;
  endfunction

  function automatic void clear_stats();
    interleaves = 0;
    tile_beats = 0;
    w_beats = 0;
    first_tile_beat = 0;
    last_tile_beat = 0;
    first_w_beat = 0;
    last_w_beat = 0;
    max_outstanding = 0;
    tile_ars.delete();
    fetch_ars.delete();
    aw_log.delete();
    written.delete();
  endfunction

  function automatic void burst_check(longint addr, int len, int size, int burst);
    if (burst != 1 || size != 5 || addr % 32 != 0 || len > 7 || (addr % 4096) / 32 + len > 127) begin
      fails++;
      $display("MEM: illegal burst addr %h len %0d", addr, len);
    end
  endfunction

  // CHANNELS
  always @(posedge clk) begin
    if (!rst_n) begin
      axi.ar_ready <= 1'b0;
      axi.r_valid  <= 1'b0;
      axi.aw_ready <= 1'b0;
      axi.w_ready  <= 1'b0;
      axi.b_valid  <= 1'b0;
      for (int i = 0; i < 64; i++) pending[i].delete();
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      outstanding = 0;
      open_id = -1;
      cycle = 0;
    end else begin
      cycle++;

      // AR
      if (axi.ar_valid && axi.ar_ready) begin
        read_t  rd;
        burst_t b;
        rd.id = int'(axi.ar_id);
        rd.addr = longint'(axi.ar_addr);
        rd.len = int'(axi.ar_len);
        rd.beat = 0;
        rd.ready_at = cycle + lat_min + $urandom_range(lat_max - lat_min);
        rd.error = in_error(rd.addr, rd.len);
        burst_check(rd.addr, rd.len, int'(axi.ar_size), int'(axi.ar_burst));
        pending[rd.id].push_back(rd);
        b.addr = rd.addr;
        b.len  = rd.len;
        if (rd.id < 62) tile_ars.push_back(b);
        else fetch_ars.push_back(b);
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end
      axi.ar_ready <= $urandom_range(99) < ar_pct;

      // R
      if (axi.r_valid && axi.r_ready) begin
        int id;
        id = int'(axi.r_id);
        if (id < 62) begin
          if (tile_beats == 0) first_tile_beat = cycle;
          last_tile_beat = cycle;
          tile_beats++;
        end
        if (open_id >= 0 && open_id != id) interleaves++;
        pending[id][0].beat++;
        if (pending[id][0].beat > pending[id][0].len) begin
          void'(pending[id].pop_front());
          outstanding--;
          open_id = -1;
        end else begin
          open_id = id;
        end
        axi.r_valid <= 1'b0;
      end
      if (!axi.r_valid || axi.r_ready) begin
        int choices[$];
        choices.delete();
        for (int i = 0; i < 64; i++) begin
          if (pending[i].size() != 0 && pending[i][0].ready_at <= cycle) choices.push_back(i);
        end
        if (choices.size() != 0 && $urandom_range(99) < r_pct) begin
          int id;
          read_t rd;
          id = choices[$urandom_range(choices.size()-1)];
          rd = pending[id][0];
          axi.r_valid <= 1'b1;
          axi.r_id <= AXI_ID_W'(id);
          axi.r_data <= read_block((rd.addr >> 5) + rd.beat);
          axi.r_resp <= rd.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          axi.r_last <= rd.beat == rd.len;
        end else begin
          axi.r_valid <= 1'b0;
        end
      end

      // AW AND W
      if (axi.aw_valid && axi.aw_ready) begin
        burst_t b;
        b.addr = longint'(axi.aw_addr);
        b.len  = int'(axi.aw_len);
        burst_check(b.addr, b.len, int'(axi.aw_size), int'(axi.aw_burst));
        aw_queue.push_back(b);
        aw_log.push_back(b);
      end
      if (axi.w_valid && axi.w_ready) begin
        beat_t w;
        w.data = axi.w_data;
        w.strb = axi.w_strb;
        w.last = axi.w_last;
        w_queue.push_back(w);
        if (w_beats == 0) first_w_beat = cycle;
        last_w_beat = cycle;
        w_beats++;
      end
      axi.aw_ready <= $urandom_range(99) < aw_pct;
      axi.w_ready  <= $urandom_range(99) < w_pct;

      // bursts whose beats have all arrived are written
      while (aw_queue.size() != 0 && w_queue.size() > aw_queue[0].len) begin
        burst_t b;
        resp_t  resp;
        b = aw_queue.pop_front();
        for (int k = 0; k <= b.len; k++) begin
          beat_t  w;
          longint block;
          w = w_queue.pop_front();
          if (w.last != (k == b.len)) begin
            fails++;
            $display("MEM: wlast wrong at beat %0d of %0d", k, b.len);
          end
          block = (b.addr >> 5) + k;
          if (!blocks.exists(block)) blocks[block] = read_block(block);
          for (int i = 0; i < 32; i++) begin
            if (w.strb[i]) begin
              blocks[block][8*i+:8] = w.data[8*i+:8];
              written[block*32+i]   = 1;
            end
          end
        end
        resp.ready_at = cycle + lat_min + $urandom_range(lat_max - lat_min);
        resp.error = in_error(b.addr, b.len);
        b_queue.push_back(resp);
      end

      // B
      if (axi.b_valid && axi.b_ready) begin
        void'(b_queue.pop_front());
        axi.b_valid <= 1'b0;
      end
      if (!axi.b_valid || axi.b_ready) begin
        if (b_queue.size() != 0 && b_queue[0].ready_at <= cycle && $urandom_range(99) < b_pct) begin
          axi.b_valid <= 1'b1;
          axi.b_id <= AXI_WRITE_ID;
          axi.b_resp <= b_queue[0].error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        end else begin
          axi.b_valid <= 1'b0;
        end
      end
    end
  end

endmodule
