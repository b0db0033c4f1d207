// Shadow and active copies of the DMA stream words of the layer descriptor.
module cn_dma_cfg
  import cn_pkg::*;
#(
    localparam int unsigned LOAD_STREAMS = 3
) (
    input  logic                              clk,
    input  logic                              rst_n,
           cn_cfg_if.unit                     cfg,
    output cn_stream_cfg_t [LOAD_STREAMS-1:0] load_stream,
    output cn_stream_cfg_t                    store_stream
);

  localparam int unsigned FIRST_WORD = DW_LOAD_W;
  localparam int unsigned LOAD_WORDS = LOAD_STREAMS * STREAM_WORDS;
  localparam int unsigned SHADOW_WORDS = LOAD_WORDS + STREAM_WORDS;
  localparam int unsigned LIMIT_FIRST = LOAD_WORDS + 9;  // store words 9 to 12, unused by a store
  localparam int unsigned LIMIT_WORDS = 4;

  logic [SHADOW_WORDS-1:0][31:0] shadow;
  logic [LOAD_WORDS-1:0][31:0] active_load;
  logic [STREAM_WORDS-1:0][31:0] active_store;
  logic [LIMIT_WORDS-1:0][31:0] active_limit;
  logic in_range;
  logic [5:0] word;

  assign word = 6'(cfg.addr - CFG_ADDR_W'(FIRST_WORD));
  assign in_range = cfg.addr >= CFG_ADDR_W'(FIRST_WORD) && cfg.addr < CFG_ADDR_W'(FIRST_WORD + SHADOW_WORDS);

  // SHADOW AND COMMIT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
      active_load <= '0;
      active_store <= '0;
      active_limit <= '0;
    end else begin
      if (cfg.valid && in_range) shadow[word] <= cfg.data;
      if (cfg.commit_load) active_load <= shadow[LOAD_WORDS-1:0];
      if (cfg.commit_load) active_limit <= shadow[LIMIT_FIRST+:LIMIT_WORDS];
      if (cfg.commit_store) active_store <= shadow[SHADOW_WORDS-1:LOAD_WORDS];
    end
  end

  // DECODE
  always_comb begin
    for (int s = 0; s < LOAD_STREAMS; s++) begin
      load_stream[s] = decode_stream(active_load[s*STREAM_WORDS+:STREAM_WORDS]);
      load_stream[s].limit = {active_limit[LIMIT_WORDS-1][8*s+:8], active_limit[s]};
    end
    store_stream = decode_stream(active_store);
  end

endmodule
