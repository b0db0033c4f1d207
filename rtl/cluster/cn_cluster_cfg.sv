// Shadow and active copies of the descriptor words a cluster reads.
module cn_cluster_cfg
  import cn_pkg::*;
#(
    parameter int unsigned NODE = 0
) (
    input logic clk,
    input logic rst_n,

    cn_cfg_if.unit cfg,

    output logic            [PES_PER_CLUSTER-1:0] pe_enable,
    output cn_layer_flags_t                       flags,
    output cn_cluster_cfg_t                       cluster,
    output logic                                  psum_from_net,  // the psum table names a source for this node
    output logic                                  psum_to_net     // this node is a source in the psum table
);

  localparam int unsigned DW_PSUM_ROUTE = DW_ROUTE + PLANE_PSUM;
  localparam int unsigned ROUTE_FIELD_W = 4;  // per destination node
  localparam int unsigned ROUTE_VALID = 3;

  logic [PES_PER_CLUSTER-1:0] enable_shadow;
  logic [31:0] flags_shadow;
  logic [31:0] route_shadow;
  logic [CLUSTER_WORDS-1:0][31:0] cluster_shadow;
  logic [PES_PER_CLUSTER-1:0] enable_active;
  logic [31:0] flags_active;
  logic [CLUSTER_WORDS-1:0][31:0] cluster_active;
  logic from_net_shadow;
  logic to_net_shadow;

  // SHADOW WRITES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_shadow  <= '0;
      flags_shadow   <= '0;
      route_shadow   <= '0;
      cluster_shadow <= '0;
    end else if (cfg.valid) begin
      if (cfg.addr == CFG_ADDR_W'(DW_HEADER)) enable_shadow <= cfg.data[31:16];
      if (cfg.addr == CFG_ADDR_W'(DW_FLAGS)) flags_shadow <= cfg.data;
      if (cfg.addr == CFG_ADDR_W'(DW_PSUM_ROUTE)) route_shadow <= cfg.data;
      for (int w = 0; w < CLUSTER_WORDS; w++) begin
        if (cfg.addr == CFG_ADDR_W'(DW_CLUSTER + w)) cluster_shadow[w] <= cfg.data;
      end
    end
  end

  // PSUM TABLE
  always_comb begin
    from_net_shadow = route_shadow[ROUTE_FIELD_W*NODE+ROUTE_VALID];
    to_net_shadow   = 1'b0;
    for (int d = 0; d < MAX_NODES; d++) begin
      if (route_shadow[ROUTE_FIELD_W*d+ROUTE_VALID] && route_shadow[ROUTE_FIELD_W*d+:NODE_ID_W] == NODE_ID_W'(NODE)) begin
        to_net_shadow = 1'b1;
      end
    end
  end

  // COMMIT
  // A shadow write in the commit cycle lands after the commit took the old value.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_active  <= '0;
      flags_active   <= '0;
      cluster_active <= '0;
      psum_from_net  <= 1'b0;
      psum_to_net    <= 1'b0;
    end else if (cfg.commit_compute) begin
      enable_active  <= enable_shadow;
      flags_active   <= flags_shadow;
      cluster_active <= cluster_shadow;
      psum_from_net  <= from_net_shadow;
      psum_to_net    <= to_net_shadow;
    end
  end

  assign pe_enable = enable_active;
  assign flags     = decode_flags(flags_active);
  assign cluster   = decode_cluster(cluster_active);

  // Load and store commits belong to other units.
  logic unused_commit;
  assign unused_commit = cfg.commit_load ^ cfg.commit_store;

endmodule
