// Output loop-nest walker that can take two steps per cycle.
module cn_ppu_nest
  import cn_pkg::*;
  import cn_ppu_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  cn_ppu_nest_cfg_t                  cfg,
    input  logic             [OUT_ADDR_W-1:0] addr_base,
    input  logic             [    CHAN_W-1:0] chan_base,
    input  logic                              start,
    input  logic                              clear,
    input  logic                              advance_one,
    input  logic                              advance_two,  // only while last_step is low
    output logic                              valid,
    output logic             [OUT_ADDR_W-1:0] addr,         // current step
    output logic             [    CHAN_W-1:0] chan,
    output logic                              last_step,
    output logic             [OUT_ADDR_W-1:0] next_addr,    // the step after it
    output logic             [    CHAN_W-1:0] next_chan,
    output logic                              next_last
);

  localparam int unsigned INNER = NEST_LEVELS - 1;

  logic [NEST_LEVELS-1:0][NEST_COUNT_W-1:0] index;
  // address and channel at the start of the current iteration of each level
  logic [NEST_LEVELS-1:0][  OUT_ADDR_W-1:0] addr_origin;
  logic [NEST_LEVELS-1:0][      CHAN_W-1:0] chan_origin;

  // ==========================================================================
  // STEP FLAGS
  // ==========================================================================
  logic [NEST_LEVELS-1:0]                   at_last;
  logic [NEST_LEVELS-1:0]                   completes;  // inner levels at their last index
  logic [NEST_LEVELS-1:0]                   bump;  // level that moves on the first advance
  logic [NEST_LEVELS-1:0]                   completes_after;  // as seen from the next step, innermost at last
  logic [NEST_LEVELS-1:0]                   bump_after;
  logic                                     inner_penult;
  logic                                     outer_last;

  always_comb begin
    for (int k = 0; k < NEST_LEVELS; k++) at_last[k] = index[k] == cfg.count_m1[k];
    inner_penult = index[INNER] == cfg.inner_penult;
    outer_last   = 1'b1;
    for (int k = 0; k < INNER; k++) outer_last = outer_last && at_last[k];

    completes[INNER] = 1'b1;
    completes_after[INNER] = 1'b1;
    completes_after[INNER-1] = 1'b1;
    for (int k = INNER - 1; k >= 0; k--) completes[k] = completes[k+1] && at_last[k+1];
    for (int k = INNER - 2; k >= 0; k--) completes_after[k] = completes_after[k+1] && at_last[k+1];
    for (int k = 0; k < NEST_LEVELS; k++) begin
      bump[k] = completes[k] && !at_last[k];
      bump_after[k] = (k != INNER) && completes_after[k] && !at_last[k];
    end

    last_step = completes[0] && at_last[0];
    next_last = !at_last[INNER] && inner_penult && outer_last;
  end

  // ==========================================================================
  // CANDIDATE ORIGINS
  // ==========================================================================
  logic [NEST_LEVELS-1:0][OUT_ADDR_W-1:0] addr_step;  // origin plus stride
  logic [NEST_LEVELS-1:0][OUT_ADDR_W-1:0] addr_step_next;  // origin plus stride plus innermost stride
  logic [NEST_LEVELS-1:0][CHAN_W-1:0] chan_step;
  logic [NEST_LEVELS-1:0][CHAN_W-1:0] chan_step_next;

  always_comb begin
    for (int k = 0; k < NEST_LEVELS; k++) begin
      addr_step[k] = addr_origin[k] + cfg.addr_stride[k];
      addr_step_next[k] = addr_origin[k] + cfg.addr_stride_next[k];
      chan_step[k] = chan_origin[k] + cfg.chan_stride[k];
      chan_step_next[k] = chan_origin[k] + cfg.chan_stride_next[k];
    end
  end

  assign addr = addr_origin[INNER];
  assign chan = chan_origin[INNER];

  always_comb begin
    next_addr = addr_step[INNER];
    next_chan = chan_step[INNER];
    for (int k = 0; k < INNER; k++) begin
      if (bump[k]) begin
        next_addr = addr_step[k];
        next_chan = chan_step[k];
      end
    end
  end

  // ==========================================================================
  // WALK
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= 1'b0;
      index <= '0;
      addr_origin <= '0;
      chan_origin <= '0;
    end else if (start) begin
      valid <= 1'b1;
      index <= '0;
      for (int k = 0; k < NEST_LEVELS; k++) begin
        addr_origin[k] <= addr_base;
        chan_origin[k] <= chan_base;
      end
    end else if (valid && advance_one) begin
      if (last_step) begin
        valid <= 1'b0;
      end else begin
        for (int k = 0; k < NEST_LEVELS; k++) begin
          if (bump[k]) begin
            index[k] <= index[k] + 1'b1;
            for (int j = k; j < NEST_LEVELS; j++) begin
              addr_origin[j] <= addr_step[k];
              chan_origin[j] <= chan_step[k];
            end
          end else if (completes[k]) begin
            index[k] <= '0;
          end
        end
      end
    end else if (valid && advance_two) begin
      if (next_last) begin
        valid <= 1'b0;
      end else if (at_last[INNER]) begin
        // the first step carries into an outer level, the second moves the innermost
        index[INNER] <= NEST_COUNT_W'(1);
        for (int k = 0; k < INNER; k++) begin
          if (bump[k]) begin
            index[k] <= index[k] + 1'b1;
            for (int j = k; j < INNER; j++) begin
              addr_origin[j] <= addr_step[k];
              chan_origin[j] <= chan_step[k];
            end
            addr_origin[INNER] <= addr_step_next[k];
            chan_origin[INNER] <= chan_step_next[k];
          end else if (completes[k]) begin
            index[k] <= '0;
          end
        end
      end else if (inner_penult) begin
        // the first step reaches the innermost last index, the second carries
        index[INNER] <= '0;
        for (int k = 0; k < INNER; k++) begin
          if (bump_after[k]) begin
            index[k] <= index[k] + 1'b1;
            for (int j = k; j < NEST_LEVELS; j++) begin
              addr_origin[j] <= addr_step[k];
              chan_origin[j] <= chan_step[k];
            end
          end else if (completes_after[k]) begin
            index[k] <= '0;
          end
        end
      end else begin
        index[INNER] <= index[INNER] + NEST_COUNT_W'(2);
        addr_origin[INNER] <= addr_step_next[INNER];
        chan_origin[INNER] <= chan_step_next[INNER];
      end
    end
  end

endmodule
