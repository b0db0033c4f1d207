// Drained psum words from a cluster, up to two per cycle, in drain order.
interface cn_drain_if;
  import cn_pkg::*;

  logic                        valid;
  logic                        ready;
  logic [1:0]                  word_valid;  // 01 or 11
  logic [1:0][PSUM_WORD_W-1:0] data;  // data[0] precedes data[1]

  modport src(output valid, word_valid, data, input ready);
  modport dst(input valid, word_valid, data, output ready);
endinterface
