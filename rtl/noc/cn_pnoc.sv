// Psum network stop of one node: psum plane router, drain routing, GLB psum reader and writer.
module cn_pnoc
  import cn_pkg::*;
#(
    parameter int unsigned NODE = 0,
    parameter int unsigned MESH_ROWS = 2,
    parameter int unsigned MESH_COLS = 4
) (
    input logic clk,
    input logic rst_n,

    cn_cfg_if.unit           cfg,
    cn_tile_if.unit          tile,
    cn_glb_port_if.requester glb_rd,
    cn_glb_port_if.requester glb_wr,
    cn_noc_port_if.net       cluster_psum,
    cn_psum_in_if.src        glb_psum,
    cn_drain_if.dst          drain,

    input  logic [          3:0][PSUM_WORD_W-1:0] mesh_in_data,
    input  logic [          3:0]                  mesh_in_valid,
    output logic [          3:0][PSUM_WORD_W-1:0] mesh_out_data,
    output logic [          3:0]                  mesh_out_valid,
    output logic                                  credit_out,
    input  logic [MAX_NODES-1:0]                  credit_in,
    output logic                                  sent  // the drain queue put a word on the network
);

  localparam int unsigned NODES = MESH_ROWS * MESH_COLS;

  // ==========================================================================
  // CONFIGURATION
  // ==========================================================================
  logic shadow_in_mask;
  logic shadow_to_glb;
  logic shadow_psum_in_glb;
  logic [31:0] shadow_table;
  logic [NEST_WORDS-1:0][31:0] shadow_reader;
  logic [NEST_WORDS-1:0][31:0] shadow_writer;
  cn_router_sel_t shadow_sel;
  logic [NODES-1:0] shadow_dest;

  logic in_mask;
  logic drain_to_glb;
  logic psum_in_glb;
  logic [NODES-1:0] dest;
  logic psum_source;
  cn_nest_cfg_t reader_cfg;
  cn_nest_cfg_t writer_cfg;
  cn_router_sel_t sel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_in_mask <= 1'b0;
      shadow_to_glb <= 1'b0;
      shadow_psum_in_glb <= 1'b0;
      shadow_table <= '0;
      shadow_reader <= '0;
      shadow_writer <= '0;
      shadow_sel <= '0;
    end else if (cfg.valid) begin
      if (cfg.addr == CFG_ADDR_W'(DW_FLAGS)) begin
        shadow_in_mask <= cfg.data[8+NODE];
        shadow_to_glb <= cfg.data[25:24] == DRAIN_GLB;
        shadow_psum_in_glb <= cfg.data[27];
      end
      if (cfg.addr == CFG_ADDR_W'(DW_ROUTE + PLANE_PSUM)) shadow_table <= cfg.data;
      if (cfg.addr == CFG_ADDR_W'(CFG_ROUTER_BASE + PLANE_PSUM * MAX_NODES + NODE)) begin
        shadow_sel <= cfg.data[$bits(cn_router_sel_t)-1:0];
      end
      for (int w = 0; w < NEST_WORDS; w++) begin
        if (cfg.addr == CFG_ADDR_W'(DW_PSUM_RD + w)) shadow_reader[w] <= cfg.data;
        if (cfg.addr == CFG_ADDR_W'(DW_PSUM_WR + w)) shadow_writer[w] <= cfg.data;
      end
    end
  end

  cn_noc_table #(
      .NODE (NODE),
      .NODES(NODES)
  ) u_table (
      .table_word(shadow_table),
      .dest      (shadow_dest)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_mask <= 1'b0;
      drain_to_glb <= 1'b0;
      psum_in_glb <= 1'b0;
      dest <= '0;
      psum_source <= 1'b0;
      reader_cfg <= '0;
      writer_cfg <= '0;
      sel <= '0;
    end else if (cfg.commit_compute) begin
      in_mask <= shadow_in_mask;
      drain_to_glb <= shadow_to_glb;
      psum_in_glb <= shadow_psum_in_glb;
      dest <= shadow_dest;
      psum_source <= shadow_dest != '0;
      reader_cfg <= decode_nest(shadow_reader);
      writer_cfg <= decode_nest(shadow_writer);
      sel <= shadow_sel;
    end
  end

  // ==========================================================================
  // TILE CONTROL
  // ==========================================================================
  logic flush;
  logic reader_start;
  logic writer_start;
  logic to_writer;  // drain words of this tile go to the psum writer
  logic writer_finished;
  logic writer_waiting;
  logic reader_busy;
  logic read_error;

  // The cluster makes the same choice from the same configuration.
  assign reader_start = tile.start && !flush && in_mask && reader_cfg.enable && !psum_source &&
      (!tile.first || psum_in_glb);
  assign writer_start = tile.start && !flush && in_mask && writer_cfg.enable && !psum_source &&
      (!tile.last || drain_to_glb);

  cn_noc_tile_ctrl #(
      .PARTS(1)
  ) u_tile_ctrl (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (tile.start),
      .abort   (tile.abort),
      .involved(writer_start),
      .finished(writer_finished),
      .busy    (reader_busy || writer_waiting),
      .flush   (flush),
      .done    (tile.done)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      to_writer <= 1'b0;
    end else if (tile.start) begin
      to_writer <= writer_start;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile.fault <= 1'b0;
    end else begin
      tile.fault <= read_error;
    end
  end

  assign tile.fault_code = tile.fault ? FAULT_ECC : FAULT_NONE;

  // ==========================================================================
  // GLB PSUM READER
  // ==========================================================================
  cn_psum_reader u_reader (
      .clk       (clk),
      .rst_n     (rst_n),
      .nest_cfg  (reader_cfg),
      .start     (reader_start),
      .flush     (flush),
      .glb_req   (glb_rd.req),
      .glb_addr  (glb_rd.addr),
      .glb_gnt   (glb_rd.gnt),
      .glb_rvalid(glb_rd.rvalid),
      .glb_rdata (glb_rd.rdata),
      .glb_rerr  (glb_rd.rerr),
      .out_valid (glb_psum.valid),
      .out_data  (glb_psum.data),
      .out_ready (glb_psum.ready),
      .read_error(read_error),
      .busy      (reader_busy)
  );

  assign glb_rd.we = 1'b0;
  assign glb_rd.wdata = '0;
  assign glb_rd.lane_we = '0;

  // ==========================================================================
  // DRAIN QUEUE
  // ==========================================================================
  logic queue_valid;
  logic [PSUM_WORD_W-1:0] queue_data;
  logic queue_pop;
  logic queue_empty;
  logic queue_ready;
  logic writer_pop;
  logic send;
  logic credit_ready;
  logic credit_full;

  // Words held by a waiting write stay in the queue until it is granted.
  cn_psum_queue u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush && !writer_waiting),
      .in_valid     (drain.valid),
      .in_word_valid(drain.word_valid),
      .in_data      (drain.data),
      .in_ready     (queue_ready),
      .out_valid    (queue_valid),
      .out_data     (queue_data),
      .out_pop      (queue_pop),
      .empty        (queue_empty)
  );

  assign drain.ready = queue_ready && !flush;

  // A node that is a psum source sends its drain onto the network. Words
  // meant for a writer that is disabled are dropped, so the drain cannot hang.
  assign send = psum_source && queue_valid && credit_ready && !flush;
  assign queue_pop = psum_source ? send : to_writer ? writer_pop : (queue_valid && !flush);
  assign sent = send;

  cn_noc_credit #(
      .NODES(NODES)
  ) u_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .restore  (flush || cfg.commit_compute),
      .dest     (dest),
      .send     (send),
      .credit_in(credit_in[NODES-1:0]),
      .ready    (credit_ready),
      .full     (credit_full)
  );

  // ==========================================================================
  // GLB PSUM WRITER
  // ==========================================================================
  cn_psum_writer u_writer (
      .clk      (clk),
      .rst_n    (rst_n),
      .nest_cfg (writer_cfg),
      .start    (writer_start),
      .flush    (flush),
      .in_valid (queue_valid && to_writer),
      .in_data  (queue_data),
      .in_pop   (writer_pop),
      .glb_req  (glb_wr.req),
      .glb_addr (glb_wr.addr),
      .glb_wdata(glb_wr.wdata),
      .glb_gnt  (glb_wr.gnt),
      .finished (writer_finished),
      .waiting  (writer_waiting)
  );

  assign glb_wr.we = 1'b1;
  assign glb_wr.lane_we = '1;

  // Write ports return no read data.
  /* verilator lint_off UNUSEDSIGNAL */
  logic write_port_unused;
  assign write_port_unused = glb_wr.rvalid ^ glb_wr.rerr ^ (^glb_wr.rdata);
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // ROUTER
  // ==========================================================================
  logic [NUM_DIRS-1:0][PSUM_WORD_W-1:0] out_data;
  logic [NUM_DIRS-1:0] out_valid;

  cn_noc_router #(
      .WIDTH(PSUM_WORD_W)
  ) u_router (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .sel        (sel),
      .in_data    (mesh_in_data),
      .in_valid   (mesh_in_valid),
      .local_data (queue_data),
      .local_valid(send),
      .out_data   (out_data),
      .out_valid  (out_valid)
  );

  for (genvar d = 0; d < 4; d++) begin : g_link
    assign mesh_out_data[d] = out_data[d];
  end
  assign mesh_out_valid = out_valid[3:0];
  assign cluster_psum.data = out_data[DIR_L];
  assign cluster_psum.valid = out_valid[DIR_L];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_out <= 1'b0;
    end else begin
      credit_out <= cluster_psum.credit;
    end
  end

  assign tile.empty = credit_full && queue_empty && !writer_waiting && (out_valid == '0);

endmodule
