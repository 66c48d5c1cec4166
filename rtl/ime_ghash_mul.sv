// GF(2^128) multiplier in GCM bit order, three pipeline stages
//
// One level of Karatsuba turns the product into three 64x64 carry-less products
// (low halves, high halves and the sums of the halves). Each of them is accumulated
// over the three stages, a third of the first operand's bits per stage, and the last
// stage recombines the halves and reduces modulo x^128 + x^7 + x^2 + x + 1. GCM puts
// the coefficient of x^0 in bit 127, so operands are bit-reversed on the way in and the
// product on the way out.

module ime_ghash_mul #(
    localparam int unsigned Width = ime_pkg::BlockWidth
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    output logic             out_valid_o,
    output logic [Width-1:0] product_o
);

  localparam int unsigned Half = Width / 2;
  localparam int unsigned PartWidth = 2 * Half - 1;
  localparam int unsigned FullWidth = 2 * Width - 1;
  localparam int unsigned Parts = 3;
  localparam int unsigned Stages = 3;

  // First bit of the operand handled in each stage
  localparam int unsigned Cut1 = 22;
  localparam int unsigned Cut2 = 43;

  typedef logic [PartWidth-1:0] part_t;
  typedef logic [Half-1:0] half_t;

  // Carry-less product of a[hi-1:lo] and b, shifted into place
  function automatic part_t clmul_range(half_t a, half_t b, int unsigned lo, int unsigned hi);
    part_t acc;
    acc = '0;
    for (int unsigned i = lo; i < hi; i++) begin
      acc ^= {PartWidth{a[i]}} & (PartWidth'(b) << i);
    end
    return acc;
  endfunction

  function automatic logic [Width-1:0] bit_reverse(logic [Width-1:0] value);
    return {<<{value}};
  endfunction

  // Fold bits 254..128 down twice with x^128 = x^7 + x^2 + x + 1
  function automatic logic [Width-1:0] reduce(logic [FullWidth-1:0] full);
    logic [Width-2:0] high;
    logic [Width+5:0] fold;
    logic [      5:0] spill;
    high = full[FullWidth-1:Width];
    fold  = (Width + 6)'(high) ^ ((Width + 6)'(high) << 1) ^ ((Width + 6)'(high) << 2) ^
        ((Width + 6)'(high) << 7);
    spill = fold[Width+5:Width];
    return full[Width-1:0] ^ fold[Width-1:0] ^ Width'(spill) ^ (Width'(spill) << 1) ^
        (Width'(spill) << 2) ^ (Width'(spill) << 7);
  endfunction

  // Karatsuba operands
  logic  [Width-1:0] a_poly;
  logic  [Width-1:0] b_poly;
  half_t             a_part [Parts];
  half_t             b_part [Parts];

  assign a_poly = bit_reverse(a_i);
  assign b_poly = bit_reverse(b_i);

  assign a_part[0] = a_poly[Half-1:0];
  assign a_part[1] = a_poly[Width-1:Half];
  assign a_part[2] = a_poly[Half-1:0] ^ a_poly[Width-1:Half];
  assign b_part[0] = b_poly[Half-1:0];
  assign b_part[1] = b_poly[Width-1:Half];
  assign b_part[2] = b_poly[Half-1:0] ^ b_poly[Width-1:Half];

  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  // Stage 1
  part_t                 stage1_acc_q[Parts];
  logic  [Half-Cut1-1:0] stage1_a_q  [Parts];
  half_t                 stage1_b_q  [Parts];

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      for (int unsigned k = 0; k < Parts; k++) begin
        stage1_acc_q[k] <= clmul_range(a_part[k], b_part[k], 0, Cut1);
        stage1_a_q[k]   <= a_part[k][Half-1:Cut1];
        stage1_b_q[k]   <= b_part[k];
      end
    end
  end

  // Stage 2
  part_t                 stage2_acc_q[Parts];
  logic  [Half-Cut2-1:0] stage2_a_q  [Parts];
  half_t                 stage2_b_q  [Parts];

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      for (int unsigned k = 0; k < Parts; k++) begin
        stage2_acc_q[k] <= stage1_acc_q[k] ^ clmul_range(
            {stage1_a_q[k], Cut1'(0)}, stage1_b_q[k], Cut1, Cut2
        );
        stage2_a_q[k] <= stage1_a_q[k][Half-Cut1-1:Cut2-Cut1];
        stage2_b_q[k] <= stage1_b_q[k];
      end
    end
  end

  // Stage 3, recombine and reduce
  part_t                 part_full    [Parts];
  logic  [FullWidth-1:0] product_full;
  logic  [    Width-1:0] product_q;

  always_comb begin
    for (int unsigned k = 0; k < Parts; k++) begin
      part_full[k] = stage2_acc_q[k] ^
          clmul_range({stage2_a_q[k], Cut2'(0)}, stage2_b_q[k], Cut2, Half);
    end
    product_full = (FullWidth'(part_full[1]) << Width) ^
        (FullWidth'(part_t'(part_full[2] ^ part_full[0] ^ part_full[1])) << Half) ^
        FullWidth'(part_full[0]);
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      product_q <= bit_reverse(reduce(product_full));
    end
  end

  assign out_valid_o = valid_q[Stages-1];
  assign product_o   = product_q;

`ifndef SYNTHESIS
  operands_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown({a_i, b_i}))
  else $error("ime_ghash_mul operand unknown while valid");
`endif

endmodule
