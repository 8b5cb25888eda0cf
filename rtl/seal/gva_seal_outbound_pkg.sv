// Outbound sealing stage types
package gva_seal_outbound_pkg;

  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_ghash_pkg::gva_ghash_key_t;

  // Queue sizes
  localparam int unsigned OUT_ENTRIES = 16;
  localparam int unsigned OUT_ENTRY_W = $clog2(OUT_ENTRIES);
  localparam int unsigned OUT_BEATS = 64;
  localparam int unsigned OUT_KEYSTREAM = 32;

  // Pieces and records in 64-byte chunks
  localparam int unsigned OUT_CHUNK_W = 3;

  typedef logic [OUT_ENTRY_W:0] out_entry_ptr_t;
  typedef logic [OUT_ENTRY_W-1:0] out_entry_t;

  // Record starts are numbered per context modulo the queue depth. At most OUT_ENTRIES - 1
  // entries follow a queued one, so two queued records of one context never share a number.
  localparam int unsigned OUT_RECORD_NUMBER_W = OUT_ENTRY_W;
  typedef logic [OUT_RECORD_NUMBER_W-1:0] out_record_number_t;

  // Outcome of a sealed TLP
  typedef enum logic [1:0] {
    OUTCOME_SEAL        = 2'd0,
    OUTCOME_SEALED_DROP = 2'd1,
    OUTCOME_POISON_DROP = 2'd2,
    OUTCOME_DISCARD     = 2'd3
  } out_outcome_e;

  // Sealed-path event of a drop
  typedef enum logic [1:0] {
    SEC_NONE        = 2'd0,
    SEC_NO_KEY      = 2'd1,
    SEC_EXHAUSTED   = 2'd2,
    SEC_QUARANTINED = 2'd3
  } out_sec_cause_e;

  // Rule check made on arrival
  typedef struct packed {
    logic [RECORD_INDEX_W-1:0] record_index;
    logic                      rule_break;
    logic                      poisoned;
    logic [OUT_CHUNK_W-1:0]    first_chunk;
    logic [OUT_CHUNK_W-1:0]    end_chunk;
  } out_check_t;

  // Decision of a sealed TLP
  typedef struct packed {
    out_outcome_e    outcome;
    out_sec_cause_e  sec_cause;
    logic            new_record;
    logic            final_piece;
    epoch_t          epoch;
    record_counter_t counter;
  } out_verdict_t;

  // Open record of a context
  typedef struct packed {
    logic [RECORD_INDEX_W-1:0] record_index;
    epoch_t                    epoch;
    record_counter_t           counter;
    gva_ghash_key_t            hash_key;
  } out_record_t;

  // Keystream fields of a context's open record
  typedef struct packed {
    logic            slot;
    record_counter_t counter;
    salt_t           salt;
  } out_issue_t;

endpackage
