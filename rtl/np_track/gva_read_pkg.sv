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

  // Byte range of a sub-request within its 4 KiB page, read back when its data is sent
  typedef struct packed {
    logic [PAGE_W-SLOT_OFFSET_W-1:0] block;
    logic [SLOT_OFFSET_W-1:0]        start;
    logic [SLOT_OFFSET_W:0]          stop;
  } gva_piece_t;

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
    logic            internal;
  } gva_read_origin_t;

  // One completion to build: a data piece of a slot, or a status-only end
  typedef struct packed {
    logic              held;
    logic              sealed;
    logic              status_only;
    cpl_status_e       status;
    logic              bcm;
    logic              poisoned;
    tag_index_t        slot;
    logic [PAGE_W-1:0] start;
    logic [PAGE_W:0]   stop;
    pnum_t             stamp;
  } gva_read_job_t;

  // Sealed reads: metadata slots of the verifier and records per group
  localparam int unsigned META_SLOTS = 4;
  localparam int unsigned META_SLOT_W = $clog2(META_SLOTS);
  localparam int unsigned GROUP_RECORDS = 8;
  localparam int unsigned GROUP_POSITION_W = $clog2(GROUP_RECORDS);
  localparam int unsigned KEYSTREAM_ADDR_W = TAG_INDEX_W + LINE_INDEX_W;

  // Spacing of new sealed data reads while inbound records wait for verify: four cycles for each
  // hash block of a record (AAD and data) keep at least half of the inbound direction's GHASH
  // slots, which come every other cycle while the outbound direction hashes
  function automatic int unsigned verify_share_cycles(int unsigned record_bytes);
    return 4 * (1 + record_bytes / DATA_BYTES);
  endfunction

  // Spacing at the product record size, read by the read tracker's checker
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned VERIFY_SHARE_CYCLES = verify_share_cycles(RECORD_BYTES);
  /* verilator lint_on UNUSEDPARAM */

  // Sub-request kinds of the read tracker
  typedef enum logic [1:0] {
    READ_PLAIN = 2'd0,
    READ_META  = 2'd1,
    READ_DATA  = 2'd2
  } read_kind_e;

  // Record whose data read is being issued, handed to the sealed-read verifier
  typedef struct packed {
    tag_index_t                  tag;
    logic [META_SLOT_W-1:0]      meta_slot;
    logic [GROUP_POSITION_W-1:0] position;
    context_t                    context_id;
    logic [RECORD_INDEX_W-1:0]   record_index;
  } gva_rd_record_t;

  // Line of a metadata or data sub-request, seen as it is written into the completion store
  typedef struct packed {
    read_kind_e              kind;
    tag_index_t              tag;
    logic [META_SLOT_W-1:0]  meta_slot;
    logic [LINE_INDEX_W-1:0] line;
    logic [DATA_W-1:0]       data;
  } gva_rd_line_t;

  // Tag check outcome of one record
  typedef struct packed {
    tag_index_t tag;
    logic       pass;
  } gva_rd_result_t;

endpackage
