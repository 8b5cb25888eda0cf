// BAR0 register offsets of the plain path

typedef bit [13:0] reg_offset_t;

// Common registers
localparam reg_offset_t REG_ID = 14'h000;
localparam reg_offset_t REG_CAPS = 14'h004;
localparam reg_offset_t REG_DOORBELL_RING = 14'h010;
localparam reg_offset_t REG_DOORBELL_STATUS = 14'h014;
localparam reg_offset_t REG_DOORBELL_MASK = 14'h018;
localparam reg_offset_t REG_MESSAGE_OUT = 14'h020;
localparam reg_offset_t REG_MESSAGE_OUT_LAST = 14'h02C;
localparam reg_offset_t REG_MESSAGE_IN = 14'h030;
localparam reg_offset_t REG_MESSAGE_IN_LAST = 14'h03C;
localparam reg_offset_t REG_MESSAGE_STATUS = 14'h040;
localparam reg_offset_t REG_MESSAGE_MASK = 14'h044;
localparam reg_offset_t REG_LINK_STATUS = 14'h050;
localparam reg_offset_t REG_LINK_EVENT = 14'h054;
localparam reg_offset_t REG_LINK_EVENT_MASK = 14'h058;
localparam reg_offset_t REG_VECTOR_DOORBELL = 14'h060;
localparam reg_offset_t REG_VECTOR_MESSAGE = 14'h064;
localparam reg_offset_t REG_VECTOR_LINK = 14'h068;
localparam reg_offset_t REG_VECTOR_ERROR = 14'h06C;
localparam reg_offset_t REG_FIRST_ERROR = 14'h070;
localparam reg_offset_t REG_ERROR_MASK = 14'h074;
localparam reg_offset_t REG_FIRST_ERROR_HEADER = 14'h080;
localparam reg_offset_t REG_FIRST_ERROR_HEADER_LAST = 14'h08C;
localparam reg_offset_t REG_SCRATCHPAD = 14'h100;
localparam reg_offset_t REG_SCRATCHPAD_LAST = 14'h13C;
localparam reg_offset_t REG_COUNTER = 14'h200;
localparam reg_offset_t REG_COUNTER_LAST = 14'h23C;

// Side H counters as seen from side E
localparam reg_offset_t REG_PEER_COUNTER = 14'h300;
localparam reg_offset_t REG_PEER_COUNTER_LAST = 14'h33C;

// Translation blocks, and register offsets inside one block
localparam reg_offset_t REG_XLATE_E = 14'h400;
localparam reg_offset_t REG_XLATE_H = 14'h500;
localparam reg_offset_t REG_XLATE_END = 14'h600;
localparam reg_offset_t XLATE_DIRECT0_CTRL = 14'h00;
localparam reg_offset_t XLATE_DIRECT0_BASE_LO = 14'h08;
localparam reg_offset_t XLATE_DIRECT0_BASE_HI = 14'h0C;
localparam reg_offset_t XLATE_DIRECT1_CTRL = 14'h10;
localparam reg_offset_t XLATE_DIRECT1_BASE_LO = 14'h18;
localparam reg_offset_t XLATE_DIRECT1_BASE_HI = 14'h1C;
localparam reg_offset_t XLATE_LUT_CTRL = 14'h20;
localparam reg_offset_t XLATE_REQUESTER_CTRL = 14'h24;
localparam reg_offset_t XLATE_METADATA_BASE_LO = 14'h28;
localparam reg_offset_t XLATE_METADATA_BASE_HI = 14'h2C;
localparam reg_offset_t XLATE_METADATA_CTRL = 14'h30;
localparam reg_offset_t XLATE_DIRECT_STRIDE = 14'h10;

// Global controls
localparam reg_offset_t REG_TIME_BASE = 14'h600;
localparam reg_offset_t REG_CPL_TIMEOUT = 14'h604;

// Segment and requester tables, and register offsets inside one segment entry
localparam reg_offset_t REG_SEGMENT_E = 14'h1000;
localparam reg_offset_t REG_SEGMENT_H = 14'h1400;
localparam reg_offset_t REG_SEGMENT_END = 14'h1800;
localparam reg_offset_t SEGMENT_STRIDE = 14'h10;
localparam reg_offset_t SEGMENT_CTRL = 14'h0;
localparam reg_offset_t SEGMENT_BASE_LO = 14'h4;
localparam reg_offset_t SEGMENT_BASE_HI = 14'h8;
localparam reg_offset_t REG_REQUESTER_E = 14'h1800;
localparam reg_offset_t REG_REQUESTER_H = 14'h1880;
localparam reg_offset_t REG_REQUESTER_END = 14'h1900;

// Offsets of indexed registers
function automatic reg_offset_t message_out_reg(int index);
  return REG_MESSAGE_OUT + reg_offset_t'(4 * index);
endfunction

function automatic reg_offset_t message_in_reg(int index);
  return REG_MESSAGE_IN + reg_offset_t'(4 * index);
endfunction

function automatic reg_offset_t first_error_header_reg(int index);
  return REG_FIRST_ERROR_HEADER + reg_offset_t'(4 * index);
endfunction

function automatic reg_offset_t scratchpad_reg(int index);
  return REG_SCRATCHPAD + reg_offset_t'(4 * index);
endfunction

function automatic reg_offset_t counter_reg(int event_number);
  return REG_COUNTER + reg_offset_t'(4 * event_number);
endfunction

function automatic reg_offset_t peer_counter_reg(int event_number);
  return REG_PEER_COUNTER + reg_offset_t'(4 * event_number);
endfunction

function automatic reg_offset_t xlate_reg(int block, reg_offset_t field);
  return ((block == 0) ? REG_XLATE_E : REG_XLATE_H) + field;
endfunction

function automatic reg_offset_t direct_ctrl_reg(int block, int window);
  return xlate_reg(block, XLATE_DIRECT0_CTRL + reg_offset_t'(window) * XLATE_DIRECT_STRIDE);
endfunction

function automatic reg_offset_t direct_base_lo_reg(int block, int window);
  return xlate_reg(block, XLATE_DIRECT0_BASE_LO + reg_offset_t'(window) * XLATE_DIRECT_STRIDE);
endfunction

function automatic reg_offset_t direct_base_hi_reg(int block, int window);
  return xlate_reg(block, XLATE_DIRECT0_BASE_HI + reg_offset_t'(window) * XLATE_DIRECT_STRIDE);
endfunction

function automatic reg_offset_t segment_reg(int block, int n, reg_offset_t field);
  return ((block == 0) ? REG_SEGMENT_E : REG_SEGMENT_H) + reg_offset_t'(n) * SEGMENT_STRIDE + field;
endfunction

function automatic reg_offset_t requester_reg(int block, int n);
  return ((block == 0) ? REG_REQUESTER_E : REG_REQUESTER_H) + reg_offset_t'(4 * n);
endfunction
