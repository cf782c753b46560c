// SECDED encoder: extended Hamming code over DATA_W bits

module hs_secded_enc #(
  parameter int unsigned DATA_W = 64,
  parameter int unsigned ECC_W  = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1
) (
  input  logic [DATA_W-1:0]       data_i,
  output logic [DATA_W+ECC_W-1:0] code_o
);

  localparam int unsigned HAM_W  = ECC_W - 1;
  localparam int unsigned CODE_N = DATA_W + HAM_W;

  // Codeword positions 1..CODE_N: powers of two hold check bits, the rest hold
  // data in order. The stored code is {overall parity, check bits, data}.
  logic [CODE_N:1]  word;
  logic [HAM_W-1:0] check;

  always_comb begin
    int unsigned d;
    word = '0;
    d = 0;
    for (int unsigned pos = 1; pos <= CODE_N; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        word[pos] = data_i[d];
        d++;
      end
    end

    for (int unsigned c = 0; c < HAM_W; c++) begin
      check[c] = 1'b0;
      for (int unsigned pos = 1; pos <= CODE_N; pos++) begin
        if (((pos >> c) & 1) != 0) begin
          check[c] = check[c] ^ word[pos];
        end
      end
    end
  end

  assign code_o = {^{check, data_i}, check, data_i};

endmodule
