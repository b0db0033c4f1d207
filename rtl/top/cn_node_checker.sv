// Completion assertions for the tile control of cn_node, attached with bind.
module cn_node_checker #(
    parameter int unsigned UNITS = 5
) (
    input logic             clk,
    input logic             rst_n,
    input logic             tile_start,
    input logic             tile_abort,
    input logic             tile_done,
    input logic [UNITS-1:0] unit_done
);

  // UNIT REPORTS
  // A unit done in the start or abort cycle belongs to the tile before, so
  // it is not counted for the one that follows.
  logic [UNITS-1:0] reported;
  logic [UNITS-1:0] flush_reported;
  logic             flushing;
  logic             all_now;

  assign all_now = &(reported | unit_done);

  always_ff @(posedge clk) begin
    if (!rst_n || tile_start || tile_abort || all_now) reported <= '0;
    else reported <= reported | unit_done;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushing       <= 1'b0;
      flush_reported <= '0;
    end else if (tile_abort) begin
      flushing       <= 1'b1;
      flush_reported <= '0;
    end else begin
      if (tile_done || tile_start) flushing <= 1'b0;
      flush_reported <= flush_reported | unit_done;
    end
  end

  // NODE COMPLETION
  assert property (@(posedge clk) disable iff (!rst_n) tile_done |-> $past(all_now && !tile_start && !tile_abort))
  else $error("node done before every unit has reported");

  assert property (@(posedge clk) disable iff (!rst_n) tile_done && flushing |-> &$past(flush_reported | unit_done))
  else $error("node done after an abort before every unit has finished its flush");

  assert property (@(posedge clk) disable iff (!rst_n) tile_abort |=> !tile_done)
  else $error("done of an aborted tile passed on");

endmodule
