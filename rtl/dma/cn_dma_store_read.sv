// Store GLB reader: row pairs of every run in walk order, responses queued for the byte aligner.
module cn_dma_store_read
  import cn_pkg::*;
  import cn_dma_pkg::*;
#(
    parameter  int unsigned PAIR_DEPTH   = 8,
    localparam int unsigned PAIR_COUNT_W = $clog2(PAIR_DEPTH + 1)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        walk_valid,
    output logic                                        walk_ready,
    input  cn_walk_t                                    walk,
    output logic                                        glb_rd_valid,
    input  logic                                        glb_rd_ready,
    output logic     [           1:0]                   glb_rd_row_valid,
    output logic     [           1:0][  GLB_GROW_W-1:0] glb_rd_addr,
    input  logic                                        glb_rsp_valid,
    input  logic     [           1:0][GLB_ROW_BITS-1:0] glb_rsp_data,
    input  logic     [           1:0]                   glb_rsp_err,
    output logic                                        read_done,
    // row pairs
    output logic                                        pair_valid,
    output logic     [AXI_DATA_W-1:0]                   pair_data,
    output logic                                        pair_run_last,
    output logic                                        pair_error,        // a row of the pair is uncorrectable
    output logic     [GLB_GROW_W-1:0]                   pair_error_row,
    input  logic                                        pair_pop
);

  localparam int unsigned DESC_DEPTH = 2;
  localparam int unsigned PAIR_W = 27;

  typedef struct packed {
    logic job_last;
    logic run_last;
    logic [GLB_GROW_W-1:0] row;
    logic [GLB_GROW_W-1:0] second_row;
  } track_t;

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
  logic nest_advance;
  logic nest_valid;
  logic nest_final;
  logic [1:0][15:0] nest_count_m1;
  logic [0:0][GLB_GROW_W-1:0] nest_base;
  logic [0:0][1:0][GLB_GROW_W-1:0] nest_stride;
  logic [0:0][GLB_GROW_W-1:0] nest_value;

  always_comb begin
    nest_count_m1[0] = desc.count3 - 1'b1;
    nest_count_m1[1] = desc.count2 - 1'b1;
    nest_base[0] = desc.row;
    nest_stride[0][0] = GLB_GROW_W'(desc.glb_stride3);
    nest_stride[0][1] = GLB_GROW_W'(desc.glb_stride2);
  end

  assign nest_start = !walking && !desc_empty && !desc.last;

  cn_loop_nest #(
      .LEVELS (2),
      .COUNT_W(16),
      .OUTPUTS(1),
      .WIDTH  (GLB_GROW_W)
  ) u_nest (
      .clk       (clk),
      .rst_n     (rst_n),
      .count_m1  (nest_count_m1),
      .base      (nest_base),
      .stride    (nest_stride),
      .start     (nest_start),
      .advance   (nest_advance),
      .clear     (1'b0),
      .valid     (nest_valid),
      .value     (nest_value),
      /* verilator lint_off PINCONNECTEMPTY */
      .at_first  (),
      .at_last   (),
      .completes (),
      /* verilator lint_on PINCONNECTEMPTY */
      .final_step(nest_final)
  );

  // PAIR REQUESTS
  logic [PAIR_W-1:0] pair_index;
  logic [PAIR_W-1:0] pairs_m1;
  logic single_last;
  logic pair_is_last;
  logic [GLB_GROW_W-1:0] run_row;
  logic [GLB_GROW_W-1:0] pair_row;
  logic request_free;
  logic request_load;
  logic credit;
  logic track_full;
  logic track_empty;
  logic track_pop;
  logic [PAIR_COUNT_W-1:0] track_count;
  logic [PAIR_COUNT_W-1:0] queue_count;
  track_t track_in;
  track_t track_head;
  logic request_job_last;
  logic request_run_last;
  logic empty_job_done;
  logic [15:0] slice_index;
  logic [GLB_GROW_W-1:0] slice_offset;
  logic slice_done;

  assign pairs_m1 = desc.run_m1[31:5];
  assign single_last = !desc.run_m1[4];
  assign pair_is_last = pair_index == pairs_m1;
  assign run_row = nest_value[0] ^ (GLB_GROW_W'(desc.row_flip) << GLB_BANK_BIT);
  assign pair_row = run_row + slice_offset + GLB_GROW_W'({pair_index, 1'b0});
  assign request_free = !glb_rd_valid || glb_rd_ready;
  assign credit = 32'(track_count) + 32'(queue_count) + 32'(glb_rd_valid) < PAIR_DEPTH;
  assign request_load = walking && nest_valid && request_free && credit;
  assign slice_done = !desc.slice || slice_index == desc.slices - 1'b1;
  assign nest_advance = request_load && pair_is_last && slice_done;
  assign empty_job_done = !walking && !desc_empty && desc.last && track_empty && !glb_rd_valid;
  assign desc_pop = (nest_advance && nest_final) || empty_job_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking <= 1'b0;
      pair_index <= '0;
      glb_rd_valid <= 1'b0;
      glb_rd_row_valid <= '0;
      glb_rd_addr <= '0;
      request_job_last <= 1'b0;
      request_run_last <= 1'b0;
      slice_index <= '0;
      slice_offset <= '0;
    end else begin
      if (nest_start) walking <= 1'b1;
      else if (nest_advance && nest_final) walking <= 1'b0;

      if (request_load) pair_index <= pair_is_last ? '0 : pair_index + 1'b1;

      // slice mode reads the slices of each element as runs of their own
      if (request_load && pair_is_last) begin
        slice_index  <= slice_done ? '0 : slice_index + 1'b1;
        slice_offset <= slice_done ? '0 : slice_offset + GLB_GROW_W'(desc.slice_row_step);
      end

      if (request_load) begin
        glb_rd_valid <= 1'b1;
        glb_rd_addr[0] <= pair_row;
        glb_rd_addr[1] <= pair_row + desc.pair_step;
        glb_rd_row_valid <= {!(pair_is_last && single_last), 1'b1};
        request_job_last <= pair_is_last && slice_done && nest_final;
        request_run_last <= pair_is_last;
      end else if (glb_rd_ready) begin
        glb_rd_valid <= 1'b0;
      end
    end
  end

  // RESPONSE TRACKING
  assign track_in.job_last   = request_job_last;
  assign track_in.run_last   = request_run_last;
  assign track_in.row        = glb_rd_addr[0];
  assign track_in.second_row = glb_rd_addr[1];
  assign track_pop           = glb_rsp_valid;

  cn_fifo #(
      .WIDTH($bits(track_t)),
      .DEPTH(PAIR_DEPTH)
  ) u_track_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (glb_rd_valid && glb_rd_ready),
      .push_data(track_in),
      .full     (track_full),
      .pop      (track_pop),
      .pop_data (track_head),
      .empty    (track_empty),
      .count    (track_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) read_done <= 1'b0;
    else read_done <= (glb_rsp_valid && track_head.job_last) || empty_job_done;
  end

  // PAIR QUEUE
  typedef struct packed {
    logic run_last;
    logic error;
    logic [GLB_GROW_W-1:0] error_row;
    logic [AXI_DATA_W-1:0] data;
  } pair_t;

  pair_t queue_in;
  pair_t queue_head;
  logic  queue_empty;
  logic  queue_full;

  // the lower row is reported when both fail
  assign queue_in.run_last  = track_head.run_last;
  assign queue_in.error     = |glb_rsp_err;
  assign queue_in.error_row = glb_rsp_err[0] ? track_head.row : track_head.second_row;
  assign queue_in.data      = {glb_rsp_data[1], glb_rsp_data[0]};

  cn_fifo #(
      .WIDTH($bits(pair_t)),
      .DEPTH(PAIR_DEPTH)
  ) u_pair_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (glb_rsp_valid),
      .push_data(queue_in),
      .full     (queue_full),
      .pop      (pair_pop),
      .pop_data (queue_head),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  assign pair_valid = !queue_empty;
  assign pair_data = queue_head.data;
  assign pair_run_last = queue_head.run_last;
  assign pair_error = queue_head.error;
  assign pair_error_row = queue_head.error_row;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{track_full, queue_full, desc};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
