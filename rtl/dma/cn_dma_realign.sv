// Load realigner: chunks and reorder-buffer beats packed into GLB rows, two write ports, job ends.
module cn_dma_realign
  import cn_pkg::*;
  import cn_dma_pkg::*;
#(
    localparam int unsigned QUEUE_DEPTH = 8
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         chunk_valid,
    input  cn_chunk_t                                    chunk,
    output logic                                         chunk_pop,
    input  logic                                         beat_valid,
    input  logic      [AXI_DATA_W-1:0]                   beat_data,
    input  logic                                         beat_skip,
    output logic                                         beat_pop,
    input  logic                                         direct_valid,
    input  logic      [AXI_DATA_W-1:0]                   direct_data,
    input  logic      [  GLB_GROW_W-1:0]                 direct_row,
    output logic                                         direct_pop,
    input  logic      [      JOBS-1:0]                   poison,
    input  logic      [      JOBS-1:0]                   hold,
    input  logic      [      JOBS-1:0]                   job_busy,
    input  logic                                         end_allowed,
    output logic                                         job_end,
    output logic      [           1:0]                   glb_wr_valid,
    input  logic      [           1:0]                   glb_wr_ready,
    output logic      [           1:0][  GLB_GROW_W-1:0] glb_wr_addr,
    output logic      [           1:0][GLB_ROW_BITS-1:0] glb_wr_data,
    output logic      [           1:0][   GLB_LANES-1:0] glb_wr_lane_we,
    input  logic                                         glb_wr_idle
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned ROW_BYTES_W = $clog2(GLB_ROW_BYTES);

  typedef enum logic [1:0] {
    END_NONE,
    END_SETTLE,
    END_IDLE
  } end_state_e;

  // ALIGN STAGE
  logic [AXI_DATA_W-1:0] held_beat;
  logic [AXI_DATA_W-1:0] source;
  logic [AXI_DATA_W-1:0] aligned;
  logic [AXI_STRB_W-1:0] keep;
  logic need_beat;
  logic drop_chunk;
  logic take_chunk;
  logic stage_ready;
  end_state_e end_state;

  logic stage_valid;
  logic [AXI_DATA_W-1:0] stage_bytes;
  logic [BYTES_W-1:0] stage_count;
  logic stage_first;
  logic stage_last;
  logic [GLB_GROW_W-1:0] stage_row;
  logic [7:0] stage_pad;
  logic [JOB_W-1:0] stage_job;
  logic stage_skip;  // the rows went out directly, only the row count moves
  logic [GLB_GROW_W-1:0] stage_step;

  always_comb begin
    need_beat = chunk.kind == SPAN_DATA && chunk.new_block;
    source = need_beat ? beat_data : held_beat;
    keep = ~({AXI_STRB_W{1'b1}} << chunk.bytes);
    if (chunk.bytes[BYTES_W-1]) keep = '1;
    aligned = source >> (8 * chunk.offset);
    if (chunk.kind == SPAN_PAD) aligned = {AXI_STRB_W{chunk.pad_value}};
    for (int i = 0; i < AXI_STRB_W; i++) if (!keep[i]) aligned[8*i+:8] = '0;

    drop_chunk = chunk_valid && chunk.kind != SPAN_END && poison[chunk.job];
    take_chunk = chunk_valid && chunk.kind != SPAN_END && !poison[chunk.job] && !hold[chunk.job] && stage_ready &&
        (!need_beat || beat_valid);
    beat_pop = take_chunk && need_beat;
    chunk_pop = drop_chunk || take_chunk || (end_state == END_IDLE && glb_wr_idle);
  end

  always_ff @(posedge clk) begin
    if (take_chunk && need_beat) held_beat <= beat_data;
    if (take_chunk) begin
      stage_bytes <= aligned;
      stage_count <= chunk.bytes;
      stage_first <= chunk.run_first;
      stage_last  <= chunk.run_last;
      stage_row   <= chunk.row;
      stage_pad   <= chunk.pad_value;
      stage_job   <= chunk.job;
      stage_skip  <= need_beat && beat_skip;
      stage_step  <= chunk.row_step_m1 + 1'b1;
    end
  end

  // PACK STAGE
  logic [GLB_ROW_BITS-1:0] partial;  // bytes of an unfinished row, zero above fill
  logic [ROW_BYTES_W-1:0] fill;
  logic [GLB_GROW_W-1:0] row_ptr;
  logic flush_pending;
  logic [7:0] flush_pad;
  logic flush_drop;
  logic [GLB_ROW_BITS-1:0] carried;  // partial row of the run in the stage, none for its first chunk
  logic [3*GLB_ROW_BITS-1:0] merged;
  logic [ROW_BYTES_W-1:0] start_fill;
  logic [GLB_GROW_W-1:0] start_row;
  logic [2:0][GLB_GROW_W-1:0] step_row;
  logic [BYTES_W-1:0] total;
  logic [1:0] full_rows;
  logic [ROW_BYTES_W-1:0] remainder;
  logic padded_row;
  logic [1:0] rows_out;
  logic [1:0][GLB_ROW_BITS-1:0] out_data;
  logic [1:0][GLB_GROW_W-1:0] out_addr;
  logic [1:0] out_valid;
  logic pack;
  logic space;
  logic [1:0][QUEUE_COUNT_W-1:0] queue_count;
  logic [GLB_ROW_BITS-1:0] pad_row;
  logic pack_rows;

  function automatic logic [GLB_ROW_BITS-1:0] pad_above(input logic [GLB_ROW_BITS-1:0] row,
                                                        input logic [ROW_BYTES_W-1:0] used, input logic [7:0] pad);
    logic [GLB_ROW_BITS-1:0] result;
    result = row;
    for (int i = 0; i < GLB_ROW_BYTES; i++) if (i >= int'(used)) result[8*i+:8] = pad;
    return result;
  endfunction

  assign space = queue_count[0] <= QUEUE_COUNT_W'(QUEUE_DEPTH - 2) && queue_count[1] <= QUEUE_COUNT_W'(QUEUE_DEPTH - 2);
  assign pack = stage_valid && !flush_pending && space;
  assign stage_ready = !stage_valid || pack;

  always_comb begin
    start_fill = stage_first ? '0 : fill;
    start_row = stage_first ? stage_row : row_ptr;
    step_row[0] = start_row;
    step_row[1] = start_row + stage_step;
    step_row[2] = start_row + (stage_step << 1);
    carried = stage_first ? '0 : partial;
    merged = {{(2 * GLB_ROW_BITS) {1'b0}}, carried} | ({{GLB_ROW_BITS{1'b0}}, stage_bytes} << (8 * start_fill));
    total = BYTES_W'(start_fill) + stage_count;
    full_rows = total[5:4];
    remainder = total[3:0];
    padded_row = stage_last && remainder != '0;
    rows_out = full_rows + 2'(padded_row);
    pad_row = pad_above(merged[full_rows*GLB_ROW_BITS+:GLB_ROW_BITS], remainder, stage_pad);

    out_valid = '0;
    out_addr[0] = start_row;
    out_addr[1] = step_row[1];
    out_data[0] = merged[0+:GLB_ROW_BITS];
    out_data[1] = merged[GLB_ROW_BITS+:GLB_ROW_BITS];
    if (flush_pending) begin
      out_valid[0] = !flush_drop && space;
      out_addr[0]  = row_ptr;
      out_data[0]  = pad_above(partial, fill, flush_pad);
    end else if (pack_rows) begin
      out_valid[0] = 1'b1;
      out_valid[1] = rows_out[1];
      if (full_rows == 2'd0) out_data[0] = pad_row;
      if (full_rows == 2'd1) out_data[1] = pad_row;
    end else if (direct_pop) begin
      out_valid = 2'b11;
      out_addr[0] = direct_row;
      out_addr[1] = direct_row + 1'b1;
      out_data[0] = direct_data[0+:GLB_ROW_BITS];
      out_data[1] = direct_data[GLB_ROW_BITS+:GLB_ROW_BITS];
    end
  end

  // direct beats take the write ports whenever the pack stage leaves them free
  assign pack_rows = pack && !poison[stage_job] && !stage_skip && rows_out != '0;
  assign direct_pop = direct_valid && space && !flush_pending && !pack_rows;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      flush_pending <= 1'b0;
      flush_drop <= 1'b0;
      flush_pad <= '0;
      partial <= '0;
      fill <= '0;
      row_ptr <= '0;
    end else begin
      if (take_chunk) stage_valid <= 1'b1;
      else if (pack) stage_valid <= 1'b0;

      if (flush_pending && space) begin
        flush_pending <= 1'b0;
        partial <= '0;
        fill <= '0;
        row_ptr <= row_ptr + 1'b1;
      end else if (pack) begin
        row_ptr <= step_row[full_rows];
        partial <= merged[full_rows*GLB_ROW_BITS+:GLB_ROW_BITS];
        fill <= remainder;
        if (stage_last && full_rows == 2'd2 && remainder != '0) begin
          // a third row cannot go out this cycle
          flush_pending <= 1'b1;
          flush_pad <= stage_pad;
          flush_drop <= poison[stage_job];
        end else if (stage_last || poison[stage_job]) begin
          partial <= '0;
          fill <= '0;
          row_ptr <= step_row[rows_out];
        end
      end

      // The rest of a run cut short by poison never arrives, so its unfinished row is cleared at the job end.
      if (job_end) begin
        partial <= '0;
        fill <= '0;
      end
    end
  end

  // WRITE PORTS
  // Port p takes the rows whose bank-select parity is p, so rows of two runs in different banks go out together.
  logic [1:0] parity;
  logic [1:0][1:0] queue_push;
  logic [1:0][1:0][GLB_GROW_W-1:0] queue_addr;
  logic [1:0][1:0][GLB_ROW_BITS-1:0] queue_data;
  logic [1:0] queue_valid;

  always_comb begin
    for (int r = 0; r < 2; r++) parity[r] = ^out_addr[r][GLB_GROW_W-1:GLB_BANK_BIT];
    for (int q = 0; q < 2; q++) begin
      queue_push[q] = '0;
      queue_addr[q] = out_addr;
      queue_data[q] = out_data;
      if (out_valid[0] && parity[0] == 1'(q)) begin
        queue_push[q][0] = 1'b1;
        if (out_valid[1] && parity[1] == 1'(q)) queue_push[q][1] = 1'b1;
      end else if (out_valid[1] && parity[1] == 1'(q)) begin
        queue_push[q][0] = 1'b1;
        queue_addr[q][0] = out_addr[1];
        queue_data[q][0] = out_data[1];
      end
    end
  end

  for (genvar q = 0; q < 2; q++) begin : g_port
    cn_dma_row_queue #(
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (queue_push[q]),
        .push_addr(queue_addr[q]),
        .push_data(queue_data[q]),
        .count    (queue_count[q]),
        .valid    (queue_valid[q]),
        .addr     (glb_wr_addr[q]),
        .data     (glb_wr_data[q]),
        .pop      (glb_wr_ready[q])
    );
    assign glb_wr_valid[q]   = queue_valid[q];
    assign glb_wr_lane_we[q] = '1;
  end

  // JOB END
  // The end marker waits until the job's rows have left the queues, then for wr_idle one cycle later so that the
  // last accepted write is counted by the fabric.
  logic end_ready;

  assign end_ready = chunk_valid && chunk.kind == SPAN_END && !stage_valid && !flush_pending && !queue_valid[0] &&
      !queue_valid[1] && !job_busy[chunk.job] && !hold[chunk.job] && end_allowed;
  assign job_end = end_state == END_IDLE && glb_wr_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_state <= END_NONE;
    end else begin
      case (end_state)
        END_NONE:   if (end_ready) end_state <= END_SETTLE;
        END_SETTLE: end_state <= END_IDLE;
        END_IDLE:   if (glb_wr_idle) end_state <= END_NONE;
        default:    end_state <= END_NONE;
      endcase
    end
  end

  // the block index and burst fields of a chunk only matter to the walker and the burst builder
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_chunk;
  assign unused_chunk = ^chunk.block;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
