// Command processor testbench at the register-file depths of the 1 x 2 build.
module tb_cmd_reduced;

  tb_cmd #(
      .IACT_DEPTH(8),
      .WGT_DEPTH (8)
  ) u_tb ();

endmodule
