module tb_dma_glb
  import cn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    cn_glb_dma_if.glb glb
);

  localparam int LAND_DELAY = 3;
  localparam int READ_DELAY = 3;

  typedef struct {
    int row;
    logic [GLB_ROW_BITS-1:0] data;
    longint land_at;
  } write_t;

  typedef struct {
    int row0;
    int row1;
    longint respond_at;
  } read_t;

  int wr_pct = 100;
  bit draw = 1;  // ports stay not ready while clear, and no random number is drawn
  int rd_pct = 100;
  logic [GLB_ROW_BITS-1:0] rows[int];
  bit touched[int];
  bit bad_rows[int];  // rows that read back uncorrectable
  write_t landing[$];
  read_t reads[$];
  longint cycle;
  int fails;
  logic [1:0] wr_coin;
  logic rd_coin;

  // Port 1 yields to port 0 on a shared bank, as a one-port bank does.
  always_comb begin
    glb.wr_ready[0] = wr_coin[0];
    glb.wr_ready[1] = wr_coin[1] && !(glb.wr_valid[0] && wr_coin[0] &&
                                      glb.wr_addr[0][GLB_GROW_W-1:GLB_BANK_BIT] ==
                                      glb.wr_addr[1][GLB_GROW_W-1:GLB_BANK_BIT]);
    glb.rd_ready = rd_coin;
    glb.wr_idle = landing.size() == 0;
  end

  function automatic logic [GLB_ROW_BITS-1:0] read_row(int row);
    if (rows.exists(row)) return rows[row];
    return '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_coin <= '0;
      rd_coin <= 1'b0;
      glb.rsp_valid <= 1'b0;
      landing.delete();
      reads.delete();
      cycle = 0;
    end else begin
      cycle++;
      for (int p = 0; p < 2; p++) begin
        if (glb.wr_valid[p] && glb.wr_ready[p]) begin
          write_t w;
          w.row = int'(glb.wr_addr[p]);
          w.data = glb.wr_data[p];
          w.land_at = cycle + LAND_DELAY;
          if (glb.wr_lane_we[p] != '1) begin
            fails++;
            $display("GLB: partial row write at %h", glb.wr_addr[p]);
          end
          landing.push_back(w);
        end
      end
      while (landing.size() != 0 && landing[0].land_at <= cycle) begin
        write_t w;
        w = landing.pop_front();
        rows[w.row] = w.data;
        touched[w.row] = 1;
      end

      if (glb.rd_valid && glb.rd_ready) begin
        read_t r;
        r.row0 = int'(glb.rd_addr[0]);
        r.row1 = glb.rd_row_valid[1] ? int'(glb.rd_addr[1]) : -1;
        r.respond_at = cycle + READ_DELAY;
        reads.push_back(r);
      end
      glb.rsp_valid <= 1'b0;
      if (reads.size() != 0 && reads[0].respond_at <= cycle) begin
        read_t r;
        r = reads.pop_front();
        glb.rsp_valid   <= 1'b1;
        glb.rsp_data[0] <= read_row(r.row0);
        glb.rsp_data[1] <= r.row1 >= 0 ? read_row(r.row1) : '0;
        glb.rsp_err[0]  <= bad_rows.exists(r.row0);
        glb.rsp_err[1]  <= r.row1 >= 0 && bad_rows.exists(r.row1);
      end

      if (draw) begin
        for (int p = 0; p < 2; p++) wr_coin[p] <= $urandom_range(99) < wr_pct;
        rd_coin <= $urandom_range(99) < rd_pct;
      end else begin
        wr_coin <= '0;
        rd_coin <= 1'b0;
      end
    end
  end

endmodule
