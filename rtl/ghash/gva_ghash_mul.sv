// Two-stage GF(2^128) multiplier

module gva_ghash_mul
  import gva_ghash_pkg::*;
#(
    parameter int unsigned KaratsubaLevels = 4
) (
    input  logic            clk,
    input  gva_ghash_word_t mul_a_s0,
    input  gva_ghash_word_t mul_b_s0,
    output gva_ghash_word_t mul_product_s1
);

  localparam int unsigned Half = GhashWidth / 2;
  localparam int unsigned HalfProduct = 2 * Half - 1;
  localparam int unsigned FullProduct = 2 * GhashWidth - 1;
  localparam int unsigned Excess = FullProduct - GhashWidth;

  // x^128 = x^7 + x^2 + x + 1
  localparam logic [GhashWidth-1:0] ReductionTail = GhashWidth'(8'h87);

  gva_ghash_word_t a_poly_s0;
  gva_ghash_word_t b_poly_s0;
  logic [Half-1:0] a_mid_s0;
  logic [Half-1:0] b_mid_s0;
  logic [HalfProduct-1:0] product_lo_s0;
  logic [HalfProduct-1:0] product_hi_s0;
  logic [HalfProduct-1:0] product_mid_s0;
  logic [HalfProduct-1:0] product_lo_s1;
  logic [HalfProduct-1:0] product_hi_s1;
  logic [HalfProduct-1:0] product_mid_s1;
  logic [FullProduct-1:0] product_full_s1;
  logic [Excess+7:0] fold_s1;
  gva_ghash_word_t reduced_s1;

  // Reverse into polynomial order, where bit i is the coefficient of x^i
  assign a_poly_s0 = reverse(mul_a_s0);
  assign b_poly_s0 = reverse(mul_b_s0);

  assign a_mid_s0  = a_poly_s0[GhashWidth-1:Half] ^ a_poly_s0[Half-1:0];
  assign b_mid_s0  = b_poly_s0[GhashWidth-1:Half] ^ b_poly_s0[Half-1:0];

  gva_ghash_clmul #(
      .Width (Half),
      .Levels(KaratsubaLevels)
  ) u_clmul_lo (
      .a      (a_poly_s0[Half-1:0]),
      .b      (b_poly_s0[Half-1:0]),
      .product(product_lo_s0)
  );

  gva_ghash_clmul #(
      .Width (Half),
      .Levels(KaratsubaLevels)
  ) u_clmul_hi (
      .a      (a_poly_s0[GhashWidth-1:Half]),
      .b      (b_poly_s0[GhashWidth-1:Half]),
      .product(product_hi_s0)
  );

  gva_ghash_clmul #(
      .Width (Half),
      .Levels(KaratsubaLevels)
  ) u_clmul_mid (
      .a      (a_mid_s0),
      .b      (b_mid_s0),
      .product(product_mid_s0)
  );

  // Register partial products
  // These flops load every cycle without reset, because ASAP7 flops have no enable and the
  // caller's valid bit qualifies the data.
  always_ff @(posedge clk) begin
    product_lo_s1  <= product_lo_s0;
    product_hi_s1  <= product_hi_s0;
    product_mid_s1 <= product_mid_s0;
  end

  // Combine the three products
  always_comb begin
    product_full_s1 = '0;
    product_full_s1[HalfProduct-1:0] = product_lo_s1;
    product_full_s1[FullProduct-1:GhashWidth] = product_hi_s1;
    product_full_s1[Half+:HalfProduct] ^= product_mid_s1 ^ product_lo_s1 ^ product_hi_s1;
  end

  // Fold the upper 127 bits twice
  always_comb begin
    fold_s1 = '0;
    for (int unsigned i = 0; i < 8; i++) begin
      if (ReductionTail[i]) begin
        fold_s1 ^= (Excess + 8)'(product_full_s1[FullProduct-1:GhashWidth]) << i;
      end
    end
    reduced_s1 = product_full_s1[GhashWidth-1:0] ^ fold_s1[GhashWidth-1:0];
    for (int unsigned i = 0; i < 8; i++) begin
      if (ReductionTail[i]) begin
        reduced_s1 ^= GhashWidth'(fold_s1[Excess+7:GhashWidth]) << i;
      end
    end
  end

  assign mul_product_s1 = reverse(reduced_s1);

  function automatic gva_ghash_word_t reverse(gva_ghash_word_t value);
    for (int unsigned i = 0; i < GhashWidth; i++) begin
      reverse[i] = value[GhashWidth-1-i];
    end
  endfunction

endmodule
