// AES-256-GCM record model

localparam int GCM_RECORD_BYTES = 256;
localparam int GCM_VECTORS = 64;
localparam int GCM_WORDS_PER_VECTOR = 40;
localparam string GCM_VECTOR_FILE = "dv/tests/cases/gcm_records.hex";

// Scoreboard that counts the self-check, set by the environment
gva_tb_scoreboard gcm_scoreboard;

// Tables filled on first use
bit [7:0] gcm_sbox[256];
bit gcm_sbox_ready;

// Key schedules of recent keys
bit [15*128-1:0] gcm_schedule_cache[bit [255:0]];

function automatic bit [7:0] gcm_xtime(bit [7:0] value);
  return {value[6:0], 1'b0} ^ (value[7] ? 8'h1B : 8'h00);
endfunction

function automatic bit [7:0] gcm_field_multiply(bit [7:0] a, bit [7:0] b);
  bit [7:0] product = '0;
  for (int i = 0; i < 8; i++) begin
    if (b[i]) product ^= a;
    a = gcm_xtime(a);
  end
  return product;
endfunction

// Build the S-box from the field inverse and the affine map of FIPS-197 5.1.1
function automatic void gcm_build_sbox();
  for (int x = 0; x < 256; x++) begin
    bit [7:0] inverse = 8'h00;
    bit [7:0] value;
    if (x != 0) begin
      // x^254 is the inverse in GF(2^8)
      inverse = 8'h01;
      for (int e = 0; e < 254; e++) inverse = gcm_field_multiply(inverse, 8'(x));
    end
    value = inverse;
    for (int r = 1; r <= 4; r++) value ^= (inverse << r) | (inverse >> (8 - r));
    gcm_sbox[x] = value ^ 8'h63;
  end
  gcm_sbox_ready = 1;
endfunction

function automatic bit [31:0] gcm_sub_word(bit [31:0] word);
  return {gcm_sbox[word[31:24]], gcm_sbox[word[23:16]], gcm_sbox[word[15:8]], gcm_sbox[word[7:0]]};
endfunction

// AES-256 key expansion, FIPS-197 5.2, as 15 round keys
function automatic void gcm_expand_key(bit [255:0] key, output bit [127:0] round_key[15]);
  bit [31:0] words[60];
  bit [7:0] rcon = 8'h01;
  if (!gcm_sbox_ready) gcm_build_sbox();
  if (gcm_schedule_cache.exists(key)) begin
    for (int r = 0; r < 15; r++) round_key[r] = gcm_schedule_cache[key][128*r+:128];
    return;
  end
  for (int i = 0; i < 8; i++) words[i] = key[255-32*i-:32];
  for (int i = 8; i < 60; i++) begin
    bit [31:0] temp = words[i-1];
    if (i % 8 == 0) begin
      temp = gcm_sub_word({temp[23:0], temp[31:24]}) ^ {rcon, 24'h0};
      rcon = gcm_xtime(rcon);
    end else if (i % 8 == 4) begin
      temp = gcm_sub_word(temp);
    end
    words[i] = words[i-8] ^ temp;
  end
  for (int r = 0; r < 15; r++) round_key[r] = {words[4*r], words[4*r+1], words[4*r+2], words[4*r+3]};
  if (gcm_schedule_cache.num() > 64) gcm_schedule_cache.delete();
  for (int r = 0; r < 15; r++) gcm_schedule_cache[key][128*r+:128] = round_key[r];
endfunction

// AES forward cipher on one block; byte n of the block is in bits 127-8n down
function automatic bit [127:0] gcm_aes_block(bit [127:0] round_key[15], bit [127:0] block);
  bit [7:0] state[16];
  bit [7:0] shifted[16];
  bit [127:0] result;
  block ^= round_key[0];
  for (int i = 0; i < 16; i++) state[i] = block[127-8*i-:8];
  for (int round = 1; round <= 14; round++) begin
    // Substitute and shift rows; state[r + 4c] holds row r of column c
    for (int i = 0; i < 16; i++) state[i] = gcm_sbox[state[i]];
    for (int c = 0; c < 4; c++)
    for (int r = 0; r < 4; r++) shifted[r+4*c] = state[r+4*((c+r)%4)];

    // Mix columns except in the last round
    if (round < 14) begin
      for (int c = 0; c < 4; c++) begin
        bit [7:0] a0 = shifted[4*c];
        bit [7:0] a1 = shifted[4*c+1];
        bit [7:0] a2 = shifted[4*c+2];
        bit [7:0] a3 = shifted[4*c+3];
        state[4*c]   = gcm_xtime(a0) ^ (gcm_xtime(a1) ^ a1) ^ a2 ^ a3;
        state[4*c+1] = a0 ^ gcm_xtime(a1) ^ (gcm_xtime(a2) ^ a2) ^ a3;
        state[4*c+2] = a0 ^ a1 ^ gcm_xtime(a2) ^ (gcm_xtime(a3) ^ a3);
        state[4*c+3] = (gcm_xtime(a0) ^ a0) ^ a1 ^ a2 ^ gcm_xtime(a3);
      end
    end else begin
      state = shifted;
    end

    // Add the round key
    for (int i = 0; i < 16; i++) state[i] ^= round_key[round][127-8*i-:8];
  end
  for (int i = 0; i < 16; i++) result[127-8*i-:8] = state[i];
  return result;
endfunction

function automatic bit [127:0] gcm_aes_encrypt(bit [255:0] key, bit [127:0] block);
  bit [127:0] round_key[15];
  gcm_expand_key(key, round_key);
  return gcm_aes_block(round_key, block);
endfunction

// Multiplication in GF(2^128), SP 800-38D algorithm 1 (bit 0 of a block is its top bit)
function automatic bit [127:0] gcm_ghash_multiply(bit [127:0] x, bit [127:0] y);
  bit [127:0] z = '0;
  bit [127:0] v = y;
  for (int i = 0; i < 128; i++) begin
    if (x[127-i]) z ^= v;
    if (v[0]) v = (v >> 1) ^ {8'hE1, 120'h0};
    else v = v >> 1;
  end
  return z;
endfunction

// Blocks of one record
function automatic bit [127:0] gcm_j0(bit [31:0] salt, bit [63:0] counter);
  return {salt, counter, 32'h0000_0001};
endfunction

function automatic bit [127:0] gcm_aad(bit [63:0] record_index, bit [3:0] context_id,
                                       bit [31:0] epoch);
  bit [127:0] block = '0;
  for (int i = 0; i < 8; i++) block[127-8*i-:8] = record_index[8*i+:8];
  block[63:56] = 8'(context_id);
  for (int i = 0; i < 4; i++) block[31-8*i-:8] = epoch[8*i+:8];
  return block;
endfunction

localparam bit [127:0] GCM_LENGTH_BLOCK = {64'd128, 64'(GCM_RECORD_BYTES * 8)};

// Keystream of a record's 16 data blocks, block counters 2 to 17
function automatic void gcm_keystream(input logic [255:0] key, input logic [31:0] salt,
                                      input logic [63:0] counter,
                                      output logic [7:0] stream[GCM_RECORD_BYTES]);
  bit [127:0] round_key[15];
  bit [127:0] j0 = gcm_j0(salt, counter);
  gcm_expand_key(key, round_key);
  for (int block = 0; block < GCM_RECORD_BYTES / 16; block++) begin
    bit [127:0] counter_block = {j0[127:32], j0[31:0] + 32'(block + 1)};
    bit [127:0] pad = gcm_aes_block(round_key, counter_block);
    for (int i = 0; i < 16; i++) stream[16*block+i] = pad[127-8*i-:8];
  end
endfunction

// Seal one 256-byte record
function automatic void gcm_seal_record(input logic [255:0] key, input logic [31:0] salt,
                                        input logic [63:0] counter, input logic [63:0] record_index,
                                        input logic [3:0] context_id, input logic [31:0] epoch,
                                        input logic [7:0] plaintext[256],
                                        output logic [7:0] ciphertext[256],
                                        output logic [127:0] tag);
  bit [127:0] round_key[15];
  bit [127:0] hash_key;
  bit [127:0] hash;
  logic [7:0] stream[GCM_RECORD_BYTES];
  gcm_expand_key(key, round_key);
  hash_key = gcm_aes_block(round_key, '0);
  gcm_keystream(key, salt, counter, stream);
  for (int i = 0; i < GCM_RECORD_BYTES; i++) ciphertext[i] = plaintext[i] ^ stream[i];

  // GHASH over the AAD block, the ciphertext and the length block
  hash = gcm_ghash_multiply(gcm_aad(record_index, context_id, epoch), hash_key);
  for (int block = 0; block < GCM_RECORD_BYTES / 16; block++) begin
    bit [127:0] data;
    for (int i = 0; i < 16; i++) data[127-8*i-:8] = ciphertext[16*block+i];
    hash = gcm_ghash_multiply(hash ^ data, hash_key);
  end
  hash = gcm_ghash_multiply(hash ^ GCM_LENGTH_BLOCK, hash_key);
  tag  = hash ^ gcm_aes_block(round_key, gcm_j0(salt, counter));
endfunction

// Metadata record: counter and epoch little-endian, four zero bytes, tag in GCM order
function automatic void gcm_metadata(input logic [63:0] counter, input logic [31:0] epoch,
                                     input logic [127:0] tag, output logic [7:0] bytes[32]);
  for (int i = 0; i < 8; i++) bytes[i] = counter[8*i+:8];
  for (int i = 0; i < 4; i++) bytes[8+i] = epoch[8*i+:8];
  for (int i = 12; i < 16; i++) bytes[i] = 8'h00;
  for (int i = 0; i < 16; i++) bytes[16+i] = tag[127-8*i-:8];
endfunction

function automatic void gcm_report(bit ok, string what);
  if (gcm_scoreboard != null) begin
    gcm_scoreboard.check(ok, what);
  end else if (!ok) begin
    $display("MISMATCH %s", what);
    $fatal(1, "GCM model self-check failed");
  end
endfunction

// Check the model against every vector of the record file
task automatic gcm_self_check();
  logic [127:0] words[GCM_VECTORS*GCM_WORDS_PER_VECTOR];
  string path = GCM_VECTOR_FILE;
  int failures = 0;
  void'($value$plusargs("gcm_vectors=%s", path));
  for (int i = 0; i < $size(words); i++) words[i] = 'x;
  $readmemh(path, words);
  gcm_report(!$isunknown(words[$size(words)-1]), $sformatf(
             "GCM vector file %s missing or short", path));
  if ($isunknown(words[$size(words)-1])) return;
  for (int v = 0; v < GCM_VECTORS; v++) begin
    int base = v * GCM_WORDS_PER_VECTOR;
    logic [255:0] key = {words[base], words[base+1]};
    logic [127:0] j0 = words[base+2];
    logic [127:0] aad = words[base+3];
    logic [63:0] record_index;
    logic [31:0] epoch;
    logic [7:0] plaintext[256];
    logic [7:0] ciphertext[256];
    logic [127:0] tag;
    bit ok = 1;
    for (int i = 0; i < 8; i++) record_index[8*i+:8] = aad[127-8*i-:8];
    for (int i = 0; i < 4; i++) epoch[8*i+:8] = aad[31-8*i-:8];
    for (int block = 0; block < 16; block++)
    for (int i = 0; i < 16; i++) plaintext[16*block+i] = words[base+6+block][127-8*i-:8];

    // Intermediate blocks first, so that a failure points at its step
    if (gcm_aad(record_index, aad[59:56], epoch) !== aad) ok = 0;
    if (gcm_aes_encrypt(key, '0) !== words[base+4]) ok = 0;
    if (gcm_aes_encrypt(key, j0) !== words[base+5]) ok = 0;
    if (GCM_LENGTH_BLOCK !== words[base+38]) ok = 0;
    if (j0[31:0] !== 32'h1) ok = 0;
    gcm_report(ok, $sformatf("GCM vector %0d: H, E(K,J0), AAD or length block differ", v));
    if (!ok) failures++;

    gcm_seal_record(key, j0[127:96], j0[95:32], record_index, aad[59:56], epoch, plaintext,
                    ciphertext, tag);
    ok = 1;
    for (int block = 0; block < 16; block++)
    for (int i = 0; i < 16; i++)
    if (ciphertext[16*block+i] !== words[base+22+block][127-8*i-:8]) ok = 0;
    gcm_report(ok, $sformatf("GCM vector %0d: ciphertext differs", v));
    gcm_report(tag === words[base+39], $sformatf(
               "GCM vector %0d: tag %032h, expected %032h", v, tag, words[base+39]));
    if (!ok || tag !== words[base+39]) failures++;
    if (v % 16 == 15) $display("[%0t] gcm_self_check: %0d vectors checked", $time, v + 1);
  end
  $display("[%0t] gcm_self_check: %0d mismatches in %0d vectors", $time, failures, GCM_VECTORS);
endtask
