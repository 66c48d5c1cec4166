// Lowest set bit of a wide vector with a prefix OR and OR-tree encoding, so the depth
// grows with the logarithm of the width

module ime_axi_slv_first #(
    parameter int unsigned N = 4,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic [         N-1:0] bits_i,
    output logic [         N-1:0] first_o,
    output logic [IndexWidth-1:0] index_o,
    output logic                  valid_o
);

  logic [N-1:0] below;

  // Bit i of below is set when any bit under i is set
  always_comb begin
    below = bits_i << 1;
    for (int unsigned distance = 1; distance < N; distance = distance * 2) begin
      below = below | (below << distance);
    end
  end

  assign first_o = bits_i & ~below;
  assign valid_o = (bits_i != '0);

  always_comb begin
    for (int unsigned b = 0; b < IndexWidth; b++) begin
      logic [N-1:0] has_bit;
      for (int unsigned i = 0; i < N; i++) has_bit[i] = ((i >> b) & 1) != 0;
      index_o[b] = |(first_o & has_bit);
    end
  end

endmodule
