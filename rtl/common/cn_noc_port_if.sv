// A network's local output into a cluster input buffer, with the credit returned on each pop.
interface cn_noc_port_if #(
    parameter int unsigned WIDTH = $bits(cn_pkg::cn_noc_word_t)
);
  logic             valid;
  logic [WIDTH-1:0] data;
  logic             credit;  // pulse, one word left the buffer

  modport net(output valid, data, input credit);
  modport cluster(input valid, data, output credit);
endinterface
