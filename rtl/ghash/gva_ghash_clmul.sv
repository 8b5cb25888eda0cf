// Karatsuba carry-less multiplier

module gva_ghash_clmul #(
    parameter int unsigned Width  = 64,
    parameter int unsigned Levels = 2
) (
    input  logic [  Width-1:0] a,
    input  logic [  Width-1:0] b,
    output logic [2*Width-2:0] product
);

  localparam int unsigned ProductWidth = 2 * Width - 1;
  localparam int unsigned Leaves = 3 ** Levels;
  localparam int unsigned LeafWidth = Width >> Levels;

  // Operands and products of every level, kept at full width with unused upper bits at zero
  logic [Width-1:0] level_a[Levels+1][Leaves];
  logic [Width-1:0] level_b[Levels+1][Leaves];
  logic [ProductWidth-1:0] level_product[Levels+1][Leaves];

  // Split operands into low, high and middle parts
  always_comb begin
    for (int unsigned level = 0; level <= Levels; level++) begin
      for (int unsigned node = 0; node < Leaves; node++) begin
        level_a[level][node] = '0;
        level_b[level][node] = '0;
      end
    end
    level_a[0][0] = a;
    level_b[0][0] = b;
    for (int unsigned level = 0; level < Levels; level++) begin
      for (int unsigned node = 0; node < 3 ** level; node++) begin
        level_a[level+1][3*node]   = split_lo(level_a[level][node], Width >> (level + 1));
        level_a[level+1][3*node+1] = split_hi(level_a[level][node], Width >> (level + 1));
        level_a[level+1][3*node+2] = level_a[level+1][3*node] ^ level_a[level+1][3*node+1];
        level_b[level+1][3*node]   = split_lo(level_b[level][node], Width >> (level + 1));
        level_b[level+1][3*node+1] = split_hi(level_b[level][node], Width >> (level + 1));
        level_b[level+1][3*node+2] = level_b[level+1][3*node] ^ level_b[level+1][3*node+1];
      end
    end
  end

  // Multiply leaves by shift and add
  always_comb begin
    for (int unsigned level = 0; level < Levels; level++) begin
      for (int unsigned node = 0; node < Leaves; node++) begin
        level_product[level][node] = '0;
      end
    end
    for (int unsigned node = 0; node < Leaves; node++) begin
      level_product[Levels][node] = '0;
      for (int unsigned i = 0; i < LeafWidth; i++) begin
        if (level_b[Levels][node][i]) begin
          level_product[Levels][node] ^= ProductWidth'(level_a[Levels][node][LeafWidth-1:0]) << i;
        end
      end
    end

    // Combine three products into their parent
    for (int level = int'(Levels) - 1; level >= 0; level--) begin
      for (int unsigned node = 0; node < 3 ** level; node++) begin
        level_product[level][node] = combine(
          level_product[level+1][3*node],
          level_product[level+1][3*node+1],
          level_product[level+1][3*node+2],
          Width >> (level + 1)
        );
      end
    end
  end

  assign product = level_product[0][0];

  function automatic logic [Width-1:0] split_lo(logic [Width-1:0] value, int unsigned half);
    return value & ((Width'(1) << half) - Width'(1));
  endfunction

  function automatic logic [Width-1:0] split_hi(logic [Width-1:0] value, int unsigned half);
    return (value >> half) & ((Width'(1) << half) - Width'(1));
  endfunction

  function automatic logic [ProductWidth-1:0] combine(
      logic [ProductWidth-1:0] product_lo, logic [ProductWidth-1:0] product_hi,
      logic [ProductWidth-1:0] product_mid, int unsigned half);
    return product_lo ^ (product_hi << (2 * half)) ^
        ((product_mid ^ product_lo ^ product_hi) << half);
  endfunction

endmodule
