// Entry and descriptor fetch, decode checks and the configuration broadcast.
module cn_cmd_front
  import cn_pkg::*;
#(
    parameter int unsigned NODES      = 8,
    parameter int unsigned MESH_ROWS  = 2,
    parameter int unsigned MESH_COLS  = 4,
    parameter int unsigned IACT_DEPTH = IACT_RF_DEPTH,
    parameter int unsigned WGT_DEPTH  = WGT_RF_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic serve,  // enable and not halted
    input logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] ring_base,
    input cn_ring_state_e [NUM_RINGS-1:0] ring_state,
    input logic [NUM_RINGS-1:0][RING_IDX_W-1:0] ring_tail,
    input logic [NUM_RINGS-1:0] work,
    // scheduler
    output logic pick_ready,
    input logic pick_valid,
    input logic [RING_ID_W-1:0] pick_ring,
    input logic [RING_IDX_W-1:0] pick_index,
    // command fetch
    cn_fetch_if.cmd fetch,
    // configuration bus
    output logic cfg_valid,
    output logic [CFG_ADDR_W-1:0] cfg_addr,
    output logic [31:0] cfg_data,
    input logic shadow_release,  // pulse, every group committed
    // entry handed to the layer sequencer
    output logic ready,
    input logic accept,
    output logic [RING_ID_W-1:0] entry_ring,
    output logic entry_irq,
    output logic entry_layer,
    output cn_entry_type_e entry_type_q,
    output logic [15:0] entry_sem,  // word 3 of SIGNAL and WAIT
    output logic entry_fault,
    output cn_fault_e entry_fault_code,
    output logic [AXI_ADDR_W-1:0] entry_desc_addr,  // descriptor, else entry address
    output logic [AXI_ADDR_W-1:0] entry_fault_addr,
    output logic [MAX_NODES-1:0] entry_node_mask,
    output logic [TILE_LEVELS-1:0] entry_reduce_mask,
    output logic [TILE_LEVELS-1:0][7:0] entry_tile_count_m1,
    output logic entry_static_load,
    output logic entry_tile_load,
    output logic entry_plain_load,
    output logic entry_plain_output,  // the output a tile writes has one copy
    output logic entry_store,
    output logic [RING_IDX_W-1:0] entry_ring_index,
    output logic entry_psum_writer,
    output logic [GLB_ROW_W-1:0] entry_psum_base,  // save rows of every node
    output logic [GLB_ROW_W:0] entry_psum_words,
    output logic entry_pool_rows,  // pooling reads the previous row tile's outputs
    output logic idle
);

  typedef enum logic [3:0] {
    F_IDLE,
    F_ADDR,
    F_ENTRY_REQ,
    F_ENTRY_WAIT,
    F_DESC_REQ,
    F_DESC_WAIT,
    F_SIZE,
    F_CHECK,
    F_ROUTE,
    F_CFG_WAIT,
    F_CFG,
    F_READY
  } front_state_e;

  localparam int unsigned DESC_BEATS = DESC_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned WORDS_PER_BEAT = AXI_DATA_W / 32;
  localparam int unsigned DESC_HALF_BEATS = DESC_BEATS / 2;
  localparam int unsigned BEAT_W = $clog2(DESC_BEATS);
  localparam int unsigned ENTRY_IRQ_BIT = 8;
  localparam logic [7:0] CFG_LAST = 8'(CFG_WORDS - 1);
  localparam int unsigned NUM_STREAMS = 4;
  localparam int unsigned STORE_STREAM = 3;
  localparam logic [MAX_NODES-1:0] NODE_PRESENT = MAX_NODES'((1 << NODES) - 1);

  front_state_e                                   state;
  logic           [AXI_ADDR_W-1:0]                entry_addr;
  logic           [RING_IDX_W-1:0]                entry_index;
  logic           [DESC_WORDS-1:0][         31:0] desc;
  logic           [    BEAT_W-1:0]                beat;
  logic                                           desc_request;  // second descriptor read
  logic           [CFG_ADDR_W-1:0]                cfg_next;
  logic                                           fetch_error;
  logic                                           error_read;  // the failing read is the second
  logic                                           shadow_busy;
  logic                                           drop;
  logic                                           droppable;
  logic                                           desc_invalid;
  logic                                           size_invalid;  // save bound or psum rows exceeded
  logic                                           route_start;
  logic                                           route_busy;
  logic                                           route_done;
  logic                                           route_conflict;
  cn_router_sel_t [NUM_PLANES-1:0][MAX_NODES-1:0] router_sel;
  logic           [NUM_PLANES-1:0][         31:0] route_table;
  cn_entry_type_e                                 entry_type;

  assign pick_ready = state == F_IDLE;
  assign idle       = state == F_IDLE;
  assign droppable  = state inside {F_ADDR, F_SIZE, F_CHECK, F_CFG_WAIT, F_CFG, F_READY};

  // A pending entry gives way when a higher ring gets work, when the rings
  // stop being served, or when an earlier entry of its ring faulted,
  // blocked in WAIT or gave way to a higher ring.
  always_comb begin
    drop = !serve || ring_state[entry_ring] == RING_FAULTED;
    if (ring_state[entry_ring] inside {RING_WAITING, RING_PREEMPTED, RING_YIELDING} && entry_index != ring_tail[entry_ring]) begin
      drop = 1'b1;
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (RING_ID_W'(r) < entry_ring && work[r]) drop = 1'b1;
    end
  end

  assign ready = state == F_READY && !drop;
  assign entry_ring_index = entry_index;

  // ==========================================================================
  // FETCH
  // ==========================================================================
  assign fetch.req_valid = state inside {F_ENTRY_REQ, F_DESC_REQ};
  assign fetch.req_addr  = (state == F_ENTRY_REQ) ? entry_addr : {entry_desc_addr[AXI_ADDR_W-1:9], desc_request, 8'b0};
  assign fetch.req_beats = (state == F_ENTRY_REQ) ? 4'd1 : 4'(DESC_HALF_BEATS);
  assign fetch.req_id = state != F_ENTRY_REQ;
  assign entry_type = cn_entry_type_e'(fetch.rsp_data[3:0]);

  // ==========================================================================
  // DESCRIPTOR CHECKS
  // ==========================================================================
  // The lane mode and the GLB psum flag need no check.
  /* verilator lint_off UNUSEDSIGNAL */
  cn_layer_flags_t flags;
  /* verilator lint_on UNUSEDSIGNAL */

  assign flags = decode_flags(desc[DW_FLAGS]);
  for (genvar p = 0; p < NUM_PLANES; p++) begin : g_table
    assign route_table[p] = desc[DW_ROUTE+p];
  end

  always_comb begin
    logic [NUM_STREAMS-1:0][31:0] stream_head;
    logic [NUM_STREAMS-1:0][31:0] stream_counts;
    logic [NUM_STREAMS-1:0][31:0] stream_count3;
    logic [31:0] psum_table;

    stream_head[0]   = desc[DW_LOAD_W];
    stream_head[1]   = desc[DW_LOAD_I];
    stream_head[2]   = desc[DW_LOAD_P];
    stream_head[3]   = desc[DW_STORE];
    stream_counts[0] = desc[DW_LOAD_W+3];
    stream_counts[1] = desc[DW_LOAD_I+3];
    stream_counts[2] = desc[DW_LOAD_P+3];
    stream_counts[3] = desc[DW_STORE+3];
    stream_count3[0] = desc[DW_LOAD_W+4];
    stream_count3[1] = desc[DW_LOAD_I+4];
    stream_count3[2] = desc[DW_LOAD_P+4];
    stream_count3[3] = desc[DW_STORE+4];
    psum_table       = desc[DW_ROUTE+PLANE_PSUM];

    desc_invalid     = desc[DW_HEADER][7:0] != DESC_VERSION;
    if (flags.group_log2 > 3'd4) desc_invalid = 1'b1;
    if (flags.drain_dest[0]) desc_invalid = 1'b1;
    if ((flags.node_mask & ~NODE_PRESENT) != '0) desc_invalid = 1'b1;

    // routing tables name nodes of the mask only
    for (int p = 0; p < NUM_PLANES; p++) begin
      for (int d = 0; d < MAX_NODES; d++) begin
        if (route_table[p][4*d+3]) begin
          if (!flags.node_mask[d] || !flags.node_mask[route_table[p][4*d+:3]]) desc_invalid = 1'b1;
        end
      end
    end

    // psum sources are unique and never the destination itself
    for (int d = 0; d < MAX_NODES; d++) begin
      if (psum_table[4*d+3] && psum_table[4*d+:3] == 3'(d)) desc_invalid = 1'b1;
      for (int e = d + 1; e < MAX_NODES; e++) begin
        if (psum_table[4*d+3] && psum_table[4*e+3] && psum_table[4*d+:3] == psum_table[4*e+:3]) begin
          desc_invalid = 1'b1;
        end
      end
    end

    // post-processor
    if (clamp_inverted(desc[DW_PPU][31:24], desc[DW_PPU+5][31:24], flags.mac_mode)) desc_invalid = 1'b1;
    if (desc[DW_PPU+5][22:16] > 7'd64) desc_invalid = 1'b1;

    // pooling stride of 1 to 3 and a valid extent of at least one pixel
    if (desc[DW_FLAGS][3]) begin
      if (desc[DW_FLAGS][26] && desc[DW_FLAGS][6]) desc_invalid = 1'b1;
      if (desc[DW_PSUM_RD][23:16] > desc[DW_CLUSTER+1][7:0]) desc_invalid = 1'b1;
      if (desc[DW_PSUM_RD][31:24] > desc[DW_CLUSTER+1][15:8]) desc_invalid = 1'b1;
    end

    // streams
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (stream_head[s][0]) begin
        if (stream_head[s][31:16] == '0 || stream_counts[s][15:0] == '0 || stream_counts[s][31:16] == '0 ||
            stream_count3[s][15:0] == '0) begin
          desc_invalid = 1'b1;
        end
      end
    end
    for (int s = 0; s < STORE_STREAM; s++) begin
      if (stream_head[s][0] && stream_head[s][31:16] <= 16'(stream_head[s][7:4])) desc_invalid = 1'b1;
    end
    if (stream_head[STORE_STREAM][0] && stream_head[STORE_STREAM][1]) desc_invalid = 1'b1;
    if (size_invalid) desc_invalid = 1'b1;

    // sequencer releases
    for (int k = 0; k < SEQ_LEVELS; k++) begin
      if (32'(desc[DW_CLUSTER+11+2*k][5:0]) > IACT_DEPTH) desc_invalid = 1'b1;
      if (32'(desc[DW_CLUSTER+11+2*k][13:8]) > WGT_DEPTH) desc_invalid = 1'b1;
    end
  end

  // ==========================================================================
  // SAVE BOUND
  // ==========================================================================
  // One multiply per cycle. Every partial product is clamped just above the
  // 65,536-byte bound, so 17 bits carry the result of a 64-bit product.
  localparam int unsigned SIZE_W = 17;
  localparam logic [SIZE_W-1:0] SIZE_OVER = SIZE_W'(65537);
  localparam logic [3:0] SIZE_STEPS = 4'd9;

  logic [         3:0] size_step;
  logic [  SIZE_W-1:0] psum_words;  // W, clamped
  logic [  SIZE_W-1:0] save_bytes;
  logic [  SIZE_W-1:0] half_bytes;
  logic [  SIZE_W-1:0] size_operand;
  logic [  SIZE_W-1:0] size_base;
  logic [2*SIZE_W-1:0] size_product;
  logic [  SIZE_W-1:0] size_clamped;
  logic [         3:0] mask_nodes;
  logic                psum_writer_on;

  always_comb begin
    mask_nodes = '0;
    for (int n = 0; n < MAX_NODES; n++) mask_nodes = mask_nodes + 4'(flags.node_mask[n]);
  end

  assign psum_writer_on = desc[DW_PSUM_WR][15];

  always_comb begin
    size_base    = psum_words;
    size_operand = '0;
    unique case (size_step)
      4'd0: begin
        size_base    = SIZE_W'(1);
        size_operand = SIZE_W'(desc[DW_PSUM_WR+1][7:0]) + 1'b1;
      end
      4'd1, 4'd2, 4'd3: size_operand = SIZE_W'(desc[DW_PSUM_WR+1][8*size_step+:8]) + 1'b1;
      4'd4: size_operand = SIZE_W'({mask_nodes, 5'b0});
      4'd5: begin
        size_base    = SIZE_W'(1);
        size_operand = SIZE_W'(desc[DW_STORE][31:16]);
      end
      4'd6: begin
        size_base    = half_bytes;
        size_operand = SIZE_W'(desc[DW_STORE+3][15:0]);
      end
      4'd7: begin
        size_base    = half_bytes;
        size_operand = SIZE_W'(desc[DW_STORE+3][31:16]);
      end
      4'd8: begin
        size_base    = half_bytes;
        size_operand = SIZE_W'(desc[DW_STORE+4][15:0]);
      end
      default: ;
    endcase
  end

  assign size_product = size_base * size_operand;
  assign size_clamped = size_product > (2 * SIZE_W)'(SIZE_OVER) ? SIZE_OVER : size_product[SIZE_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      size_step  <= '0;
      psum_words <= '0;
      save_bytes <= '0;
      half_bytes <= '0;
    end else if (state != F_SIZE) begin
      size_step <= '0;
    end else if (size_step != SIZE_STEPS) begin
      size_step <= size_step + 1'b1;
      if (size_step <= 4'd3) psum_words <= size_clamped;
      if (size_step == 4'd4) save_bytes <= psum_writer_on ? size_clamped : '0;
      if (size_step >= 4'd5) half_bytes <= desc[DW_STORE][0] ? size_clamped : '0;
    end
  end

  // the rows wrap check uses the clamped word count, which only errs on the side of a rejection
  assign size_invalid = ({1'b0, save_bytes} + {1'b0, half_bytes} > (SIZE_W + 1)'(65536)) ||
      (psum_writer_on && {7'b0, desc[DW_PSUM_WR][10:0]} + psum_words > (SIZE_W + 1)'(GLB_BANK_ROWS));

  // ==========================================================================
  // ROUTES
  // ==========================================================================
  assign route_start = state == F_CHECK && !drop && !desc_invalid && !route_busy;

  cn_cmd_route #(
      .NODES    (NODES),
      .MESH_ROWS(MESH_ROWS),
      .MESH_COLS(MESH_COLS)
  ) u_route (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (route_start),
      .table_word(route_table),
      .busy      (route_busy),
      .done      (route_done),
      .conflict  (route_conflict),
      .router_sel(router_sel)
  );

  // ==========================================================================
  // STATE MACHINE
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state               <= F_IDLE;
      entry_ring          <= '0;
      entry_index         <= '0;
      entry_addr          <= '0;
      entry_irq           <= 1'b0;
      entry_layer         <= 1'b0;
      entry_type_q        <= ENTRY_NOP;
      entry_sem           <= '0;
      entry_fault         <= 1'b0;
      entry_fault_code    <= FAULT_NONE;
      entry_desc_addr     <= '0;
      entry_fault_addr    <= '0;
      entry_node_mask     <= '0;
      entry_reduce_mask   <= '0;
      entry_tile_count_m1 <= '0;
      entry_static_load   <= 1'b0;
      entry_tile_load     <= 1'b0;
      entry_plain_load    <= 1'b0;
      entry_plain_output  <= 1'b0;
      entry_store         <= 1'b0;
      entry_psum_writer   <= 1'b0;
      entry_psum_base     <= '0;
      entry_psum_words    <= '0;
      entry_pool_rows     <= 1'b0;
      beat                <= '0;
      desc_request        <= 1'b0;
      fetch_error         <= 1'b0;
      error_read          <= 1'b0;
      cfg_valid           <= 1'b0;
      cfg_addr            <= '0;
      cfg_next            <= '0;
    end else begin
      cfg_valid <= 1'b0;

      if (droppable && drop) begin
        state <= F_IDLE;
      end else begin
        unique case (state)
          F_IDLE: begin
            if (pick_valid) begin
              entry_ring  <= pick_ring;
              entry_index <= pick_index;
              entry_fault <= 1'b0;
              entry_layer <= 1'b0;
              state       <= F_ADDR;
            end
          end

          F_ADDR: begin
            entry_addr <= ring_base[entry_ring] + AXI_ADDR_W'({entry_index, 5'b0});
            state      <= F_ENTRY_REQ;
          end

          F_ENTRY_REQ: begin
            if (fetch.req_ready) state <= F_ENTRY_WAIT;
          end

          // entry decode
          F_ENTRY_WAIT: begin
            if (fetch.rsp_valid && fetch.rsp_id == 1'b0) begin
              entry_irq        <= fetch.rsp_data[ENTRY_IRQ_BIT];
              entry_type_q     <= entry_type;
              entry_sem        <= fetch.rsp_data[96+:16];
              entry_desc_addr  <= entry_addr;
              entry_fault_addr <= '0;
              state            <= F_READY;
              if (fetch.rsp_error) begin
                entry_fault      <= 1'b1;
                entry_fault_code <= FAULT_FETCH;
                entry_fault_addr <= entry_addr;
              end else if (entry_type == ENTRY_LAYER) begin
                entry_desc_addr <= {fetch.rsp_data[64+:8], fetch.rsp_data[32+:32]};
                entry_layer     <= 1'b1;
                if (fetch.rsp_data[32+:9] != '0) begin
                  entry_fault      <= 1'b1;
                  entry_fault_code <= FAULT_DESC_INVALID;
                end else begin
                  desc_request <= 1'b0;
                  beat         <= '0;
                  fetch_error  <= 1'b0;
                  state        <= F_DESC_REQ;
                end
              end else if (!(entry_type inside {ENTRY_NOP, ENTRY_SIGNAL, ENTRY_WAIT, ENTRY_FENCE})) begin
                entry_fault      <= 1'b1;
                entry_fault_code <= FAULT_DESC_INVALID;
              end
            end
          end

          F_DESC_REQ: begin
            if (fetch.req_ready) begin
              desc_request <= 1'b1;
              if (desc_request) state <= F_DESC_WAIT;
            end
          end

          F_DESC_WAIT: begin
            if (fetch.rsp_valid && fetch.rsp_id == 1'b1 && fetch.rsp_last && beat == BEAT_W'(DESC_BEATS - 1)) begin
              if (fetch_error || fetch.rsp_error) begin
                entry_fault <= 1'b1;
                entry_fault_code <= FAULT_FETCH;
                entry_fault_addr <= {
                  entry_desc_addr[AXI_ADDR_W-1:9], fetch_error ? error_read : beat[BEAT_W-1], 8'b0
                };
                state <= F_READY;
              end else begin
                state <= F_SIZE;
              end
            end
          end

          F_SIZE: begin
            if (size_step == SIZE_STEPS) state <= F_CHECK;
          end

          F_CHECK: begin
            entry_node_mask <= flags.node_mask;
            entry_reduce_mask <= flags.tile_reduce_mask;
            entry_tile_count_m1 <= desc[DW_TILES];
            entry_static_load   <= (desc[DW_LOAD_W][1:0] == 2'b11) || (desc[DW_LOAD_I][1:0] == 2'b11) ||
                (desc[DW_LOAD_P][1:0] == 2'b11);
            entry_tile_load     <= (desc[DW_LOAD_W][1:0] == 2'b01) || (desc[DW_LOAD_I][1:0] == 2'b01) ||
                (desc[DW_LOAD_P][1:0] == 2'b01);
            entry_plain_load    <= (desc[DW_LOAD_W][2:0] == 3'b001) || (desc[DW_LOAD_I][2:0] == 3'b001) ||
                (desc[DW_LOAD_P][2:0] == 3'b001);
            entry_plain_output <= flags.drain_dest == DRAIN_GLB || (desc[DW_PPU][15] && !desc[DW_PPU][13]);
            entry_store <= desc[DW_STORE][0];
            entry_psum_writer <= desc[DW_PSUM_WR][15];
            entry_psum_base <= desc[DW_PSUM_WR][GLB_ROW_W-1:0];
            entry_psum_words <= psum_words[GLB_ROW_W:0];
            entry_pool_rows <= desc[DW_FLAGS][3] && desc[DW_FLAGS][23];
            if (desc_invalid) begin
              entry_fault      <= 1'b1;
              entry_fault_code <= FAULT_DESC_INVALID;
              state            <= F_READY;
            end else if (!route_busy) begin
              state <= F_ROUTE;
            end
          end

          F_ROUTE: begin
            if (route_done) begin
              if (route_conflict) begin
                entry_fault      <= 1'b1;
                entry_fault_code <= FAULT_ROUTE_CONFLICT;
                state            <= F_READY;
              end else begin
                state <= F_CFG_WAIT;
              end
            end
          end

          F_CFG_WAIT: begin
            if (!shadow_busy) begin
              cfg_next <= '0;
              state    <= F_CFG;
            end
          end

          // one shadow word per cycle, descriptor words then router selects
          F_CFG: begin
            cfg_valid <= 1'b1;
            cfg_addr  <= cfg_next;
            cfg_next  <= cfg_next + 1'b1;
            if (cfg_next == CFG_LAST) state <= F_READY;
          end

          F_READY: begin
            if (accept) state <= F_IDLE;
          end

          default: state <= F_IDLE;
        endcase
      end

      // descriptor beats
      if (fetch.rsp_valid && fetch.rsp_id == 1'b1 && state inside {F_DESC_REQ, F_DESC_WAIT}) begin
        beat <= beat + 1'b1;
        if (fetch.rsp_error && !fetch_error) begin
          fetch_error <= 1'b1;
          error_read  <= beat[BEAT_W-1];
        end
      end
    end
  end

  // Responses can arrive while the second descriptor read still waits for its request handshake.
  always_ff @(posedge clk) begin
    if (fetch.rsp_valid && fetch.rsp_id == 1'b1) begin
      for (int w = 0; w < WORDS_PER_BEAT; w++) begin
        desc[WORDS_PER_BEAT*beat+w] <= fetch.rsp_data[32*w+:32];
      end
    end
  end

  // configuration data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_data <= '0;
    end else if (state == F_CFG) begin
      cfg_data <= desc[cfg_next[6:0]];
      if (cfg_next >= 8'(CFG_ROUTER_BASE))
        cfg_data <= 32'(router_sel[cfg_next[5:3]][cfg_next[2:0]]);
    end
  end

  // SHADOW OWNERSHIP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_busy <= 1'b0;
    end else if (state == F_CFG_WAIT && !drop && !shadow_busy) begin
      shadow_busy <= 1'b1;
    end else if (shadow_release || (droppable && drop && state inside {F_CFG, F_READY} && entry_layer &&
                                    !entry_fault)) begin
      shadow_busy <= 1'b0;
    end
  end

endmodule
