// Cluster testbench with 512-entry iact and weight files.
module tb_cluster_deep;

  // Four PEs keep the build small, and the mappings run with any PE count from 4 up.
  tb_cluster #(
      .PES       (4),
      .IACT_DEPTH(512),
      .WGT_DEPTH (512)
  ) u_tb ();

endmodule
