// Attaches the register-file checker to every cn_csr.
bind cn_csr cn_csr_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .aw_valid    (axil.aw_valid),
    .aw_ready    (axil.aw_ready),
    .w_valid     (axil.w_valid),
    .w_ready     (axil.w_ready),
    .b_valid     (axil.b_valid),
    .b_ready     (axil.b_ready),
    .b_resp      (axil.b_resp),
    .ar_valid    (axil.ar_valid),
    .ar_ready    (axil.ar_ready),
    .r_valid     (axil.r_valid),
    .r_ready     (axil.r_ready),
    .r_data      (axil.r_data),
    .r_resp      (axil.r_resp),
    .sem_tx_valid(sem_tx.valid),
    .sem_tx_ready(sem_tx.ready),
    .sem_tx_dest (sem_tx.instance_id),
    .sem_tx_index(sem_tx.index),
    .sem_rx_ready(sem_rx.ready),
    .irq         (irq)
);
