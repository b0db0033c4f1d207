// Pooling pass over a tile's output block in the global buffer, one window element per cycle.
module cn_ppu_pool
  import cn_pkg::*;
  import cn_ppu_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  logic                    abort,
    input  cn_ppu_pool_cfg_t        cfg,
    input  logic                    flip,           // other bank for streaming half 1
    input  logic                    row_first,      // first tile of the row level
    input  logic                    row_last,
    output logic                    busy,
    output logic                    final_granted,
    output logic                    ecc_error,
           cn_glb_port_if.requester port
);

  localparam int unsigned COORD_W = 11;  // signed input coordinates
  localparam int unsigned WRITE_DEPTH = 8;  // pooled units between the lanes and the port
  localparam int unsigned OPEN_W = $clog2(WRITE_DEPTH + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_WALK,
    ST_DRAIN
  } state_e;

  state_e                  state;

  // ==========================================================================
  // WALK
  // ==========================================================================
  logic   [           7:0] out_y;
  logic   [           7:0] out_x;
  logic   [           2:0] group;
  logic   [           1:0] window_row;
  logic   [           1:0] window_col;
  logic   [   COORD_W-1:0] start_y;  // input row of window row 0
  logic   [   COORD_W-1:0] start_x;
  logic   [OUT_ADDR_W-1:0] line_addr;  // unit of (start_y, 0, 0)
  logic   [OUT_ADDR_W-1:0] column_addr;  // unit of (start_y, start_x, 0)
  logic   [OUT_ADDR_W-1:0] row_addr;  // unit of (start_y + window_row, start_x, group)
  logic   [OUT_ADDR_W-1:0] element_addr;
  logic   [OUT_ADDR_W-1:0] write_addr;
  logic   [   COORD_W-1:0] element_y;
  logic   [   COORD_W-1:0] element_x;
  logic                    previous_row;  // a row of the previous row tile's block
  logic                    row_outside;
  logic                    row_padded;
  logic                    column_outside;
  logic                    padded;
  logic                    last_col;
  logic                    last_row;
  logic                    last_element;
  logic                    last_window;
  logic   [           1:0] window_last;
  logic   [           7:0] out_y_last;
  logic   [           7:0] height_last;  // last row before the bottom padding
  logic   [   COORD_W-1:0] stride;
  logic   [           1:0] skip_rows;
  logic   [OUT_ADDR_W-1:0] skip_lines;  // skipped pooled rows in input units
  logic   [OUT_ADDR_W-1:0] skip_writes;  // and in pooled units
  logic   [           2:0] write_group;
  logic                    stopping;
  logic   [    OPEN_W-1:0] open_windows;  // last element issued, write not yet granted
  logic                    room;
  logic                    held;  // a request waits for its grant
  logic                    held_write;
  logic                    write_ready;
  logic                    present_write;
  logic                    present_read;
  logic                    element_step;

  assign window_last = cfg.window3 ? 2'd2 : 2'd1;
  assign stride = COORD_W'(cfg.stride);
  assign element_y = start_y + COORD_W'(window_row);
  assign element_x = start_x + COORD_W'(window_col);
  assign row_outside = $signed(element_y) < 0 || $signed(element_y) > $signed({3'b000, height_last});

  // Across row tiles the block's top and bottom are padded only at the edges
  // of the layer, and rows above the block come from the previous row tile.
  // Columns past the valid width and, at the last row tile, rows past the
  // valid height hold partial sums of pad input, so they count as padding.
  assign previous_row = cfg.across && !row_first && $signed(element_y) < 0;
  assign row_padded = row_outside && (!cfg.across || ($signed(element_y) < 0 ? row_first : row_last));
  assign column_outside = $signed(element_x) < 0 || $signed(element_x) > $signed({3'b000, cfg.valid_width_m1});
  assign padded = row_padded || column_outside;
  assign last_col = window_col == window_last;
  assign last_row = window_row == window_last;
  assign last_element = last_row && last_col;
  assign last_window = group == cfg.groups_m1 && out_x == cfg.out_width_m1 && out_y == out_y_last;

  // FIRST AND LAST ROW TILES
  assign skip_rows = row_first ? cfg.skip_first : 2'd0;
  assign skip_lines = (skip_rows[0] ? cfg.line_step : '0) + (skip_rows[1] ? cfg.line_step << 1 : '0);
  assign skip_writes = (skip_rows[0] ? cfg.pool_line : '0) + (skip_rows[1] ? cfg.pool_line << 1 : '0);

  always_ff @(posedge clk) begin
    if (state == ST_IDLE && start) begin
      out_y_last  <= cfg.out_height_m1 + (row_last ? 8'(cfg.extra_last) : 8'd0);
      height_last <= row_last ? cfg.valid_height_m1 : cfg.in_height_m1;
    end
  end
  assign room = open_windows < OPEN_W'(WRITE_DEPTH);

  // PORT CHOICE
  // A presented request is held until its grant. Otherwise a pooled unit
  // waiting to be written goes first, and reads take the other cycles.
  assign present_write = held ? held_write : write_ready && state != ST_IDLE && !stopping;
  assign present_read = held ? !held_write : !write_ready && state == ST_WALK && !padded && room && !stopping;
  assign element_step = state == ST_WALK && !stopping && (padded ? room && !held : present_read && port.gnt);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_write <= 1'b0;
    end else begin
      held <= port.req && !port.gnt;
      held_write <= port.we;
    end
  end

  // An abort still completes the request it has presented.
  always_ff @(posedge clk) begin
    if (!rst_n) stopping <= 1'b0;
    else if (state == ST_IDLE) stopping <= 1'b0;
    else if (abort) stopping <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else if (abort || stopping) begin
      if (!port.req || port.gnt) state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE:  if (start) state <= ST_WALK;
        ST_WALK:  if (element_step && last_element && last_window) state <= ST_DRAIN;
        ST_DRAIN: if (final_granted) state <= ST_IDLE;
        default:  state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_IDLE && start) begin
      out_y <= 8'(skip_rows);
      out_x <= '0;
      group <= '0;
      window_row <= '0;
      window_col <= '0;
      start_y <= COORD_W'(skip_rows) * stride - COORD_W'(cfg.pad_top);
      start_x <= -COORD_W'(cfg.pad_left);
      line_addr <= cfg.first_addr + skip_lines;
      column_addr <= cfg.first_addr + skip_lines;
      row_addr <= cfg.first_addr + skip_lines;
      element_addr <= cfg.first_addr + skip_lines;
    end else if (element_step && !last_col) begin
      window_col   <= window_col + 1'b1;
      element_addr <= element_addr + cfg.pitch;
    end else if (element_step && !last_row) begin
      window_col   <= '0;
      window_row   <= window_row + 1'b1;
      row_addr     <= row_addr + cfg.row_stride;
      element_addr <= row_addr + cfg.row_stride;
    end else if (element_step) begin
      // next window
      window_col <= '0;
      window_row <= '0;
      if (group != cfg.groups_m1) begin
        group <= group + 1'b1;
        row_addr <= column_addr + OUT_ADDR_W'(group) + 1'b1;
        element_addr <= column_addr + OUT_ADDR_W'(group) + 1'b1;
      end else if (out_x != cfg.out_width_m1) begin
        group <= '0;
        out_x <= out_x + 1'b1;
        start_x <= start_x + stride;
        column_addr <= column_addr + cfg.column_step;
        row_addr <= column_addr + cfg.column_step;
        element_addr <= column_addr + cfg.column_step;
      end else begin
        group <= '0;
        out_x <= '0;
        out_y <= out_y + 1'b1;
        start_x <= -COORD_W'(cfg.pad_left);
        start_y <= start_y + stride;
        line_addr <= line_addr + cfg.line_step;
        column_addr <= line_addr + cfg.line_step;
        row_addr <= line_addr + cfg.line_step;
        element_addr <= line_addr + cfg.line_step;
      end
    end
  end

  // ==========================================================================
  // ELEMENT TOKENS
  // ==========================================================================
  // Every element, read or padded, enters a delay line of the read latency,
  // so a read's token meets its data and padded ones keep their place.
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic read;
    logic final_window;
    logic half;
  } token_t;

  token_t                      issued;
  token_t [GLB_RD_LATENCY-1:0] token_pipe;
  token_t                      returned;
  logic                        discard;
  logic   [    OUT_ADDR_W-1:0] read_unit;
  logic   [    OUT_ADDR_W-1:0] write_unit;

  assign issued = '{
          valid: element_step,
          first: window_row == '0 && window_col == '0,
          last: last_element,
          read: !padded,
          final_window: last_window,
          half: read_unit[0]
      };

  always_ff @(posedge clk) begin
    if (!rst_n) token_pipe <= '0;
    else token_pipe <= {token_pipe[GLB_RD_LATENCY-2:0], issued};
  end

  assign returned = token_pipe[GLB_RD_LATENCY-1];

  always_ff @(posedge clk) begin
    if (!rst_n) discard <= 1'b0;
    else if (state == ST_IDLE && start) discard <= 1'b0;
    else if (abort) discard <= 1'b1;
  end

  // ==========================================================================
  // LANES
  // ==========================================================================
  // Every lane keeps the same time, so lane 0 speaks for all of them.
  logic [63:0] unit_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] lane_final;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0][7:0] lane_byte;

  assign unit_data = returned.half ? port.rdata[127:64] : port.rdata[63:0];

  for (genvar i = 0; i < LANES; i++) begin : g_lane
    cn_ppu_pool_lane u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (discard || abort),
        .in_valid  (returned.valid && !discard),
        .in_first  (returned.first),
        .in_last   (returned.last),
        .in_read   (returned.read),
        .in_final  (returned.final_window),
        .in_byte   (unit_data[8*i+:8]),
        .float_mode(cfg.float_mode),
        .e5m2      (cfg.e5m2),
        .average   (cfg.average),
        .count_pad (cfg.count_pad),
        .window3   (cfg.window3),
        .zero_point(cfg.zero_point),
        .out_valid (lane_valid[i]),
        .out_final (lane_final[i]),
        .out_byte  (lane_byte[i])
    );
  end

  // ==========================================================================
  // WRITES
  // ==========================================================================
  logic                write_full;
  logic                write_empty;
  logic                write_granted;
  logic [OUT_UNIT_W:0] write_head;  // final flag and pooled unit
  logic [  OPEN_W-1:0] write_count;

  cn_fifo #(
      .WIDTH(OUT_UNIT_W + 1),
      .DEPTH(WRITE_DEPTH)
  ) u_writes (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (state == ST_IDLE && start),
      .push     (lane_valid[0]),
      .push_data({lane_final[0], lane_byte}),
      .full     (write_full),
      .pop      (write_granted),
      .pop_data (write_head),
      .empty    (write_empty),
      .count    (write_count)
  );

  assign write_ready   = !write_empty;
  assign write_granted = port.req && port.we && port.gnt;

  always_ff @(posedge clk) begin
    if (!rst_n || (state == ST_IDLE && start)) begin
      open_windows <= '0;
    end else begin
      case ({
        element_step && last_element, write_granted
      })
        2'b10:   open_windows <= open_windows + 1'b1;
        2'b01:   open_windows <= open_windows - 1'b1;
        default: ;
      endcase
    end
  end

  // A sparse pixel leaves its second set of groups unwritten.
  always_ff @(posedge clk) begin
    if (state == ST_IDLE && start) begin
      write_addr <= cfg.pool_base + skip_writes;
      write_group <= '0;
    end else if (write_granted) begin
      write_group <= write_group == cfg.groups_m1 ? '0 : write_group + 1'b1;
      write_addr <= write_addr + 1'b1 +
          (cfg.sparse && write_group == cfg.groups_m1 ? OUT_ADDR_W'(cfg.groups_m1) + 1'b1 : '0);
    end
  end

  // ==========================================================================
  // PORT
  // ==========================================================================
  // The previous row tile's block lies one block further on in the other half.
  assign read_unit = (previous_row ? element_addr + cfg.block_units : element_addr) ^
      (OUT_ADDR_W'(flip ^ previous_row) << OUT_BANK_BIT);
  assign write_unit = write_addr ^ (OUT_ADDR_W'(flip) << OUT_BANK_BIT);

  assign port.req = present_write || present_read;
  assign port.we = present_write;
  assign port.addr = present_write ? write_unit[OUT_ADDR_W-1:1] : read_unit[OUT_ADDR_W-1:1];
  assign port.wdata = present_write ? {2{write_head[OUT_UNIT_W-1:0]}} : '0;
  assign port.lane_we = !present_write ? 4'b0000 : write_unit[0] ? 4'b1100 : 4'b0011;

  always_comb begin
    busy = state != ST_IDLE;
    for (int k = 0; k < GLB_RD_LATENCY; k++) begin
      if (token_pipe[k].valid) busy = 1'b1;
    end
  end
  assign final_granted = write_granted && write_head[OUT_UNIT_W] && !stopping;
  assign ecc_error = port.rvalid && port.rerr && !discard;

  // The enable is decided by the post-processor that starts the pass, and
  // the queue never fills because open windows are limited to its depth.
  logic unused_pool;
  assign unused_pool = cfg.enable ^ write_full ^ (|write_count) ^ (|cfg.first_rank) ^ (|cfg.last_rank);

endmodule
