// Weight network stop of one node: planes weight 0 and weight 1.
module cn_wnoc
  import cn_pkg::*;
#(
    parameter int unsigned NODE = 0,
    parameter int unsigned MESH_ROWS = 2,
    parameter int unsigned MESH_COLS = 4
) (
    input logic clk,
    input logic rst_n,

    cn_cfg_if.unit           cfg,
    cn_tile_if.unit          tile,
    cn_glb_port_if.requester glb    [2],  // plane 0 source on WSRC0, plane 1 on WSRC1
    cn_noc_port_if.net       cluster[2],

    input  cn_noc_word_t [1:0][          3:0] mesh_in_data,
    input  logic         [1:0][          3:0] mesh_in_valid,
    output cn_noc_word_t [1:0][          3:0] mesh_out_data,
    output logic         [1:0][          3:0] mesh_out_valid,
    output logic         [1:0]                credit_out,
    input  logic         [1:0][MAX_NODES-1:0] credit_in,
    output logic                              sent
);

  cn_noc_pair #(
      .NODE       (NODE),
      .MESH_ROWS  (MESH_ROWS),
      .MESH_COLS  (MESH_COLS),
      .FIRST_PLANE(PLANE_W0)
  ) u_pair (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .tile          (tile),
      .glb           (glb),
      .cluster       (cluster),
      .mesh_in_data  (mesh_in_data),
      .mesh_in_valid (mesh_in_valid),
      .mesh_out_data (mesh_out_data),
      .mesh_out_valid(mesh_out_valid),
      .credit_out    (credit_out),
      .credit_in     (credit_in),
      .sent          (sent)
  );

endmodule
