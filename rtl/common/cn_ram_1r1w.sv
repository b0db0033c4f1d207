// Register-file wrapper with one write port and one registered read port.
module cn_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

`ifdef CN_ASAP7_MACROS
  // MACRO SELECTION
  if (WIDTH == 64 && DEPTH == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in ({WIDTH{1'b1}})
    );
  end else if (WIDTH == 64 && DEPTH == 128) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in ({WIDTH{1'b1}})
    );
  end else if (WIDTH == 64 && DEPTH >= 16 && DEPTH < 64) begin : g_64x64_part
    // A 64-bit file of 16 entries or more is smaller as a 64 x 64 macro with
    // its upper rows unused than as flops and their hold multiplexers.
    fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (6'(rd_addr)),
        .rdata_out(rd_data),
        .wen_in   (wr_en),
        .waddr_in (6'(wr_addr)),
        .wdata_in (wr_data),
        .wmask_in ({WIDTH{1'b1}})
    );
  end else if (WIDTH * DEPTH <= 4096) begin : g_flops
    logic [WIDTH-1:0] storage[DEPTH];
    always_ff @(posedge clk) begin
      if (wr_en) storage[wr_addr] <= wr_data;
      if (rd_en) rd_data <= storage[rd_addr];
    end
  end else begin : g_unmapped
    $error("cn_ram_1r1w: no PDK macro for this size");
  end
`else
  // BEHAVIOURAL MODEL
  logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) storage[wr_addr] <= wr_data;
    if (rd_en) rd_data <= storage[rd_addr];
  end
`endif

endmodule
