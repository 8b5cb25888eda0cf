// GHASH engine types

package gva_ghash_pkg;

  localparam int unsigned GhashWidth = 128;
  localparam int unsigned GhashClients = 3;
  localparam int unsigned GhashClientWidth = 2;

  // Client numbers
  localparam logic [GhashClientWidth-1:0] GhashClientOut = 2'd0;
  localparam logic [GhashClientWidth-1:0] GhashClientInb = 2'd1;
  localparam logic [GhashClientWidth-1:0] GhashClientRd = 2'd2;

  typedef logic [GhashWidth-1:0] gva_ghash_word_t;

  // Verifier block
  typedef struct packed {
    gva_ghash_word_t data;
    logic            first;
    logic            last;
  } gva_ghash_blk_t;

  // Outbound block, with pause and resume for split records
  typedef struct packed {
    gva_ghash_word_t data;
    logic            first;
    logic            last;
    logic            pause;
    logic            resume;
  } gva_ghash_out_blk_t;

  // Hash key of a record
  typedef struct packed {
    gva_ghash_word_t h_squared;
    gva_ghash_word_t h;
  } gva_ghash_key_t;

  // Final tag of a record
  typedef struct packed {
    gva_ghash_word_t tag;
    logic            match;
  } gva_ghash_result_t;

endpackage
