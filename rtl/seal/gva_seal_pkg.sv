// Sealed-path types
package gva_seal_pkg;

  import gva_pkg::*;

  // Widths
  localparam int unsigned KEY_W = 256;
  localparam int unsigned BLOCK_W = 128;
  localparam int unsigned RECORD_COUNTER_W = 64;
  localparam int unsigned EPOCH_W = 32;
  localparam int unsigned SALT_W = 32;
  localparam int unsigned HOLD_COUNT_W = 6;
  localparam int unsigned METADATA_BYTES = 32;

  typedef logic [RECORD_COUNTER_W-1:0] record_counter_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [SALT_W-1:0] salt_t;
  typedef logic [NUM_CONTEXTS-1:0] context_mask_t;

  // Key port transfer
  typedef struct packed {
    context_t         context_id;
    logic             slot;
    logic             zeroize;
    logic [KEY_W-1:0] key;
  } gva_key_write_t;

  // Key-store lookup kinds
  typedef enum logic [1:0] {
    LOOKUP_ALLOCATE = 2'd0,
    LOOKUP_SLOT     = 2'd1,
    LOOKUP_RECEIVE  = 2'd2,
    LOOKUP_READ     = 2'd3
  } lookup_op_e;

  // An engine allocation opens no record of its context
  typedef struct packed {
    lookup_op_e op;
    context_t   context_id;
    logic       slot;
    logic       engine;
    epoch_t     epoch;
  } gva_key_lookup_t;

  typedef enum logic [1:0] {
    LOOKUP_OK        = 2'd0,
    LOOKUP_NO_KEY    = 2'd1,
    LOOKUP_EXHAUSTED = 2'd2,
    LOOKUP_BAD_EPOCH = 2'd3
  } lookup_status_e;

  typedef struct packed {
    lookup_status_e       status;
    logic                 slot;
    epoch_t               epoch;
    record_counter_t      counter;
    salt_t                salt;
    logic [BLOCK_W-1:0]   h_squared;
    logic [BLOCK_W-1:0]   h;
  } gva_key_result_t;

  // AES tag bit of the sealed-read verifier; the low bits carry the read tag
  localparam int unsigned AES_TAG_READ = 6;

  // Fields of a sealed-read record kept for its hash
  typedef struct packed {
    logic [BLOCK_W-1:0]        expected;
    logic [RECORD_INDEX_W-1:0] record_index;
    context_t                  context_id;
    epoch_t                    epoch;
  } gva_rd_record_word_t;

  // Slot hold release
  typedef struct packed {
    context_t context_id;
    logic     slot;
  } gva_slot_ref_t;

  // Sealed-path register access, forwarded by svc(E)
  typedef struct packed {
    logic                  write;
    logic [REG_ADDR_W-1:2] dw_addr;
    logic [3:0]            byte_enable;
    logic [31:0]           data;
  } gva_sec_req_t;

  // Sealed-path interrupt events, one-cycle pulses
  typedef struct packed {
    logic quarantine_entered;
    logic quarantined_drop;
    logic exhausted_drop;
    logic no_key_drop;
    logic key_refused;
  } gva_sec_events_t;

  localparam int unsigned NUM_SEC_EVENTS = $bits(gva_sec_events_t);

  // Per-context event report
  typedef enum logic [1:0] {
    CTX_EVENT_DROP     = 2'd0,
    CTX_EVENT_TAG_FAIL = 2'd1,
    CTX_EVENT_REPLAY   = 2'd2
  } ctx_event_e;

  typedef struct packed {
    logic       valid;
    ctx_event_e kind;
    context_t   context_id;
  } gva_ctx_event_t;

  // Register ranges of the sealed path (byte offsets in side E BAR0)
  localparam logic [REG_ADDR_W-1:0] SEC_KEYS_GLOBAL_BASE = 14'h0640;
  localparam logic [REG_ADDR_W-1:0] SEC_KEYS_GLOBAL_LAST = 14'h069C;
  localparam logic [REG_ADDR_W-1:0] SEC_SEAL_GLOBAL_BASE = 14'h06A0;
  localparam logic [REG_ADDR_W-1:0] SEC_SEAL_GLOBAL_LAST = 14'h06FC;
  localparam logic [REG_ADDR_W-1:0] SEC_KEYS_CONTEXT_BASE = 14'h2000;
  localparam logic [REG_ADDR_W-1:0] SEC_SEAL_CONTEXT_BASE = 14'h2800;
  localparam int unsigned SEC_CONTEXT_STRIDE = 'h40;
  localparam int unsigned SEC_CONTEXT_BLOCKS = 32;

  // Global registers of gva_keys
  localparam logic [REG_ADDR_W-1:0] OFFSET_SEAL_GRACE = 14'h0640;
  localparam logic [REG_ADDR_W-1:0] OFFSET_SEAL_LIMIT_LO = 14'h0644;
  localparam logic [REG_ADDR_W-1:0] OFFSET_SEAL_LIMIT_HI = 14'h0648;
  localparam logic [REG_ADDR_W-1:0] OFFSET_KEY_REFUSAL = 14'h0650;
  localparam logic [REG_ADDR_W-1:0] OFFSET_KEY_STATUS = 14'h0654;

  // Per-context registers of gva_keys, inside one context's block
  localparam logic [5:0] CTX_SALT_SEND = 6'h00;
  localparam logic [5:0] CTX_SALT_RECEIVE = 6'h04;
  localparam logic [5:0] CTX_EPOCH = 6'h08;
  localparam logic [5:0] CTX_KEY_STATUS = 6'h0C;
  localparam logic [5:0] CTX_COUNTER_LO = 6'h10;
  localparam logic [5:0] CTX_COUNTER_HI = 6'h14;
  localparam logic [5:0] CTX_CONTROL = 6'h18;
  localparam logic [5:0] CTX_HOLDS = 6'h1C;

  // Global registers of gva_seal
  localparam logic [REG_ADDR_W-1:0] OFFSET_HOLD_TIMEOUT = 14'h06A0;
  localparam logic [REG_ADDR_W-1:0] OFFSET_QUARANTINE_THRESHOLD = 14'h06A4;
  localparam logic [REG_ADDR_W-1:0] OFFSET_QUARANTINE_STATUS = 14'h06A8;
  localparam logic [REG_ADDR_W-1:0] OFFSET_HOLD_STATUS = 14'h06AC;

  // Per-context registers of gva_seal, inside one context's block
  localparam logic [5:0] CTX_REPLAY_MARK_LO = 6'h00;
  localparam logic [5:0] CTX_REPLAY_MARK_HI = 6'h04;
  localparam logic [5:0] CTX_REPLAY_STATUS = 6'h08;
  localparam logic [5:0] CTX_DROP_COUNT = 6'h10;
  localparam logic [5:0] CTX_TAG_FAIL_COUNT = 6'h14;
  localparam logic [5:0] CTX_REPLAY_COUNT = 6'h18;
  localparam logic [5:0] CTX_QUARANTINE_FAILS = 6'h1C;

  // Reset values
  localparam logic [15:0] SEAL_GRACE_RESET = 16'd1000;
  localparam logic [15:0] HOLD_TIMEOUT_RESET = 16'd1000;
  localparam logic [7:0] QUARANTINE_THRESHOLD_RESET = 8'd16;

  // Reverse the bytes of a stream beat into a GCM block (byte 0 in bits 127:120)
  function automatic logic [BLOCK_W-1:0] beat_to_block(logic [DATA_W-1:0] beat);
    logic [BLOCK_W-1:0] block;
    for (int unsigned index = 0; index < DATA_BYTES; index++) begin
      block[BLOCK_W-1-8*index-:8] = beat[8*index+:8];
    end
    return block;
  endfunction

  // The same reversal takes a block back to a beat
  function automatic logic [DATA_W-1:0] block_to_beat(logic [BLOCK_W-1:0] block);
    return beat_to_block(block);
  endfunction

  // Counter block of an IV: salt, counter and block counter, big-endian
  function automatic logic [BLOCK_W-1:0] counter_block(salt_t salt, record_counter_t counter,
                                                        logic [31:0] block_counter);
    return {salt, counter, block_counter};
  endfunction

  // AAD block: record index and epoch little-endian, context in byte 8
  function automatic logic [BLOCK_W-1:0] aad_block(logic [63:0] record_index, context_t context_id,
                                                   epoch_t epoch);
    logic [DATA_W-1:0] bytes;
    bytes = {epoch, 24'h000000, 8'(context_id), record_index};
    return beat_to_block(bytes);
  endfunction

  // Length block of a record: 128 bits of AAD and the record's text
  function automatic logic [BLOCK_W-1:0] length_block(int unsigned record_bytes);
    return {64'd128, 64'(record_bytes * 8)};
  endfunction

endpackage
