// Tile-load jobs from the command processor to the DMA load engine.
interface cn_load_if;
  import cn_pkg::*;

  logic                                 job_valid;
  logic                                 job_ready;
  logic                                 job_prologue;  // static streams only
  logic [TILE_LEVELS-1:0][         7:0] job_tile;  // tile index per level
  logic                                 job_half;
  logic [RING_ID_W-1:0]                 job_ctx;
  logic                                 job_restore;  // walk restore_cfg instead of the layer streams
  cn_stream_cfg_t                       restore_cfg;  // bases taken at accept, the rest held until done
  logic                                 done;  // pulse, oldest job's rows are all in the GLB
  logic                                 done_error;  // that job lost data to a read error
  logic [RING_ID_W-1:0]                 done_ctx;
  logic                                 error;  // pulse, a read of ctx returned SLVERR or DECERR
  logic [RING_ID_W-1:0]                 error_ctx;
  logic [AXI_ADDR_W-1:0]                error_addr;
  logic                                 discard;  // pulse, drop every load of discard_ctx
  logic [RING_ID_W-1:0]                 discard_ctx;
  logic [NUM_RINGS-1:0]                 write_hold;  // level, no GLB write or done of these contexts' jobs
  logic                                 idle;  // nothing queued or in flight

  modport cmd(output job_valid, job_prologue, job_tile, job_half, job_ctx, job_restore, restore_cfg, discard, discard_ctx,
              write_hold, input job_ready, done, done_error, done_ctx, error, error_ctx, error_addr, idle);
  modport dma(input job_valid, job_prologue, job_tile, job_half, job_ctx, job_restore, restore_cfg, discard, discard_ctx,
              write_hold, output job_ready, done, done_error, done_ctx, error, error_ctx, error_addr, idle);
endinterface
