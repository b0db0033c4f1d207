// Stream walker: runs and elements into spans, spans into block-bounded chunks.
module cn_dma_walk
  import cn_pkg::*;
  import cn_dma_pkg::*;
#(
    parameter int unsigned CHUNK_DEPTH = 8,
    parameter int unsigned BLOCK_DEPTH = 4,
    parameter bit ELEMENT_PAD = 1'b1  // pad bytes after the data of each element, loads only
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 walk_valid,
    output logic                 walk_ready,
    input  cn_walk_t             walk,
    input  logic      [JOBS-1:0] poison,
    // chunks to the realigner
    output logic                 chunk_valid,
    output cn_chunk_t            chunk,
    input  logic                 chunk_pop,
    output logic                 chunk_full,
    // new blocks to the burst builder
    output logic                 block_valid,
    output cn_block_t            block,
    input  logic                 block_pop
);

  typedef enum logic [2:0] {
    PHASE_START,
    PHASE_PAD_RUN,
    PHASE_LEAD,
    PHASE_DATA,
    PHASE_CUT,
    PHASE_TAIL,
    PHASE_FILL
  } phase_e;

  localparam int unsigned DESC_DEPTH = 2;
  localparam int unsigned SPAN_DEPTH = 2;

  // DESCRIPTOR QUEUE
  cn_walk_t desc;
  logic desc_empty;
  logic desc_full;
  logic desc_pop;

  assign walk_ready = !desc_full;

  cn_fifo #(
      .WIDTH($bits(cn_walk_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (walk_valid && !desc_full),
      .push_data(walk),
      .full     (desc_full),
      .pop      (desc_pop),
      .pop_data (desc),
      .empty    (desc_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // RUN NEST
  logic walking;
  logic nest_start;
  logic nest_clear;
  logic nest_advance;
  logic nest_valid;
  logic nest_final;
  logic [1:0][15:0] nest_count_m1;
  logic [1:0][15:0] desc_count_m1;
  logic [3:0][WALK_W-1:0] nest_base;
  logic [3:0][1:0][WALK_W-1:0] nest_stride;
  logic [3:0][1:0][WALK_W-1:0] desc_stride;
  logic [3:0][WALK_W-1:0] nest_value;
  logic abort;

  always_comb begin
    desc_count_m1[0] = desc.count3 - 1'b1;
    desc_count_m1[1] = desc.count2 - 1'b1;
    nest_base[0] = desc.start;
    nest_base[1] = desc.stop;
    nest_base[2] = WALK_W'($unsigned(desc.row));
    nest_base[3] = WALK_W'(desc.coord2);
    desc_stride[0][0] = WALK_W'(desc.stride3);
    desc_stride[0][1] = WALK_W'(desc.stride2);
    desc_stride[1][0] = WALK_W'(desc.stride3);
    desc_stride[1][1] = WALK_W'(desc.stride2);
    desc_stride[2][0] = WALK_W'(desc.glb_stride3);
    desc_stride[2][1] = WALK_W'(desc.glb_stride2);
    desc_stride[3][0] = desc.slice ? WALK_W'(1) : {{(WALK_W - 8) {desc.coord2_stride3[7]}}, desc.coord2_stride3};
    desc_stride[3][1] = WALK_W'(!desc.slice);
  end

  // Strides and counts are registered at the start of a walk, so the
  // descriptor queue read never feeds the 40-bit nest adders. The nest reads
  // neither before its first advance.
  always_ff @(posedge clk) begin
    if (nest_start) begin
      nest_stride   <= desc_stride;
      nest_count_m1 <= desc_count_m1;
    end
  end

  assign abort = walking && poison[desc.job];
  assign nest_start = !walking && !desc_empty && !desc.last && !poison[desc.job];
  assign nest_clear = abort;

  cn_loop_nest #(
      .LEVELS (2),
      .COUNT_W(16),
      .OUTPUTS(4),
      .WIDTH  (WALK_W)
  ) u_nest (
      .clk       (clk),
      .rst_n     (rst_n),
      .count_m1  (nest_count_m1),
      .base      (nest_base),
      .stride    (nest_stride),
      .start     (nest_start),
      .advance   (nest_advance),
      .clear     (nest_clear),
      .valid     (nest_valid),
      .value     (nest_value),
      /* verilator lint_off PINCONNECTEMPTY */
      .at_first  (),
      .at_last   (),
      .completes (),
      /* verilator lint_on PINCONNECTEMPTY */
      .final_step(nest_final)
  );

  // SPAN GENERATION
  phase_e phase;
  phase_e active_phase;
  phase_e next_phase;
  logic [15:0] elem_index;
  logic [AXI_ADDR_W-1:0] elem_start;
  logic [AXI_ADDR_W-1:0] elem_stop;
  logic [GLB_GROW_W-1:0] elem_row;
  logic [AXI_ADDR_W-1:0] cur_start;
  logic [AXI_ADDR_W-1:0] cur_stop;
  logic [GLB_GROW_W-1:0] cur_row;
  logic [15:0] pixel;  // element index i1 within the run, slice mode
  logic pixel_pad;
  logic limit_gone;  // the data span lies wholly at or above the limit
  logic limit_cross;  // the data span reaches the limit
  logic [31:0] cut_m1;
  logic cut_last;  // the cut follows the run's last data span
  logic slice_last;
  logic run_pad;
  logic last_elem;
  logic run_done;
  logic span_push;
  logic span_full;
  logic span_empty;
  logic span_pop;
  cn_span_t span_in;
  cn_span_t span;
  logic signed [WALK_W-1:0] coord2;
  logic has_fill;
  logic element_data;  // the span holds the data bytes of one element
  logic fill_now;
  logic element_last;
  logic element_done;
  phase_e element_next;
  logic fill_last;  // run_last, run_done and next phase of the element, for its fill span
  logic fill_done;
  phase_e fill_next;

  assign coord2 = $signed(nest_value[3]);

  always_comb begin
    run_pad = desc.pad_rows && desc.extent2 != '0 && (coord2 < 0 || coord2 >= $signed(WALK_W'(desc.extent2)));
    if (phase != PHASE_START) active_phase = phase;
    else if (run_pad) active_phase = PHASE_PAD_RUN;
    else if (desc.has_lead) active_phase = PHASE_LEAD;
    else if (desc.data_elems != '0) active_phase = PHASE_DATA;
    else active_phase = PHASE_TAIL;
    last_elem = desc.contiguous || elem_index == desc.data_elems - 1'b1;
    cur_start = elem_index == '0 ? nest_value[0] : elem_start;
    cur_stop = elem_index == '0 ? nest_value[1] : elem_stop;
    cur_row = elem_index == '0 ? nest_value[2][GLB_GROW_W-1:0] : elem_row;
    pixel_pad = pixel - desc.lead_elems >= desc.data_elems;
    slice_last = elem_index == desc.slices - 1'b1;

    // bytes at or above the limit are padding
    limit_gone = desc.limit_on && cur_start >= desc.limit;
    limit_cross = desc.limit_on && !limit_gone && cur_stop >= desc.limit;
    if (desc.slice) begin
      if (run_pad || pixel_pad || phase == PHASE_CUT || phase == PHASE_FILL) begin
        limit_gone  = 1'b0;
        limit_cross = 1'b0;
      end
    end else if (active_phase != PHASE_DATA) begin
      limit_gone  = 1'b0;
      limit_cross = 1'b0;
    end

    span_in = '0;
    span_in.row = nest_value[2][GLB_GROW_W-1:0] ^ (GLB_GROW_W'(desc.row_flip) << GLB_BANK_BIT);
    span_in.pad_value = desc.pad_value;
    span_in.job = desc.job;
    span_in.ctx = desc.ctx;
    span_in.row_step_m1 = desc.pair_step - 1'b1;
    span_in.kind = SPAN_PAD;
    run_done = 1'b0;
    next_phase = PHASE_START;
    case (active_phase)
      PHASE_PAD_RUN: begin
        span_in.stop = AXI_ADDR_W'(desc.run_m1);
        span_in.run_first = 1'b1;
        span_in.run_last = 1'b1;
        run_done = 1'b1;
      end
      PHASE_LEAD: begin
        span_in.stop = AXI_ADDR_W'(desc.lead_m1);
        span_in.run_first = 1'b1;
        span_in.run_last = desc.data_elems == '0 && !desc.has_tail;
        run_done = span_in.run_last;
        if (desc.data_elems != '0) next_phase = PHASE_DATA;
        else next_phase = PHASE_TAIL;
      end
      PHASE_DATA: begin
        span_in.kind = SPAN_DATA;
        span_in.start = cur_start;
        span_in.stop = cur_stop;
        span_in.run_first = elem_index == '0 && !desc.has_lead;
        span_in.run_last = last_elem && !desc.has_tail;
        run_done = span_in.run_last;
        if (!last_elem) next_phase = PHASE_DATA;
        else next_phase = PHASE_TAIL;
      end
      PHASE_CUT: begin
        span_in.stop = AXI_ADDR_W'(cut_m1);
        span_in.run_last = cut_last && !desc.has_tail;
        run_done = span_in.run_last;
        if (!cut_last) next_phase = PHASE_DATA;
        else next_phase = PHASE_TAIL;
      end
      PHASE_TAIL: begin
        span_in.stop = AXI_ADDR_W'(desc.tail_m1);
        span_in.run_first = !desc.has_lead && desc.data_elems == '0;
        span_in.run_last = 1'b1;
        run_done = 1'b1;
      end
      PHASE_FILL: begin
        span_in.stop = AXI_ADDR_W'(desc.elem_pad - 1'b1);
        span_in.run_last = fill_last;
        run_done = fill_done;
        next_phase = fill_next;
      end
      default: ;
    endcase

    // every slice of an element is a run of its own, padded when its element or run is
    if (desc.slice && phase != PHASE_FILL) begin
      span_in.kind = run_pad || pixel_pad ? SPAN_PAD : SPAN_DATA;
      span_in.start = run_pad || pixel_pad ? '0 : cur_start;
      span_in.stop = run_pad || pixel_pad ? AXI_ADDR_W'(desc.run_m1) : cur_stop;
      span_in.row = cur_row ^ (GLB_GROW_W'(desc.row_flip) << GLB_BANK_BIT);
      span_in.run_first = 1'b1;
      span_in.run_last = 1'b1;
      run_done = slice_last;
      next_phase = PHASE_START;
      if (phase == PHASE_CUT) begin
        span_in.kind = SPAN_PAD;
        span_in.start = '0;
        span_in.stop = AXI_ADDR_W'(cut_m1);
        span_in.run_first = 1'b0;
      end
    end

    // ELEMENT FILL
    // The fill span follows the element's data span, or its cut. Its run end and next phase are taken from the
    // data span before the limit test, so the limit compare drives no new logic.
    has_fill = ELEMENT_PAD && desc.elem_pad != '0;
    element_data = desc.slice ? !(run_pad || pixel_pad) && phase != PHASE_CUT && phase != PHASE_FILL :
        active_phase == PHASE_DATA;
    fill_now = has_fill && (element_data || phase == PHASE_CUT);
    element_last = span_in.run_last;
    element_done = run_done;
    element_next = next_phase;
    if (fill_now) begin
      span_in.run_last = 1'b0;
      run_done = 1'b0;
      next_phase = PHASE_FILL;
    end

    // a span past the limit turns to padding, one across it ends at the limit and its rest follows as a cut
    if (limit_gone) begin
      span_in.kind  = SPAN_PAD;
      span_in.start = '0;
      span_in.stop  = AXI_ADDR_W'(desc.span_m1);
    end else if (limit_cross) begin
      span_in.stop = desc.limit_m1;
      span_in.run_last = 1'b0;
      run_done = 1'b0;
      next_phase = PHASE_CUT;
    end

    // descriptors without a walk become job end markers
    span_push = 1'b0;
    desc_pop = 1'b0;
    nest_advance = 1'b0;
    if (!walking && !desc_empty && desc.last) begin
      span_in = '0;
      span_in.kind = SPAN_END;
      span_in.job = desc.job;
      span_in.ctx = desc.ctx;
      span_push = !span_full;
      desc_pop = !span_full;
    end else if (!walking && !desc_empty && poison[desc.job]) begin
      desc_pop = 1'b1;
    end else if (abort) begin
      desc_pop = 1'b1;
    end else if (walking && nest_valid && !span_full) begin
      span_push = 1'b1;
      nest_advance = run_done;
      desc_pop = run_done && nest_final;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking <= 1'b0;
      phase <= PHASE_START;
      elem_index <= '0;
      elem_start <= '0;
      elem_stop <= '0;
      elem_row <= '0;
      pixel <= '0;
      cut_m1 <= '0;
      cut_last <= 1'b0;
      fill_last <= 1'b0;
      fill_done <= 1'b0;
      fill_next <= PHASE_START;
    end else begin
      if (nest_start) walking <= 1'b1;
      else if (abort || (nest_advance && nest_final)) walking <= 1'b0;

      if (abort || nest_start) begin
        phase <= PHASE_START;
        elem_index <= '0;
        pixel <= '0;
      end else if (span_push && walking) begin
        phase <= run_done ? PHASE_START : next_phase;
        if (limit_cross) begin
          cut_m1   <= 32'(cur_stop - desc.limit);
          cut_last <= last_elem;
        end
        if (element_data) begin
          fill_last <= element_last;
          fill_done <= element_done;
          fill_next <= element_next;
        end
        if (desc.slice) begin
          if (!limit_cross && phase != PHASE_FILL) begin
            elem_index <= slice_last ? '0 : elem_index + 1'b1;
            elem_start <= cur_start + AXI_ADDR_W'(desc.stride1);
            elem_stop  <= cur_stop + AXI_ADDR_W'(desc.stride1);
            elem_row   <= cur_row + GLB_GROW_W'(desc.slice_row_step);
            if (slice_last) pixel <= pixel == nest_count_m1[1] ? '0 : pixel + 1'b1;
          end
        end else if (active_phase == PHASE_DATA) begin
          elem_index <= last_elem ? '0 : elem_index + 1'b1;
          elem_start <= cur_start + AXI_ADDR_W'(desc.stride1);
          elem_stop  <= cur_stop + AXI_ADDR_W'(desc.stride1);
        end
      end
    end
  end

  cn_fifo #(
      .WIDTH($bits(cn_span_t)),
      .DEPTH(SPAN_DEPTH)
  ) u_span_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (span_push),
      .push_data(span_in),
      .full     (span_full),
      .pop      (span_pop),
      .pop_data (span),
      .empty    (span_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // CHUNKING
  logic mid_span;
  logic [BLOCK_W-1:0] next_block;
  logic [BLOCK_W-1:0] prev_block;
  logic prev_valid;
  logic [BLOCK_W-1:0] this_block;
  logic [OFFSET_W-1:0] this_offset;
  logic span_last_chunk;
  logic [BYTES_W-1:0] this_bytes;
  logic chunk_push;
  logic block_push;
  logic block_full;
  logic chunk_fifo_full;
  cn_chunk_t chunk_in;
  cn_block_t block_in;
  logic span_drop;
  logic chunk_empty;
  logic block_empty;
  logic [3:0] track_fill;
  logic [GLB_GROW_W-1:0] track_row;
  logic [3:0] start_fill;
  logic [GLB_GROW_W-1:0] start_row;
  logic [BYTES_W-1:0] total;
  logic padded_row;
  logic held_valid;
  cn_block_t held;
  logic held_out;
  logic end_push;

  always_comb begin
    this_block = mid_span ? next_block : span.start[AXI_ADDR_W-1:OFFSET_W];
    this_offset = mid_span ? '0 : span.start[OFFSET_W-1:0];
    span_last_chunk = this_block == span.stop[AXI_ADDR_W-1:OFFSET_W];
    if (span_last_chunk) this_bytes = BYTES_W'(span.stop[OFFSET_W-1:0]) - BYTES_W'(this_offset) + 1'b1;
    else this_bytes = BYTES_W'(AXI_BEAT_BYTES) - BYTES_W'(this_offset);

    chunk_in = '0;
    chunk_in.kind = span.kind;
    chunk_in.block = this_block;
    chunk_in.offset = this_offset;
    chunk_in.bytes = this_bytes;
    chunk_in.new_block = span.kind == SPAN_DATA && !(prev_valid && prev_block == this_block);
    chunk_in.run_first = span.run_first && !mid_span;
    chunk_in.run_last = span.run_last && span_last_chunk;
    chunk_in.row = span.row;
    chunk_in.pad_value = span.pad_value;
    chunk_in.job = span.job;
    chunk_in.row_step_m1 = span.row_step_m1;

    // same row arithmetic as the realigner
    start_fill = chunk_in.run_first ? '0 : track_fill;
    start_row = chunk_in.run_first ? span.row : track_row;
    total = BYTES_W'(start_fill) + this_bytes;
    padded_row = chunk_in.run_last && total[3:0] != '0;

    block_in.last = span.kind == SPAN_END;
    block_in.block = this_block;
    block_in.job = span.job;
    block_in.ctx = span.ctx;
    block_in.direct = this_offset == '0 && this_bytes == BYTES_W'(AXI_BEAT_BYTES) && start_fill == '0 &&
        span.row_step_m1 == '0;
    block_in.row = start_row;

    // The end marker waits one cycle when a block is held, so the held block goes out first.
    span_drop = !span_empty && span.kind != SPAN_END && poison[span.job];
    chunk_push = !span_empty && !span_drop && !chunk_fifo_full && !block_full &&
        !(span.kind == SPAN_END && held_valid);
    held_out = !span_empty && !block_full && held_valid &&
        (span.kind == SPAN_END || (chunk_push && chunk_in.new_block));
    end_push = chunk_push && span.kind == SPAN_END;
    block_push = held_out || end_push;
    span_pop = span_drop || (chunk_push && (span_last_chunk || span.kind == SPAN_END));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mid_span   <= 1'b0;
      next_block <= '0;
      prev_block <= '0;
      prev_valid <= 1'b0;
    end else begin
      if (span_pop) mid_span <= 1'b0;
      else if (chunk_push) mid_span <= 1'b1;
      if (chunk_push) next_block <= this_block + 1'b1;
      if (chunk_push && span.kind == SPAN_DATA) begin
        prev_block <= this_block;
        prev_valid <= 1'b1;
      end else if (chunk_push && span.kind == SPAN_END) begin
        prev_valid <= 1'b0;
      end
    end
  end

  // HELD BLOCK
  // Each new block waits for the next data chunk, which clears its direct flag when it reads the same block again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      track_fill <= '0;
      track_row  <= '0;
    end else begin
      if (held_out) held_valid <= 1'b0;
      if (chunk_push && chunk_in.new_block) held_valid <= 1'b1;

      if (chunk_push && span.kind != SPAN_END) begin
        track_fill <= chunk_in.run_last ? '0 : total[3:0];
        track_row  <= start_row + GLB_GROW_W'(total[5:4]) + GLB_GROW_W'(padded_row);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_push && chunk_in.new_block) held <= block_in;
    else if (chunk_push && span.kind == SPAN_DATA) held.direct <= 1'b0;
  end

  cn_fifo #(
      .WIDTH($bits(cn_chunk_t)),
      .DEPTH(CHUNK_DEPTH)
  ) u_chunk_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (chunk_push),
      .push_data(chunk_in),
      .full     (chunk_fifo_full),
      .pop      (chunk_pop),
      .pop_data (chunk),
      .empty    (chunk_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign chunk_valid = !chunk_empty;
  assign chunk_full  = chunk_fifo_full;

  cn_fifo #(
      .WIDTH($bits(cn_block_t)),
      .DEPTH(BLOCK_DEPTH)
  ) u_block_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (block_push),
      .push_data(held_out ? held : block_in),
      .full     (block_full),
      .pop      (block_pop),
      .pop_data (block),
      .empty    (block_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign block_valid = !block_empty;

endmodule
