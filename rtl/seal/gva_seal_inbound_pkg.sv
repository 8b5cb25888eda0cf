// Inbound record stage types
package gva_seal_inbound_pkg;

  import gva_pkg::*;
  import gva_seal_pkg::*;

  // Hold buffer geometry
  localparam int unsigned BUFFER_W = $clog2(NUM_HOLD_BUFFERS);
  localparam int unsigned WORD_W = 2 * DATA_W;
  localparam int unsigned RECORD_BEATS = RECORD_BYTES / DATA_BYTES;
  localparam int unsigned RECORD_WORDS = RECORD_BEATS / 2;
  localparam int unsigned WORD_INDEX_W = $clog2(RECORD_WORDS);
  localparam int unsigned RECORD_QUARTERS = 4;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned BANK_DEPTH = 64;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned BANK_WORDS = RECORD_WORDS / NUM_BANKS;

  // Record address above the record offset
  localparam int unsigned RECORD_ADDR_W = ADDR_W - 8;

  // Keystream store, two records deep
  localparam int unsigned KEYSTREAM_DEPTH = 2 * RECORD_BEATS;
  localparam int unsigned KEYSTREAM_INDEX_W = $clog2(KEYSTREAM_DEPTH);

  // AES routing tag: top bit set for keystream blocks
  localparam int unsigned AES_TAG_KEYSTREAM = 7;

  typedef logic [BUFFER_W-1:0] buffer_t;
  typedef logic [NUM_HOLD_BUFFERS-1:0] buffer_mask_t;
  typedef logic [WORD_INDEX_W-1:0] word_index_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [RECORD_ADDR_W-1:0] record_addr_t;
  typedef logic [RECORD_QUARTERS-1:0] quarter_mask_t;

  typedef enum logic [1:0] {
    BUFFER_FREE   = 2'd0,
    BUFFER_OPEN   = 2'd1,
    BUFFER_CLOSED = 2'd2,
    BUFFER_SCRUB  = 2'd3
  } buffer_state_e;

  // Why a buffer is scrubbed, which picks the event it counts
  typedef enum logic [2:0] {
    SCRUB_QUIET     = 3'd0,
    SCRUB_TIMEOUT   = 3'd1,
    SCRUB_LINK_DOWN = 3'd2,
    SCRUB_ZEROIZE   = 3'd3,
    SCRUB_TAG_FAIL  = 3'd4,
    SCRUB_REPLAY    = 3'd5
  } scrub_reason_e;

  typedef enum logic [1:0] {
    RECORD_ACCEPT   = 2'd0,
    RECORD_TAG_FAIL = 2'd1,
    RECORD_REPLAY   = 2'd2
  } record_verdict_e;

  // Output ticket, in posted order
  typedef struct packed {
    logic    release_record;
    buffer_t buffer;
    pnum_t   pnum;
    logic    last;
  } ticket_t;

  // Metadata of one record
  typedef struct packed {
    record_counter_t counter;
    epoch_t          epoch;
  } record_meta_t;

  // Key fields of a record, kept by buffer until its keystream is issued
  typedef struct packed {
    salt_t           salt;
    record_counter_t counter;
  } record_key_fields_t;

  // Record leaving verify
  typedef struct packed {
    buffer_t         buffer;
    context_t        context_id;
    logic            slot;
    logic            hold;
    record_verdict_e verdict;
  } verified_record_t;

  // Record whose outcome is decided, waiting for its ticket
  typedef struct packed {
    buffer_t       buffer;
    context_t      context_id;
    logic          slot;
    logic          hold;
    logic          release_record;
    scrub_reason_e reason;
  } decided_record_t;

endpackage
