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
    input  logic [ OFFSET_W-1:0] offset,         // saturated at DEPTH
    input  logic [RELEASE_W-1:0] release_count,
    output logic                 held,

    // READ STAGE
    input  logic                   read_valid,
    output logic [NOC_ENTRY_W-1:0] word
);

  // Entries alternate between an even and an odd bank, so the two appends of
  // a cycle always land in different banks and each bank is a 1R1W file.
  localparam int unsigned BANKS = 2;
  localparam int unsigned ROW_W = ADDR_W - 1;

  logic        [ ADDR_W-1:0] head;
  logic        [ ADDR_W-1:0] tail;
  // A release can pass entries that have not arrived yet, so the count is
  // signed and the late entries are skipped as they land behind the head.
  logic signed [COUNT_W-1:0] count;
  logic        [ ADDR_W-1:0] read_addr;
  logic        [        1:0] write_count;

  assign write_count = {1'b0, write[0]} + {1'b0, write[1]};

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
      head  <= head + ADDR_W'(release_count);
      tail  <= tail + ADDR_W'(write_count);
      count <= count + COUNT_W'(write_count) - COUNT_W'(release_count);
    end
  end

  // APPEND
  logic [BANKS-1:0]                  bank_write;
  logic [BANKS-1:0][      ROW_W-1:0] bank_row;
  logic [BANKS-1:0][NOC_ENTRY_W-1:0] bank_entry;
  logic [ROW_W-1:0]                  next_row;  // row of the entry after the tail

  assign next_row = tail[ADDR_W-1:1] + ROW_W'(tail[0]);

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      if (tail[0] == 1'(b)) begin
        bank_write[b] = write != 2'b00;
        bank_row[b]   = tail[ADDR_W-1:1];
        bank_entry[b] = write[0] ? entry[0] : entry[1];
      end else begin
        bank_write[b] = write == 2'b11;
        bank_row[b]   = next_row;
        bank_entry[b] = entry[1];
      end
    end
  end

  // READ
  logic                              read_bank;
  logic [BANKS-1:0]                  bank_read;
  logic [BANKS-1:0][NOC_ENTRY_W-1:0] bank_word;

  always_ff @(posedge clk) begin
    read_addr <= head + offset[ADDR_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (read_valid) read_bank <= read_addr[0];
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign bank_read[b] = read_valid && read_addr[0] == 1'(b);

    cn_ram_1r1w #(
        .WIDTH(NOC_ENTRY_W),
        .DEPTH(DEPTH / BANKS)
    ) u_bank (
        .clk    (clk),
        .rd_en  (bank_read[b]),
        .rd_addr(read_addr[ADDR_W-1:1]),
        .rd_data(bank_word[b]),
        .wr_en  (bank_write[b]),
        .wr_addr(bank_row[b]),
        .wr_data(bank_entry[b])
    );
  end

  assign word = bank_word[read_bank];

endmodule
