// Network router: one registered multiplexer per output, set per layer.
module cn_noc_router
  import cn_pkg::*;
#(
    parameter int unsigned WIDTH = $bits(cn_noc_word_t)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     flush,
    input  cn_router_sel_t                           sel,
    input  logic           [         3:0][WIDTH-1:0] in_data,      // from the neighbours, by direction
    input  logic           [         3:0]            in_valid,
    input  logic           [   WIDTH-1:0]            local_data,   // from the node's own source
    input  logic                                     local_valid,
    output logic           [NUM_DIRS-1:0][WIDTH-1:0] out_data,     // DIR_L goes to the cluster
    output logic           [NUM_DIRS-1:0]            out_valid
);

  localparam int unsigned CHOICES = 6;  // SEL_NONE up to SEL_LOCAL

  logic [CHOICES-1:0][WIDTH-1:0] choice_data;
  logic [CHOICES-1:0] choice_valid;
  cn_route_sel_e [NUM_DIRS-1:0] out_sel;
  logic [NUM_DIRS-1:0] next_valid;
  logic [NUM_DIRS-1:0][WIDTH-1:0] next_data;

  // INPUT CHOICES
  always_comb begin
    choice_data[SEL_NONE]   = '0;
    choice_valid[SEL_NONE]  = 1'b0;
    choice_data[SEL_NORTH]  = in_data[DIR_N];
    choice_valid[SEL_NORTH] = in_valid[DIR_N];
    choice_data[SEL_SOUTH]  = in_data[DIR_S];
    choice_valid[SEL_SOUTH] = in_valid[DIR_S];
    choice_data[SEL_EAST]   = in_data[DIR_E];
    choice_valid[SEL_EAST]  = in_valid[DIR_E];
    choice_data[SEL_WEST]   = in_data[DIR_W];
    choice_valid[SEL_WEST]  = in_valid[DIR_W];
    choice_data[SEL_LOCAL]  = local_data;
    choice_valid[SEL_LOCAL] = local_valid;
  end

  // OUTPUT MULTIPLEXERS
  always_comb begin
    for (int o = 0; o < NUM_DIRS; o++) begin
      out_sel[o] = cn_route_sel_e'(sel[3*o+:3]);
      if (out_sel[o] <= SEL_LOCAL) begin
        next_valid[o] = choice_valid[out_sel[o]];
        next_data[o]  = choice_data[out_sel[o]];
      end else begin
        next_valid[o] = 1'b0;
        next_data[o]  = '0;
      end
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid <= '0;
    end else begin
      out_valid <= next_valid;
    end
  end

  // Data registers load only with a valid word to save switching power.
  always_ff @(posedge clk) begin
    for (int o = 0; o < NUM_DIRS; o++) begin
      if (next_valid[o]) out_data[o] <= next_data[o];
    end
  end

endmodule
