// Store write side: pieces merged into beats, beats into INCR bursts, AW, W and B channels.
module cn_dma_write
  import cn_pkg::*;
  import cn_dma_pkg::*;
#(
    parameter  int unsigned ACK_DEPTH = AXI_MAX_WRITES,
    localparam int unsigned W_DEPTH   = 12,
    localparam int unsigned AW_DEPTH  = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       piece_valid,
    output logic                       piece_ready,
    input  cn_piece_t                  piece,
    // store job completion
    output logic                       ack_done,
    output logic                       ack_error,
    output logic      [AXI_ADDR_W-1:0] error_addr,
    output cn_fault_e                  error_code,
    // AW, W and B channels
    output logic                       aw_valid,
    input  logic                       aw_ready,
    output logic      [  AXI_ID_W-1:0] aw_id,
    output logic      [AXI_ADDR_W-1:0] aw_addr,
    output logic      [           7:0] aw_len,
    output logic      [           2:0] aw_size,
    output logic      [           1:0] aw_burst,
    output logic                       w_valid,
    input  logic                       w_ready,
    output logic      [AXI_DATA_W-1:0] w_data,
    output logic      [AXI_STRB_W-1:0] w_strb,
    output logic                       w_last,
    input  logic                       b_valid,
    output logic                       b_ready,
    input  logic      [  AXI_ID_W-1:0] b_id,
    input  logic      [           1:0] b_resp
);

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } w_entry_t;

  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    logic [BEAT_W-1:0]  len;
  } aw_entry_t;

  // A job-end marker carries the job's ECC verdict, with the GLB row in the block field.
  typedef struct packed {
    logic job_end;  // marker, no response expected
    logic ecc_error;
    logic [BLOCK_W-1:0] block;
  } ack_entry_t;

  // BEAT ASSEMBLY
  logic beat_valid;
  logic [BLOCK_W-1:0] beat_block;
  logic [AXI_DATA_W-1:0] beat_data;
  logic [AXI_STRB_W-1:0] beat_strb;
  logic [BLOCK_W-1:0] burst_block;
  logic [BEAT_W-1:0] burst_len;  // beats already queued in the open burst
  logic end_marker;  // burst closed, job-end marker still to queue
  logic dropping;  // an uncorrectable piece was seen, the rest of the job is dropped
  logic [GLB_GROW_W-1:0] drop_row;
  logic cut;

  logic same_block;
  logic continues;
  logic close_beat;
  logic close_burst;
  logic room;
  logic take;
  logic w_full;
  logic aw_full;
  logic ack_full;
  logic [$clog2(ACK_DEPTH+1)-1:0] ack_count;
  logic w_push;
  logic aw_push;
  logic ack_push;
  w_entry_t w_in;
  aw_entry_t aw_in;
  ack_entry_t ack_in;
  logic [AXI_DATA_W-1:0] byte_mask;

  // The room check below keeps two acknowledgement entries in reserve.
  if (ACK_DEPTH < 2) begin : g_bad_ack_depth
    $error("cn_dma_write: ACK_DEPTH must be at least 2");
  end

  always_comb begin
    for (int i = 0; i < AXI_STRB_W; i++) byte_mask[8*i+:8] = {8{piece.strb[i]}};
    cut = piece.last || (piece.ecc_error && !dropping);
    same_block = beat_valid && !cut && piece.block == beat_block;
    continues = !cut && piece.block == beat_block + 1'b1 && burst_len != '1 && piece.block[PAGE_BLOCKS_W-1:0] != '0;
    close_beat = beat_valid && !same_block;
    close_burst = close_beat && !continues;
    room = !w_full && !aw_full && ack_count <= ($clog2(ACK_DEPTH + 1))'(ACK_DEPTH - 2);
    take = piece_valid && !end_marker && room;
    piece_ready = take;

    w_push = take && close_beat;
    aw_push = take && close_burst;
    ack_push = aw_push || (end_marker && !ack_full);

    w_in.data = beat_data;
    w_in.strb = beat_strb;
    w_in.last = close_burst;
    aw_in.block = burst_block;
    aw_in.len = burst_len;
    ack_in.job_end = !aw_push;
    ack_in.ecc_error = !aw_push && dropping;
    ack_in.block = aw_push ? burst_block : BLOCK_W'(drop_row);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid  <= 1'b0;
      beat_block  <= '0;
      beat_strb   <= '0;
      burst_block <= '0;
      burst_len   <= '0;
      end_marker  <= 1'b0;
      dropping    <= 1'b0;
      drop_row    <= '0;
    end else begin
      if (end_marker && !ack_full) begin
        end_marker <= 1'b0;
        dropping   <= 1'b0;
      end
      if (take) begin
        if (piece.last) begin
          beat_valid <= 1'b0;
          end_marker <= 1'b1;
        end else if (cut) begin
          beat_valid <= 1'b0;
          dropping   <= 1'b1;
          drop_row   <= piece.ecc_row;
        end else if (dropping) begin
          beat_valid <= 1'b0;
        end else if (same_block) begin
          beat_strb <= beat_strb | piece.strb;
        end else begin
          beat_valid <= 1'b1;
          beat_block <= piece.block;
          beat_strb  <= piece.strb;
          if (beat_valid && continues) begin
            burst_len <= burst_len + 1'b1;
          end else begin
            burst_block <= piece.block;
            burst_len   <= '0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && !cut && !dropping) begin
      if (same_block) beat_data <= (beat_data & ~byte_mask) | (piece.data & byte_mask);
      else beat_data <= piece.data;
    end
  end

  // QUEUES
  w_entry_t w_head;
  aw_entry_t aw_head;
  ack_entry_t ack_head;
  logic w_empty;
  logic aw_empty;
  logic ack_empty;
  logic w_pop;
  logic aw_pop;
  logic ack_pop;

  cn_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (w_push),
      .push_data(w_in),
      .full     (w_full),
      .pop      (w_pop),
      .pop_data (w_head),
      .empty    (w_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  cn_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (aw_push),
      .push_data(aw_in),
      .full     (aw_full),
      .pop      (aw_pop),
      .pop_data (aw_head),
      .empty    (aw_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Every burst waiting for its B holds an entry here, so the depth caps outstanding writes at 64.
  cn_fifo #(
      .WIDTH($bits(ack_entry_t)),
      .DEPTH(ACK_DEPTH)
  ) u_ack_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (ack_push),
      .push_data(ack_in),
      .full     (ack_full),
      .pop      (ack_pop),
      .pop_data (ack_head),
      .empty    (ack_empty),
      .count    (ack_count)
  );

  // AW CHANNEL
  assign aw_pop = !aw_empty && (!aw_valid || aw_ready);
  assign aw_id = AXI_WRITE_ID;
  assign aw_size = 3'd5;
  assign aw_burst = 2'b01;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
      aw_addr  <= '0;
      aw_len   <= '0;
    end else if (aw_pop) begin
      aw_valid <= 1'b1;
      aw_addr  <= {aw_head.block, OFFSET_W'(0)};
      aw_len   <= 8'(aw_head.len);
    end else if (aw_ready) begin
      aw_valid <= 1'b0;
    end
  end

  // W CHANNEL
  // Beats leave only for bursts whose AW is queued, so W never runs ahead of its address.
  logic [3:0] closed_bursts;

  assign w_valid = !w_empty && closed_bursts != '0;
  assign w_data  = w_head.data;
  assign w_strb  = w_head.strb;
  assign w_last  = w_head.last;
  assign w_pop   = w_valid && w_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) closed_bursts <= '0;
    else closed_bursts <= closed_bursts + 4'(aw_push) - 4'(w_pop && w_head.last);
  end

  // B CHANNEL
  logic job_error;
  logic [AXI_ADDR_W-1:0] job_error_addr;
  logic job_end_pop;
  logic b_take;
  logic b_error;

  assign b_ready = !ack_empty && !ack_head.job_end;
  assign b_take = b_valid && b_ready;
  assign b_error = b_take && b_resp[1];
  assign job_end_pop = !ack_empty && ack_head.job_end;
  assign ack_pop = b_take || job_end_pop;

  // An ECC verdict wins over a write error of the same job.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_error <= 1'b0;
      job_error_addr <= '0;
      ack_done <= 1'b0;
      ack_error <= 1'b0;
      error_addr <= '0;
      error_code <= FAULT_NONE;
    end else begin
      ack_done  <= job_end_pop;
      ack_error <= job_end_pop && (job_error || ack_head.ecc_error);
      if (job_end_pop) begin
        error_addr <= ack_head.ecc_error ? AXI_ADDR_W'(ack_head.block[GLB_GROW_W-1:0]) : job_error_addr;
        error_code <= ack_head.ecc_error ? FAULT_ECC : FAULT_STORE_ERROR;
        job_error  <= 1'b0;
      end else if (b_error && !job_error) begin
        job_error <= 1'b1;
        job_error_addr <= {ack_head.block, OFFSET_W'(0)};
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_b_id;
  assign unused_b_id = ^{b_id, b_resp[0]};  // one write ID, and bit 1 alone marks an error
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
