// One node's global-buffer slice: two ECC-protected banks with fixed-priority arbitration, injection and scrub.
module cn_glb #(
    // The slice does not depend on its position; NODE names it for the top level.
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NODE = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic                 clk,
    input logic                 rst_n,
          cn_glb_slice_if.slice fabric,
          cn_glb_port_if.glb    port  [cn_pkg::GLB_COMPUTE_PORTS]
);

  import cn_pkg::*;

  localparam int unsigned BANKS = 2;
  localparam int unsigned PORTS = GLB_COMPUTE_PORTS;
  localparam int unsigned SRC_DMA = PORTS;  // after every compute port
  localparam int unsigned SRC_MAINT = PORTS + 1;  // lowest priority: init sweep and scrub
  localparam int unsigned SOURCES = PORTS + 2;
  localparam int unsigned READERS = PORTS + 1;  // sources that can read
  localparam int unsigned LINK_DEPTH = fabric.LINK_DEPTH;

  typedef struct packed {
    logic                    we;
    logic [GLB_ROW_W-1:0]    row;
    logic [GLB_LANES-1:0]    lane_we;
    logic [GLB_ROW_BITS-1:0] data;
  } dma_entry_t;

  // ==========================================================================
  // REQUEST COLLECTION
  // ==========================================================================
  logic [PORTS-1:0]                   port_req;
  logic [PORTS-1:0]                   port_gnt;
  logic [PORTS-1:0]                   port_we;
  logic [PORTS-1:0]                   port_bank;
  logic [PORTS-1:0][   GLB_ROW_W-1:0] port_row;
  logic [PORTS-1:0][GLB_ROW_BITS-1:0] port_wdata;
  logic [PORTS-1:0][   GLB_LANES-1:0] port_lane_we;
  logic [PORTS-1:0]                   port_rvalid;

  for (genvar i = 0; i < PORTS; i++) begin : g_port
    assign port_req[i]     = port[i].req;
    assign port_we[i]      = port[i].we;
    assign port_bank[i]    = port[i].addr[GLB_BANK_BIT];
    assign port_row[i]     = port[i].addr[GLB_ROW_W-1:0];
    assign port_wdata[i]   = port[i].wdata;
    assign port_lane_we[i] = port[i].lane_we;
    assign port[i].gnt     = port_gnt[i];
  end

  // ==========================================================================
  // INITIALIZATION SWEEP
  // ==========================================================================
  // The sweep owns the maintenance slot of both banks until every row holds
  // zero with valid check bits.
  logic                 init_done;
  logic                 sweeping;
  logic [GLB_ROW_W-1:0] sweep_row;
  logic [    BANKS-1:0] sweep_gnt;

  assign sweeping = !init_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      sweep_row <= '0;
    end else if (&sweep_gnt) begin
      sweep_row <= sweep_row + 1'b1;
      if (sweep_row == GLB_ROW_W'(GLB_BANK_ROWS - 1)) init_done <= 1'b1;
    end
  end

  assign fabric.init_done = init_done;

  // ==========================================================================
  // SCRUB AND INJECTION
  // ==========================================================================
  typedef enum logic [2:0] {
    SCRUB_IDLE,
    SCRUB_READ,
    SCRUB_WAIT,
    SCRUB_WRITE,
    SCRUB_DONE
  } scrub_state_e;

  logic         [GLB_ROW_W-1:0] scrub_row;
  scrub_state_e [    BANKS-1:0] scrub_state;
  logic         [    BANKS-1:0] scrub_finished;
  logic                         inject_spent;  // fired since inject_arm rose
  logic         [    BANKS-1:0] inject_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_row         <= '0;
      fabric.scrub_done <= 1'b0;
      inject_spent      <= 1'b0;
    end else begin
      if (fabric.scrub_start) scrub_row <= fabric.scrub_row;
      fabric.scrub_done <= &scrub_finished;
      if (!fabric.inject_arm) inject_spent <= 1'b0;
      else if (|inject_hit) inject_spent <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) fabric.inject_fired <= 1'b0;
    else fabric.inject_fired <= |inject_hit;
  end

  // ==========================================================================
  // BANKS
  // ==========================================================================
  logic       [BANKS-1:0][     SOURCES-1:0] bank_req;
  logic       [BANKS-1:0][     SOURCES-1:0] bank_gnt;
  logic       [BANKS-1:0]                   bank_read;
  logic       [BANKS-1:0][     READERS-1:0] read_owner;  // at the decode register
  logic       [BANKS-1:0]                   read_valid;
  logic       [BANKS-1:0][GLB_ROW_BITS-1:0] read_data;
  logic       [BANKS-1:0]                   read_corrected;
  logic       [BANKS-1:0]                   read_uncorrectable;
  logic       [BANKS-1:0]                   stage_uncorrectable;
  logic       [BANKS-1:0][   GLB_ROW_W-1:0] stage_row;
  logic       [BANKS-1:0]                   read_scrub;
  logic       [BANKS-1:0]                   dma_pending;  // head of the DMA queue
  logic       [BANKS-1:0]                   dma_gnt;
  logic       [BANKS-1:0]                   dma_we;

  dma_entry_t [BANKS-1:0]                   dma_head;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic       [     SOURCES-1:0]                   eligible;
    logic       [     SOURCES-1:0][   GLB_ROW_W-1:0] src_row;
    logic       [     SOURCES-1:0][GLB_ROW_BITS-1:0] src_wdata;
    logic       [     SOURCES-1:0][   GLB_LANES-1:0] src_lane_we;
    logic       [     SOURCES-1:0]                   src_we;
    logic                                            access;
    logic                                            sel_we;
    logic       [   GLB_ROW_W-1:0]                   sel_row;
    logic       [GLB_ROW_BITS-1:0]                   sel_wdata;
    logic       [   GLB_LANES-1:0]                   sel_lane_we;
    logic       [   GLB_LANES-1:0][  ECC_CODE_W-1:0] wcode;
    logic       [   GLB_LANES-1:0][  ECC_CODE_W-1:0] rcode;
    logic       [   GLB_LANES-1:0][            31:0] lane_data;
    logic       [   GLB_LANES-1:0]                   lane_corrected;
    logic       [   GLB_LANES-1:0]                   lane_uncorrectable;
    logic                                            stage_valid;
    logic       [     READERS-1:0]                   stage_owner;
    logic                                            stage_scrub;
    logic       [   GLB_LANES-1:0][  ECC_CODE_W-1:0] stored_code;
    logic                                            maint_we;
    logic                                            other_write_hit;
    logic                                            scrub_dirty;
    logic       [GLB_ROW_BITS-1:0]                   scrub_data;
    logic                                            scrub_return;
    logic                                            dma_empty;

    dma_entry_t                                      dma_in;

    // ---- DMA queue --------------------------------------------------------
    // Requests from the fabric are registered here on arrival, so that the
    // arbiter never sees a fabric signal. Every grant returns a credit.
    assign dma_in.we      = fabric.we[b];
    assign dma_in.row     = fabric.addr[b];
    assign dma_in.lane_we = fabric.lane_we[b];
    assign dma_in.data    = fabric.wdata[b];

    cn_glb_queue #(
        .WIDTH($bits(dma_entry_t)),
        .DEPTH(LINK_DEPTH)
    ) u_dma_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     ({1'b0, fabric.valid[b]}),
        .push_data({dma_entry_t'('0), dma_in}),
        .pop      (dma_gnt[b]),
        .pop_data (dma_head[b]),
        .empty    (dma_empty)
    );

    assign dma_pending[b] = !dma_empty;
    assign dma_gnt[b]     = bank_gnt[b][SRC_DMA];
    assign dma_we[b]      = dma_head[b].we;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fabric.credit[b]       <= 1'b0;
        fabric.credit_write[b] <= 1'b0;
      end else begin
        fabric.credit[b]       <= dma_gnt[b];
        fabric.credit_write[b] <= dma_gnt[b] && dma_we[b];
      end
    end

    // ---- arbitration ------------------------------------------------------
    for (genvar i = 0; i < PORTS; i++) begin : g_src
      assign bank_req[b][i] = port_req[i] && (port_bank[i] == 1'(b));
      assign src_row[i]     = port_row[i];
      assign src_wdata[i]   = port_wdata[i];
      assign src_lane_we[i] = port_lane_we[i];
      assign src_we[i]      = port_we[i];
    end

    assign bank_req[b][SRC_DMA] = dma_pending[b];
    assign src_row[SRC_DMA] = dma_head[b].row;
    assign src_wdata[SRC_DMA] = dma_head[b].data;
    assign src_lane_we[SRC_DMA] = dma_head[b].lane_we;
    assign src_we[SRC_DMA] = dma_head[b].we;

    assign maint_we = sweeping || scrub_state[b] == SCRUB_WRITE;
    assign bank_req[b][SRC_MAINT] = sweeping || scrub_state[b] == SCRUB_READ || (scrub_state[b] == SCRUB_WRITE
        && !scrub_dirty);
    assign src_row[SRC_MAINT] = sweeping ? sweep_row : scrub_row;
    assign src_wdata[SRC_MAINT] = sweeping ? '0 : scrub_data;
    assign src_lane_we[SRC_MAINT] = '1;
    assign src_we[SRC_MAINT] = maint_we;

    // Nothing but the sweep is eligible before init_done, and the grant is
    // gated with rst_n because registered state is stale in the first reset cycle.
    assign eligible = init_done ? bank_req[b] : (bank_req[b] & SOURCES'(1 << SRC_MAINT));
    assign bank_gnt[b] = rst_n ? (eligible & (~eligible + 1'b1)) : '0;
    assign sweep_gnt[b] = bank_gnt[b][SRC_MAINT];
    assign access = |bank_gnt[b];

    always_comb begin
      sel_we      = 1'b0;
      sel_row     = '0;
      sel_wdata   = '0;
      sel_lane_we = '0;
      for (int s = 0; s < SOURCES; s++) begin
        sel_we |= bank_gnt[b][s] & src_we[s];
        sel_row |= {GLB_ROW_W{bank_gnt[b][s]}} & src_row[s];
        sel_wdata |= {GLB_ROW_BITS{bank_gnt[b][s]}} & src_wdata[s];
        sel_lane_we |= {GLB_LANES{bank_gnt[b][s]}} & src_lane_we[s];
      end
    end

    assign bank_read[b] = access && !sel_we;

    // ---- injection --------------------------------------------------------
    assign inject_hit[b] = fabric.inject_arm && !inject_spent && fabric.inject_row[GLB_BANK_BIT] == 1'(b) &&
        access && sel_we && sel_row == fabric.inject_row[GLB_ROW_W-1:0] && sel_lane_we[fabric.inject_lane];

    // ---- scrub ------------------------------------------------------------
    // Any other write to the row between the scrub read and its write-back
    // cancels the write-back, because the row then holds newer data.
    assign other_write_hit = access && sel_we && !bank_gnt[b][SRC_MAINT] && sel_row == scrub_row;
    assign scrub_return = read_valid[b] && read_scrub[b];
    assign scrub_finished[b] = scrub_state[b] == SCRUB_DONE;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        scrub_state[b]                <= SCRUB_IDLE;
        scrub_dirty                   <= 1'b0;
        fabric.scrub_corrected[b]     <= 1'b0;
        fabric.scrub_uncorrectable[b] <= 1'b0;
      end else begin
        fabric.scrub_corrected[b]     <= 1'b0;
        fabric.scrub_uncorrectable[b] <= 1'b0;
        if (other_write_hit) scrub_dirty <= 1'b1;
        unique case (scrub_state[b])
          SCRUB_IDLE: if (fabric.scrub_start) scrub_state[b] <= SCRUB_READ;
          SCRUB_READ: begin
            if (bank_gnt[b][SRC_MAINT]) begin
              scrub_state[b] <= SCRUB_WAIT;
              scrub_dirty    <= 1'b0;
            end
          end
          SCRUB_WAIT: begin
            if (scrub_return) begin
              if (read_uncorrectable[b]) begin
                scrub_state[b]                <= SCRUB_DONE;
                fabric.scrub_uncorrectable[b] <= 1'b1;
              end else if (read_corrected[b] && !scrub_dirty && !other_write_hit) begin
                scrub_state[b] <= SCRUB_WRITE;
              end else begin
                scrub_state[b] <= SCRUB_DONE;
              end
            end
          end
          SCRUB_WRITE: begin
            if (bank_gnt[b][SRC_MAINT]) begin
              scrub_state[b]            <= SCRUB_DONE;
              fabric.scrub_corrected[b] <= 1'b1;
            end else if (scrub_dirty || other_write_hit) begin
              scrub_state[b] <= SCRUB_DONE;
            end
          end
          SCRUB_DONE: if (&scrub_finished) scrub_state[b] <= SCRUB_IDLE;
          default:    scrub_state[b] <= SCRUB_IDLE;
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (scrub_return) scrub_data <= read_data[b];
    end

    // ---- lanes ------------------------------------------------------------
    for (genvar l = 0; l < GLB_LANES; l++) begin : g_lane
      cn_secded_enc u_enc (
          .data(sel_wdata[32*l+:32]),
          .code(wcode[l])
      );

      assign stored_code[l] = (inject_hit[b] && fabric.inject_lane == 2'(l)) ? wcode[l] ^ fabric.inject_mask : wcode[l];

      cn_ram_sp #(
          .WIDTH(ECC_CODE_W),
          .DEPTH(GLB_BANK_ROWS)
      ) u_ram (
          .clk  (clk),
          .ce   (access && (!sel_we || sel_lane_we[l])),
          .we   (sel_we),
          .addr (sel_row),
          .wdata(stored_code[l]),
          .rdata(rcode[l])
      );

      cn_secded_dec u_dec (
          .code         (rcode[l]),
          .data         (lane_data[l]),
          .corrected    (lane_corrected[l]),
          .uncorrectable(lane_uncorrectable[l])
      );
    end

    // ---- read pipeline ----------------------------------------------------
    // grant, RAM access at the next edge, decode into the output register
    // The DMA return and the ECC pulses leave from registers of their own
    // because they cross to the fabric.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_valid                 <= 1'b0;
        read_valid[b]               <= 1'b0;
        fabric.rvalid[b]            <= 1'b0;
        fabric.ecc_corrected[b]     <= 1'b0;
        fabric.ecc_uncorrectable[b] <= 1'b0;
      end else begin
        stage_valid                 <= bank_read[b];
        read_valid[b]               <= stage_valid;
        fabric.rvalid[b]            <= stage_valid && stage_owner[SRC_DMA];
        fabric.ecc_corrected[b]     <= stage_valid && !stage_scrub && |lane_corrected;
        fabric.ecc_uncorrectable[b] <= stage_valid && !stage_scrub && |lane_uncorrectable;
      end
    end

    always_ff @(posedge clk) begin
      stage_owner  <= bank_gnt[b][READERS-1:0];
      stage_scrub  <= bank_gnt[b][SRC_MAINT];
      stage_row[b] <= sel_row;
      if (stage_valid) begin
        read_owner[b]         <= stage_owner;
        read_scrub[b]         <= stage_scrub;
        read_data[b]          <= lane_data;
        read_corrected[b]     <= |lane_corrected;
        read_uncorrectable[b] <= |lane_uncorrectable;
      end
    end

    assign stage_uncorrectable[b] = stage_valid && !stage_scrub && |lane_uncorrectable;

    // ---- fabric return ----------------------------------------------------
    assign fabric.rdata[b]        = read_data[b];
    assign fabric.rerr[b]         = read_uncorrectable[b];
  end

  // ==========================================================================
  // COMPUTE RETURN
  // ==========================================================================
  for (genvar i = 0; i < PORTS; i++) begin : g_return
    logic from_bank0;

    assign port_gnt[i]    = bank_gnt[0][i] || bank_gnt[1][i];
    assign from_bank0     = read_valid[0] && read_owner[0][i];
    assign port_rvalid[i] = from_bank0 || (read_valid[1] && read_owner[1][i]);
    assign port[i].rvalid = port_rvalid[i];
    assign port[i].rdata  = from_bank0 ? read_data[0] : read_data[1];
    assign port[i].rerr   = from_bank0 ? read_uncorrectable[0] : read_uncorrectable[1];
  end

  // ==========================================================================
  // ERROR REPORT
  // ==========================================================================
  // Bank 0 wins the row register when both banks fail in one cycle.
  logic [GLB_ROW_W-1:0] ecc_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_row <= '0;
    end else if (stage_uncorrectable[0]) begin
      ecc_row <= stage_row[0];
    end else if (stage_uncorrectable[1]) begin
      ecc_row <= stage_row[1];
    end
  end

  assign fabric.ecc_row = ecc_row;

endmodule
