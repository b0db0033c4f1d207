// Tile sequencing of a network unit: completion of its parts and the abort flush.
module cn_noc_tile_ctrl #(
    parameter int unsigned PARTS = 2,
    parameter int unsigned FLUSH_CYCLES = cn_pkg::NOC_BUF_DEPTH + 8  // buffer discard and credit path
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    input  logic             abort,
    input  logic [PARTS-1:0] involved,  // parts that take part in the tile, sampled at start
    input  logic [PARTS-1:0] finished,  // pulses
    input  logic             busy,      // a GLB access is still outstanding
    output logic             flush,
    output logic             done
);

  localparam int unsigned TIMER_W = $clog2(FLUSH_CYCLES + 1);

  logic [PARTS-1:0] pending;
  logic tile_running;
  logic flushing;
  logic [TIMER_W-1:0] timer;

  assign flush = abort || flushing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      tile_running <= 1'b0;
      flushing <= 1'b0;
      timer <= '0;
      done <= 1'b0;
    end else if (flush) begin
      pending <= '0;
      tile_running <= 1'b0;
      done <= 1'b0;

      // FLUSH WINDOW
      // A cluster discards what its buffers hold at one word a cycle, and
      // those credit pulses still arrive after the abort, so the counters stay
      // forced to full until the last of them has passed.
      if (abort) begin
        flushing <= 1'b1;
        timer <= TIMER_W'(FLUSH_CYCLES - 1);
      end else if (timer != '0) begin
        timer <= timer - 1'b1;
      end else if (!busy) begin
        flushing <= 1'b0;
        done <= 1'b1;
      end
    end else if (start) begin
      pending <= involved;
      tile_running <= 1'b1;
      done <= 1'b0;
    end else if (tile_running && (pending == '0)) begin
      tile_running <= 1'b0;
      done <= 1'b1;
    end else begin
      pending <= pending & ~finished;
      done <= 1'b0;
    end
  end

endmodule
