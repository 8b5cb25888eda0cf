// AES engine package

package gva_aes_pkg;

  // Widths
  localparam int unsigned AES_BLOCK_W = 128;
  localparam int unsigned AES_KEY_W = 256;
  localparam int unsigned AES_WORD_W = 32;
  localparam int unsigned AES_BYTE_W = 8;
  localparam int unsigned AES_ROUNDS = 14;

  // Request and response fields are sized for the product, so these are the
  // largest values that the engine parameters may take.
  localparam int unsigned AES_NUM_CONTEXTS = 16;
  localparam int unsigned AES_CONTEXT_W = $clog2(AES_NUM_CONTEXTS);
  localparam int unsigned AES_TAG_W = 8;

  // Key-load wait limit in cycles
  localparam int unsigned AES_KLD_WAIT_LIMIT = 2;

  // Clients
  typedef enum logic [1:0] {
    AES_CLIENT_OUT = 2'd0,
    AES_CLIENT_IN  = 2'd1,
    AES_CLIENT_KLD = 2'd2
  } aes_client_e;
  localparam int unsigned AES_NUM_CLIENTS = 3;

  typedef struct packed {
    logic [AES_CONTEXT_W-1:0] context_id;
    logic                     slot;
    logic [AES_BLOCK_W-1:0]   block;
    logic [AES_TAG_W-1:0]     tag;
  } aes_req_t;

  typedef struct packed {
    logic [AES_BLOCK_W-1:0] block;
    logic                   slot_valid;
    logic [AES_TAG_W-1:0]   tag;
  } aes_rsp_t;

  // Round constant of key-expansion step
  function automatic logic [7:0] aes_rcon(input int unsigned index);
    logic [7:0] value;
    value = 8'h01;
    for (int step = 1; step < 10; step++) begin
      if (step < index) begin
        value = {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
      end
    end
    return value;
  endfunction

  // Multiply by x in GF(2^8)
  function automatic logic [7:0] aes_xtime(input logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

endpackage
