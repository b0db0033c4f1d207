// Channel parameter loader and register file with eight-lane read ports.
module cn_ppu_param
  import cn_pkg::*;
  import cn_ppu_pkg::*;
#(
    parameter int unsigned READ_PORTS = OUT_WORDS
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   start,        // clear the file and load it
    input  logic                                                   abort,
    input  logic                    [ GLB_LOCAL_W-1:0]             base,
    input  logic                                                   flip,         // other bank for streaming half 1
    input  logic                    [CHAN_COUNT_W-1:0]             channels,
    output logic                                                   loaded,
    output logic                                                   busy,         // request or read data pending
    output logic                                                   ecc_error,
           cn_glb_port_if.requester                                port,
    input  logic                    [  READ_PORTS-1:0]             read_enable,
    input  logic                    [  READ_PORTS-1:0][CHAN_W-1:0] read_chan,    // channel of lane 0
    output cn_ppu_param_t           [  READ_PORTS-1:0][ LANES-1:0] read_param
);

  localparam int unsigned BANK_W = $clog2(PARAM_BANKS);
  localparam int unsigned ENTRY_INDEX_W = $clog2(PARAM_ENTRIES);
  localparam int unsigned HALF_W = GLB_ROW_BITS / 2;

  // ==========================================================================
  // ROW REQUESTS
  // ==========================================================================
  logic [PARAM_ROWS_W-1:0] rows_total;
  logic [PARAM_ROWS_W-1:0] rows_issued;
  logic [PARAM_ROWS_W-1:0] rows_received;
  logic [CHAN_COUNT_W-1:0] channels_total;
  logic [ GLB_LOCAL_W-1:0] row;
  logic                    bank_flip;
  logic                    discard;  // the tile was aborted, drop what returns
  logic                    request;
  logic [PARAM_ROWS_W-1:0] rows_needed;
  logic                    granted;

  assign rows_needed = PARAM_ROWS_W'((channels + 1'b1) >> 1);
  assign granted = request && port.gnt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_total <= '0;
      rows_issued <= '0;
      rows_received <= '0;
      channels_total <= '0;
      row <= '0;
      bank_flip <= 1'b0;
      discard <= 1'b0;
      request <= 1'b0;
    end else begin
      if (start) begin
        rows_total <= rows_needed;
        rows_issued <= '0;
        rows_received <= '0;
        channels_total <= channels;
        row <= base;
        bank_flip <= flip;
        discard <= 1'b0;
        request <= rows_needed != '0;
      end else begin
        // a presented request is held until its grant, even across an abort
        if (granted) begin
          rows_issued <= rows_issued + 1'b1;
          row <= row + 1'b1;
          request <= !abort && !discard && rows_issued + 1'b1 != rows_total;
        end
        if (port.rvalid) rows_received <= rows_received + 1'b1;
        if (abort) discard <= 1'b1;
      end
    end
  end

  assign port.req = request;
  assign port.we = 1'b0;
  assign port.addr = row ^ (GLB_LOCAL_W'(bank_flip) << GLB_BANK_BIT);
  assign port.wdata = '0;
  assign port.lane_we = '0;

  assign loaded = !discard && rows_received == rows_total;
  assign busy = request || rows_issued != rows_received;
  assign ecc_error = port.rvalid && port.rerr && !discard;

  // ==========================================================================
  // REGISTER FILE
  // ==========================================================================
  // Channel c sits in bank c mod 8 at entry c / 8, so the eight consecutive
  // channels of one word come from eight different banks.
  cn_ppu_param_t [PARAM_BANKS-1:0][PARAM_ENTRIES-1:0] file;
  logic [CHAN_W-1:0] even_chan;
  logic odd_loaded;

  assign even_chan  = {rows_received[CHAN_W-2:0], 1'b0};
  assign odd_loaded = {rows_received, 1'b1} < channels_total;

  always_ff @(posedge clk) begin
    if (start) begin
      file <= '0;
    end else if (port.rvalid && !discard) begin
      file[even_chan[BANK_W-1:0]][even_chan[CHAN_W-1:BANK_W]] <= port.rdata[PARAM_W-1:0];
      if (odd_loaded) file[even_chan[BANK_W-1:0]+1'b1][even_chan[CHAN_W-1:BANK_W]] <= port.rdata[HALF_W+:PARAM_W];
    end
  end

  // ==========================================================================
  // READ PORTS
  // ==========================================================================
  for (genvar w = 0; w < READ_PORTS; w++) begin : g_read
    logic [CHAN_W-1:0] first;
    cn_ppu_param_t [PARAM_BANKS-1:0] bank_out;
    cn_ppu_param_t [LANES-1:0] lane_param;

    assign first = read_chan[w];

    // BANK SELECT
    always_comb begin
      for (int b = 0; b < PARAM_BANKS; b++) begin
        logic [ENTRY_INDEX_W-1:0] entry;
        entry = first[CHAN_W-1:BANK_W] + ENTRY_INDEX_W'(BANK_W'(b) < first[BANK_W-1:0]);
        bank_out[b] = file[b][entry];
      end
    end

    // LANE ROTATION
    always_comb begin
      for (int i = 0; i < LANES; i++) lane_param[i] = bank_out[BANK_W'(first[BANK_W-1:0]+BANK_W'(i))];
    end

    always_ff @(posedge clk) begin
      if (read_enable[w]) read_param[w] <= lane_param;
    end
  end

endmodule
