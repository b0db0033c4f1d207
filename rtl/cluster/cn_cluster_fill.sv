// Iact and weight input buffers of a cluster and their tag-matched multicast into the PE register files.
module cn_cluster_fill
  import cn_pkg::*;
#(
    parameter  int unsigned PES     = PES_PER_CLUSTER,
    localparam int unsigned PLANES  = 4,                         // weight 0, weight 1, iact 0, iact 1
    localparam int unsigned COUNT_W = $clog2(NOC_BUF_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,  // a tile runs
    input logic discard, // pop every word unread, returning its credit

    // NETWORK PORTS
    input  logic         [PLANES-1:0] port_valid,
    input  cn_noc_word_t [PLANES-1:0] port_data,
    output logic         [PLANES-1:0] port_credit,
    output logic         [PLANES-1:0] buffer_empty,

    // CONFIGURATION
    input logic            [PES-1:0] pe_enable,
    // The fill reads the plane bindings and IDs only.
    /* verilator lint_off UNUSEDSIGNAL */
    input cn_cluster_cfg_t           cluster,
    /* verilator lint_on UNUSEDSIGNAL */

    // PE REGISTER FILES
    input  logic [PES-1:0][1:0]                  iact_room,
    input  logic [PES-1:0][1:0]                  wgt_room,
    output logic [PES-1:0][1:0]                  iact_write,
    output logic [PES-1:0][1:0][NOC_ENTRY_W-1:0] iact_entry,
    output logic [PES-1:0][1:0]                  wgt_write,
    output logic [PES-1:0][1:0][NOC_ENTRY_W-1:0] wgt_entry
);

  cn_noc_word_t [PLANES-1:0]              head;
  logic         [PLANES-1:0]              head_valid;
  logic         [PLANES-1:0]              buffer_full;
  logic         [PLANES-1:0][COUNT_W-1:0] buffer_count;
  logic         [PLANES-1:0]              pop;
  logic         [PLANES-1:0]              plane_ready;
  logic         [   PES-1:0][        1:0] iact_take;
  logic         [   PES-1:0][        1:0] wgt_take;
  logic         [   PES-1:0]              iact_fits;
  logic         [   PES-1:0]              wgt_fits;
  logic         [   PES-1:0]              iact_sel;  // plane index minus PLANE_I0
  logic         [   PES-1:0]              wgt_sel;

  // INPUT BUFFERS
  // The network sends only against a credit, so a push never meets a full buffer.
  for (genvar q = 0; q < PLANES; q++) begin : g_buffer
    cn_fifo #(
        .WIDTH($bits(cn_noc_word_t)),
        .DEPTH(NOC_BUF_DEPTH)
    ) u_buffer (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .push     (port_valid[q]),
        .push_data(port_data[q]),
        .full     (buffer_full[q]),
        .pop      (pop[q]),
        .pop_data (head[q]),
        .empty    (buffer_empty[q]),
        .count    (buffer_count[q])
    );
    assign head_valid[q] = !buffer_empty[q];
  end

  // TAG MATCH
  function automatic logic id_match(input logic [NOC_ID_W-1:0] id, input logic [NOC_ID_W-1:0] tag);
    return id == NOC_ID_ANY || id == tag;
  endfunction

  always_comb begin
    for (int p = 0; p < PES; p++) begin
      wgt_sel[p]  = cluster.wgt_plane[p];
      iact_sel[p] = cluster.iact_plane[p];
      for (int e = 0; e < 2; e++) begin
        wgt_take[p][e] = enable && pe_enable[p] && head_valid[PLANE_W0+wgt_sel[p]] &&
            id_match(cluster.wgt_row_id[p], head[PLANE_W0+wgt_sel[p]].tag[e].row) &&
            id_match(cluster.wgt_col_id[p], head[PLANE_W0+wgt_sel[p]].tag[e].col);
        iact_take[p][e] = enable && pe_enable[p] && head_valid[PLANE_I0+iact_sel[p]] &&
            id_match(cluster.iact_row_id[p], head[PLANE_I0+iact_sel[p]].tag[e].row) &&
            id_match(cluster.iact_col_id[p], head[PLANE_I0+iact_sel[p]].tag[e].col);
      end
      wgt_fits[p]  = (wgt_take[p] == 2'b00) || ((wgt_take[p] == 2'b11) ? wgt_room[p][1] : wgt_room[p][0]);
      iact_fits[p] = (iact_take[p] == 2'b00) || ((iact_take[p] == 2'b11) ? iact_room[p][1] : iact_room[p][0]);
    end
  end

  // POP
  // A word leaves once every PE that takes an entry of it has room, and at
  // once when no PE takes it.
  always_comb begin
    plane_ready = '1;
    for (int p = 0; p < PES; p++) begin
      if (!wgt_fits[p]) plane_ready[PLANE_W0+wgt_sel[p]] = 1'b0;
      if (!iact_fits[p]) plane_ready[PLANE_I0+iact_sel[p]] = 1'b0;
    end
    for (int q = 0; q < PLANES; q++) begin
      pop[q] = head_valid[q] && (discard || (enable && plane_ready[q]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_credit <= '0;
    end else begin
      port_credit <= pop;
    end
  end

  // APPEND
  always_comb begin
    for (int p = 0; p < PES; p++) begin
      wgt_write[p]  = wgt_take[p] & {2{pop[PLANE_W0+wgt_sel[p]] && !discard}};
      iact_write[p] = iact_take[p] & {2{pop[PLANE_I0+iact_sel[p]] && !discard}};
      for (int e = 0; e < 2; e++) begin
        wgt_entry[p][e]  = head[PLANE_W0+wgt_sel[p]].data[e*NOC_ENTRY_W+:NOC_ENTRY_W];
        iact_entry[p][e] = head[PLANE_I0+iact_sel[p]].data[e*NOC_ENTRY_W+:NOC_ENTRY_W];
      end
    end
  end

  // Occupancy is observed by the bound checker.
  logic unused_status;
  assign unused_status = ^{buffer_full, buffer_count};

endmodule
