// Occupancy assertions of a PE register file, attached with bind.
module cn_pe_rf_checker #(
    parameter int unsigned DEPTH   = 32,
    parameter int unsigned COUNT_W = 11,
    parameter int unsigned ADDR_W  = 5
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  clear,
    input logic        [        1:0]             write,
    input logic        [        1:0]             room,
    input logic signed [COUNT_W-1:0]             count,
    input logic        [        1:0]             bank_read,
    input logic        [        1:0]             bank_write,
    input logic        [        1:0][ADDR_W-2:0] bank_row,
    input logic        [ ADDR_W-1:0]             read_addr
);

  assert property (@(posedge clk) disable iff (!rst_n) count <= $signed(COUNT_W'(DEPTH)))
  else $error("register file count above its depth");

  // A step issues only when its entries are held, so a single release of at
  // most 2^RELEASE_W - 1 entries is the deepest the count can fall below zero.
  assert property (@(posedge clk) disable iff (!rst_n) count >= -$signed(COUNT_W'(2 ** (COUNT_W - 2))))
  else $error("register file count below its range");

  assert property (@(posedge clk) disable iff (!rst_n || clear) (write == 2'b11) |-> room[1])
  else $error("two entries appended without room");

  assert property (@(posedge clk) disable iff (!rst_n || clear) (write != 2'b00) |-> room[0])
  else $error("entry appended to a full register file");

  // The PDK register files do not define a read of the row written in the same cycle.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n)
        !(bank_read[b] && bank_write[b] && bank_row[b] == read_addr[ADDR_W-1:1]))
    else $error("register file bank %0d read and written at the same row", b);
  end

endmodule

bind cn_pe_rf cn_pe_rf_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .ADDR_W (ADDR_W)
) u_pe_rf_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .write     (write),
    .room      (room),
    .count     (count),
    .bank_read (bank_read),
    .bank_write(bank_write),
    .bank_row  (bank_row),
    .read_addr (read_addr)
);
