// Per-node end of the DMA access fabric: bank queues, DMA request selection and read return.
module cn_glb_fabric_node #(
    parameter int unsigned NODE     = 0,
    parameter int unsigned WR_DEPTH = 6,
    parameter int unsigned RD_DEPTH = 16,
    parameter int unsigned TAG_W    = 3
) (
    input logic clk,
    input logic rst_n,
    // writes from the fabric output stage
    input logic [1:0] wr_valid,
    input logic [1:0][cn_pkg::GLB_GROW_W-1:0] wr_addr,
    input logic [1:0][cn_pkg::GLB_ROW_BITS-1:0] wr_data,
    input logic [1:0][cn_pkg::GLB_LANES-1:0] wr_lane_we,
    output logic [1:0] wr_release,  // per bank, a write was sent to the slice
    output logic [1:0] wr_open,  // per bank, a sent write stays ungranted after this cycle's credit
    // reads from the fabric output stage
    input logic rd_valid,
    input logic [1:0] rd_row_valid,
    input logic [1:0][cn_pkg::GLB_GROW_W-1:0] rd_addr,
    input logic [TAG_W-1:0] rd_tag,
    output logic [1:0] ret_valid,  // per bank, from the slice's registers
    output logic [1:0][TAG_W-1:0] ret_tag,
    output logic [1:0] ret_row,  // row 0 or 1 of its request
    output logic [1:0][cn_pkg::GLB_ROW_BITS-1:0] ret_data,
    output logic [1:0] ret_err,
    // slice health, registered
    output logic init_done,
    output logic [1:0] ecc_corrected,
    output logic [1:0] ecc_uncorrectable,
    output logic [cn_pkg::GLB_ROW_W-1:0] ecc_row,
    // injection and scrub, registered towards the fabric
    input logic inject_arm,
    input logic [cn_pkg::GLB_LOCAL_W-1:0] inject_row,
    input logic [1:0] inject_lane,
    input logic [cn_pkg::ECC_CODE_W-1:0] inject_mask,
    output logic inject_fired,
    input logic scrub_start,
    input logic [cn_pkg::GLB_ROW_W-1:0] scrub_row,
    output logic scrub_done,
    output logic [1:0] scrub_corrected,
    output logic [1:0] scrub_uncorrectable,
    cn_glb_slice_if.fabric slice
);

  import cn_pkg::*;

  localparam int unsigned BANKS = 2;
  localparam int unsigned NODE_LSB = GLB_BANK_BIT + 1;
  localparam int unsigned LINK_DEPTH = slice.LINK_DEPTH;
  localparam int unsigned LINK_CREDIT_W = $clog2(LINK_DEPTH + 1);
  localparam int unsigned TAG_DEPTH = LINK_DEPTH + GLB_RD_LATENCY;  // reads sent and not yet returned

  typedef struct packed {
    logic [GLB_ROW_W-1:0]    row;
    logic [GLB_LANES-1:0]    lane_we;
    logic [GLB_ROW_BITS-1:0] data;
  } write_entry_t;

  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic                 second;
    logic [GLB_ROW_W-1:0] row;
  } read_entry_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             second;
  } tag_entry_t;

  logic [1:0] wr_here;
  logic [1:0] rd_here;
  // Tag occupancy is read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] tag_pending;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0][LINK_CREDIT_W-1:0] link_credit;  // free entries of the slice queue

  for (genvar l = 0; l < 2; l++) begin : g_decode
    assign wr_here[l] = wr_valid[l] && (wr_addr[l][GLB_GROW_W-1:NODE_LSB] == NODE_ID_W'(NODE));
    assign rd_here[l] = rd_valid && rd_row_valid[l] && (rd_addr[l][GLB_GROW_W-1:NODE_LSB] == NODE_ID_W'(NODE));
  end

  // ==========================================================================
  // BANKS
  // ==========================================================================
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic         [              1:0] wr_push;
    write_entry_t [              1:0] wr_push_data;
    logic         [              1:0] wr_store;
    write_entry_t                     wr_head;
    logic                             wr_empty;
    logic                             wr_pop;
    logic                             wr_waiting;
    logic                             wr_send;
    write_entry_t                     wr_next;
    logic         [              1:0] rd_push;
    read_entry_t  [              1:0] rd_push_data;
    logic         [              1:0] rd_store;
    read_entry_t                      rd_head;
    logic                             rd_empty;
    logic                             rd_pop;
    logic                             rd_waiting;
    logic                             rd_send;
    read_entry_t                      rd_next;
    logic                             last_read;
    logic                             pick_read;
    logic                             send;
    logic         [LINK_CREDIT_W-1:0] link_writes;  // sent and not yet granted
    tag_entry_t                       tag_head;
    logic                             tag_empty;

    // ---- queues -----------------------------------------------------------
    for (genvar l = 0; l < 2; l++) begin : g_lane
      assign wr_push[l]              = wr_here[l] && (wr_addr[l][GLB_BANK_BIT] == 1'(b));
      assign wr_push_data[l].row     = wr_addr[l][GLB_ROW_W-1:0];
      assign wr_push_data[l].lane_we = wr_lane_we[l];
      assign wr_push_data[l].data    = wr_data[l];
      assign rd_push[l]              = rd_here[l] && (rd_addr[l][GLB_BANK_BIT] == 1'(b));
      assign rd_push_data[l].tag     = rd_tag;
      assign rd_push_data[l].second  = 1'(l);
      assign rd_push_data[l].row     = rd_addr[l][GLB_ROW_W-1:0];
    end

    cn_glb_queue #(
        .WIDTH($bits(write_entry_t)),
        .DEPTH(WR_DEPTH)
    ) u_write_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (wr_store),
        .push_data(wr_push_data),
        .pop      (wr_pop),
        .pop_data (wr_head),
        .empty    (wr_empty)
    );

    cn_glb_queue #(
        .WIDTH($bits(read_entry_t)),
        .DEPTH(RD_DEPTH)
    ) u_read_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (rd_store),
        .push_data(rd_push_data),
        .pop      (rd_pop),
        .pop_data (rd_head),
        .empty    (rd_empty)
    );

    // ---- link -------------------------------------------------------------
    // Reads and writes alternate when both wait. The link is driven straight
    // from the queue heads and the slice queue registers it. A request that
    // reaches an empty queue leaves in the same cycle, and only the second of
    // two such requests is stored. Send looks at fabric registers only, so no
    // path runs from the slice through the fabric and back within a cycle.
    assign wr_waiting = !wr_empty || wr_push != '0;
    assign wr_next    = !wr_empty ? wr_head : wr_push[0] ? wr_push_data[0] : wr_push_data[1];
    assign rd_waiting = !rd_empty || rd_push != '0;
    assign rd_next    = !rd_empty ? rd_head : rd_push[0] ? rd_push_data[0] : rd_push_data[1];
    assign pick_read  = rd_waiting && (!wr_waiting || !last_read);
    assign send       = link_credit[b] != '0 && (rd_waiting || wr_waiting);
    assign wr_send    = send && !pick_read;
    assign rd_send    = send && pick_read;
    assign wr_pop     = wr_send && !wr_empty;
    assign rd_pop     = rd_send && !rd_empty;
    assign wr_store   = (wr_send && wr_empty) ? {&wr_push, 1'b0} : wr_push;
    assign rd_store   = (rd_send && rd_empty) ? {&rd_push, 1'b0} : rd_push;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        link_credit[b] <= LINK_CREDIT_W'(LINK_DEPTH);
        link_writes    <= '0;
        last_read      <= 1'b0;
      end else begin
        link_credit[b] <= link_credit[b] + LINK_CREDIT_W'(slice.credit[b]) - LINK_CREDIT_W'(send);
        link_writes <= link_writes + LINK_CREDIT_W'(wr_send) - LINK_CREDIT_W'(slice.credit_write[b]);
        if (send) last_read <= pick_read;
      end
    end

    assign slice.valid[b]   = send;
    assign slice.we[b]      = !pick_read;
    assign slice.addr[b]    = pick_read ? rd_next.row : wr_next.row;
    assign slice.wdata[b]   = wr_next.data;
    assign slice.lane_we[b] = wr_next.lane_we;

    // The write credit of this cycle already counts towards wr_idle, which
    // saves a cycle on the completion of every load.
    assign wr_open[b] = link_writes != LINK_CREDIT_W'(slice.credit_write[b]);

    // ---- read tags --------------------------------------------------------
    // The slice returns the reads of a bank in the order it took them.
    cn_glb_queue #(
        .WIDTH($bits(tag_entry_t)),
        .DEPTH(TAG_DEPTH)
    ) u_tag_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     ({1'b0, rd_send}),
        .push_data({tag_entry_t'('0), tag_entry_t'({rd_next.tag, rd_next.second})}),
        .pop      (slice.rvalid[b]),
        .pop_data (tag_head),
        .empty    (tag_empty)
    );

    // ---- return ------------------------------------------------------------
    // Read data leaves the slice from a register and goes into the order
    // buffer without another stage, which keeps the read loop within the
    // eight slots at one read a cycle.
    assign ret_valid[b] = slice.rvalid[b];
    assign ret_tag[b]   = tag_head.tag;
    assign ret_row[b]   = tag_head.second;
    assign ret_data[b]  = slice.rdata[b];
    assign ret_err[b]   = slice.rerr[b];

    always_ff @(posedge clk) begin
      if (!rst_n) wr_release[b] <= 1'b0;
      else wr_release[b] <= wr_send;
    end

    assign tag_pending[b] = !tag_empty;
  end

  // ==========================================================================
  // HEALTH
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done         <= 1'b0;
      ecc_corrected     <= '0;
      ecc_uncorrectable <= '0;
      ecc_row           <= '0;
    end else begin
      init_done         <= slice.init_done;
      ecc_corrected     <= slice.ecc_corrected;
      ecc_uncorrectable <= slice.ecc_uncorrectable;
      ecc_row           <= slice.ecc_row;
    end
  end

  // ==========================================================================
  // INJECTION AND SCRUB
  // ==========================================================================
  assign slice.inject_arm  = inject_arm;
  assign slice.inject_row  = inject_row;
  assign slice.inject_lane = inject_lane;
  assign slice.inject_mask = inject_mask;
  assign slice.scrub_start = scrub_start;
  assign slice.scrub_row   = scrub_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_fired        <= 1'b0;
      scrub_done          <= 1'b0;
      scrub_corrected     <= '0;
      scrub_uncorrectable <= '0;
    end else begin
      inject_fired        <= slice.inject_fired;
      scrub_done          <= slice.scrub_done;
      scrub_corrected     <= slice.scrub_corrected;
      scrub_uncorrectable <= slice.scrub_uncorrectable;
    end
  end

endmodule
