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

  // Byte offset of a record within its descriptor
  localparam int unsigned RECORD_SHIFT = $clog2(RECORD_BYTES);
  localparam int unsigned RECORD_OFFSET_W = 16 + RECORD_SHIFT;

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

  // Engine tag: kind, descriptor slot and the low bits of the record (spill) or page (fill)
  localparam int unsigned COPY_SLOT_W = $clog2(COPY_SLOTS);
  localparam int unsigned COPY_SPAN_W = 4;
  localparam int unsigned COPY_SPAN = 1 << COPY_SPAN_W;
  localparam int unsigned COPY_PAGE_RECORDS_W = 4;
  typedef logic [COPY_SLOT_W-1:0] copy_slot_t;
  typedef logic [COPY_SPAN_W-1:0] copy_low_t;

  typedef enum logic [1:0] {
    COPY_TAG_SPILL = 2'd0,
    COPY_TAG_FILL  = 2'd1,
    COPY_TAG_FETCH = 2'd2
  } copy_tag_kind_e;

  typedef struct packed {
    copy_tag_kind_e kind;
    copy_slot_t     slot;
    copy_low_t      low;
  } copy_tag_fields_t;

  // Records accounted in one slot, with the first failure among them
  typedef struct packed {
    logic          valid;
    copy_slot_t    slot;
    copy_low_t     low;
    logic          release_tag;
    logic [4:0]    count;
    logic          fail;
    copy_cause_e   cause;
    copy_records_t record;
  } copy_account_t;

  // Per-slot view that the completion paths read in parallel
  typedef struct packed {
    copy_records_t issued;
    copy_records_t length;
    logic [COPY_PAGE_RECORDS_W-1:0] page_start;
  } copy_slot_view_t;

  // Spill record of a tag, given the records issued in its slot
  function automatic copy_records_t spill_record(copy_records_t issued, copy_low_t low);
    copy_low_t back;
    back = copy_low_t'(issued) - copy_low_t'(1) - low;
    return issued - copy_records_t'(1) - copy_records_t'(back);
  endfunction

  // Window page, counted from the descriptor's first page, of a record
  function automatic logic [COPY_INDEX_W:0] fill_page(logic [COPY_PAGE_RECORDS_W-1:0] page_start,
                                                      copy_records_t record);
    logic [COPY_INDEX_W:0] position;
    position = (COPY_INDEX_W + 1)'(record) + (COPY_INDEX_W + 1)'(page_start);
    return position >> COPY_PAGE_RECORDS_W;
  endfunction

  // Fill read of a tag, given the reads issued in its slot
  function automatic logic [COPY_INDEX_W:0] fill_read(logic [COPY_PAGE_RECORDS_W-1:0] page_start,
                                                      copy_records_t issued, copy_low_t low);
    logic [COPY_INDEX_W:0] last;
    copy_low_t back;
    last = fill_page(page_start, issued - copy_records_t'(1));
    back = copy_low_t'(last) - low;
    return last - (COPY_INDEX_W + 1)'(back);
  endfunction

  // First record of a fill read
  function automatic copy_records_t fill_start(logic [COPY_PAGE_RECORDS_W-1:0] page_start,
                                               logic [COPY_INDEX_W:0] read);
    logic [COPY_INDEX_W+COPY_PAGE_RECORDS_W:0] position;
    position = (COPY_INDEX_W + COPY_PAGE_RECORDS_W + 1)'(read) << COPY_PAGE_RECORDS_W;
    if (read == '0) begin
      return '0;
    end
    return copy_records_t'(position - (COPY_INDEX_W + COPY_PAGE_RECORDS_W + 1)'(page_start));
  endfunction

  // Record past the end of a fill read
  function automatic copy_records_t fill_end(logic [COPY_PAGE_RECORDS_W-1:0] page_start,
                                             copy_records_t length, logic [COPY_INDEX_W:0] read);
    logic [COPY_INDEX_W+COPY_PAGE_RECORDS_W:0] position;
    position = ((COPY_INDEX_W + COPY_PAGE_RECORDS_W + 1)'(read) + 1'b1) << COPY_PAGE_RECORDS_W;
    position = position - (COPY_INDEX_W + COPY_PAGE_RECORDS_W + 1)'(page_start);
    if (position > (COPY_INDEX_W + COPY_PAGE_RECORDS_W + 1)'(length)) begin
      return length;
    end
    return copy_records_t'(position);
  endfunction

  // Cause of a refused internal request
  function automatic copy_cause_e refuse_cause(verdict_e verdict);
    case (verdict)
      VERDICT_WINDOW_MISS:   return COPY_CAUSE_WINDOW;
      VERDICT_SEGMENT_MISS:  return COPY_CAUSE_SEGMENT;
      VERDICT_NOT_SEALED:    return COPY_CAUSE_PLAIN;
      VERDICT_ACCESS_DENIED: return COPY_CAUSE_ENABLE;
      default:               return COPY_CAUSE_MALFORMED;
    endcase
  endfunction

  // Cause of a failed enclave read completion
  function automatic copy_cause_e read_cause(cpl_status_e status, logic bcm, logic enclave_link_up);
    if ((status == CPL_CA) && bcm) begin
      return enclave_link_up ? COPY_CAUSE_TIMEOUT : COPY_CAUSE_LINK_DOWN;
    end
    return COPY_CAUSE_CPL_ERROR;
  endfunction

  // Memory request header, always in the 4-DW format
  // A one-DW request carries a last byte enable of zero
  function automatic logic [DATA_W-1:0] copy_header(logic write, logic [ADDR_W-1:2] address,
                                                    logic [LENGTH_W-1:0] length_dw, copy_tag_t tag);
    logic [31:0] dw0;
    logic [31:0] dw1;
    logic [ 3:0] last_be;
    last_be = (length_dw == LENGTH_W'(1)) ? 4'h0 : 4'hF;
    dw0 = '0;
    dw0[31:24] = write ? FMT_TYPE_MWR64 : FMT_TYPE_MRD64;
    dw0[9:0] = length_dw;
    dw1 = {16'h0000, tag, last_be, 4'hF};
    return {address[31:2], 2'b00, address[ADDR_W-1:32], dw1, dw0};
  endfunction

endpackage
