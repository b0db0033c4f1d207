// Walks the load job table in order and turns each job into stream descriptors and an end marker.
module cn_dma_load_seq
  import cn_pkg::*;
  import cn_dma_pkg::*;
#(
    localparam int unsigned LOAD_STREAMS = 3
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  cn_stream_cfg_t [LOAD_STREAMS-1:0]                       stream_cfg,
    input  logic                                                    accept,          // a job entered the table
    input  logic           [        JOBS-1:0]                       entry_prologue,
    input  logic           [        JOBS-1:0]                       entry_restore,
    input  cn_stream_cfg_t                                          restore_cfg,
    input  logic           [        JOBS-1:0][ AXI_ADDR_W-1:0]      restore_dram,
    input  logic           [        JOBS-1:0][ GLB_GROW_W-1:0]      restore_row,
    input  logic           [        JOBS-1:0]                       entry_half,
    input  logic           [        JOBS-1:0][  RING_ID_W-1:0]      entry_ctx,
    input  logic           [        JOBS-1:0][TILE_LEVELS-1:0][7:0] entry_tile,
    input  logic           [        JOBS-1:0]                       poison,
    output logic                                                    walk_valid,
    input  logic                                                    walk_ready,
    output cn_walk_t                                                walk
);

  typedef enum logic [2:0] {
    SETUP_IDLE,
    SETUP_CHECK,
    SETUP_WAIT,
    SETUP_PUSH,
    SETUP_END
  } setup_state_e;

  setup_state_e state;
  logic [JOB_W-1:0] job;
  logic [JOB_W:0] waiting;  // accepted jobs not yet turned into descriptors
  logic [1:0] stream;
  logic setup_start;
  logic setup_done;
  logic stream_runs;
  logic finish;
  cn_walk_t setup_walk;
  cn_stream_cfg_t current_cfg;

  logic last_stream;

  // A restore job walks its own stream once, in place of the layer streams, from the bases it was accepted with.
  always_comb begin
    current_cfg = stream_cfg[stream];
    if (entry_restore[job]) begin
      current_cfg = restore_cfg;
      current_cfg.dram_base = restore_dram[job];
      current_cfg.glb_base = restore_row[job];
    end
  end
  assign stream_runs = entry_restore[job] ? stream == '0 :
      current_cfg.enable && current_cfg.static_region == entry_prologue[job];
  assign last_stream = entry_restore[job] || stream == 2'(LOAD_STREAMS - 1);
  assign finish = state == SETUP_END && walk_ready;
  assign setup_start = state == SETUP_CHECK && !poison[job] && stream_runs;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SETUP_IDLE;
      job <= '0;
      waiting <= '0;
      stream <= '0;
    end else begin
      waiting <= waiting + (JOB_W + 1)'(accept) - (JOB_W + 1)'(finish);
      case (state)
        SETUP_IDLE: begin
          stream <= '0;
          if (waiting != '0) state <= SETUP_CHECK;
        end
        SETUP_CHECK: begin
          if (poison[job]) state <= SETUP_END;
          else if (stream_runs) state <= SETUP_WAIT;
          else if (last_stream) state <= SETUP_END;
          else stream <= stream + 1'b1;
        end
        SETUP_WAIT: begin
          if (setup_done) state <= SETUP_PUSH;
        end
        SETUP_PUSH: begin
          if (walk_ready) begin
            if (last_stream) begin
              state <= SETUP_END;
            end else begin
              stream <= stream + 1'b1;
              state  <= SETUP_CHECK;
            end
          end
        end
        SETUP_END: begin
          if (walk_ready) begin
            job   <= job + 1'b1;
            state <= SETUP_IDLE;
          end
        end
        default: state <= SETUP_IDLE;
      endcase
    end
  end

  cn_dma_stream_setup u_setup (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (setup_start),
      .cfg       (current_cfg),
      .tile      (entry_tile[job]),
      .half      (entry_half[job]),
      .pad_enable(1'b1),
      .job       (job),
      .ctx       (entry_ctx[job]),
      .done      (setup_done),
      .walk      (setup_walk)
  );

  // DESCRIPTOR OUT
  always_comb begin
    walk_valid = state == SETUP_PUSH || state == SETUP_END;
    walk = setup_walk;
    if (state == SETUP_END) begin
      walk = '0;
      walk.last = 1'b1;
      walk.job = job;
      walk.ctx = entry_ctx[job];
    end
  end

endmodule
