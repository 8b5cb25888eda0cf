// Inbound record stage types
package gva_seal_inbound_pkg;

  import gva_pkg::*;
  import gva_seal_pkg::*;

  // Hold buffers are 256-bit words in two banks, even and odd words
  localparam int unsigned WORD_W = 2 * DATA_W;
  localparam int unsigned NUM_BANKS = 2;

  // Data pieces cover whole 64-byte quarters of a record
  localparam int unsigned QUARTER_BYTES = 64;

  // AES routing tag: top bit set for keystream blocks
  localparam int unsigned AES_TAG_KEYSTREAM = 7;

  // Geometry and types at the product's sizes, for checkers and proof harnesses built at those
  // sizes. The stage derives its own from its parameters.
  localparam int unsigned BUFFER_W = $clog2(NUM_HOLD_BUFFERS);
  localparam int unsigned BANK_ADDR_W = $clog2(
      NUM_HOLD_BUFFERS * RECORD_BYTES / (WORD_W / 8) / NUM_BANKS
  );

  typedef logic [BUFFER_W-1:0] buffer_t;
  typedef logic [NUM_HOLD_BUFFERS-1:0] buffer_mask_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;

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

  // Output ticket, in posted order, at the product's sizes
  typedef struct packed {
    logic    release_record;
    buffer_t buffer;
    pnum_t   pnum;
    logic    last;
  } ticket_t;

  // Decided record waiting for its ticket, at the product's sizes
  typedef struct packed {
    buffer_t       buffer;
    context_t      context_id;
    logic          slot;
    logic          hold;
    logic          release_record;
    scrub_reason_e reason;
  } decided_record_t;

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

endpackage
