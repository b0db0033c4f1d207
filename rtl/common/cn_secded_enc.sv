// Hsiao (39,32) SECDED encoder, check bits in code[38:32].
module cn_secded_enc (
    input  logic [31:0] data,
    output logic [38:0] code
);

  // Parity masks of the seven check bits. Every data bit sits in exactly three
  // of them, and the decoder holds the same table.
  localparam logic [6:0][31:0] CHECK_MASK = '{
      32'hDA691A44,
      32'hB5549522,
      32'h6CB24C91,
      32'hE38E2388,
      32'h1F81E078,
      32'h007FE007,
      32'h00001FFF
  };

  always_comb begin
    code[31:0] = data;
    for (int j = 0; j < 7; j++) code[32+j] = ^(data & CHECK_MASK[j]);
  end

endmodule
