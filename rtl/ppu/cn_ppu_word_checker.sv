// Lane and record alignment assertion for cn_ppu_word, attached with bind.
module cn_ppu_word_checker
  import cn_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             out_valid,
    input logic [LANES-1:0] lane_valid
);

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> &lane_valid)
  else $error("output record leaves ahead of its lane results");

endmodule

bind cn_ppu_word cn_ppu_word_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .out_valid (out_valid),
    .lane_valid(lane_valid)
);
