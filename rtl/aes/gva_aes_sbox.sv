// AES S-box, tower field

module gva_aes_sbox
  import gva_aes_pkg::*;
(
    input  logic [7:0] sbox_in,
    output logic [7:0] sbox_out
);

  // Multiply in GF(2^2)
  function automatic logic [1:0] gf4_mul(input logic [1:0] a, input logic [1:0] b);
    logic low_product;
    low_product = a[0] & b[0];
    return {((a[1] ^ a[0]) & (b[1] ^ b[0])) ^ low_product, (a[1] & b[1]) ^ low_product};
  endfunction

  // Scale by w^2 in GF(2^2)
  function automatic logic [1:0] gf4_scale(input logic [1:0] a);
    return {a[0], a[1] ^ a[0]};
  endfunction

  // Multiply in GF(2^4), Karatsuba over GF(2^2)
  function automatic logic [3:0] gf16_mul(input logic [3:0] a, input logic [3:0] b);
    logic [1:0] high_product;
    logic [1:0] low_product;
    logic [1:0] sum_product;
    high_product = gf4_mul(a[3:2], b[3:2]);
    low_product  = gf4_mul(a[1:0], b[1:0]);
    sum_product  = gf4_mul(a[3:2] ^ a[1:0], b[3:2] ^ b[1:0]);
    return {sum_product ^ low_product, gf4_scale(high_product) ^ low_product};
  endfunction

  // Square in GF(2^4)
  function automatic logic [3:0] gf16_square(input logic [3:0] a);
    return {a[3], a[3] ^ a[2], a[3] ^ a[2] ^ a[1], a[2] ^ a[1] ^ a[0]};
  endfunction

  // Square and scale by w*z in GF(2^4)
  function automatic logic [3:0] gf16_square_scale(input logic [3:0] a);
    return {a[3] ^ a[2] ^ a[0], a[2] ^ a[1], a[3], a[3] ^ a[2]};
  endfunction

  // Invert in GF(2^4)
  function automatic logic [3:0] gf16_inv(input logic [3:0] a);
    logic [3:0] result;
    unique case (a)
      4'h0: result = 4'h0;
      4'h1: result = 4'h1;
      4'h2: result = 4'h3;
      4'h3: result = 4'h2;
      4'h4: result = 4'ha;
      4'h5: result = 4'h8;
      4'h6: result = 4'he;
      4'h7: result = 4'hd;
      4'h8: result = 4'h5;
      4'h9: result = 4'hb;
      4'ha: result = 4'h4;
      4'hb: result = 4'h9;
      4'hc: result = 4'hf;
      4'hd: result = 4'h7;
      4'he: result = 4'h6;
      default: result = 4'hc;
    endcase
    return result;
  endfunction

  logic [7:0] tower;
  logic [3:0] tower_high;
  logic [3:0] tower_low;
  logic [3:0] tower_sum;
  logic [3:0] norm_product;
  logic [3:0] norm_squares;
  logic [3:0] norm;
  logic [3:0] norm_inverse;
  logic [7:0] inverse;

  // Map into the tower field
  assign tower = gf2_matrix_apply(SBOX_IN_ROWS, sbox_in);
  assign tower_high = tower[7:4];
  assign tower_low = tower[3:0];
  assign tower_sum = tower_high ^ tower_low;

  // Invert through the GF(2^4) norm
  // The norm is expanded so that the multiplier takes the mapped halves directly
  // and the squares run beside it, off the critical path.
  assign norm_product = gf16_mul(tower_high, tower_low);
  assign norm_squares = gf16_square_scale(tower_high) ^ gf16_square(tower_low);
  assign norm = norm_product ^ norm_squares;
  assign norm_inverse = gf16_inv(norm);
  assign inverse = {gf16_mul(tower_high, norm_inverse), gf16_mul(tower_sum, norm_inverse)};

  // Map back with the affine transform
  assign sbox_out = gf2_matrix_apply(SBOX_OUT_ROWS, inverse) ^ SBOX_AFFINE_CONST;

endmodule
