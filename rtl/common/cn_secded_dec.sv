// Hsiao (39,32) SECDED decoder with single-bit correction.
module cn_secded_dec (
    input  logic [38:0] code,
    output logic [31:0] data,
    output logic        corrected,
    output logic        uncorrectable
);

  // Same table as cn_secded_enc
  localparam logic [6:0][31:0] CHECK_MASK = '{
      32'hDA691A44,
      32'hB5549522,
      32'h6CB24C91,
      32'hE38E2388,
      32'h1F81E078,
      32'h007FE007,
      32'h00001FFF
  };

  logic [ 6:0] syndrome;
  logic [31:0] flip;
  logic        data_hit;
  logic        check_hit;

  // SYNDROME
  always_comb begin
    for (int j = 0; j < 7; j++) syndrome[j] = code[32+j] ^ (^(code[31:0] & CHECK_MASK[j]));
  end

  // CORRECTION
  always_comb begin
    for (int i = 0; i < 32; i++) begin
      flip[i] = 1'b1;
      for (int j = 0; j < 7; j++) flip[i] &= syndrome[j] == CHECK_MASK[j][i];
    end
  end

  assign data_hit = |flip;
  assign check_hit = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);
  assign data = code[31:0] ^ flip;
  assign corrected = data_hit || check_hit;
  assign uncorrectable = (syndrome != '0) && !corrected;

endmodule
