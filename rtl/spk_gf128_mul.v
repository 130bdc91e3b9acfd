// ============================================================================
// spk_gf128_mul.v : GF(2^128) multiply of GCM blocks
// ============================================================================
// Operands and product are GCM blocks in wire byte order: byte n sits at
// bits [8n+7:8n], and bit 7 of byte 0 is the coefficient of x^0.
module spk_gf128_mul (
    input  wire [127:0] a,
    input  wire [127:0] b,
    output wire [127:0] product
);

  // --------------------------------------------------------------------------
  // Partial products
  // --------------------------------------------------------------------------
  wire [190:0] low_half;
  wire [190:0] high_half;

  spk_gf128_mul_part u_low (
      .a      (a),
      .b_half (b[63:0]),
      .partial(low_half)
  );

  spk_gf128_mul_part u_high (
      .a      (a),
      .b_half (b[127:64]),
      .partial(high_half)
  );

  // --------------------------------------------------------------------------
  // Reduction
  // --------------------------------------------------------------------------
  wire [254:0] wide = {64'd0, low_half} ^ {high_half, 64'd0};

  spk_gf128_reduce u_reduce (
      .wide   (wide),
      .product(product)
  );

endmodule
