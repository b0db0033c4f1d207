// Psum save and restore jobs, one per node of the mask, issued back to back.
module cn_cmd_save
  import cn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,  // pulse, begin a save or restore of every node in node_mask
    input logic clear,  // pulse, drop what is left
    input logic [MAX_NODES-1:0] node_mask,
    input logic [AXI_ADDR_W-1:0] area,  // save area of the ring
    input logic [GLB_ROW_W-1:0] base,  // first save row of each bank
    input logic [GLB_ROW_W:0] words,  // psum writer word count W
    output logic offer,  // a job is ready for the DMA
    input logic issued,  // pulse, the DMA took it
    input logic finished,  // pulse, the DMA no longer needs its configuration
    output cn_stream_cfg_t job_cfg,
    output logic pending  // a node is left or a job is out
);

  localparam logic [15:0] ROW_BYTES = 16'(GLB_ROW_BYTES);
  localparam logic [15:0] BANK_STEP = 16'(1 << GLB_BANK_BIT);

  logic [ MAX_NODES-1:0] nodes_left;
  logic [AXI_ADDR_W-1:0] node_area;
  logic [AXI_ADDR_W-1:0] node_bytes;  // 32 W, one node's share of the area
  logic [ NODE_ID_W-1:0] next_node;
  logic                  prepared;
  logic [   NODE_ID_W:0] outstanding;  // jobs taken by the DMA and not finished
  logic                  prepare;  // build the next node's job

  always_comb begin
    next_node = '0;
    for (int n = MAX_NODES - 1; n >= 0; n--) begin
      if (nodes_left[n]) next_node = NODE_ID_W'(n);
    end
  end

  assign offer   = prepared;
  assign pending = nodes_left != '0 || prepared || outstanding != '0;
  assign prepare = !start && !clear && !prepared && nodes_left != '0;

  // JOB SEQUENCE
  // The DMA takes the DRAM and GLB bases of a job when it accepts it, so the
  // next node's job is built in the cycle after. The other fields are the
  // same for every node and stay until the last job has finished.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      nodes_left  <= '0;
      node_area   <= '0;
      node_bytes  <= '0;
      prepared    <= 1'b0;
      outstanding <= '0;
    end else if (start) begin
      nodes_left  <= node_mask;
      node_area   <= area;
      node_bytes  <= AXI_ADDR_W'({words, 5'b0});
      prepared    <= 1'b0;
      outstanding <= '0;
    end else begin
      if (prepare) begin
        nodes_left[next_node] <= 1'b0;
        node_area             <= node_area + node_bytes;
        prepared              <= 1'b1;
      end
      if (issued) prepared <= 1'b0;
      outstanding <= outstanding + (NODE_ID_W + 1)'(issued) - (NODE_ID_W + 1)'(finished);
    end
  end

  // JOB CONFIGURATION
  // Row j of bank 0 goes to bytes 32 j to 32 j + 15 of the node's share and
  // row j of bank 1 to the 16 bytes after it.
  cn_stream_cfg_t next_cfg;

  always_comb begin
    next_cfg             = '0;
    next_cfg.enable      = 1'b1;
    next_cfg.elem_bytes  = ROW_BYTES;
    next_cfg.dram_base   = node_area;
    next_cfg.glb_base    = {next_node, 1'b0, base};
    next_cfg.count1      = 16'd1;
    next_cfg.count2      = 16'd2;
    next_cfg.count3      = 16'(words);
    next_cfg.glb_stride2 = BANK_STEP;
    next_cfg.glb_stride3 = 16'd1;
    next_cfg.stride1     = 32'(ROW_BYTES);
    next_cfg.stride2     = 32'(ROW_BYTES);
    next_cfg.stride3     = 32'(2 * ROW_BYTES);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) job_cfg <= '0;
    else if (prepare) job_cfg <= next_cfg;
  end

endmodule
