// Copy engine progress of the descriptors in flight
module gva_copy_slots
  import gva_pkg::*;
  import gva_copy_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Reports of the paths
    input logic          rxp_copy_refuse_valid,
    input copy_tag_t     rxp_copy_refuse_tag,
    input verdict_e      rxp_copy_refuse_verdict,
    input logic          rxp_copy_refuse_write,
    input logic          seal_copy_outcome_valid,
    input copy_tag_t     seal_copy_outcome_tag,
    input copy_outcome_e seal_copy_outcome,
    input logic          txo_copy_meta_valid,
    input copy_tag_t     txo_copy_meta_tag,
    input logic          txo_copy_meta_flushed,

    // Records accounted by the completion paths
    input copy_account_t spill_account,
    input copy_account_t fill_write_account,
    input copy_account_t fill_abort_account,
    input copy_account_t start_account,

    // Requests issued
    input logic             issue_fire,
    input copy_slot_t       issue_slot,
    input copy_low_t        issue_low,
    input logic       [4:0] issue_count,

    // Slot changes of the ring
    input logic       retire_valid,
    input copy_slot_t retire_slot,
    input logic       flush,

    // Fields of the fetched descriptors
    input copy_records_t                           slot_length    [COPY_SLOTS],
    input logic          [COPY_PAGE_RECORDS_W-1:0] slot_page_start[COPY_SLOTS],

    // Progress toward the ring and the paths
    output copy_slot_view_t                 slot_view       [COPY_SLOTS],
    output logic                            slot_idle       [COPY_SLOTS],
    output copy_cause_e                     slot_fail_cause [COPY_SLOTS],
    output copy_records_t                   slot_fail_record[COPY_SLOTS],
    output logic            [COPY_SPAN-1:0] slot_tags       [COPY_SLOTS],
    output logic                            fail_seen,
    output logic                            record_spilled
);

  localparam int unsigned NUM_SOURCES = 7;
  localparam int unsigned SOURCE_REFUSE = 0;
  localparam int unsigned SOURCE_OUTCOME = 1;
  localparam int unsigned SOURCE_META = 2;
  localparam int unsigned SOURCE_SPILL = 3;
  localparam int unsigned SOURCE_FILL_WRITE = 4;
  localparam int unsigned SOURCE_FILL_ABORT = 5;
  localparam int unsigned SOURCE_START = 6;
  localparam int unsigned OUTSTANDING_W = 9;

  logic                                 refuse_valid_q;
  copy_tag_fields_t                     refuse_tag_q;
  verdict_e                             refuse_verdict_q;
  logic                                 refuse_write_q;
  logic                                 outcome_valid_q;
  copy_tag_fields_t                     outcome_tag_q;
  copy_outcome_e                        outcome_q;
  logic                                 meta_valid_q;
  copy_tag_fields_t                     meta_tag_q;
  logic                                 meta_flushed_q;
  copy_account_t                        refuse_account;
  copy_account_t                        outcome_account;
  copy_account_t                        meta_account;
  copy_account_t                        spill_account_q;
  copy_account_t                        fill_abort_account_q;
  copy_account_t                        accounts             [NUM_SOURCES];
  copy_records_t                        issued_q             [ COPY_SLOTS];
  logic             [OUTSTANDING_W-1:0] outstanding_q        [ COPY_SLOTS];
  copy_cause_e                          fail_cause_q         [ COPY_SLOTS];
  copy_records_t                        fail_record_q        [ COPY_SLOTS];
  logic             [    COPY_SPAN-1:0] tags_q               [ COPY_SLOTS];
  logic                                 record_spilled_q;

  // Register the reports, and the failed completions whose record takes a long path to find
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_valid_q       <= 1'b0;
      refuse_tag_q         <= '0;
      refuse_verdict_q     <= VERDICT_FORWARD;
      refuse_write_q       <= 1'b0;
      outcome_valid_q      <= 1'b0;
      outcome_tag_q        <= '0;
      outcome_q            <= OUTCOME_SEALED;
      meta_valid_q         <= 1'b0;
      meta_tag_q           <= '0;
      meta_flushed_q       <= 1'b0;
      spill_account_q      <= '0;
      fill_abort_account_q <= '0;
    end else begin
      refuse_valid_q       <= rxp_copy_refuse_valid;
      refuse_tag_q         <= rxp_copy_refuse_tag;
      refuse_verdict_q     <= rxp_copy_refuse_verdict;
      refuse_write_q       <= rxp_copy_refuse_write;
      outcome_valid_q      <= seal_copy_outcome_valid;
      outcome_tag_q        <= seal_copy_outcome_tag;
      outcome_q            <= seal_copy_outcome;
      meta_valid_q         <= txo_copy_meta_valid;
      meta_tag_q           <= txo_copy_meta_tag;
      meta_flushed_q       <= txo_copy_meta_flushed;
      spill_account_q      <= spill_account;
      fill_abort_account_q <= fill_abort_account;
    end
  end

  // Views used to find the record of a tag
  for (genvar slot = 0; slot < COPY_SLOTS; slot++) begin : gen_view
    assign slot_view[slot].issued = issued_q[slot];
    assign slot_view[slot].length = slot_length[slot];
    assign slot_view[slot].page_start = slot_page_start[slot];
  end

  // Turn a refusal into records, a whole read for fill
  always_comb begin
    copy_slot_view_t                  view;
    logic            [COPY_INDEX_W:0] read;
    copy_records_t                    start;
    copy_records_t                    stop;
    view = slot_view[refuse_tag_q.slot];
    read = fill_read(view.page_start, view.issued, refuse_tag_q.low);
    start = fill_start(view.page_start, read);
    stop = fill_end(view.page_start, view.length, read);
    refuse_account = '0;
    refuse_account.valid = refuse_valid_q && (refuse_tag_q.kind != COPY_TAG_FETCH) &&
        (refuse_write_q == (refuse_tag_q.kind == COPY_TAG_SPILL));
    refuse_account.slot = refuse_tag_q.slot;
    refuse_account.low = refuse_tag_q.low;
    refuse_account.release_tag = 1'b1;
    refuse_account.fail = 1'b1;
    refuse_account.cause = refuse_cause(refuse_verdict_q);
    if (refuse_tag_q.kind == COPY_TAG_SPILL) begin
      refuse_account.count  = 5'd1;
      refuse_account.record = spill_record(view.issued, refuse_tag_q.low);
    end else begin
      refuse_account.count  = 5'(stop - start);
      refuse_account.record = start;
    end
  end

  // Turn an outcome into a record, which a seal leaves open for its metadata report
  always_comb begin
    outcome_account = '0;
    outcome_account.valid = outcome_valid_q && (outcome_tag_q.kind == COPY_TAG_SPILL) &&
        (outcome_q != OUTCOME_SEALED);
    outcome_account.slot = outcome_tag_q.slot;
    outcome_account.low = outcome_tag_q.low;
    outcome_account.release_tag = 1'b1;
    outcome_account.count = 5'd1;
    outcome_account.fail = 1'b1;
    outcome_account.record = spill_record(issued_q[outcome_tag_q.slot], outcome_tag_q.low);
    case (outcome_q)
      OUTCOME_NO_KEY, OUTCOME_DISCARDED: outcome_account.cause = COPY_CAUSE_NO_KEY;
      OUTCOME_QUARANTINE:                outcome_account.cause = COPY_CAUSE_QUARANTINE;
      OUTCOME_EXHAUSTED:                 outcome_account.cause = COPY_CAUSE_EXHAUSTED;
      OUTCOME_LINK_DOWN:                 outcome_account.cause = COPY_CAUSE_LINK_DOWN;
      default:                           outcome_account.cause = COPY_CAUSE_MALFORMED;
    endcase
  end

  // Turn a metadata report into a record
  always_comb begin
    meta_account = '0;
    meta_account.valid = meta_valid_q && (meta_tag_q.kind == COPY_TAG_SPILL);
    meta_account.slot = meta_tag_q.slot;
    meta_account.low = meta_tag_q.low;
    meta_account.release_tag = 1'b1;
    meta_account.count = 5'd1;
    meta_account.fail = meta_flushed_q;
    meta_account.cause = meta_flushed_q ? COPY_CAUSE_LINK_DOWN : COPY_CAUSE_NONE;
    meta_account.record = spill_record(issued_q[meta_tag_q.slot], meta_tag_q.low);
  end

  assign accounts[SOURCE_REFUSE] = refuse_account;
  assign accounts[SOURCE_OUTCOME] = outcome_account;
  assign accounts[SOURCE_META] = meta_account;
  assign accounts[SOURCE_SPILL] = spill_account_q;
  assign accounts[SOURCE_FILL_WRITE] = fill_write_account;
  assign accounts[SOURCE_FILL_ABORT] = fill_abort_account_q;
  assign accounts[SOURCE_START] = start_account;

  // Update each slot with every source that hit it
  for (genvar slot = 0; slot < COPY_SLOTS; slot++) begin : gen_slot
    logic          [  NUM_SOURCES-1:0] hit;
    logic          [              2:0] single_count;
    logic          [OUTSTANDING_W-1:0] done_count;
    copy_cause_e                       cause_next;
    copy_records_t                     record_next;
    logic          [    COPY_SPAN-1:0] tags_next;

    // Count the records ended, adding only the two sources that end more than one
    // The outcome, metadata and failed spill read end one record each, a fill write at most one,
    // and a start none.
    always_comb begin
      for (int source = 0; source < NUM_SOURCES; source++) begin
        hit[source] = accounts[source].valid && (accounts[source].slot == copy_slot_t'(slot));
      end
      single_count = 3'(hit[SOURCE_OUTCOME]) + 3'(hit[SOURCE_META]) + 3'(hit[SOURCE_SPILL]) +
          3'(hit[SOURCE_FILL_WRITE] && accounts[SOURCE_FILL_WRITE].count[0]);
      done_count = OUTSTANDING_W'(single_count) +
          (hit[SOURCE_REFUSE] ? OUTSTANDING_W'(accounts[SOURCE_REFUSE].count) : '0) +
          (hit[SOURCE_FILL_ABORT] ? OUTSTANDING_W'(accounts[SOURCE_FILL_ABORT].count) : '0);
    end

    always_comb begin
      cause_next  = fail_cause_q[slot];
      record_next = fail_record_q[slot];
      tags_next   = tags_q[slot];
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (hit[source]) begin
          if (accounts[source].release_tag) begin
            tags_next[accounts[source].low] = 1'b0;
          end
          if (accounts[source].fail && ((cause_next == COPY_CAUSE_NONE) ||
                                        (accounts[source].record < record_next))) begin
            cause_next  = accounts[source].cause;
            record_next = accounts[source].record;
          end
        end
      end
      if (issue_fire && (issue_slot == copy_slot_t'(slot))) begin
        tags_next[issue_low] = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issued_q[slot]      <= '0;
        outstanding_q[slot] <= '0;
        fail_cause_q[slot]  <= COPY_CAUSE_NONE;
        fail_record_q[slot] <= '0;
        tags_q[slot]        <= '0;
      end else if (flush || (retire_valid && (retire_slot == copy_slot_t'(slot)))) begin
        issued_q[slot]      <= '0;
        outstanding_q[slot] <= '0;
        fail_cause_q[slot]  <= COPY_CAUSE_NONE;
        fail_record_q[slot] <= '0;
        tags_q[slot]        <= '0;
      end else begin
        if (issue_fire && (issue_slot == copy_slot_t'(slot))) begin
          issued_q[slot] <= issued_q[slot] + copy_records_t'(issue_count);
          outstanding_q[slot] <= outstanding_q[slot] + OUTSTANDING_W'(issue_count) - done_count;
        end else begin
          outstanding_q[slot] <= outstanding_q[slot] - done_count;
        end
        fail_cause_q[slot]  <= cause_next;
        fail_record_q[slot] <= record_next;
        tags_q[slot]        <= tags_next;
      end
    end

    assign slot_idle[slot] = (outstanding_q[slot] == '0);
    assign slot_fail_cause[slot] = fail_cause_q[slot];
    assign slot_fail_record[slot] = fail_record_q[slot];
    assign slot_tags[slot] = tags_q[slot];
  end

  // Tell the ring of failures and count records sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_spilled_q <= 1'b0;
    end else begin
      record_spilled_q <= meta_account.valid && !meta_account.fail;
    end
  end

  always_comb begin
    fail_seen = 1'b0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      fail_seen = fail_seen || (accounts[source].valid && accounts[source].fail);
    end
  end
  assign record_spilled = record_spilled_q;

endmodule
