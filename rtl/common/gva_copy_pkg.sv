// Copy engine types
package gva_copy_pkg;

  import gva_pkg::*;

  // Engine tag carried by every internal request
  localparam int unsigned COPY_TAG_W = 8;
  typedef logic [COPY_TAG_W-1:0] copy_tag_t;

  // Ring and descriptor sizes
  localparam int unsigned COPY_INDEX_W = 16;
  localparam int unsigned COPY_SLOTS = 4;
  localparam int unsigned COPY_FETCH_MAX = 4;
  localparam int unsigned COPY_DESC_BYTES = 32;
  localparam int unsigned COPY_RING_LOG2_MIN = 4;
  localparam int unsigned COPY_RING_LOG2_MAX = 12;
  localparam int unsigned COPY_STATUS_DW = 6;
  typedef logic [COPY_INDEX_W-1:0] copy_index_t;
  typedef logic [15:0] copy_records_t;

  // Register offsets in BAR0 of side E
  localparam logic [REG_ADDR_W-1:0] OFFSET_COPY = 14'h0700;
  localparam logic [REG_ADDR_W-1:0] OFFSET_COPY_LAST = 14'h073C;
  localparam logic [REG_ADDR_W-1:0] OFFSET_COPY_RING_BASE_LO = 14'h0700;
  localparam logic [REG_ADDR_W-1:0] OFFSET_COPY_RING_BASE_HI = 14'h0704;
  localparam logic [REG_ADDR_W-1:0] OFFSET_COPY_RING_SIZE = 14'h0708;
  localparam logic [REG_ADDR_W-1:0] OFFSET_COPY_PRODUCER = 14'h070C;
  localparam logic [REG_ADDR_W-1:0] OFFSET_COPY_CONSUMER = 14'h0710;
  localparam logic [REG_ADDR_W-1:0] OFFSET_COPY_CONTROL = 14'h0714;
  localparam logic [REG_ADDR_W-1:0] OFFSET_COPY_STATUS = 14'h0718;
  localparam logic [REG_ADDR_W-1:0] OFFSET_COPY_ERROR_CLEAR = 14'h071C;
  localparam logic [REG_ADDR_W-1:0] OFFSET_COPY_RECORDS_SPILLED = 14'h0720;
  localparam logic [REG_ADDR_W-1:0] OFFSET_COPY_RECORDS_FILLED = 14'h0724;
  localparam logic [REG_ADDR_W-1:0] OFFSET_COPY_DESCRIPTORS_FAILED = 14'h0728;

  // Descriptor operation
  typedef enum logic [3:0] {
    COPY_OP_SPILL = 4'd1,
    COPY_OP_FILL  = 4'd2
  } copy_op_e;

  // Engine state in COPY_STATUS
  typedef enum logic [1:0] {
    COPY_STATE_IDLE     = 2'd0,
    COPY_STATE_RUNNING  = 2'd1,
    COPY_STATE_STOPPING = 2'd2,
    COPY_STATE_STOPPED  = 2'd3
  } copy_state_e;

  // Error cause in COPY_STATUS and in the descriptor status word
  typedef enum logic [3:0] {
    COPY_CAUSE_NONE       = 4'd0,
    COPY_CAUSE_FORMAT     = 4'd1,
    COPY_CAUSE_WINDOW     = 4'd2,
    COPY_CAUSE_SEGMENT    = 4'd3,
    COPY_CAUSE_PLAIN      = 4'd4,
    COPY_CAUSE_ENABLE     = 4'd5,
    COPY_CAUSE_ABORTED    = 4'd6,
    COPY_CAUSE_NO_KEY     = 4'd7,
    COPY_CAUSE_QUARANTINE = 4'd8,
    COPY_CAUSE_EXHAUSTED  = 4'd9,
    COPY_CAUSE_TIMEOUT    = 4'd10,
    COPY_CAUSE_CPL_ERROR  = 4'd11,
    COPY_CAUSE_LINK_DOWN  = 4'd12,
    COPY_CAUSE_CANCELLED  = 4'd13,
    COPY_CAUSE_MALFORMED  = 4'd14
  } copy_cause_e;

  // Outcome of an internal spill TLP in the outbound stage
  typedef enum logic [2:0] {
    OUTCOME_SEALED     = 3'd0,
    OUTCOME_NO_KEY     = 3'd1,
    OUTCOME_QUARANTINE = 3'd2,
    OUTCOME_EXHAUSTED  = 3'd3,
    OUTCOME_LINK_DOWN  = 3'd4,
    OUTCOME_DISCARDED  = 3'd5,
    OUTCOME_REFUSED    = 3'd6
  } copy_outcome_e;

  // Descriptor as it sits in enclave memory, DW0 in the low bits
  typedef struct packed {
    logic [31:0] reserved7;
    logic [31:0] status;
    logic [63:0] window_offset;
    logic [63:0] enclave_address;
    logic [31:0] reserved1;
    copy_records_t length;
    logic [6:0]  reserved0_hi;
    logic        irq_flag;
    logic [3:0]  reserved0_lo;
    logic [3:0]  operation;
  } copy_desc_mem_t;

  // Status word written back into the descriptor
  typedef struct packed {
    copy_records_t records_done;
    logic [7:0]    reserved_hi;
    copy_cause_e   cause;
    logic [2:0]    reserved_lo;
    logic          done;
  } copy_status_word_t;

  // Engine counter events
  typedef struct packed {
    logic descriptor_failed;
    logic record_filled;
    logic record_spilled;
  } copy_events_t;

endpackage
