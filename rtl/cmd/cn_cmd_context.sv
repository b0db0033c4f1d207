// Context records of the four rings and the resume point of a taken entry.
module cn_cmd_context
  import cn_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    // entry on offer
    input  logic [  RING_ID_W-1:0]                       entry_ring,
    input  logic                                         entry_layer,
    input  logic                                         entry_fault,
    input  logic [ AXI_ADDR_W-1:0]                       entry_desc_addr,
    input  logic [ RING_IDX_W-1:0]                       entry_index,
    input  logic                                         entry_pool_rows,
    output logic                                         entry_resume,     // the entry matches the record of its ring
    output logic [TILE_LEVELS-1:0][            7:0]      resume_tile,
    output logic                                         resume_half,
    output logic                                         resume_replay,
    // entry that ends
    input  logic                                         ended,
    input  logic                                         gave_way,         // the layer gave way and did not fault
    input  logic                                         save_skip,        // the save area already holds this context
    input  logic [  RING_ID_W-1:0]                       ring,
    input  logic [ AXI_ADDR_W-1:0]                       desc_addr,
    input  logic [ RING_IDX_W-1:0]                       position,
    input  logic                                         psum_writer,
    input  logic [TILE_LEVELS-1:0][            7:0]      compute_index,
    input  logic                                         compute_half,
    input  logic                                         replay_pending,
    input  logic                                         late_fault,
    input  logic [  RING_ID_W-1:0]                       late_ring,
    // records
    output logic [  NUM_RINGS-1:0]                       ctx_valid,
    output logic [  NUM_RINGS-1:0]                       ctx_saved,
    output logic [  NUM_RINGS-1:0][ AXI_ADDR_W-1:0]      ctx_desc,
    output logic [  NUM_RINGS-1:0][TILE_LEVELS-1:0][7:0] ctx_tile,
    output logic [  NUM_RINGS-1:0][ RING_IDX_W-1:0]      ctx_index
);

  logic                        entry_replay;  // the resume starts one row tile early
  logic [TILE_LEVELS-1:0][7:0] replay_index;
  logic [TILE_LEVELS-1:0][7:0] record_index;
  logic [  NUM_RINGS-1:0]      ctx_half;

  assign entry_resume = ctx_valid[entry_ring] && ctx_index[entry_ring] == entry_index &&
      ctx_desc[entry_ring] == entry_desc_addr;
  assign resume_tile = entry_replay ? replay_index : entry_resume ? ctx_tile[entry_ring] : '0;
  assign resume_half = entry_resume && (ctx_half[entry_ring] ^ entry_replay);
  assign resume_replay = entry_replay;

  // RECOMPUTED ROW TILE
  // A layer that pools across row tiles resumes at row tile t > 0 by running
  // tile t - 1 again without its store, which rebuilds the block that the
  // pooling pass of tile t reads in the other half. The record keeps t.
  assign entry_replay = entry_resume && entry_pool_rows && entry_layer && !entry_fault && ctx_tile[entry_ring][1] != '0;

  always_comb begin
    replay_index    = ctx_tile[entry_ring];
    replay_index[1] = ctx_tile[entry_ring][1] - 1'b1;
    record_index    = compute_index;
    if (replay_pending) record_index[1] = compute_index[1] + 1'b1;
  end

  // RECORDS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid <= '0;
      ctx_saved <= '0;
      ctx_desc  <= '0;
      ctx_tile  <= '0;
      ctx_half  <= '0;
      ctx_index <= '0;
    end else if (ended && !(gave_way && save_skip)) begin
      ctx_valid[ring] <= gave_way;
      ctx_saved[ring] <= gave_way && psum_writer;
      if (gave_way) begin
        ctx_desc[ring]  <= desc_addr;
        ctx_tile[ring]  <= record_index;
        ctx_half[ring]  <= compute_half ^ replay_pending;
        ctx_index[ring] <= position;
      end
    end else if (late_fault) begin
      ctx_valid[late_ring] <= 1'b0;
      ctx_saved[late_ring] <= 1'b0;
    end
  end

endmodule
