// Read path types
package gva_read_pkg;

  import gva_pkg::*;

  localparam int unsigned SLOT_BYTES = 256;
  localparam int unsigned LINE_INDEX_W = $clog2(SLOT_BYTES / DATA_BYTES);
  localparam int unsigned PAGE_W = 12;
  localparam int unsigned SLOT_OFFSET_W = $clog2(SLOT_BYTES);

  typedef logic [TAG_INDEX_W-1:0] tag_index_t;
  typedef logic [TAG_GEN_W-1:0] tag_gen_t;

  // Tag fields set when a sub-request is issued
  typedef struct packed {
    tag_index_t request;
    logic       detached;
    logic       last;
    logic       straddle;
    logic       head;
  } gva_tag_issue_t;

  // One line written into the completion store
  typedef struct packed {
    tag_index_t              slot;
    logic [LINE_INDEX_W-1:0] line;
    logic [DATA_W-1:0]       data;
  } gva_line_write_t;

  // Fields of the original request read back for each completion
  typedef struct packed {
    bdf_t            requester_id;
    logic [7:0]      tag;
    logic [2:0]      tc;
    logic [2:0]      attr;
    logic [PAGE_W:0] byte_end;
  } gva_read_origin_t;

  // One completion to build: a data piece of a slot, or a status-only end
  typedef struct packed {
    logic              status_only;
    cpl_status_e       status;
    logic              poisoned;
    tag_index_t        slot;
    logic [PAGE_W-1:0] start;
    logic [PAGE_W:0]   stop;
    pnum_t             stamp;
  } gva_read_job_t;

endpackage
