// Drain, global-buffer and tile handshake assertions for cn_ppu, attached with bind.
module cn_ppu_checker
  import cn_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          idle,
    input logic                                          running,
    input logic                                          param_loaded,
    input logic                                          param_busy,
    // drain
    input logic                                          drain_valid,
    input logic                                          drain_ready,
    input logic      [             1:0]                  drain_word_valid,
    input logic      [             1:0][PSUM_WORD_W-1:0] drain_data,
    // parameter reads
    input logic                                          param_req,
    input logic                                          param_gnt,
    input logic                                          param_we,
    input logic      [ GLB_LOCAL_W-1:0]                  param_addr,
    input logic                                          param_rvalid,
    // output writes
    input logic                                          out_req,
    input logic                                          out_gnt,
    input logic                                          out_we,
    input logic      [ GLB_LOCAL_W-1:0]                  out_addr,
    input logic      [GLB_ROW_BITS-1:0]                  out_wdata,
    input logic      [   GLB_LANES-1:0]                  out_lane_we,
    // tile
    input logic                                          tile_start,
    input logic                                          tile_abort,
    input logic                                          tile_done,
    input logic                                          tile_fault,
    input cn_fault_e                                     tile_fault_code
);

  // ==========================================================================
  // DRAIN
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> drain_word_valid inside {2'b01, 2'b11})
  else $error("drain word_valid is neither 01 nor 11");
  assert property (@(posedge clk) disable iff (!rst_n || tile_abort)
      drain_valid && !drain_ready |=> drain_valid && $stable(
      drain_word_valid
  ) && $stable(
      drain_data
  ))
  else $error("drain offer withdrawn or changed before ready");
  assert property (@(posedge clk) disable iff (!rst_n) drain_ready |-> running && param_loaded)
  else $error("drain accepted before the parameters of the tile were loaded");

  // ==========================================================================
  // PARAMETER PORT
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) param_req |-> !param_we)
  else $error("parameter port writes");
  assert property (@(posedge clk) disable iff (!rst_n) param_req && !param_gnt |=> param_req && $stable(param_addr))
  else $error("parameter read dropped or changed before its grant");
  assert property (@(posedge clk) disable iff (!rst_n) param_gnt |-> param_req)
  else $error("parameter port granted without a request");
  assert property (@(posedge clk) disable iff (!rst_n) param_rvalid |-> param_busy)
  else $error("parameter read data without an outstanding read");
  assert property (@(posedge clk) disable iff (!rst_n) running |-> !param_req)
  else $error("parameter read while the drain runs");

  // ==========================================================================
  // OUTPUT PORT
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) out_req && out_we |-> out_lane_we inside {4'b0011, 4'b1100, 4'b1111})
  else $error("output write with an illegal lane enable");
  assert property (@(posedge clk) disable iff (!rst_n) out_req && !out_gnt |=> out_req && $stable(
      out_addr
  ) && $stable(
      out_wdata
  ) && $stable(
      out_lane_we
  ))
  else $error("output write dropped or changed before its grant");
  assert property (@(posedge clk) disable iff (!rst_n) out_gnt |-> out_req)
  else $error("output port granted without a request");

  // ==========================================================================
  // TILE
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) tile_start && !tile_abort |-> idle)
  else $error("tile started while the post-processor is busy");
  assert property (@(posedge clk) disable iff (!rst_n) tile_done |=> !tile_done)
  else $error("tile done is not a pulse");
  assert property (@(posedge clk) disable iff (!rst_n) tile_fault |-> tile_fault_code == FAULT_ECC)
  else $error("post-processor fault other than ECC");

endmodule

bind cn_ppu cn_ppu_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .idle            (state == ST_IDLE),
    .running         (state == ST_RUN),
    .param_loaded    (param_loaded),
    .param_busy      (param_busy),
    .drain_valid     (drain.valid),
    .drain_ready     (drain.ready),
    .drain_word_valid(drain.word_valid),
    .drain_data      (drain.data),
    .param_req       (param_port.req),
    .param_gnt       (param_port.gnt),
    .param_we        (param_port.we),
    .param_addr      (param_port.addr),
    .param_rvalid    (param_port.rvalid),
    .out_req         (out_port.req),
    .out_gnt         (out_port.gnt),
    .out_we          (out_port.we),
    .out_addr        (out_port.addr),
    .out_wdata       (out_port.wdata),
    .out_lane_we     (out_port.lane_we),
    .tile_start      (tile.start),
    .tile_abort      (tile.abort),
    .tile_done       (tile.done),
    .tile_fault      (tile.fault),
    .tile_fault_code (tile.fault_code)
);
