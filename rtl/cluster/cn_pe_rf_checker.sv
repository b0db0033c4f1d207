// Occupancy assertions of a PE register file, attached with bind.
module cn_pe_rf_checker #(
    parameter int unsigned DEPTH   = 32,
    parameter int unsigned COUNT_W = 11
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      clear,
    input logic        [        1:0] write,
    input logic        [        1:0] room,
    input logic signed [COUNT_W-1:0] count
);

  assert property (@(posedge clk) disable iff (!rst_n) count <= $signed(COUNT_W'(DEPTH)))
  else $error("register file count above its depth");

  assert property (@(posedge clk) disable iff (!rst_n || clear) (write == 2'b11) |-> room[1])
  else $error("two entries appended without room");

  assert property (@(posedge clk) disable iff (!rst_n || clear) (write != 2'b00) |-> room[0])
  else $error("entry appended to a full register file");

endmodule

bind cn_pe_rf cn_pe_rf_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_pe_rf_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear),
    .write(write),
    .room (room),
    .count(count)
);
