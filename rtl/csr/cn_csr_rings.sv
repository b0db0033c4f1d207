// Base, size, head and save-area registers of the four rings.
module cn_csr_rings
  import cn_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   write,            // a mapped ring word is written
    input  logic [  RING_ID_W-1:0]                 write_ring_id,
    input  logic [            2:0]                 write_ring_word,
    input  logic [AXIL_DATA_W-1:0]                 write_data,
    input  logic [AXIL_DATA_W-1:0]                 write_mask,
    output logic [  NUM_RINGS-1:0][AXI_ADDR_W-1:0] ring_base,
    output logic [  NUM_RINGS-1:0][           3:0] ring_size,
    output logic [  NUM_RINGS-1:0][RING_IDX_W-1:0] ring_head,
    output logic [  NUM_RINGS-1:0][AXI_ADDR_W-1:0] ring_save,
    output logic [  NUM_RINGS-1:0]                 doorbell,         // pulse, HEAD written
    output logic [  NUM_RINGS-1:0]                 ring_clear        // pulse, STATE written with CLEAR
);

  // words within a ring block
  localparam logic [2:0] RING_BASE_LO = 3'd0;
  localparam logic [2:0] RING_BASE_HI = 3'd1;
  localparam logic [2:0] RING_SIZE = 3'd2;
  localparam logic [2:0] RING_HEAD = 3'd3;
  localparam logic [2:0] RING_STATE = 3'd5;
  localparam logic [2:0] RING_SAVE_LO = 3'd6;
  localparam logic [2:0] RING_SAVE_HI = 3'd7;

  localparam int unsigned RING_CLEAR_BIT = 31;
  localparam logic [3:0] RING_SIZE_MAX = 4'(RING_MAX_LOG2);

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  logic [AXIL_DATA_W-1:0] write_value;  // new bits where strobed, zero elsewhere

  assign write_value = write_data & write_mask;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    logic                  selected;
    logic [AXI_ADDR_W-1:5] base_q;
    logic [AXI_ADDR_W-1:5] save_q;
    // Merged words are 32 bits wide and only the field bits are kept.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [          31:0] base_lo;
    logic [          31:0] base_hi;
    logic [          31:0] size_word;
    logic [          31:0] head_word;
    logic [          31:0] save_lo;
    logic [          31:0] save_hi;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [RING_IDX_W-1:0] head_mask;

    assign selected  = write && write_ring_id == RING_ID_W'(r);
    assign base_lo   = merge({base_q[31:5], 5'b0}, write_data, write_mask);
    assign base_hi   = merge({24'b0, base_q[AXI_ADDR_W-1:32]}, write_data, write_mask);
    assign size_word = merge({28'b0, ring_size[r]}, write_data, write_mask);
    assign head_word = merge({20'b0, ring_head[r]}, write_data, write_mask);
    assign save_lo   = merge({save_q[31:5], 5'b0}, write_data, write_mask);
    assign save_hi   = merge({24'b0, save_q[AXI_ADDR_W-1:32]}, write_data, write_mask);
    assign head_mask = RING_IDX_W'((1 << ring_size[r]) - 1);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        base_q        <= '0;
        save_q        <= '0;
        ring_size[r]  <= '0;
        ring_head[r]  <= '0;
        doorbell[r]   <= 1'b0;
        ring_clear[r] <= 1'b0;
      end else begin
        doorbell[r]   <= selected && write_ring_word == RING_HEAD;
        ring_clear[r] <= selected && write_ring_word == RING_STATE && write_value[RING_CLEAR_BIT];
        if (selected) begin
          unique case (write_ring_word)
            RING_BASE_LO: base_q[31:5] <= base_lo[31:5];
            RING_BASE_HI: base_q[AXI_ADDR_W-1:32] <= base_hi[AXI_ADDR_W-33:0];
            RING_SIZE: ring_size[r] <= (size_word[3:0] > RING_SIZE_MAX) ? RING_SIZE_MAX : size_word[3:0];
            RING_HEAD: ring_head[r] <= head_word[RING_IDX_W-1:0] & head_mask;
            RING_SAVE_LO: save_q[31:5] <= save_lo[31:5];
            RING_SAVE_HI: save_q[AXI_ADDR_W-1:32] <= save_hi[AXI_ADDR_W-33:0];
            default: ;
          endcase
        end
      end
    end

    assign ring_base[r] = {base_q, 5'b0};
    assign ring_save[r] = {save_q, 5'b0};
  end

endmodule
