// Bridge types and parameters
package gva_pkg;

  // Product sizes
  localparam int unsigned DATA_W = 128;
  localparam int unsigned DATA_BYTES = DATA_W / 8;
  localparam int unsigned NUM_CONTEXTS = 16;
  localparam int unsigned NUM_TAGS = 32;
  localparam int unsigned NUM_HOLD_BUFFERS = 16;
  localparam int unsigned RECORD_BYTES = 256;
  localparam int unsigned NUM_SEGMENTS = 64;
  localparam int unsigned NUM_REQUESTERS = 32;

  // Derived widths
  localparam int unsigned CONTEXT_W = $clog2(NUM_CONTEXTS);
  localparam int unsigned TAG_INDEX_W = $clog2(NUM_TAGS);
  localparam int unsigned TAG_GEN_W = 3;
  localparam int unsigned SEGMENT_W = $clog2(NUM_SEGMENTS);
  localparam int unsigned REQUESTER_INDEX_W = $clog2(NUM_REQUESTERS);
  localparam int unsigned RECORD_INDEX_W = 32;
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned LENGTH_W = 10;
  localparam int unsigned BAR_W = 3;
  localparam int unsigned BDF_W = 16;
  localparam int unsigned VECTOR_W = 5;
  localparam int unsigned PNUM_W = 12;
  localparam int unsigned HDR_CREDIT_W = 8;
  localparam int unsigned DATA_CREDIT_W = 12;
  localparam int unsigned BYTE_COUNT_W = 12;
  localparam int unsigned LOWER_ADDR_W = 7;
  localparam int unsigned REG_ADDR_W = 14;
  localparam int unsigned WINDOW_LOG2_W = 6;

  // Largest payload the bridge accepts or sends
  localparam int unsigned MAX_PAYLOAD_BYTES = 512;
  localparam int unsigned MAX_READ_BYTES = 4096;

  typedef logic [PNUM_W-1:0] pnum_t;
  typedef logic [CONTEXT_W-1:0] context_t;
  typedef logic [BDF_W-1:0] bdf_t;

  // Stream beat
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              sop;
    logic              eop;
    logic              nullify;
  } gva_beat_t;

  // Header format and type (PCIe DW0 bits 31:24)
  localparam logic [7:0] FMT_TYPE_MRD32 = 8'h00;
  localparam logic [7:0] FMT_TYPE_MRD64 = 8'h20;
  localparam logic [7:0] FMT_TYPE_MRDLK32 = 8'h01;
  localparam logic [7:0] FMT_TYPE_MRDLK64 = 8'h21;
  localparam logic [7:0] FMT_TYPE_MWR32 = 8'h40;
  localparam logic [7:0] FMT_TYPE_MWR64 = 8'h60;
  localparam logic [7:0] FMT_TYPE_IORD = 8'h02;
  localparam logic [7:0] FMT_TYPE_IOWR = 8'h42;
  localparam logic [7:0] FMT_TYPE_CFGRD0 = 8'h04;
  localparam logic [7:0] FMT_TYPE_CFGWR0 = 8'h44;
  localparam logic [7:0] FMT_TYPE_CFGRD1 = 8'h05;
  localparam logic [7:0] FMT_TYPE_CFGWR1 = 8'h45;
  localparam logic [7:0] FMT_TYPE_CPL = 8'h0A;
  localparam logic [7:0] FMT_TYPE_CPLD = 8'h4A;
  localparam logic [7:0] FMT_TYPE_CPLLK = 8'h0B;
  localparam logic [7:0] FMT_TYPE_CPLDLK = 8'h4B;

  // Completion status
  typedef enum logic [2:0] {
    CPL_SC  = 3'b000,
    CPL_UR  = 3'b001,
    CPL_CRS = 3'b010,
    CPL_CA  = 3'b100
  } cpl_status_e;

  // Max payload and read request encodings
  typedef enum logic [2:0] {
    SIZE_128  = 3'd0,
    SIZE_256  = 3'd1,
    SIZE_512  = 3'd2,
    SIZE_1024 = 3'd3,
    SIZE_2048 = 3'd4,
    SIZE_4096 = 3'd5
  } size_code_e;

  // Decoded request kind
  typedef enum logic [2:0] {
    KIND_MWR = 3'd0,
    KIND_MRD = 3'd1,
    KIND_CPL = 3'd2,
    KIND_OTHER_POSTED = 3'd3,
    KIND_OTHER_NP = 3'd4,
    KIND_MALFORMED = 3'd5
  } kind_e;

  // Window that a request hit
  typedef enum logic [2:0] {
    WIN_REGS = 3'd0,
    WIN_DIRECT0 = 3'd1,
    WIN_DIRECT1 = 3'd2,
    WIN_LUT = 3'd3,
    WIN_META = 3'd4,
    WIN_NONE = 3'd7
  } window_e;

  // Request outcome, set by rx_parse and xlate
  typedef enum logic [3:0] {
    VERDICT_FORWARD = 4'd0,
    VERDICT_MALFORMED = 4'd1,
    VERDICT_UNSUPPORTED = 4'd2,
    VERDICT_WINDOW_MISS = 4'd3,
    VERDICT_SEGMENT_MISS = 4'd4,
    VERDICT_ACCESS_DENIED = 4'd5,
    VERDICT_REQUESTER_DENIED = 4'd6,
    VERDICT_SEALED = 4'd7,
    VERDICT_METADATA = 4'd8,
    VERDICT_REGISTER = 4'd9,
    VERDICT_NOT_SEALED = 4'd10
  } verdict_e;

  // Normalized request header
  typedef struct packed {
    kind_e               kind;
    logic [2:0]          tc;
    logic [2:0]          attr;
    logic                poisoned;
    logic [LENGTH_W-1:0] length_dw;
    bdf_t                requester_id;
    logic [7:0]          tag;
    logic [3:0]          last_be;
    logic [3:0]          first_be;
    logic [ADDR_W-1:2]   address;
  } gva_req_hdr_t;

  // Request descriptor, valid with the sop beat
  typedef struct packed {
    gva_req_hdr_t              hdr;
    logic [BAR_W-1:0]          bar;
    window_e                   window;
    verdict_e                  verdict;
    logic [SEGMENT_W-1:0]      segment;
    logic                      sealed;
    context_t                  context_id;
    logic [RECORD_INDEX_W-1:0] record_index;
    pnum_t                     pnum;
    logic                      last;
    logic                      marker;
    logic                      internal;
  } gva_desc_t;

  // Completion header
  typedef struct packed {
    cpl_status_e             status;
    logic                    bcm;
    logic [BYTE_COUNT_W-1:0] byte_count;
    bdf_t                    completer_id;
    bdf_t                    requester_id;
    logic [7:0]              tag;
    logic [LOWER_ADDR_W-1:0] lower_addr;
    logic [LENGTH_W-1:0]     length_dw;
    logic [2:0]              tc;
    logic [2:0]              attr;
    logic                    poisoned;
    logic                    with_data;
  } gva_cpl_hdr_t;

  // Completion descriptor, valid with the sop beat
  typedef struct packed {
    gva_cpl_hdr_t hdr;
    pnum_t        stamp;
  } gva_cpl_desc_t;

  // Single-transfer completion made inside the bridge
  typedef struct packed {
    gva_cpl_hdr_t hdr;
    pnum_t        stamp;
    logic [63:0]  data;
  } gva_local_cpl_t;

  // Register access from BAR0
  typedef struct packed {
    logic                  write;
    logic [REG_ADDR_W-1:2] dw_addr;
    logic [1:0]            length_dw;
    logic [3:0]            first_be;
    logic [3:0]            last_be;
    logic [63:0]           data;
    bdf_t                  requester_id;
    logic [7:0]            tag;
    logic [2:0]            tc;
    logic [2:0]            attr;
    logic [1:0]            lower_addr_dw;
    pnum_t                 stamp;
  } gva_reg_req_t;

  // Interrupt request
  typedef struct packed {
    logic [VECTOR_W-1:0] vector;
    pnum_t               stamp;
  } gva_irq_t;

  // Link partner credits on one TX stream
  typedef struct packed {
    logic [HDR_CREDIT_W-1:0] limit;
    logic [HDR_CREDIT_W-1:0] own_consumed;
    logic infinite;
  } gva_hdr_credit_t;

  typedef struct packed {
    logic [DATA_CREDIT_W-1:0] limit;
    logic [DATA_CREDIT_W-1:0] own_consumed;
    logic infinite;
  } gva_data_credit_t;

  typedef struct packed {
    gva_hdr_credit_t  ph;
    gva_data_credit_t pd;
    gva_hdr_credit_t  nph;
    gva_data_credit_t npd;
    gva_hdr_credit_t  cplh;
    gva_data_credit_t cpld;
  } gva_tx_credit_t;

  // Receive credit release
  typedef struct packed {
    logic                     ph_valid;
    logic [HDR_CREDIT_W-1:0]  ph_count;
    logic                     pd_valid;
    logic [DATA_CREDIT_W-1:0] pd_count;
    logic                     nph_valid;
    logic [HDR_CREDIT_W-1:0]  nph_count;
    logic                     npd_valid;
    logic [DATA_CREDIT_W-1:0] npd_count;
  } gva_rx_credit_t;

  // Controller status
  typedef struct packed {
    logic       link_up;
    logic       bus_master_enable;
    bdf_t       bdf;
    size_code_e max_payload;
    size_code_e max_read_request;
  } gva_link_status_t;

  // Direct window setting
  typedef struct packed {
    logic                     enable;
    logic [WINDOW_LOG2_W-1:0] size_log2;
    logic [ADDR_W-1:0]        base;
  } gva_window_cfg_t;

  // Translation setting of one side
  typedef struct packed {
    gva_window_cfg_t          direct0;
    gva_window_cfg_t          direct1;
    logic                     lut_enable;
    logic [WINDOW_LOG2_W-1:0] lut_size_log2;
    logic                     requester_check;
    logic [ADDR_W-1:0]        metadata_base;
    logic [WINDOW_LOG2_W-1:0] metadata_size_log2;
  } gva_xlate_cfg_t;

  // LUT segment: control in reset flops, base in RAM
  typedef struct packed {
    logic     valid;
    logic     sealed;
    logic     read_enable;
    logic     write_enable;
    context_t context_id;
  } gva_segment_ctl_t;

  typedef logic [ADDR_W-1:12] gva_segment_base_t;

  // Requester-ID table entry
  typedef struct packed {
    logic valid;
    logic read_enable;
    logic write_enable;
    bdf_t requester_id;
  } gva_requester_t;

  // Table access to xlate
  typedef enum logic [1:0] {
    TABLE_SEGMENT_CTL = 2'd0,
    TABLE_SEGMENT_BASE_LO = 2'd1,
    TABLE_SEGMENT_BASE_HI = 2'd2,
    TABLE_REQUESTER = 2'd3
  } table_e;

  typedef struct packed {
    logic        write;
    table_e      table_id;
    logic [5:0]  index;
    logic [31:0] data;
  } gva_table_req_t;

  // Counted events of one side
  typedef enum int unsigned {
    EVENT_MALFORMED = 0,
    EVENT_UNSUPPORTED_POSTED = 1,
    EVENT_UR_SENT = 2,
    EVENT_REQUESTER_DENIED = 3,
    EVENT_SEALED_DROP = 4,
    EVENT_POISON_DROP = 5,
    EVENT_LINK_DOWN_DROP = 6,
    EVENT_UNEXPECTED_CPL = 7,
    EVENT_CPL_TIMEOUT = 8,
    EVENT_CPL_ERROR = 9,
    EVENT_HOLD_TIMEOUT = 10,
    EVENT_TAG_FAIL = 11,
    EVENT_REPLAY = 12,
    EVENT_HOLD_FULL_DROP = 13,
    EVENT_ZEROIZE_DISCARD = 14,
    EVENT_REGISTER_UNSUPPORTED = 15
  } event_e;

  localparam int unsigned NUM_EVENTS = 16;
  typedef logic [NUM_EVENTS-1:0] gva_events_t;

  // First-error log entry
  typedef struct packed {
    logic              valid;
    logic [3:0]        cause;
    logic [DATA_W-1:0] header;
  } gva_error_log_t;

  // Compare posted numbers across wrap
  function automatic logic pnum_reached(pnum_t done_next, pnum_t stamp);
    pnum_t distance;
    distance = done_next - stamp;
    return !distance[PNUM_W-1];
  endfunction

  // Convert a size code to bytes, clamped to what the bridge carries
  function automatic logic [12:0] size_code_bytes(size_code_e code);
    case (code)
      SIZE_128:  return 13'd128;
      SIZE_256:  return 13'd256;
      SIZE_512:  return 13'd512;
      SIZE_1024: return 13'd1024;
      SIZE_2048: return 13'd2048;
      default:   return 13'd4096;
    endcase
  endfunction

endpackage
