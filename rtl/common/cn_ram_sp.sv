// Single-port RAM wrapper with a registered read port.
module cn_ram_sp #(
    parameter int unsigned WIDTH = 39,
    parameter int unsigned DEPTH = 2048,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef CN_ASAP7_MACROS
  // MACRO SELECTION
  if (WIDTH == 39 && DEPTH == 2048) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (WIDTH == 256 && DEPTH == 256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (WIDTH == 256 && DEPTH == 64) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (WIDTH * DEPTH <= 4096) begin : g_flops
    logic [WIDTH-1:0] storage[DEPTH];
    always_ff @(posedge clk) begin
      if (ce && we) storage[addr] <= wdata;
      if (ce && !we) rdata <= storage[addr];
    end
  end else begin : g_unmapped
    $error("cn_ram_sp: no PDK macro for this size");
  end
`else
  // BEHAVIOURAL MODEL
  logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge clk) begin
    if (ce && we) storage[addr] <= wdata;
    if (ce && !we) rdata <= storage[addr];
  end
`endif

endmodule
