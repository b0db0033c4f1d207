// Store aligner: bytes of GLB row pairs moved to their offsets in DRAM blocks.
module cn_dma_store_align
  import cn_pkg::*;
  import cn_dma_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       chunk_valid,
    input  cn_chunk_t                  chunk,
    output logic                       chunk_pop,
    input  logic                       pair_valid,
    input  logic      [AXI_DATA_W-1:0] pair_data,
    input  logic                       pair_run_last,
    input  logic                       pair_error,
    input  logic      [GLB_GROW_W-1:0] pair_error_row,
    output logic                       pair_pop,
    output logic                       piece_valid,
    input  logic                       piece_ready,
    output cn_piece_t                  piece
);

  localparam int unsigned POS_W = 5;

  // WINDOW
  logic [1:0] window_valid;
  logic [1:0] window_last;
  logic [1:0] window_error;
  logic [1:0][GLB_GROW_W-1:0] window_error_row;
  logic [1:0][AXI_DATA_W-1:0] window;
  logic [POS_W-1:0] position;  // next run byte within window[0]

  logic out_free;
  logic [POS_W+1:0] reach;
  logic have_bytes;
  logic is_end;
  logic take;
  logic [POS_W:0] position_next;
  logic [5:0] rotate;
  logic [2*AXI_DATA_W-1:0] rotated;
  logic [AXI_STRB_W-1:0] strobe;
  logic [1:0] keep;
  logic [1:0] kept_valid;
  logic [1:0] kept_last;
  logic [1:0] kept_error;
  logic [1:0][GLB_GROW_W-1:0] kept_error_row;
  logic [1:0][AXI_DATA_W-1:0] kept;
  logic spills;  // the piece also takes bytes from window[1]
  logic piece_error;
  logic [GLB_GROW_W-1:0] piece_error_row;

  assign out_free = !piece_valid || piece_ready;
  assign is_end = chunk.kind == SPAN_END;
  assign reach = (POS_W + 2)'(position) + (POS_W + 2)'(chunk.bytes);
  assign have_bytes = window_valid[0] && (reach <= (POS_W + 2)'(AXI_BEAT_BYTES) || window_valid[1]);
  assign take = chunk_valid && out_free && (is_end || have_bytes);
  assign chunk_pop = take;
  assign position_next = (POS_W + 1)'(reach);
  assign spills = reach > (POS_W + 2)'(AXI_BEAT_BYTES);
  assign piece_error = !is_end && (window_error[0] || (spills && window_error[1]));
  assign piece_error_row = window_error[0] ? window_error_row[0] : window_error_row[1];

  always_comb begin
    rotate  = 6'(position) - 6'(chunk.offset);
    rotated = {window[1], window[0]} >> (8 * rotate) | {window[1], window[0]} << (2 * AXI_DATA_W - 8 * rotate);
    strobe  = ~({AXI_STRB_W{1'b1}} << chunk.bytes) << chunk.offset;
    if (chunk.bytes[BYTES_W-1]) strobe = '1;

    // slots of the window that survive this chunk
    keep = window_valid;
    if (take && !is_end) begin
      if (chunk.run_last) begin
        keep[0] = 1'b0;
        if (!window_last[0]) keep[1] = 1'b0;
      end else if (position_next[POS_W]) begin
        keep[0] = 1'b0;
      end
    end

    // compact, then refill from the pair queue
    kept_valid = '0;
    kept_last = '0;
    kept = window;
    kept_error = window_error;
    kept_error_row = window_error_row;
    if (keep[0]) begin
      kept_valid[0] = 1'b1;
      kept_last[0] = window_last[0];
      kept[0] = window[0];
      kept_valid[1] = keep[1];
      kept_last[1] = window_last[1];
      kept[1] = window[1];
    end else if (keep[1]) begin
      kept_valid[0] = 1'b1;
      kept_last[0] = window_last[1];
      kept[0] = window[1];
      kept_error[0] = window_error[1];
      kept_error_row[0] = window_error_row[1];
    end
    pair_pop = pair_valid && !kept_valid[1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_valid <= '0;
      window_last <= '0;
      position <= '0;
    end else begin
      window_valid <= kept_valid;
      window_last  <= kept_last;
      if (pair_pop) begin
        if (kept_valid[0]) begin
          window_valid[1] <= 1'b1;
          window_last[1]  <= pair_run_last;
        end else begin
          window_valid[0] <= 1'b1;
          window_last[0]  <= pair_run_last;
        end
      end
      if (take && !is_end) position <= chunk.run_last ? '0 : position_next[POS_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    window <= kept;
    window_error <= kept_error;
    window_error_row <= kept_error_row;
    if (pair_pop) begin
      if (kept_valid[0]) begin
        window[1] <= pair_data;
        window_error[1] <= pair_error;
        window_error_row[1] <= pair_error_row;
      end else begin
        window[0] <= pair_data;
        window_error[0] <= pair_error;
        window_error_row[0] <= pair_error_row;
      end
    end
  end

  // PIECE OUT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      piece_valid <= 1'b0;
    end else if (take) begin
      piece_valid <= 1'b1;
    end else if (piece_ready) begin
      piece_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      piece.last <= is_end;
      piece.block <= chunk.block;
      piece.data <= rotated[AXI_DATA_W-1:0];
      piece.strb <= is_end ? '0 : strobe;
      piece.ecc_error <= piece_error;
      piece.ecc_row <= piece_error_row;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{chunk.new_block, chunk.run_first, chunk.row, chunk.pad_value, chunk.job, chunk.row_step_m1,
                           rotated[2*AXI_DATA_W-1:AXI_DATA_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
