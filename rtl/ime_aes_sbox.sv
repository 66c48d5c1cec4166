// AES S-boxes for several bytes, in composite-field and bit-sliced form

// Each byte is mapped into GF((2^4)^2), with GF(2^4) = GF(2)[x]/(x^4 + x + 1) and
// y^2 = y + x^3, where the inverse costs three 4-bit multiplies and a 4-bit inverse. The
// inverse map and the AES affine step are merged into one output matrix. We keep the bytes
// bit-sliced (plane j holds bit j of every byte), so every step below works on all bytes
// at once and the simulator sees one expression per plane rather than one per byte.
module ime_aes_sbox #(
    parameter int unsigned Bytes = 16
) (
    input  logic [Bytes-1:0][7:0] data_i,
    output logic [Bytes-1:0][7:0] data_o
);

  typedef logic [Bytes-1:0] plane_t;
  typedef plane_t [3:0] nibble_t;
  typedef plane_t [7:0] octet_t;

  localparam logic [7:0] AffineConst = 8'h63;

  // Row j lists the input bits that sum to output bit j. MapIn sends x to 0x20 (x times y),
  // a root of x^8 + x^4 + x^3 + x + 1 in the composite field, and MapOut is its inverse
  // followed by the affine matrix.
  localparam logic [7:0][7:0] MapIn = {8'ha0, 8'hac, 8'hd2, 8'h70, 8'h18, 8'hfc, 8'h04, 8'ha1};
  localparam logic [7:0][7:0] MapOut = {8'h06, 8'hd0, 8'hee, 8'h3b, 8'h25, 8'h69, 8'h3f, 8'h45};

  function automatic octet_t map_planes(octet_t planes, logic [7:0][7:0] rows);
    octet_t result;
    for (int j = 0; j < 8; j++) begin
      result[j] = '0;
      for (int i = 0; i < 8; i++) begin
        if (rows[j][i]) result[j] ^= planes[i];
      end
    end
    return result;
  endfunction

  // Product reduced with x^4 = x + 1
  function automatic nibble_t gf16_mul(nibble_t a, nibble_t b);
    plane_t [6:0] p;
    p[0] = a[0] & b[0];
    p[1] = (a[1] & b[0]) ^ (a[0] & b[1]);
    p[2] = (a[2] & b[0]) ^ (a[1] & b[1]) ^ (a[0] & b[2]);
    p[3] = (a[3] & b[0]) ^ (a[2] & b[1]) ^ (a[1] & b[2]) ^ (a[0] & b[3]);
    p[4] = (a[3] & b[1]) ^ (a[2] & b[2]) ^ (a[1] & b[3]);
    p[5] = (a[3] & b[2]) ^ (a[2] & b[3]);
    p[6] = a[3] & b[3];
    return {p[3] ^ p[6], p[2] ^ p[5] ^ p[6], p[1] ^ p[4] ^ p[5], p[0] ^ p[4]};
  endfunction

  function automatic nibble_t gf16_square(nibble_t a);
    return {a[3], a[1] ^ a[3], a[2], a[0] ^ a[2]};
  endfunction

  function automatic nibble_t gf16_times_x3(nibble_t a);
    return {a[0] ^ a[3], a[2] ^ a[3], a[1] ^ a[2], a[1]};
  endfunction

  // Inverse in algebraic normal form, zero maps to zero
  function automatic nibble_t gf16_inverse(nibble_t a);
    nibble_t r;
    r[0] = a[0] ^ a[1] ^ a[2] ^ (a[0] & a[2]) ^ (a[1] & a[2]) ^ (a[0] & a[1] & a[2]) ^ a[3]
        ^ (a[1] & a[2] & a[3]);
    r[1] = (a[0] & a[1]) ^ (a[0] & a[2]) ^ (a[1] & a[2]) ^ a[3] ^ (a[1] & a[3])
        ^ (a[0] & a[1] & a[3]);
    r[2] = (a[0] & a[1]) ^ a[2] ^ (a[0] & a[2]) ^ a[3] ^ (a[0] & a[3]) ^ (a[0] & a[2] & a[3]);
    r[3] = a[1] ^ a[2] ^ a[3] ^ (a[0] & a[3]) ^ (a[1] & a[3]) ^ (a[2] & a[3])
        ^ (a[1] & a[2] & a[3]);
    return r;
  endfunction

  octet_t  in_planes;
  octet_t  mapped;
  nibble_t high;
  nibble_t low;
  nibble_t norm;
  nibble_t norm_inverse;
  octet_t  inverse;
  octet_t  out_planes;

  always_comb begin
    for (int n = 0; n < Bytes; n++) begin
      for (int j = 0; j < 8; j++) begin
        in_planes[j][n] = data_i[n][j];
        data_o[n][j] = out_planes[j][n];
      end
    end
  end

  assign mapped = map_planes(in_planes, MapIn);
  assign high = mapped[7:4];
  assign low = mapped[3:0];

  // Inverse of high*y + low
  assign norm = gf16_times_x3(gf16_square(high)) ^ gf16_mul(high, low) ^ gf16_square(low);
  assign norm_inverse = gf16_inverse(norm);
  assign inverse = {gf16_mul(high, norm_inverse), gf16_mul(high ^ low, norm_inverse)};

  always_comb begin
    out_planes = map_planes(inverse, MapOut);
    for (int j = 0; j < 8; j++) begin
      if (AffineConst[j]) out_planes[j] = ~out_planes[j];
    end
  end

endmodule
