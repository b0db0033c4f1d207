// Attaches the command-processor checker to every cn_cmd.
bind cn_cmd cn_cmd_checker #(
    .NODES(NODES)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .fetch_req_valid  (fetch.req_valid),
    .fetch_req_ready  (fetch.req_ready),
    .fetch_req_addr   (fetch.req_addr),
    .fetch_req_beats  (fetch.req_beats),
    .fetch_req_id     (fetch.req_id),
    .load_job_valid   (load.job_valid),
    .load_job_ready   (load.job_ready),
    .load_job_prologue(load.job_prologue),
    .load_job_tile    (load.job_tile),
    .load_job_half    (load.job_half),
    .load_idle        (load.idle),
    .store_job_valid  (store.job_valid),
    .store_job_ready  (store.job_ready),
    .store_job_tile   (store.job_tile),
    .store_job_half   (store.job_half),
    .store_idle       (store.idle),
    .tile_start       ({MAX_NODES{tile_start}} & node_mask),
    .tile_abort       (tile_abort),
    .tile_done        (tile_done),
    .tile_empty       (tile_empty),
    .cfg_valid        (cfg.valid),
    .commit_load      (cfg.commit_load),
    .commit_compute   (cfg.commit_compute),
    .commit_store     (cfg.commit_store),
    .fault_valid      (csr.fault_valid),
    .fault_code       (csr.fault_code)
);
