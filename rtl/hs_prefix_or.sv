// Log-depth prefix ORs: for each bit, whether any lower or any higher bit is set

module hs_prefix_or #(
    parameter int unsigned WIDTH = 64
) (
    input  logic [WIDTH-1:0] bits_i,
    output logic [WIDTH-1:0] below_o,
    output logic [WIDTH-1:0] above_o
);

  always_comb begin
    below_o = bits_i << 1;
    above_o = bits_i >> 1;
    for (int unsigned step = 1; step < WIDTH; step *= 2) begin
      below_o |= below_o << step;
      above_o |= above_o >> step;
    end
  end

endmodule
