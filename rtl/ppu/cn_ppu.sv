// Vector post-processor of one node, which requantizes the final psums of a tile per channel.
module cn_ppu
  import cn_pkg::*;
  import cn_ppu_pkg::*;
#(
    parameter int unsigned NODE = 0,
    parameter int unsigned LANE_WORDS = OUT_WORDS  // words of eight integer lanes, 1 or 2
) (
    input logic                    clk,
    input logic                    rst_n,
          cn_cfg_if.unit           cfg,
          cn_tile_if.unit          tile,
          cn_drain_if.dst          drain,
          cn_glb_port_if.requester param_port,
          cn_glb_port_if.requester out_port
);

  // ==========================================================================
  // CONFIGURATION
  // ==========================================================================
  cn_ppu_active_t active;

  cn_ppu_cfg #(
      .NODE(NODE)
  ) u_cfg (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .active(active)
  );

  // ==========================================================================
  // TILE CONTROL
  // ==========================================================================
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_RUN,
    ST_POOL,
    ST_FLUSH
  } state_e;

  state_e state;
  logic   tile_active;  // this tile drains its final psums here
  logic   out_flip;
  logic   done;
  logic   param_loaded;
  logic   param_busy;
  logic   param_error;
  logic   out_busy;
  logic   final_granted;
  logic   pool_busy;
  logic   pool_granted;
  logic   pool_error;

  assign tile_active = tile.start && !tile.abort && active.tile_enable && tile.last;

  // ROW TILES
  // The row tile is the tile's index on level 1, found from the rank of the
  // tile start, so the first tile of a resume knows it too. Level 0 holds
  // one tile or the channel tiles, whose last tile runs the pass.
  logic row_first;
  logic row_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_first <= 1'b0;
      row_last  <= 1'b0;
    end else if (tile_active && state == ST_IDLE) begin
      row_first <= tile.rank == active.pool.first_rank;
      row_last  <= tile.rank == active.pool.last_rank;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      out_flip <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      if (tile.abort) begin
        state <= ST_FLUSH;
      end else begin
        case (state)
          ST_IDLE: begin
            if (tile_active) begin
              state <= ST_LOAD;
              out_flip <= tile.half && active.out_streaming;
            end else if (tile.start) begin
              // the cluster drains elsewhere in this tile, so it ends at once
              done <= 1'b1;
            end
          end
          ST_LOAD: if (param_loaded) state <= ST_RUN;
          ST_RUN: begin
            if (final_granted && active.pool.enable) begin
              state <= ST_POOL;
            end else if (final_granted) begin
              state <= ST_IDLE;
              done  <= 1'b1;
            end
          end
          ST_POOL: begin
            if (pool_granted) begin
              state <= ST_IDLE;
              done  <= 1'b1;
            end
          end
          ST_FLUSH: begin
            if (!param_busy && !out_busy && !pool_busy) begin
              state <= ST_IDLE;
              done  <= 1'b1;
            end
          end
          default: state <= ST_IDLE;
        endcase
      end
    end
  end

  assign tile.done = done;
  assign tile.fault = param_error || pool_error;
  assign tile.fault_code = (param_error || pool_error) ? FAULT_ECC : FAULT_NONE;
  assign tile.empty = 1'b1;

  // ==========================================================================
  // PARAMETERS
  // ==========================================================================
  logic          [LANE_WORDS-1:0]             read_enable;
  logic          [LANE_WORDS-1:0][CHAN_W-1:0] read_chan;
  cn_ppu_param_t [LANE_WORDS-1:0][ LANES-1:0] lane_param;

  cn_ppu_param #(
      .READ_PORTS(LANE_WORDS)
  ) u_param (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (tile_active && state == ST_IDLE),
      .abort      (tile.abort),
      .base       (active.param_base),
      .flip       (tile.half && active.param_streaming),
      .channels   (active.param_channels),
      .loaded     (param_loaded),
      .busy       (param_busy),
      .ecc_error  (param_error),
      .port       (param_port),
      .read_enable(read_enable),
      .read_chan  (read_chan),
      .read_param (lane_param)
  );

  // ==========================================================================
  // OUTPUT NEST
  // ==========================================================================
  logic                  nest_valid;
  logic [OUT_ADDR_W-1:0] nest_addr;
  logic [    CHAN_W-1:0] nest_chan;
  logic                  nest_last;
  logic [OUT_ADDR_W-1:0] nest_next_addr;
  logic [    CHAN_W-1:0] nest_next_chan;
  logic                  nest_next_last;
  logic                  out_space;
  logic                  serial;  // the second word follows the first through lane word 0
  logic                  second_held;
  logic                  accept;
  logic                  accept_two;  // a second word with a step of its own

  assign serial = active.float_mode || LANE_WORDS < OUT_WORDS;
  assign drain.ready = rst_n && state == ST_RUN && nest_valid && out_space && !second_held;
  assign accept = drain.valid && drain.ready;
  assign accept_two = accept && drain.word_valid[1] && !nest_last;

  cn_ppu_nest u_nest (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (active.nest),
      .addr_base  (active.out_base),
      .chan_base  (active.chan_base),
      .start      (tile_active && state == ST_IDLE),
      .clear      (tile.abort),
      .advance_one(accept && !accept_two),
      .advance_two(accept_two),
      .valid      (nest_valid),
      .addr       (nest_addr),
      .chan       (nest_chan),
      .last_step  (nest_last),
      .next_addr  (nest_next_addr),
      .next_chan  (nest_next_chan),
      .next_last  (nest_next_last)
  );

  // ==========================================================================
  // DRAIN CAPTURE
  // ==========================================================================
  // A second word offered with the final step has no step of its own and is dropped.
  logic [OUT_WORDS-1:0]                  capture_valid;
  logic [OUT_WORDS-1:0][PSUM_WORD_W-1:0] capture_psum;
  logic [OUT_WORDS-1:0][ OUT_ADDR_W-1:0] capture_addr;
  logic [OUT_WORDS-1:0][     CHAN_W-1:0] capture_chan;
  logic [OUT_WORDS-1:0]                  capture_last;

  always_ff @(posedge clk) begin
    if (!rst_n || tile.abort) capture_valid <= '0;
    else capture_valid <= {accept_two, accept};
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      capture_psum <= drain.data;
      capture_addr <= {nest_next_addr, nest_addr};
      capture_chan <= {nest_next_chan, nest_chan};
      capture_last <= {nest_next_last, nest_last};
    end
  end

  // SERIAL SECOND WORD
  // Two words taken for one lane word close the drain for a cycle, in which
  // the held second word goes to lane word 0 from the capture registers.
  logic capture_second;

  assign second_held = capture_valid[1] && serial;

  always_ff @(posedge clk) begin
    if (!rst_n || tile.abort) capture_second <= 1'b0;
    else capture_second <= second_held;
  end

  // ==========================================================================
  // ROW PAIRING
  // ==========================================================================
  // The step after the last captured one is the walker's current step, so
  // pairing with it is decided one cycle after capture.
  function automatic logic same_row_other_half(input logic [OUT_ADDR_W-1:0] a,
                                               input logic [OUT_ADDR_W-1:0] b);
    return a[OUT_ADDR_W-1:1] == b[OUT_ADDR_W-1:1] && a[0] != b[0];
  endfunction

  logic [OUT_WORDS-1:0] pairs;

  always_comb begin
    pairs[0] = capture_valid[1] ? same_row_other_half(capture_addr[0], capture_addr[1]) :
        nest_valid && same_row_other_half(capture_addr[0], nest_addr);
    pairs[1] = nest_valid && same_row_other_half(capture_addr[1], nest_addr);
    if (capture_last[0]) pairs[0] = 1'b0;
    if (capture_last[1]) pairs[1] = 1'b0;
  end

  // ISSUE TO THE LANE WORDS
  logic [LANE_WORDS-1:0]                  issue_valid;
  logic [LANE_WORDS-1:0][PSUM_WORD_W-1:0] issue_psum;
  logic [LANE_WORDS-1:0][ OUT_ADDR_W-1:0] issue_addr;
  logic [LANE_WORDS-1:0][     CHAN_W-1:0] issue_chan;
  logic [LANE_WORDS-1:0]                  issue_last;
  logic [LANE_WORDS-1:0]                  issue_pairs;

  always_comb begin
    issue_valid[0] = capture_valid[0] || capture_second;
    issue_psum[0]  = capture_second ? capture_psum[1] : capture_psum[0];
    issue_addr[0]  = capture_second ? capture_addr[1] : capture_addr[0];
    issue_chan[0]  = capture_second ? capture_chan[1] : capture_chan[0];
    issue_last[0]  = capture_second ? capture_last[1] : capture_last[0];
    issue_pairs[0] = capture_second ? pairs[1] : pairs[0];
    for (int w = 1; w < LANE_WORDS; w++) begin
      issue_valid[w] = capture_valid[w] && !serial;
      issue_psum[w]  = capture_psum[w];
      issue_addr[w]  = capture_addr[w];
      issue_chan[w]  = capture_chan[w];
      issue_last[w]  = capture_last[w];
      issue_pairs[w] = pairs[w];
    end
  end

  assign read_enable = issue_valid;
  assign read_chan   = issue_chan;

  logic         [LANE_WORDS-1:0]                  lane_valid;
  logic         [LANE_WORDS-1:0][PSUM_WORD_W-1:0] lane_psum;
  cn_ppu_meta_t [LANE_WORDS-1:0]                  lane_meta;

  always_ff @(posedge clk) begin
    if (!rst_n || tile.abort) lane_valid <= '0;
    else lane_valid <= issue_valid;
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < LANE_WORDS; w++) begin
      if (issue_valid[w]) begin
        lane_psum[w] <= issue_psum[w];
        lane_meta[w].addr <= issue_addr[w] ^ (OUT_ADDR_W'(out_flip) << OUT_BANK_BIT);
        lane_meta[w].final_step <= issue_last[w];
        lane_meta[w].pairs <= issue_pairs[w];
      end
    end
  end

  // ==========================================================================
  // LANES
  // ==========================================================================
  logic          [OUT_WORDS-1:0] result_valid;
  cn_ppu_entry_t [OUT_WORDS-1:0] result_entry;

  // Only lane word 0 has FP8 lanes, because FP8 needs eight values per cycle.
  for (genvar w = 0; w < LANE_WORDS; w++) begin : g_word
    cn_ppu_word #(
        .FLOAT(w == 0)
    ) u_word (
        .clk            (clk),
        .rst_n          (rst_n),
        .flush          (tile.abort),
        .in_valid       (lane_valid[w]),
        .psum           (lane_psum[w]),
        .param          (lane_param[w]),
        .in_meta        (lane_meta[w]),
        .zero_point     (active.zero_point),
        .clamp_min      (active.clamp_min),
        .clamp_max      (active.clamp_max),
        .float_mode     (active.float_mode),
        .e5m2           (active.e5m2),
        .float_clamp_min(active.float_clamp_min),
        .float_clamp_max(active.float_clamp_max),
        .out_valid      (result_valid[w]),
        .out_entry      (result_entry[w])
    );
  end

  for (genvar w = LANE_WORDS; w < OUT_WORDS; w++) begin : g_no_word
    assign result_valid[w] = 1'b0;
    assign result_entry[w] = '0;
  end

  // ==========================================================================
  // OUTPUT
  // ==========================================================================
  // The output queue and the pooling pass share the port. The pass starts
  // only after the last output write is granted, so they never overlap. The
  // pass keeps the port after an abort until its presented request is granted.
  cn_glb_port_if queue_port ();
  cn_glb_port_if pool_port ();
  logic pool_owns;

  assign pool_owns = state == ST_POOL || pool_busy;

  assign out_port.req = pool_owns ? pool_port.req : queue_port.req;
  assign out_port.we = pool_owns ? pool_port.we : queue_port.we;
  assign out_port.addr = pool_owns ? pool_port.addr : queue_port.addr;
  assign out_port.wdata = pool_owns ? pool_port.wdata : queue_port.wdata;
  assign out_port.lane_we = pool_owns ? pool_port.lane_we : queue_port.lane_we;
  assign queue_port.gnt = !pool_owns && out_port.gnt;
  assign pool_port.gnt = pool_owns && out_port.gnt;
  assign pool_port.rvalid = out_port.rvalid;
  assign pool_port.rdata = out_port.rdata;
  assign pool_port.rerr = out_port.rerr;
  assign queue_port.rvalid = 1'b0;
  assign queue_port.rdata = '0;
  assign queue_port.rerr = 1'b0;

  cn_ppu_pool u_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (state == ST_RUN && final_granted && active.pool.enable && !tile.abort),
      .abort        (tile.abort),
      .cfg          (active.pool),
      .flip         (out_flip),
      .row_first    (row_first),
      .row_last     (row_last),
      .busy         (pool_busy),
      .final_granted(pool_granted),
      .ecc_error    (pool_error),
      .port         (pool_port)
  );

  cn_ppu_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (tile.abort),
      .push         (result_valid),
      .push_entry   (result_entry),
      .reserve      ({accept_two, accept && !accept_two}),
      .space        (out_space),
      .busy         (out_busy),
      .final_granted(final_granted),
      .port         (queue_port)
  );

endmodule
