// GF(2^128) multiplier in GCM bit order, three pipeline stages
//
// Two levels of Karatsuba turn the product into nine 32x32 carry-less products. Each
// stage takes a third of the first operand's bits in every one of them and adds its
// partial products to the nine sums it passes on. The last stage recombines the nine
// products and reduces the result modulo x^128 + x^7 + x^2 + x + 1 once. GCM puts the
// coefficient of x^0 in bit 127, so operands are bit-reversed on the way in and the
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

  localparam int unsigned Quarter = Width / 4;
  localparam int unsigned Operands = 9;
  localparam int unsigned SmallWidth = 2 * Quarter - 1;
  localparam int unsigned HalfWidth = Width - 1;
  localparam int unsigned FullWidth = 2 * Width - 1;
  localparam int unsigned Stages = 3;

  // First bit of every 32-bit operand handled in each stage
  localparam int unsigned Cut1 = 11;
  localparam int unsigned Cut2 = 22;

  typedef logic [3:0][Quarter-1:0] quarters_t;
  typedef logic [Operands-1:0][Quarter-1:0] operands_t;
  typedef logic [SmallWidth-1:0] small_t;
  typedef logic [HalfWidth-1:0] half_t;
  typedef small_t [Operands-1:0] products_t;

  function automatic logic [Width-1:0] bit_reverse(logic [Width-1:0] value);
    return {<<{value}};
  endfunction

  // Karatsuba operands, three per half and three for the sum of the halves
  function automatic operands_t karatsuba_operands(quarters_t q);
    operands_t o;
    o[0] = q[0];
    o[1] = q[1];
    o[2] = q[0] ^ q[1];
    o[3] = q[2];
    o[4] = q[3];
    o[5] = q[2] ^ q[3];
    o[6] = q[0] ^ q[2];
    o[7] = q[1] ^ q[3];
    o[8] = o[6] ^ o[7];
    return o;
  endfunction

  // Carry-less product of a[hi-1:lo] and b
  function automatic small_t clmul_range(logic [Quarter-1:0] a, logic [Quarter-1:0] b,
                                         int unsigned lo, int unsigned hi);
    small_t acc;
    acc = '0;
    for (int unsigned i = lo; i < hi; i++) begin
      acc ^= {SmallWidth{a[i]}} & (SmallWidth'(b) << i);
    end
    return acc;
  endfunction

  function automatic half_t combine_small(small_t low, small_t high, small_t sums);
    small_t middle;
    middle = low ^ high ^ sums;
    return (HalfWidth'(high) << (2 * Quarter)) ^ (HalfWidth'(middle) << Quarter) ^ HalfWidth'(low);
  endfunction

  function automatic logic [FullWidth-1:0] combine_half(half_t low, half_t high, half_t sums);
    half_t middle;
    middle = low ^ high ^ sums;
    return (FullWidth'(high) << Width) ^ (FullWidth'(middle) << (Width / 2)) ^ FullWidth'(low);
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

  // The nine products over bits [hi-1:lo] of every operand of a
  function automatic products_t partial_products(quarters_t a, quarters_t b, int unsigned lo,
                                                 int unsigned hi);
    operands_t a_ops;
    operands_t b_ops;
    products_t products;
    a_ops = karatsuba_operands(a);
    b_ops = karatsuba_operands(b);
    for (int unsigned k = 0; k < Operands; k++) begin
      products[k] = clmul_range(a_ops[k], b_ops[k], lo, hi);
    end
    return products;
  endfunction

  function automatic logic [Width-1:0] reduced_product(products_t products);
    half_t [2:0] halves;
    for (int unsigned j = 0; j < 3; j++) begin
      halves[j] = combine_small(products[3*j], products[3*j+1], products[3*j+2]);
    end
    return reduce(combine_half(halves[0], halves[1], halves[2]));
  endfunction

  quarters_t a_poly;
  quarters_t b_poly;

  assign a_poly = bit_reverse(a_i);
  assign b_poly = bit_reverse(b_i);

  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  // Stage registers are data, valid_q qualifies them
  products_t             stage1_sum_q;
  quarters_t             stage1_a_q;
  quarters_t             stage1_b_q;
  products_t             stage2_sum_q;
  quarters_t             stage2_a_q;
  quarters_t             stage2_b_q;
  products_t             stage3_sum;
  logic      [Width-1:0] product_q;

  // Operand bits below the cut of a stage are never read again
  always_ff @(posedge clk_i) begin
    stage1_sum_q <= partial_products(a_poly, b_poly, 0, Cut1);
    stage1_a_q   <= a_poly;
    stage1_b_q   <= b_poly;
    stage2_sum_q <= stage1_sum_q ^ partial_products(stage1_a_q, stage1_b_q, Cut1, Cut2);
    stage2_a_q   <= stage1_a_q;
    stage2_b_q   <= stage1_b_q;
  end

  assign stage3_sum = stage2_sum_q ^ partial_products(stage2_a_q, stage2_b_q, Cut2, Quarter);

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      product_q <= bit_reverse(reduced_product(stage3_sum));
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
