// One psum word per cycle into a cluster's drain adder.
interface cn_psum_in_if;
  import cn_pkg::*;

  logic                   valid;
  logic                   ready;
  logic [PSUM_WORD_W-1:0] data;

  modport src(output valid, data, input ready);
  modport dst(input valid, data, output ready);
endinterface
