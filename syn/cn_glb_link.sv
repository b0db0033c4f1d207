// The DMA access fabric with every node's global-buffer slice, as one top for the timing of the link between them.
module cn_glb_link #(
    parameter int unsigned NODES = 8
) (
    input logic clk,
    input logic rst_n,
    cn_glb_dma_if.glb dma,
    cn_glb_status_if.glb status,
    // compute requesters of every node
    input logic [NODES-1:0][cn_pkg::GLB_COMPUTE_PORTS-1:0] port_req,
    input logic [NODES-1:0][cn_pkg::GLB_COMPUTE_PORTS-1:0] port_we,
    input logic [NODES-1:0][cn_pkg::GLB_COMPUTE_PORTS-1:0][cn_pkg::GLB_LOCAL_W-1:0] port_addr,
    input logic [NODES-1:0][cn_pkg::GLB_COMPUTE_PORTS-1:0][cn_pkg::GLB_ROW_BITS-1:0] port_wdata,
    input logic [NODES-1:0][cn_pkg::GLB_COMPUTE_PORTS-1:0][cn_pkg::GLB_LANES-1:0] port_lane_we,
    output logic [NODES-1:0][cn_pkg::GLB_COMPUTE_PORTS-1:0] port_gnt,
    output logic [NODES-1:0][cn_pkg::GLB_COMPUTE_PORTS-1:0] port_rvalid,
    output logic [NODES-1:0][cn_pkg::GLB_COMPUTE_PORTS-1:0][cn_pkg::GLB_ROW_BITS-1:0] port_rdata,
    output logic [NODES-1:0][cn_pkg::GLB_COMPUTE_PORTS-1:0] port_rerr
);

  import cn_pkg::*;

  cn_glb_slice_if slice[NODES] ();

  cn_glb_fabric #(
      .NODES(NODES)
  ) u_fabric (
      .clk   (clk),
      .rst_n (rst_n),
      .dma   (dma),
      .slice (slice),
      .status(status)
  );

  // SLICES
  for (genvar n = 0; n < NODES; n++) begin : g_node
    cn_glb_port_if port[GLB_COMPUTE_PORTS] ();

    cn_glb #(
        .NODE(n)
    ) u_glb (
        .clk   (clk),
        .rst_n (rst_n),
        .fabric(slice[n]),
        .port  (port)
    );

    for (genvar i = 0; i < GLB_COMPUTE_PORTS; i++) begin : g_port
      assign port[i].req       = port_req[n][i];
      assign port[i].we        = port_we[n][i];
      assign port[i].addr      = port_addr[n][i];
      assign port[i].wdata     = port_wdata[n][i];
      assign port[i].lane_we   = port_lane_we[n][i];
      assign port_gnt[n][i]    = port[i].gnt;
      assign port_rvalid[n][i] = port[i].rvalid;
      assign port_rdata[n][i]  = port[i].rdata;
      assign port_rerr[n][i]   = port[i].rerr;
    end
  end

endmodule
