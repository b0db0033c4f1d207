// Tile-store jobs from the command processor to the DMA store engine.
interface cn_store_if;
  import cn_pkg::*;

  logic                                 job_valid;
  logic                                 job_ready;
  logic [TILE_LEVELS-1:0][         7:0] job_tile;
  logic                                 job_half;
  logic [RING_ID_W-1:0]                 job_ctx;
  logic                                 job_save;  // store save_cfg instead of the layer stream
  cn_stream_cfg_t                       save_cfg;  // bases taken at accept, the rest held until read_done
  logic                                 read_done;  // pulse, oldest job has read its last GLB row
  logic                                 ack_done;  // pulse, oldest job has every B response
  logic                                 ack_error;  // that job saw SLVERR or DECERR
  logic [AXI_ADDR_W-1:0]                error_addr;  // DRAM address, or the GLB row for ECC
  cn_fault_e                            error_code;  // FAULT_STORE_ERROR or FAULT_ECC
  logic                                 idle;  // nothing queued, no B outstanding

  modport cmd(output job_valid, job_tile, job_half, job_ctx, job_save, save_cfg, input job_ready, read_done, ack_done, ack_error, error_addr, error_code, idle);
  modport dma(input job_valid, job_tile, job_half, job_ctx, job_save, save_cfg, output job_ready, read_done, ack_done, ack_error, error_addr, error_code, idle);
endinterface
