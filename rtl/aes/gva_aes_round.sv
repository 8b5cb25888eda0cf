// AES round

module gva_aes_round
  import gva_aes_pkg::*;
#(
    parameter bit LAST_ROUND = 1'b0
) (
    input  logic [AES_BLOCK_W-1:0] round_state_in,
    input  logic [AES_BLOCK_W-1:0] round_key,
    output logic [AES_BLOCK_W-1:0] round_state_out
);

  localparam int unsigned NUM_BYTES = AES_BLOCK_W / AES_BYTE_W;

  logic [NUM_BYTES-1:0][AES_BYTE_W-1:0] state_bytes;
  logic [NUM_BYTES-1:0][AES_BYTE_W-1:0] substituted;
  logic [NUM_BYTES-1:0][AES_BYTE_W-1:0] shifted;

  // Byte 0 of the block is the most significant byte, so byte n of the state
  // sits at packed index NUM_BYTES-1-n throughout this module.
  assign state_bytes = round_state_in;

  // Substitute bytes
  for (genvar byte_index = 0; byte_index < NUM_BYTES; byte_index++) begin : gen_sbox
    gva_aes_sbox u_sbox (
        .sbox_in (state_bytes[byte_index]),
        .sbox_out(substituted[byte_index])
    );
  end

  // Shift rows
  for (genvar column = 0; column < 4; column++) begin : gen_shift_column
    for (genvar row = 0; row < 4; row++) begin : gen_shift_row
      assign shifted[NUM_BYTES-1-(4*column+row)] = substituted[NUM_BYTES-1-(4*((column+row)%4)+row)];
    end
  end

  // Mix columns and add the round key
  // The key joins the column terms in one XOR tree instead of a separate layer
  // after MixColumns, to keep the round shallow.
  if (LAST_ROUND) begin : gen_no_mix
    assign round_state_out = shifted ^ round_key;
  end else begin : gen_mix
    logic [NUM_BYTES-1:0][AES_BYTE_W-1:0] key_bytes;

    assign key_bytes = round_key;

    for (genvar column = 0; column < 4; column++) begin : gen_mix_column
      logic [3:0][AES_BYTE_W-1:0] column_in;
      logic [3:0][AES_BYTE_W-1:0] column_key;
      logic [3:0][AES_BYTE_W-1:0] pair_sum;

      for (genvar row = 0; row < 4; row++) begin : gen_column_in
        assign column_in[row]  = shifted[NUM_BYTES-1-(4*column+row)];
        assign column_key[row] = key_bytes[NUM_BYTES-1-(4*column+row)];
      end

      // Form 2a + 3b + c + d as 2(a + b) + b + (c + d) from the pair sums
      for (genvar row = 0; row < 4; row++) begin : gen_pair_sum
        assign pair_sum[row] = column_in[row] ^ column_in[(row+1)%4];
      end

      for (genvar row = 0; row < 4; row++) begin : gen_column_out
        logic [AES_BYTE_W-1:0] doubled;

        assign doubled = aes_xtime(pair_sum[row]);
        assign round_state_out[AES_BLOCK_W-1-8*(4*column+row)-:8] = doubled
            ^ column_in[(row+1)%4] ^ pair_sum[(row+2)%4] ^ column_key[row];
      end
    end
  end

endmodule
