// Assertions for cn_noc_router, attached with bind.
module cn_noc_router_checker
  import cn_pkg::*;
#(
    parameter int unsigned WIDTH = $bits(cn_noc_word_t)
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     flush,
    input cn_router_sel_t                           sel,
    input logic           [         3:0][WIDTH-1:0] in_data,
    input logic           [         3:0]            in_valid,
    input logic           [   WIDTH-1:0]            local_data,
    input logic                                     local_valid,
    input logic           [NUM_DIRS-1:0][WIDTH-1:0] out_data,
    input logic           [NUM_DIRS-1:0]            out_valid
);

  logic [5:0] choice_valid;
  logic [5:0][WIDTH-1:0] choice_data;
  logic [NUM_DIRS-1:0][2:0] field;
  logic [NUM_DIRS-1:0] expect_valid;
  logic [NUM_DIRS-1:0][WIDTH-1:0] expect_data;

  always_comb begin
    choice_valid = {local_valid, in_valid, 1'b0};
    choice_data  = {local_data, in_data, {WIDTH{1'b0}}};
    for (int o = 0; o < NUM_DIRS; o++) begin
      field[o] = sel[3*o+:3];
      expect_valid[o] = (field[o] <= 3'(SEL_LOCAL)) && choice_valid[field[o]];
      expect_data[o] = choice_data[field[o]];
    end
  end

  for (genvar o = 0; o < NUM_DIRS; o++) begin : g_output
    // ONE INPUT PER OUTPUT
    assert property (@(posedge clk) disable iff (!rst_n) !flush |=> out_valid[o] == $past(expect_valid[o]))
    else $error("router output %0d valid does not follow its selected input", o);

    assert property (@(posedge clk) disable iff (!rst_n) (!flush && expect_valid[o]) |=> out_data[o] == $past(
        expect_data[o]
    ))
    else $error("router output %0d carries data of an unselected input", o);

    // LEGAL SELECTS
    assert property (@(posedge clk) disable iff (!rst_n) field[o] <= 3'(SEL_LOCAL))
    else $error("router output %0d select out of range", o);
  end

  // NOTHING ENTERS A FLUSHED ROUTER
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> out_valid == '0)
  else $error("router output valid after a flush");

endmodule

bind cn_noc_router cn_noc_router_checker #(
    .WIDTH(WIDTH)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .sel        (sel),
    .in_data    (in_data),
    .in_valid   (in_valid),
    .local_data (local_data),
    .local_valid(local_valid),
    .out_data   (out_data),
    .out_valid  (out_valid)
);
