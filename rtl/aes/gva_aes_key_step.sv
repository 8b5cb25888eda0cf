// AES-256 key expansion step

module gva_aes_key_step
  import gva_aes_pkg::*;
#(
    // Index of the round key that this step produces (2 to 14)
    parameter int unsigned KEY_INDEX = 2
) (
    input  logic [AES_KEY_W-1:0] key_window_in,
    output logic [AES_KEY_W-1:0] key_window_out
);

  localparam int unsigned NUM_WORDS = AES_BLOCK_W / AES_WORD_W;
  localparam bit ROTATE = (KEY_INDEX % 2) == 0;
  localparam logic [7:0] RCON = ROTATE ? aes_rcon(KEY_INDEX / 2) : 8'h00;

  logic [NUM_WORDS-1:0][AES_WORD_W-1:0] previous_words;
  logic [NUM_WORDS-1:0][AES_WORD_W-1:0] current_words;
  logic [NUM_WORDS-1:0][AES_WORD_W-1:0] previous_sums;
  logic [NUM_WORDS-1:0][AES_WORD_W-1:0] next_words;
  logic [AES_WORD_W-1:0] last_word;
  logic [AES_WORD_W-1:0] selected_word;
  logic [AES_WORD_W-1:0] substituted_word;
  logic [AES_WORD_W-1:0] mixed_word;

  // Word 0 of a round key is the most significant word
  assign previous_words = key_window_in[AES_KEY_W-1:AES_BLOCK_W];
  assign current_words = key_window_in[AES_BLOCK_W-1:0];
  assign last_word = current_words[0];

  // Rotate on even steps
  assign selected_word = ROTATE ? {last_word[23:0], last_word[31:24]} : last_word;

  // Substitute word
  for (genvar byte_index = 0; byte_index < 4; byte_index++) begin : gen_sbox
    gva_aes_sbox u_sbox (
        .sbox_in (selected_word[8*byte_index+:8]),
        .sbox_out(substituted_word[8*byte_index+:8])
    );
  end

  assign mixed_word = substituted_word ^ {RCON, 24'h000000};

  // Sum the previous words ahead of the S-box result, then add it to every word
  assign previous_sums[3] = previous_words[3];
  assign previous_sums[2] = previous_words[2] ^ previous_sums[3];
  assign previous_sums[1] = previous_words[1] ^ previous_sums[2];
  assign previous_sums[0] = previous_words[0] ^ previous_sums[1];

  for (genvar word = 0; word < NUM_WORDS; word++) begin : gen_next_word
    assign next_words[word] = previous_sums[word] ^ mixed_word;
  end

  assign key_window_out = {current_words, next_words};

endmodule
