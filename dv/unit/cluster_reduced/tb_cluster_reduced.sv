// Cluster testbench at the sizes of the 1 x 2 build.
module tb_cluster_reduced;

  tb_cluster #(
      .NODE       (1),
      .PES        (2),
      .IACT_DEPTH (8),
      .WGT_DEPTH  (8),
      .PSUM_DEPTH (4),
      .DRAIN_DEPTH(2),
      .REDUCED    (1'b1)
  ) u_tb ();

endmodule
