// Credit counters of one network source, one per destination cluster buffer.
module cn_noc_credit
  import cn_pkg::*;
#(
    parameter int unsigned NODES = MAX_NODES
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             restore,    // every counter back to full
    input  logic [NODES-1:0] dest,       // destinations named by the routing table
    input  logic             send,
    input  logic [NODES-1:0] credit_in,  // pops of each node's cluster buffer
    output logic             ready,      // a credit is held for every destination
    output logic             full
);

  localparam logic [NOC_CREDIT_W-1:0] CREDIT_MAX = NOC_CREDIT_W'(NOC_BUF_DEPTH);

  logic [NODES-1:0][NOC_CREDIT_W-1:0] count;
  logic [NODES-1:0] has_credit;
  logic [NODES-1:0] is_full;

  // STATUS
  always_comb begin
    for (int d = 0; d < NODES; d++) begin
      has_credit[d] = !dest[d] || (count[d] != '0);
      is_full[d] = count[d] == CREDIT_MAX;
    end
  end

  assign ready = &has_credit;
  assign full  = &is_full;

  // COUNTERS
  // Pops of other sources' destinations share the credit wires, so only
  // this source's destinations count them.
  always_ff @(posedge clk) begin
    if (!rst_n || restore) begin
      count <= {NODES{CREDIT_MAX}};
    end else begin
      for (int d = 0; d < NODES; d++) begin
        if (dest[d]) begin
          count[d] <= count[d] - NOC_CREDIT_W'(send) + NOC_CREDIT_W'(credit_in[d]);
        end
      end
    end
  end

endmodule
