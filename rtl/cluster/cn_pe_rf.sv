// Circular iact or weight register file of one PE, filled in arrival order and read relative to its head.
module cn_pe_rf
  import cn_pkg::*;
#(
    parameter  int unsigned DEPTH     = 32,
    parameter  int unsigned RELEASE_W = 9,
    localparam int unsigned ADDR_W    = $clog2(DEPTH),
    localparam int unsigned OFFSET_W  = ADDR_W + 1,
    localparam int unsigned COUNT_W   = RELEASE_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // FILL
    input  logic [1:0]                  write,  // entry e of the word is appended
    input  logic [1:0][NOC_ENTRY_W-1:0] entry,
    output logic [1:0]                  room,   // room[n] is set when n + 1 entries fit

    // ISSUE
    input  logic                 issue,
    input  logic [ OFFSET_W-1:0] offset,         // saturated at DEPTH
    input  logic [RELEASE_W-1:0] release_count,
    output logic                 held,

    // READ STAGE
    input  logic                   read_valid,
    output logic [NOC_ENTRY_W-1:0] word
);

  logic        [NOC_ENTRY_W-1:0] storage     [DEPTH];
  logic        [     ADDR_W-1:0] head;
  logic        [     ADDR_W-1:0] tail;
  // A release can pass entries that have not arrived yet, so the count is
  // signed and the late entries are skipped as they land behind the head.
  logic signed [    COUNT_W-1:0] count;
  logic        [     ADDR_W-1:0] read_addr;
  logic        [     ADDR_W-1:0] tail_next;
  logic        [            1:0] write_count;
  logic        [  RELEASE_W-1:0] released;

  assign write_count = {1'b0, write[0]} + {1'b0, write[1]};
  assign released    = issue ? release_count : '0;
  assign tail_next   = tail + 1'b1;

  // OCCUPANCY
  assign room[0]     = count <= $signed(COUNT_W'(DEPTH - 1));
  assign room[1]     = count <= $signed(COUNT_W'(DEPTH - 2));
  assign held        = $signed(COUNT_W'(offset)) < count;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      head  <= head + ADDR_W'(released);
      tail  <= tail + ADDR_W'(write_count);
      count <= count + COUNT_W'(write_count) - COUNT_W'(released);
    end
  end

  // APPEND
  always_ff @(posedge clk) begin
    for (int k = 0; k < DEPTH; k++) begin
      if (write != 2'b00 && ADDR_W'(k) == tail) begin
        storage[k] <= write[0] ? entry[0] : entry[1];
      end else if (write == 2'b11 && ADDR_W'(k) == tail_next) begin
        storage[k] <= entry[1];
      end
    end
  end

  // READ
  always_ff @(posedge clk) begin
    if (issue) read_addr <= head + offset[ADDR_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (read_valid) word <= storage[read_addr];
  end

endmodule
