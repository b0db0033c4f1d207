// DMA access fabric of the global buffer: bank write queues with credits, in-order reads, health, injection and scrub.
module cn_glb_fabric #(
    parameter int unsigned NODES = 8
) (
    input logic                  clk,
    input logic                  rst_n,
          cn_glb_dma_if.glb      dma,
          cn_glb_slice_if.fabric slice [NODES],
          cn_glb_status_if.glb   status
);

  import cn_pkg::*;

  localparam int unsigned BANKS = 2 * NODES;
  localparam int unsigned BANK_W = NODE_ID_W + 1;
  localparam int unsigned WR_DEPTH = 5;  // four-cycle credit loop, plus one for two lanes into one bank
  localparam int unsigned CREDIT_W = $clog2(WR_DEPTH + 1);
  localparam int unsigned SLOTS = 8;  // reads in flight, a power of two
  localparam int unsigned TAG_W = $clog2(SLOTS);
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned RD_DEPTH = 2 * SLOTS;  // every row in flight may target one bank

  // ==========================================================================
  // WRITE ACCEPT AND CREDITS
  // ==========================================================================
  logic [      1:0]               wr_accept;
  logic [      1:0]               wr_in_range;
  logic [      1:0][  BANK_W-1:0] wr_bank;
  logic [BANKS-1:0]               wr_release;
  logic [BANKS-1:0]               wr_open;
  logic [BANKS-1:0][CREDIT_W-1:0] credit;
  logic [BANKS-1:0][CREDIT_W-1:0] credit_next;
  logic                           all_one;
  logic                           all_two;
  logic                           all_full;

  for (genvar l = 0; l < 2; l++) begin : g_wr_lane
    assign wr_accept[l]   = dma.wr_valid[l] && dma.wr_ready[l];
    assign wr_bank[l]     = dma.wr_addr[l][GLB_GROW_W-1:GLB_BANK_BIT];
    assign wr_in_range[l] = 32'(dma.wr_addr[l][GLB_GROW_W-1:GLB_BANK_BIT+1]) < NODES;
  end

  always_comb begin
    all_one  = 1'b1;
    all_two  = 1'b1;
    all_full = 1'b1;
    for (int k = 0; k < BANKS; k++) begin
      credit_next[k] = credit[k] + CREDIT_W'(wr_release[k])
                     - CREDIT_W'(wr_accept[0] && wr_in_range[0] && wr_bank[0] == BANK_W'(k))
                     - CREDIT_W'(wr_accept[1] && wr_in_range[1] && wr_bank[1] == BANK_W'(k));
      all_one &= credit_next[k] >= CREDIT_W'(1);
      all_two &= credit_next[k] >= CREDIT_W'(2);
      all_full &= credit_next[k] == CREDIT_W'(WR_DEPTH);
    end
  end

  // Ready does not look at this cycle's addresses: lane 0 needs one credit in
  // every bank and lane 1 two, so both lanes may target one bank. A credit
  // returns when its write leaves for the slice, and wr_idle also waits for
  // the slices to grant every write they hold.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < BANKS; k++) credit[k] <= CREDIT_W'(WR_DEPTH);
      dma.wr_ready <= '0;
      dma.wr_idle  <= 1'b1;
    end else begin
      credit       <= credit_next;
      dma.wr_ready <= {all_two, all_one};
      dma.wr_idle  <= all_full && wr_open == '0;
    end
  end

  // ---- output stage ---------------------------------------------------------
  logic [1:0]                   wr_stage_valid;
  logic [1:0][  GLB_GROW_W-1:0] wr_stage_addr;
  logic [1:0][GLB_ROW_BITS-1:0] wr_stage_data;
  logic [1:0][   GLB_LANES-1:0] wr_stage_lane_we;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_stage_valid <= '0;
    end else begin
      wr_stage_valid <= wr_accept & wr_in_range;
    end
  end

  always_ff @(posedge clk) begin
    wr_stage_addr    <= dma.wr_addr;
    wr_stage_data    <= dma.wr_data;
    wr_stage_lane_we <= dma.wr_lane_we;
  end

  // ==========================================================================
  // READ ACCEPT
  // ==========================================================================
  logic                    rd_accept;
  logic [             1:0] rd_to_bank;
  logic [       TAG_W-1:0] alloc_slot;
  logic [       TAG_W-1:0] head_slot;
  logic [SLOT_COUNT_W-1:0] slots_used;
  logic [SLOT_COUNT_W-1:0] slots_used_next;
  logic                    rsp_fire;

  assign rd_accept = dma.rd_valid && dma.rd_ready;

  for (genvar r = 0; r < 2; r++) begin : g_rd_row
    assign rd_to_bank[r] = dma.rd_row_valid[r] && (32'(dma.rd_addr[r][GLB_GROW_W-1:GLB_BANK_BIT+1]) < NODES);
  end

  assign slots_used_next = slots_used + SLOT_COUNT_W'(rd_accept) - SLOT_COUNT_W'(rsp_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_slot   <= '0;
      head_slot    <= '0;
      slots_used   <= '0;
      dma.rd_ready <= 1'b0;
    end else begin
      if (rd_accept) alloc_slot <= alloc_slot + 1'b1;
      if (rsp_fire) head_slot <= head_slot + 1'b1;
      slots_used   <= slots_used_next;
      dma.rd_ready <= slots_used_next < SLOT_COUNT_W'(SLOTS);
    end
  end

  // ---- output stage ---------------------------------------------------------
  logic                             rd_stage_valid;
  logic [      1:0]                 rd_stage_row_valid;
  logic [      1:0][GLB_GROW_W-1:0] rd_stage_addr;
  logic [TAG_W-1:0]                 rd_stage_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_stage_valid <= 1'b0;
    end else begin
      rd_stage_valid <= rd_accept && (|rd_to_bank);
    end
  end

  always_ff @(posedge clk) begin
    rd_stage_row_valid <= rd_to_bank;
    rd_stage_addr      <= dma.rd_addr;
    rd_stage_tag       <= alloc_slot;
  end

  // ==========================================================================
  // NODES
  // ==========================================================================
  logic [      BANKS-1:0]                   ret_valid;
  logic [      BANKS-1:0][       TAG_W-1:0] ret_tag;
  logic [      BANKS-1:0]                   ret_row;
  logic [      BANKS-1:0][GLB_ROW_BITS-1:0] ret_data;
  logic [      BANKS-1:0]                   ret_err;
  logic [      NODES-1:0]                   node_init_done;
  logic [      BANKS-1:0]                   node_corrected;
  logic [      BANKS-1:0]                   node_uncorrectable;
  logic [      NODES-1:0][   GLB_ROW_W-1:0] node_ecc_row;
  logic [      NODES-1:0]                   node_inject_arm;
  logic [      NODES-1:0]                   node_inject_fired;
  logic [      NODES-1:0]                   node_scrub_done;
  logic [      BANKS-1:0]                   node_scrub_corrected;
  logic [      BANKS-1:0]                   node_scrub_uncorrectable;
  logic [GLB_LOCAL_W-1:0]                   inject_row;
  logic [            1:0]                   inject_lane;
  logic [ ECC_CODE_W-1:0]                   inject_mask;
  logic                                     scrub_start;
  logic [  GLB_ROW_W-1:0]                   scrub_row;

  for (genvar n = 0; n < NODES; n++) begin : g_node
    cn_glb_fabric_node #(
        .NODE    (n),
        .WR_DEPTH(WR_DEPTH),
        .RD_DEPTH(RD_DEPTH),
        .TAG_W   (TAG_W)
    ) u_node (
        .clk                (clk),
        .rst_n              (rst_n),
        .wr_valid           (wr_stage_valid),
        .wr_addr            (wr_stage_addr),
        .wr_data            (wr_stage_data),
        .wr_lane_we         (wr_stage_lane_we),
        .wr_release         (wr_release[2*n+:2]),
        .wr_open            (wr_open[2*n+:2]),
        .rd_valid           (rd_stage_valid),
        .rd_row_valid       (rd_stage_row_valid),
        .rd_addr            (rd_stage_addr),
        .rd_tag             (rd_stage_tag),
        .ret_valid          (ret_valid[2*n+:2]),
        .ret_tag            (ret_tag[2*n+:2]),
        .ret_row            (ret_row[2*n+:2]),
        .ret_data           (ret_data[2*n+:2]),
        .ret_err            (ret_err[2*n+:2]),
        .init_done          (node_init_done[n]),
        .ecc_corrected      (node_corrected[2*n+:2]),
        .ecc_uncorrectable  (node_uncorrectable[2*n+:2]),
        .ecc_row            (node_ecc_row[n]),
        .inject_arm         (node_inject_arm[n]),
        .inject_row         (inject_row),
        .inject_lane        (inject_lane),
        .inject_mask        (inject_mask),
        .inject_fired       (node_inject_fired[n]),
        .scrub_start        (scrub_start),
        .scrub_row          (scrub_row),
        .scrub_done         (node_scrub_done[n]),
        .scrub_corrected    (node_scrub_corrected[2*n+:2]),
        .scrub_uncorrectable(node_scrub_uncorrectable[2*n+:2]),
        .slice              (slice[n])
    );
  end

  // ==========================================================================
  // READ ORDER BUFFER
  // ==========================================================================
  // One slot per request in flight. Rows that need no bank access (row not
  // requested, or node outside the instance) are written as zero at accept.
  logic [SLOTS-1:0][1:0][GLB_ROW_BITS-1:0] slot_data;
  logic [SLOTS-1:0][1:0]                   slot_err;
  logic [SLOTS-1:0][1:0]                   slot_done;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    for (genvar r = 0; r < 2; r++) begin : g_row
      logic [       BANKS-1:0] hit;
      logic [GLB_ROW_BITS-1:0] fill_data;
      logic                    fill_err;
      logic                    alloc;

      assign alloc = rd_accept && (alloc_slot == TAG_W'(s));

      // returns are one-hot per slot row, so an AND-OR merge suffices
      always_comb begin
        fill_data = '0;
        fill_err  = 1'b0;
        for (int k = 0; k < BANKS; k++) begin
          hit[k] = ret_valid[k] && (ret_tag[k] == TAG_W'(s)) && (ret_row[k] == 1'(r));
          fill_data |= {GLB_ROW_BITS{hit[k]}} & ret_data[k];
          fill_err |= hit[k] & ret_err[k];
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          slot_done[s][r] <= 1'b0;
        end else if (alloc) begin
          slot_done[s][r] <= !rd_to_bank[r];
        end else if (|hit) begin
          slot_done[s][r] <= 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (alloc) begin
          slot_data[s][r] <= '0;
          slot_err[s][r]  <= 1'b0;
        end else if (|hit) begin
          slot_data[s][r] <= fill_data;
          slot_err[s][r]  <= fill_err;
        end
      end
    end
  end

  assign rsp_fire      = (slots_used != '0) && (&slot_done[head_slot]);
  assign dma.rsp_valid = rsp_fire;
  assign dma.rsp_data  = slot_data[head_slot];
  assign dma.rsp_err   = slot_err[head_slot];

  // ==========================================================================
  // STATUS
  // ==========================================================================
  localparam int unsigned GROUPS = (BANKS + 3) / 4;

  logic [GROUPS-1:0][2:0] group_sum;
  logic [4:0] corrected_sum;
  logic uncorrectable_any;
  logic [GLB_GROW_W-1:0] uncorrectable_addr;

  // count in groups of four banks to keep the adder chain short
  always_comb begin
    group_sum = '0;
    for (int k = 0; k < BANKS; k++) group_sum[k/4] += 3'(node_corrected[k]);
    corrected_sum = '0;
    for (int g = 0; g < GROUPS; g++) corrected_sum += 5'(group_sum[g]);
  end

  // Errors in several banks in one cycle are reported once, at the lowest bank.
  always_comb begin
    uncorrectable_any  = 1'b0;
    uncorrectable_addr = '0;
    for (int k = BANKS - 1; k >= 0; k--) begin
      if (node_uncorrectable[k]) begin
        uncorrectable_any  = 1'b1;
        uncorrectable_addr = {BANK_W'(k), node_ecc_row[k/2]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status.init_done         <= 1'b0;
      status.ecc_corrected     <= '0;
      status.ecc_uncorrectable <= 1'b0;
      status.ecc_addr          <= '0;
    end else begin
      status.init_done         <= &node_init_done;
      status.ecc_corrected     <= corrected_sum;
      status.ecc_uncorrectable <= uncorrectable_any;
      if (uncorrectable_any) status.ecc_addr <= uncorrectable_addr;
    end
  end

  // ==========================================================================
  // ERROR INJECTION
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      node_inject_arm     <= '0;
      status.inject_fired <= 1'b0;
    end else begin
      for (int n = 0; n < NODES; n++) begin
        node_inject_arm[n] <= status.inject_arm && 32'(status.inject_row[GLB_GROW_W-1:GLB_BANK_BIT+1]) == n;
      end
      status.inject_fired <= |node_inject_fired;
    end
  end

  always_ff @(posedge clk) begin
    inject_row  <= status.inject_row[GLB_LOCAL_W-1:0];
    inject_lane <= status.inject_lane;
    inject_mask <= status.inject_mask;
  end

  // ==========================================================================
  // SCRUB
  // ==========================================================================
  // One walker for the whole buffer: a visit of row r covers every bank, and
  // the next visit waits for the slowest bank and for the interval.
  localparam logic [23:0] SCRUB_INTERVAL_MIN = 24'd16;

  logic             scrub_active;
  logic [NODES-1:0] scrub_pending;
  logic [     23:0] scrub_elapsed;
  logic [     23:0] scrub_interval;
  logic             scrub_due;
  logic             scrub_finish;

  assign scrub_active = status.scrub_enable && status.init_done;
  assign scrub_interval = status.scrub_interval < SCRUB_INTERVAL_MIN ? SCRUB_INTERVAL_MIN : status.scrub_interval;
  assign scrub_due = scrub_elapsed >= scrub_interval;
  assign scrub_finish = status.scrub_visit && (scrub_pending & ~node_scrub_done) == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_start        <= 1'b0;
      scrub_row          <= '0;
      scrub_pending      <= '0;
      scrub_elapsed      <= '1;
      status.scrub_visit <= 1'b0;
      status.scrub_pass  <= 1'b0;
    end else begin
      scrub_start       <= 1'b0;
      status.scrub_pass <= 1'b0;
      if (scrub_elapsed != '1) scrub_elapsed <= scrub_elapsed + 1'b1;
      if (!status.scrub_visit && scrub_active && scrub_due) begin
        scrub_start        <= 1'b1;
        scrub_pending      <= '1;
        scrub_elapsed      <= 24'd1;
        status.scrub_visit <= 1'b1;
      end else if (scrub_finish) begin
        status.scrub_visit <= 1'b0;
        scrub_row          <= scrub_row + 1'b1;
        status.scrub_pass  <= scrub_row == GLB_ROW_W'(GLB_BANK_ROWS - 1);
      end else begin
        scrub_pending <= scrub_pending & ~node_scrub_done;
      end
    end
  end

  assign status.scrub_row = scrub_row;

  // Rows from several banks in one cycle all count, and the lowest bank gives the row.
  logic [GROUPS-1:0][2:0] scrub_group_corrected;
  logic [GROUPS-1:0][2:0] scrub_group_uncorrectable;
  logic [4:0] scrub_corrected_sum;
  logic [4:0] scrub_uncorrectable_sum;
  logic [GLB_GROW_W-1:0] scrub_error_row;

  always_comb begin
    scrub_group_corrected = '0;
    scrub_group_uncorrectable = '0;
    for (int k = 0; k < BANKS; k++) begin
      scrub_group_corrected[k/4] += 3'(node_scrub_corrected[k]);
      scrub_group_uncorrectable[k/4] += 3'(node_scrub_uncorrectable[k]);
    end
    scrub_corrected_sum = '0;
    scrub_uncorrectable_sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      scrub_corrected_sum += 5'(scrub_group_corrected[g]);
      scrub_uncorrectable_sum += 5'(scrub_group_uncorrectable[g]);
    end
    scrub_error_row = '0;
    for (int k = BANKS - 1; k >= 0; k--) begin
      if (node_scrub_uncorrectable[k]) scrub_error_row = {BANK_W'(k), scrub_row};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status.scrub_corrected     <= '0;
      status.scrub_uncorrectable <= '0;
      status.scrub_error_row     <= '0;
    end else begin
      status.scrub_corrected     <= scrub_corrected_sum;
      status.scrub_uncorrectable <= scrub_uncorrectable_sum;
      if (scrub_uncorrectable_sum != '0) status.scrub_error_row <= scrub_error_row;
    end
  end

endmodule
