// Row queue of one GLB write port that takes up to two rows per cycle.
module cn_dma_row_queue
  import cn_pkg::*;
#(
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic [             1:0]                   push,       // push[1] only with push[0]
    input  logic [             1:0][  GLB_GROW_W-1:0] push_addr,
    input  logic [             1:0][GLB_ROW_BITS-1:0] push_data,
    output logic [     COUNT_W-1:0]                   count,
    output logic                                      valid,
    output logic [  GLB_GROW_W-1:0]                   addr,
    output logic [GLB_ROW_BITS-1:0]                   data,
    input  logic                                      pop
);

  logic [DEPTH-1:0][GLB_GROW_W-1:0] addr_store;
  logic [DEPTH-1:0][GLB_ROW_BITS-1:0] data_store;
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] second_ptr;
  logic do_pop;
  logic [COUNT_W-1:0] pushes;

  assign valid = count != '0;
  assign do_pop = pop && valid;
  assign addr = addr_store[read_ptr];
  assign data = data_store[read_ptr];
  assign second_ptr = write_ptr + 1'b1;
  assign pushes = COUNT_W'(push[0]) + COUNT_W'(push[1]);

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      write_ptr <= write_ptr + PTR_W'(pushes);
      if (do_pop) read_ptr <= read_ptr + 1'b1;
      count <= count + pushes - COUNT_W'(do_pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push[0]) begin
      addr_store[write_ptr] <= push_addr[0];
      data_store[write_ptr] <= push_data[0];
    end
    if (push[1]) begin
      addr_store[second_ptr] <= push_addr[1];
      data_store[second_ptr] <= push_data[1];
    end
  end

endmodule
