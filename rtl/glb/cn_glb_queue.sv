// Flop queue taking up to two entries per cycle, in order, and giving one.
module cn_glb_queue #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 4
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [      1:0]            push,       // push[0] is older
    input  logic [      1:0][WIDTH-1:0] push_data,
    input  logic                        pop,
    output logic [WIDTH-1:0]            pop_data,
    output logic                        empty
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [  WIDTH-1:0] storage      [DEPTH];
  logic [  PTR_W-1:0] wr_ptr;
  logic [  PTR_W-1:0] wr_ptr_next;
  logic [  PTR_W-1:0] wr_ptr_after;
  logic [  PTR_W-1:0] rd_ptr;
  logic [  PTR_W-1:0] second_slot;
  logic [COUNT_W-1:0] count;
  logic               do_pop;

  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign wr_ptr_next  = advance(wr_ptr);
  assign wr_ptr_after = advance(wr_ptr_next);
  assign second_slot  = push[0] ? wr_ptr_next : wr_ptr;
  assign do_pop       = pop && !empty;
  assign empty        = count == '0;
  assign pop_data     = storage[rd_ptr];

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      case (push)
        2'b01, 2'b10: wr_ptr <= wr_ptr_next;
        2'b11: wr_ptr <= wr_ptr_after;
        default: ;
      endcase
      if (do_pop) rd_ptr <= advance(rd_ptr);
      count <= count + COUNT_W'(push[0]) + COUNT_W'(push[1]) - COUNT_W'(do_pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push[0]) storage[wr_ptr] <= push_data[0];
    if (push[1]) storage[second_slot] <= push_data[1];
  end

endmodule
