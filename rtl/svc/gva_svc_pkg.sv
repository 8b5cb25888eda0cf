// Register service types and offsets
package gva_svc_pkg;

  import gva_pkg::*;

  typedef logic [REG_ADDR_W-1:0] reg_offset_t;

  // Common registers
  localparam reg_offset_t OFFSET_ID = 14'h000;
  localparam reg_offset_t OFFSET_CAPS = 14'h004;
  localparam reg_offset_t OFFSET_DOORBELL_RING = 14'h010;
  localparam reg_offset_t OFFSET_DOORBELL_STATUS = 14'h014;
  localparam reg_offset_t OFFSET_DOORBELL_MASK = 14'h018;
  localparam reg_offset_t OFFSET_MESSAGE_OUT = 14'h020;
  localparam reg_offset_t OFFSET_MESSAGE_IN = 14'h030;
  localparam reg_offset_t OFFSET_MESSAGE_STATUS = 14'h040;
  localparam reg_offset_t OFFSET_MESSAGE_MASK = 14'h044;
  localparam reg_offset_t OFFSET_LINK_STATUS = 14'h050;
  localparam reg_offset_t OFFSET_LINK_EVENT = 14'h054;
  localparam reg_offset_t OFFSET_LINK_EVENT_MASK = 14'h058;
  localparam reg_offset_t OFFSET_VECTOR_SEAL = 14'h05C;
  localparam reg_offset_t OFFSET_VECTOR_DOORBELL = 14'h060;
  localparam reg_offset_t OFFSET_VECTOR_MESSAGE = 14'h064;
  localparam reg_offset_t OFFSET_VECTOR_LINK = 14'h068;
  localparam reg_offset_t OFFSET_VECTOR_ERROR = 14'h06C;
  localparam reg_offset_t OFFSET_FIRST_ERROR = 14'h070;
  localparam reg_offset_t OFFSET_ERROR_MASK = 14'h074;
  localparam reg_offset_t OFFSET_SEAL_EVENT = 14'h078;
  localparam reg_offset_t OFFSET_SEAL_EVENT_MASK = 14'h07C;
  localparam reg_offset_t OFFSET_FIRST_ERROR_HEADER = 14'h080;
  localparam reg_offset_t OFFSET_SCRATCHPAD = 14'h100;
  localparam reg_offset_t OFFSET_COUNTER = 14'h200;
  localparam reg_offset_t OFFSET_PEER_COUNTER = 14'h300;

  // Enclave-only controls
  localparam reg_offset_t OFFSET_XLATE_ENCLAVE = 14'h400;
  localparam reg_offset_t OFFSET_XLATE_HOST = 14'h500;
  localparam reg_offset_t OFFSET_TIME_BASE = 14'h600;
  localparam reg_offset_t OFFSET_CPL_TIMEOUT = 14'h604;
  localparam reg_offset_t OFFSET_SEGMENT_ENCLAVE = 14'h1000;
  localparam reg_offset_t OFFSET_SEGMENT_HOST = 14'h1400;
  localparam reg_offset_t OFFSET_REQUESTER_ENCLAVE = 14'h1800;
  localparam reg_offset_t OFFSET_REQUESTER_HOST = 14'h1880;

  // Sealed-path ranges, forwarded to gva_keys and gva_seal
  localparam reg_offset_t OFFSET_SEC_GLOBAL = 14'h0640;
  localparam reg_offset_t OFFSET_SEC_GLOBAL_LAST = 14'h06FC;
  localparam reg_offset_t OFFSET_SEC_CONTEXT = 14'h2000;
  localparam reg_offset_t OFFSET_SEC_CONTEXT_LAST = 14'h2FFC;

  // Translation block, offsets inside one side's block
  localparam logic [7:0] XLATE_DIRECT0_CTRL = 8'h00;
  localparam logic [7:0] XLATE_DIRECT0_BASE_LO = 8'h08;
  localparam logic [7:0] XLATE_DIRECT0_BASE_HI = 8'h0C;
  localparam logic [7:0] XLATE_DIRECT1_CTRL = 8'h10;
  localparam logic [7:0] XLATE_DIRECT1_BASE_LO = 8'h18;
  localparam logic [7:0] XLATE_DIRECT1_BASE_HI = 8'h1C;
  localparam logic [7:0] XLATE_LUT_CTRL = 8'h20;
  localparam logic [7:0] XLATE_REQUESTER_CTRL = 8'h24;
  localparam logic [7:0] XLATE_METADATA_BASE_LO = 8'h28;
  localparam logic [7:0] XLATE_METADATA_BASE_HI = 8'h2C;
  localparam logic [7:0] XLATE_METADATA_CTRL = 8'h30;

  // Constant and reset values
  localparam logic [31:0] ID_VALUE = 32'h4756_4E42;
  localparam logic [31:0] DOORBELL_MASK_RESET = 32'hFFFF_FFFF;
  localparam logic [9:0] TIME_BASE_RESET = 10'd533;
  localparam logic [15:0] CPL_TIMEOUT_MIN = 16'd50;
  localparam logic [15:0] CPL_TIMEOUT_MAX = 16'd50_000;
  localparam logic [15:0] CPL_TIMEOUT_RESET = CPL_TIMEOUT_MAX;
  localparam logic [4:0] SEAL_EVENT_MASK_RESET = 5'h1F;

  localparam int unsigned NUM_DOORBELLS = 32;
  localparam int unsigned NUM_MESSAGES = 4;
  localparam int unsigned NUM_SCRATCHPADS = 16;
  localparam int unsigned COUNTER_W = 32;

  // Interrupt sources
  localparam int unsigned NUM_IRQ_SOURCES = 5;
  localparam int unsigned IRQ_DOORBELL = 0;
  localparam int unsigned IRQ_MESSAGE = 1;
  localparam int unsigned IRQ_LINK = 2;
  localparam int unsigned IRQ_ERROR = 3;
  localparam int unsigned IRQ_SEAL = 4;

  // The copy engine's source follows the register block's, side E only
  localparam int unsigned IRQ_COPY = NUM_IRQ_SOURCES;
  localparam int unsigned NUM_ENCLAVE_IRQ_SOURCES = NUM_IRQ_SOURCES + 1;

  // Units whose events count on one side
  localparam int unsigned NUM_EVENT_SOURCES = 5;

  // One DW of a register access
  typedef struct packed {
    logic        write;
    reg_offset_t offset;
    logic [3:0]  byte_enable;
    logic [31:0] data;
  } svc_access_t;

  // Words held in the register file of one side
  localparam int unsigned WORD_INDEX_W = 5;
  localparam int unsigned NUM_WORD_SLOTS = 2 ** WORD_INDEX_W;
  localparam logic [WORD_INDEX_W-1:0] WORD_SCRATCHPAD = 5'd0;
  localparam logic [WORD_INDEX_W-1:0] WORD_MESSAGE_IN = 5'd16;
  localparam int unsigned NUM_STORED_WORDS = NUM_SCRATCHPADS + NUM_MESSAGES;

  // One DW access to a stored word
  typedef struct packed {
    logic                    write;
    logic [WORD_INDEX_W-1:0] index;
    logic [3:0]              byte_enable;
    logic [31:0]             data;
  } svc_word_op_t;

  // Counters of one side: the event counters, then on side E the copy engine's
  localparam int unsigned NUM_COPY_COUNTERS = 3;
  localparam int unsigned NUM_ENCLAVE_COUNTERS = NUM_EVENTS + NUM_COPY_COUNTERS;
  localparam int unsigned COUNTER_INDEX_W = $clog2(NUM_ENCLAVE_COUNTERS);
  localparam logic [COUNTER_INDEX_W-1:0] COUNTER_COPY_FIRST = COUNTER_INDEX_W'(NUM_EVENTS);

  // Counter value offered by the update pipeline, one counter per cycle
  typedef struct packed {
    logic                       valid;
    logic [COUNTER_INDEX_W-1:0] index;
    logic [COUNTER_W-1:0]       value;
  } svc_counter_view_t;

  // Expand byte enables to a bit mask
  function automatic logic [31:0] byte_mask(logic [3:0] byte_enable);
    return {{8{byte_enable[3]}}, {8{byte_enable[2]}}, {8{byte_enable[1]}}, {8{byte_enable[0]}}};
  endfunction

  // Merge written bytes into a register value
  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] write_data,
                                              logic [3:0] byte_enable);
    logic [31:0] mask;
    mask = byte_mask(byte_enable);
    return (old_value & ~mask) | (write_data & mask);
  endfunction

endpackage
