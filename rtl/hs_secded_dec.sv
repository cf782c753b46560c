// SECDED decoder: corrects one flipped bit, flags two

module hs_secded_dec #(
  parameter int unsigned DATA_W = 64,
  parameter int unsigned ECC_W  = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1
) (
  input  logic [DATA_W+ECC_W-1:0] code_i,
  output logic [DATA_W-1:0]       data_o,
  output logic                    ce_o,
  output logic                    ue_o
);

  localparam int unsigned HAM_W  = ECC_W - 1;
  localparam int unsigned CODE_N = DATA_W + HAM_W;

  logic [DATA_W-1:0] data_in;
  logic [HAM_W-1:0]  check_in;
  logic              parity_in;
  logic [CODE_N:1]   word;
  logic [HAM_W-1:0]  syndrome;
  logic              parity_err;

  assign {parity_in, check_in, data_in} = code_i;

  always_comb begin
    int unsigned d;
    int unsigned c;
    word = '0;
    d = 0;
    c = 0;
    for (int unsigned pos = 1; pos <= CODE_N; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        word[pos] = data_in[d];
        d++;
      end else begin
        word[pos] = check_in[c];
        c++;
      end
    end

    for (int unsigned s = 0; s < HAM_W; s++) begin
      syndrome[s] = 1'b0;
      for (int unsigned pos = 1; pos <= CODE_N; pos++) begin
        if (((pos >> s) & 1) != 0) begin
          syndrome[s] = syndrome[s] ^ word[pos];
        end
      end
    end
  end

  assign parity_err = parity_in ^ (^{check_in, data_in});

  // A nonzero syndrome with odd overall parity is one flipped bit; with even
  // parity it is two. A flip of the overall parity bit alone leaves the data.
  always_comb begin
    int unsigned d;
    data_o = data_in;
    d = 0;
    for (int unsigned pos = 1; pos <= CODE_N; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        if (parity_err && (32'(syndrome) == pos)) begin
          data_o[d] = ~data_in[d];
        end
        d++;
      end
    end
  end

  assign ce_o = parity_err;
  assign ue_o = !parity_err && (syndrome != '0);

endmodule
