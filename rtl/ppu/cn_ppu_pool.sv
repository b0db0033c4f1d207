// Pooling pass over a tile's output block in the global buffer.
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
    output logic                    busy,
    output logic                    final_granted,
    output logic                    ecc_error,
           cn_glb_port_if.requester port
);

  localparam int unsigned COORD_W = 10;  // signed input coordinates
  localparam int unsigned SUM_W = 13;  // nine differences of up to 255
  localparam int unsigned RECIPROCAL_W = 16;
  localparam int unsigned RECIPROCAL_SHIFT = 15;
  localparam int unsigned PRODUCT_W = SUM_W + RECIPROCAL_W + 1;
  localparam int unsigned WINDOW_COUNT_W = 4;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_WAIT,
    ST_SCALE,
    ST_ROUND,
    ST_WRITE
  } state_e;

  // R[n] = round(2^15 / n), R[0] unused
  function automatic logic [RECIPROCAL_W-1:0] reciprocal(input logic [WINDOW_COUNT_W-1:0] n);
    case (n)
      4'd1: return 16'd32768;
      4'd2: return 16'd16384;
      4'd3: return 16'd10923;
      4'd4: return 16'd8192;
      4'd5: return 16'd6554;
      4'd6: return 16'd5461;
      4'd7: return 16'd4681;
      4'd8: return 16'd4096;
      4'd9: return 16'd3641;
      default: return 16'd0;
    endcase
  endfunction

  state_e                      state;

  // ==========================================================================
  // WALK
  // ==========================================================================
  logic   [               7:0] out_y;
  logic   [               7:0] out_x;
  logic   [               2:0] group;
  logic   [               1:0] window_row;
  logic   [               1:0] window_col;
  logic   [       COORD_W-1:0] start_y;  // input row of window row 0
  logic   [       COORD_W-1:0] start_x;
  logic   [    OUT_ADDR_W-1:0] line_addr;  // unit of (start_y, 0, 0)
  logic   [    OUT_ADDR_W-1:0] column_addr;  // unit of (start_y, start_x, 0)
  logic   [    OUT_ADDR_W-1:0] row_addr;  // unit of (start_y + window_row, start_x, group)
  logic   [    OUT_ADDR_W-1:0] element_addr;
  logic   [    OUT_ADDR_W-1:0] write_addr;
  logic   [       COORD_W-1:0] element_y;
  logic   [       COORD_W-1:0] element_x;
  logic                        row_outside;
  logic                        column_outside;
  logic                        padded;
  logic                        last_col;
  logic                        last_row;
  logic                        last_group;
  logic                        last_x;
  logic                        last_y;
  logic   [               1:0] window_last;
  logic                        read_request;
  logic                        read_granted;
  logic                        element_step;
  logic   [WINDOW_COUNT_W-1:0] reads_issued;
  logic   [WINDOW_COUNT_W-1:0] reads_returned;
  logic                        discard;
  logic   [    OUT_ADDR_W-1:0] read_unit;
  logic   [    OUT_ADDR_W-1:0] write_unit;

  assign window_last = cfg.window3 ? 2'd2 : 2'd1;
  assign element_y = start_y + COORD_W'(window_row);
  assign element_x = start_x + COORD_W'(window_col);
  assign row_outside = $signed(element_y) < 0 || $signed(element_y) > $signed({2'b00, cfg.in_height_m1});
  assign column_outside = $signed(element_x) < 0 || $signed(element_x) > $signed({2'b00, cfg.in_width_m1});
  assign padded = row_outside || column_outside;
  assign last_col = window_col == window_last;
  assign last_row = window_row == window_last;
  assign last_group = group == cfg.groups_m1;
  assign last_x = out_x == cfg.out_width_m1;
  assign last_y = out_y == cfg.out_height_m1;

  // A padded element takes a cycle without a request.
  assign read_request = state == ST_READ && !padded;
  assign read_granted = read_request && port.gnt;
  assign element_step = state == ST_READ && (padded || port.gnt);

  // An abort still completes the request it has presented.
  logic stopping;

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
        ST_IDLE:  if (start) state <= ST_READ;
        ST_READ:  if (element_step && last_row && last_col) state <= ST_WAIT;
        ST_WAIT:  if (reads_returned == reads_issued) state <= ST_SCALE;
        ST_SCALE: state <= ST_ROUND;
        ST_ROUND: state <= ST_WRITE;
        ST_WRITE: begin
          if (port.gnt) state <= (last_group && last_x && last_y) ? ST_IDLE : ST_READ;
        end
        default:  state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_IDLE && start) begin
      out_y <= '0;
      out_x <= '0;
      group <= '0;
      window_row <= '0;
      window_col <= '0;
      start_y <= -COORD_W'(cfg.pad_top);
      start_x <= -COORD_W'(cfg.pad_left);
      line_addr <= cfg.first_addr;
      column_addr <= cfg.first_addr;
      row_addr <= cfg.first_addr;
      element_addr <= cfg.first_addr;
      write_addr <= cfg.pool_base;
    end else if (element_step) begin
      if (last_col) begin
        window_col <= '0;
        window_row <= last_row ? 2'd0 : window_row + 1'b1;
        row_addr <= last_row ? column_addr + OUT_ADDR_W'(group) : row_addr + cfg.row_stride;
        element_addr <= last_row ? column_addr + OUT_ADDR_W'(group) : row_addr + cfg.row_stride;
      end else begin
        window_col   <= window_col + 1'b1;
        element_addr <= element_addr + OUT_ADDR_W'(cfg.groups_m1) + 1'b1;
      end
    end else if (state == ST_WRITE && port.gnt) begin
      write_addr <= write_addr + 1'b1;
      if (!last_group) begin
        group <= group + 1'b1;
        row_addr <= column_addr + OUT_ADDR_W'(group) + 1'b1;
        element_addr <= column_addr + OUT_ADDR_W'(group) + 1'b1;
      end else if (!last_x) begin
        group <= '0;
        out_x <= out_x + 1'b1;
        start_x <= start_x + (cfg.stride2 ? COORD_W'(2) : COORD_W'(1));
        column_addr <= column_addr + cfg.column_step;
        row_addr <= column_addr + cfg.column_step;
        element_addr <= column_addr + cfg.column_step;
      end else begin
        group <= '0;
        out_x <= '0;
        out_y <= out_y + 1'b1;
        start_x <= -COORD_W'(cfg.pad_left);
        start_y <= start_y + (cfg.stride2 ? COORD_W'(2) : COORD_W'(1));
        line_addr <= line_addr + cfg.line_step;
        column_addr <= line_addr + cfg.line_step;
        row_addr <= line_addr + cfg.line_step;
        element_addr <= line_addr + cfg.line_step;
      end
    end
  end

  // ==========================================================================
  // READ RETURN
  // ==========================================================================
  // Read data returns a fixed latency after the grant, so the half of each
  // read travels down a matching delay line.
  logic [GLB_RD_LATENCY-1:0] half_pipe;
  logic [              63:0] unit_data;
  logic                      first_value;

  always_ff @(posedge clk) begin
    half_pipe <= {half_pipe[GLB_RD_LATENCY-2:0], read_unit[0]};
  end

  assign unit_data = half_pipe[GLB_RD_LATENCY-1] ? port.rdata[127:64] : port.rdata[63:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_issued <= '0;
      reads_returned <= '0;
      discard <= 1'b0;
    end else if (state == ST_IDLE && start) begin
      reads_issued <= '0;
      reads_returned <= '0;
      discard <= 1'b0;
    end else begin
      if (state == ST_WRITE && port.gnt) begin
        reads_issued   <= '0;
        reads_returned <= '0;
      end else begin
        if (read_granted) reads_issued <= reads_issued + 1'b1;
        if (port.rvalid) reads_returned <= reads_returned + 1'b1;
      end
      if (abort) discard <= 1'b1;
    end
  end

  assign first_value = reads_returned == '0;

  // ==========================================================================
  // ACCUMULATE
  // ==========================================================================
  // FP8 bytes order by value through a sign-magnitude key, with -0 equal to
  // +0, so the first element met wins a tie.
  function automatic logic signed [8:0] float_key(input logic [7:0] code);
    return code[7] ? -$signed({2'b00, code[6:0]}) : $signed({2'b00, code[6:0]});
  endfunction

  function automatic logic float_nan(input logic [6:0] code, input logic is_e5m2);
    return is_e5m2 ? code[6:2] == 5'h1F && code[1:0] != '0 : code[6:0] == 7'h7F;
  endfunction

  logic [LANES-1:0][      7:0] best;
  logic [LANES-1:0]            seen_nan;
  logic [LANES-1:0][SUM_W-1:0] sum;

  always_ff @(posedge clk) begin
    if (port.rvalid && !discard && state != ST_IDLE) begin
      for (int i = 0; i < LANES; i++) begin
        logic [7:0] value;
        logic larger;
        value = unit_data[8*i+:8];
        if (cfg.float_mode) larger = float_key(value) > float_key(best[i]);
        else larger = $signed(value) > $signed(best[i]);
        if (first_value || larger) best[i] <= value;
        seen_nan[i] <= (first_value ? 1'b0 : seen_nan[i]) || (cfg.float_mode && float_nan(
            value[6:0], cfg.e5m2
        ));
        sum[i] <= (first_value ? '0 : sum[i]) + SUM_W'($signed(
            value
        )) - SUM_W'($signed(
            cfg.zero_point
        ));
      end
    end else if (state == ST_READ && window_row == '0 && window_col == '0) begin
      // a window of padded elements only averages to the zero point
      sum <= '0;
    end
  end

  // ==========================================================================
  // AVERAGE
  // ==========================================================================
  logic [WINDOW_COUNT_W-1:0]                divisor;
  logic [         LANES-1:0][PRODUCT_W-1:0] scaled;
  logic [         LANES-1:0][          7:0] result;

  assign divisor = cfg.count_pad ? (cfg.window3 ? 4'd9 : 4'd4) : reads_issued;

  always_ff @(posedge clk) begin
    if (state == ST_SCALE) begin
      for (int i = 0; i < LANES; i++) begin
        scaled[i] <= PRODUCT_W'($signed(sum[i]) * $signed({1'b0, reciprocal(divisor)}));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_ROUND) begin
      for (int i = 0; i < LANES; i++) begin
        logic signed [PRODUCT_W-1:0] floor_value;
        logic [RECIPROCAL_SHIFT-1:0] below;
        logic round_up;
        logic signed [PRODUCT_W-1:0] rounded;
        floor_value = $signed(scaled[i]) >>> RECIPROCAL_SHIFT;
        below = scaled[i][RECIPROCAL_SHIFT-1:0];
        round_up = below[RECIPROCAL_SHIFT-1] && (below[RECIPROCAL_SHIFT-2:0] != '0 || floor_value[0]);
        rounded = floor_value + PRODUCT_W'(round_up) + PRODUCT_W'($signed(cfg.zero_point));
        if (!cfg.average && reads_issued == '0) result[i] <= 8'h00;
        else if (!cfg.average) result[i] <= seen_nan[i] ? 8'h7F : best[i];
        else if (rounded > 127) result[i] <= 8'h7F;
        else if (rounded < -128) result[i] <= 8'h80;
        else result[i] <= rounded[7:0];
      end
    end
  end

  // ==========================================================================
  // PORT
  // ==========================================================================
  assign read_unit = element_addr ^ (OUT_ADDR_W'(flip) << OUT_BANK_BIT);
  assign write_unit = write_addr ^ (OUT_ADDR_W'(flip) << OUT_BANK_BIT);

  assign port.req = read_request || state == ST_WRITE;
  assign port.we = state == ST_WRITE;
  assign port.addr = state == ST_WRITE ? write_unit[OUT_ADDR_W-1:1] : read_unit[OUT_ADDR_W-1:1];
  assign port.wdata = {result, result};
  assign port.lane_we = state != ST_WRITE ? 4'b0000 : write_unit[0] ? 4'b1100 : 4'b0011;

  assign busy = state != ST_IDLE || reads_issued != reads_returned;
  assign final_granted = state == ST_WRITE && port.gnt && last_group && last_x && last_y;
  assign ecc_error = port.rvalid && port.rerr && !discard;

  // The enable is decided by the post-processor that starts the pass.
  logic unused_enable;
  assign unused_enable = cfg.enable;

endmodule
