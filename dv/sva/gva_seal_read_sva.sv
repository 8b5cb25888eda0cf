// Sealed-read verifier checker

module gva_seal_read_sva
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_read_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_aes_pkg::aes_rsp_t;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned TAG_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1,
    localparam int unsigned CONTEXT_BITS = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1,
    localparam int unsigned LINE_DEPTH = 16,
    localparam int unsigned LINE_PTR_W = $clog2(LINE_DEPTH),
    localparam int unsigned PREP_DEPTH = 4,
    localparam int unsigned PREP_PTR_W = $clog2(PREP_DEPTH)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               npt_rd_record_valid,
    input gva_rd_record_t                     npt_rd_record,
    input logic                               rd_npt_record_ready,
    input logic                               npt_rd_line_valid,
    input gva_rd_line_t                       npt_rd_line,
    input logic                               rd_npt_line_ready,
    input logic                               rd_npt_result_valid,
    input gva_rd_result_t                     rd_npt_result,
    input logic                               npt_rd_result_ready,
    input logic                               npt_rd_release_valid,
    input tag_index_t                         npt_rd_release_tag,
    input logic            [    NUM_TAGS-1:0] rd_npt_busy,
    input logic                               rd_keys_lookup_valid,
    input logic                               keys_rd_lookup_ready,
    input gva_key_lookup_t                    rd_keys_lookup,
    input logic                               keys_rd_result_valid,
    input logic                               rd_aes_req_valid,
    input logic                               aes_rd_req_ready,
    input aes_req_t                           rd_aes_req,
    input logic                               aes_rd_rsp_valid,
    input aes_rsp_t                           aes_rd_rsp,
    input logic            [NUM_CONTEXTS-1:0] keys_seal_zeroize,

    // Hash stage
    input logic                  line_push,
    input logic                  line_pop,
    input logic [  LINE_PTR_W:0] line_write,
    input logic [  LINE_PTR_W:0] line_read,
    input logic [       TAG_W:0] line_pushed,
    input logic [       TAG_W:0] line_head,
    input logic [       TAG_W:0] line_next,
    input logic                  hash_load_data,
    input logic [     TAG_W-1:0] hash_load_tag,
    input logic                  length_sent,
    input logic                  length_save,
    input logic                  length_saved,
    input logic [     TAG_W-1:0] length_saved_tag,
    input logic                  ekj0_write,
    input logic [     TAG_W-1:0] ekj0_write_tag,
    input logic                  issue_valid,
    input logic [     TAG_W-1:0] issue_tag,
    input logic                  engine_valid    [         2],
    input logic [     TAG_W-1:0] engine_tag      [         2],
    input logic [     TAG_W-1:0] prep_tags       [PREP_DEPTH],
    input logic [PREP_DEPTH-1:0] prep_released,
    input logic [  PREP_PTR_W:0] prep_write,
    input logic [  PREP_PTR_W:0] prep_read,
    input logic                  zeroize_busy
);

  localparam int unsigned COUNT_W = 6;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic record_fire;
  logic result_fire;
  logic lookup_fire;
  logic aes_fire;
  logic result_released;

  assign record_fire = npt_rd_record_valid && rd_npt_record_ready;
  assign result_fire = rd_npt_result_valid && npt_rd_result_ready;
  assign lookup_fire = rd_keys_lookup_valid && keys_rd_lookup_ready;
  assign aes_fire = rd_aes_req_valid && aes_rd_req_ready;
  assign result_released = npt_rd_release_valid && (npt_rd_release_tag == rd_npt_result.tag);

  // Handshakes hold their offer until it is taken
  a_record_hold :
  assert property (npt_rd_record_valid && !rd_npt_record_ready |=> npt_rd_record_valid && $stable(
      npt_rd_record
  ));
  a_line_hold :
  assert property (npt_rd_line_valid && !rd_npt_line_ready |=> npt_rd_line_valid && $stable(
      npt_rd_line
  ));
  a_lookup_hold :
  assert property (rd_keys_lookup_valid && !keys_rd_lookup_ready |=>
                   rd_keys_lookup_valid && $stable(
      rd_keys_lookup
  ));
  a_aes_hold :
  assert property (rd_aes_req_valid && !aes_rd_req_ready |=> rd_aes_req_valid && $stable(
      rd_aes_req
  ));

  // A result stays offered until taken, unless its record is released
  a_result_hold :
  assert property (rd_npt_result_valid && !npt_rd_result_ready && !result_released |=>
                   rd_npt_result_valid && $stable(
      rd_npt_result
  ));

  // Lookup results come back in order, one at a time, each for the record taken last
  logic       lookup_open_q;
  tag_index_t lookup_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_open_q <= 1'b0;
    end else if (lookup_fire) begin
      lookup_open_q <= 1'b1;
    end else if (keys_rd_result_valid) begin
      lookup_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_tag_q <= '0;
    end else if (record_fire) begin
      lookup_tag_q <= npt_rd_record.tag;
    end
  end

  a_take_after_lookup :
  assert property (record_fire |-> !lookup_open_q && !rd_keys_lookup_valid);

  a_lookup_result_expected :
  assert property (keys_rd_result_valid |-> lookup_open_q);

  a_one_lookup :
  assert property (lookup_open_q && !keys_rd_result_valid |-> !lookup_fire);

  // Per-tag records, results and engine work
  logic [NUM_TAGS-1:0] open_q;
  logic [NUM_TAGS-1:0] owed_q;
  logic [ COUNT_W-1:0] aes_count_q[NUM_TAGS];

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : gen_tag
    logic start_here;
    logic release_here;
    logic result_here;
    logic aes_issue_here;
    logic aes_return_here;

    assign start_here = record_fire && (npt_rd_record.tag == tag_index_t'(tag));
    assign release_here = npt_rd_release_valid && (npt_rd_release_tag == tag_index_t'(tag));
    assign result_here = result_fire && (rd_npt_result.tag == tag_index_t'(tag));
    assign aes_issue_here = aes_fire && (rd_aes_req.tag[TAG_INDEX_W-1:0] == tag_index_t'(tag));
    assign aes_return_here = aes_rd_rsp_valid &&
        (aes_rd_rsp.tag[TAG_INDEX_W-1:0] == tag_index_t'(tag));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[tag] <= 1'b0;
        owed_q[tag] <= 1'b0;
        aes_count_q[tag] <= '0;
      end else begin
        if (start_here) begin
          open_q[tag] <= 1'b1;
        end else if (release_here) begin
          open_q[tag] <= 1'b0;
        end
        if (start_here) begin
          owed_q[tag] <= 1'b1;
        end else if (result_here || release_here) begin
          owed_q[tag] <= 1'b0;
        end
        aes_count_q[tag] <= aes_count_q[tag] + COUNT_W'(aes_issue_here) - COUNT_W'(aes_return_here);
      end
    end

    // A record starts only on an idle tag, and gets at most one result
    a_start_idle :
    assert property (start_here |-> !rd_npt_busy[tag]);
    a_result_owed :
    assert property (result_here |-> owed_q[tag]);

    // Busy from the start until the release and while the engines hold work of the tag
    a_busy_open :
    assert property (open_q[tag] |-> rd_npt_busy[tag]);
    a_busy_aes :
    assert property (aes_count_q[tag] != '0 || aes_issue_here |-> rd_npt_busy[tag]);
    a_busy_lookup :
    assert property (lookup_open_q && lookup_tag_q == tag_index_t'(tag) |-> rd_npt_busy[tag]);
    a_aes_balanced :
    assert property (!aes_return_here || aes_count_q[tag] != '0);

    // A pass only once every keystream block of the record is in the buffer
    a_pass_after_keystream :
    assert property (result_here && rd_npt_result.pass |-> aes_count_q[tag] == '0);
  end

  // A pass only when no zeroize of the record's context came before the cycle its result was
  // formed in. A zeroize in the cycle of the record start or of the result is a race either
  // way.
  logic       [NUM_TAGS-1:0] zeroized_q;
  logic       [NUM_TAGS-1:0] zeroized_past_q;
  context_t                  record_context_q[NUM_TAGS];
  logic                      offer_valid_q;
  tag_index_t                offer_tag_q;
  logic                      offer_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_tag_q   <= '0;
    end else begin
      offer_valid_q <= rd_npt_result_valid && !npt_rd_result_ready;
      offer_tag_q   <= rd_npt_result.tag;
    end
  end

  assign offer_new = rd_npt_result_valid && !(offer_valid_q && (offer_tag_q == rd_npt_result.tag));

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : gen_zeroize
    logic start_here;

    assign start_here = record_fire && (npt_rd_record.tag == tag_index_t'(tag));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        zeroized_q[tag]       <= 1'b0;
        zeroized_past_q[tag]  <= 1'b0;
        record_context_q[tag] <= '0;
      end else begin
        if (start_here) begin
          zeroized_q[tag]       <= 1'b0;
          record_context_q[tag] <= npt_rd_record.context_id;
        end else if (keys_seal_zeroize[record_context_q[tag][CONTEXT_BITS-1:0]]) begin
          zeroized_q[tag] <= 1'b1;
        end
        zeroized_past_q[tag] <= zeroized_q[tag] && !start_here;
      end
    end
  end

  // No record starts while zeroized contexts wait to be taken
  a_no_start_in_zeroize :
  assert property (record_fire |-> !zeroize_busy);

  a_pass_before_zeroize :
  assert property (offer_new && rd_npt_result.pass |->
                   !zeroized_past_q[rd_npt_result.tag[TAG_W-1:0]]);

  // The hash stage's head line and the line behind it are the queued words
  logic [TAG_W:0] line_words_q[LINE_DEPTH];
  logic [LINE_PTR_W:0] line_count;

  assign line_count = line_write - line_read;

  always_ff @(posedge clk) begin
    if (line_push) begin
      line_words_q[line_write[LINE_PTR_W-1:0]] <= line_pushed;
    end
  end

  a_line_head :
  assert property (line_count != '0 |-> line_head == line_words_q[line_read[LINE_PTR_W-1:0]]);
  a_line_next :
  assert property (line_count > (LINE_PTR_W + 1)'(1) |->
                   line_next == line_words_q[LINE_PTR_W'(line_read[LINE_PTR_W-1:0] + 1'b1)]);
  a_line_pop :
  assert property (line_pop |-> line_count != '0);

  // Lines of a record go to the engine only after its L times H is saved, and its last line
  // only after E(K,J0) is in
  logic [NUM_TAGS-1:0] length_saved_q;
  logic [NUM_TAGS-1:0] ekj0_in_q;
  logic [NUM_TAGS-1:0] start_mask;

  assign start_mask = record_fire ? (NUM_TAGS'(1) << npt_rd_record.tag[TAG_W-1:0]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_saved_q <= '0;
      ekj0_in_q      <= '0;
    end else begin
      length_saved_q <= (length_saved_q & ~start_mask) |
          (length_saved ? (NUM_TAGS'(1) << length_saved_tag) : '0);
      ekj0_in_q <= (ekj0_in_q & ~start_mask) | (ekj0_write ? (NUM_TAGS'(1) << ekj0_write_tag) : '0);
    end
  end

  a_line_after_length :
  assert property (hash_load_data |-> length_saved_q[hash_load_tag]);
  a_last_after_ekj0 :
  assert property (hash_load_data && line_head[TAG_W] |-> ekj0_in_q[hash_load_tag]);

  // A tag stays busy while a line queued before its release, a preparation or a block in the
  // load stage or the engine belongs to it, so that none of them is taken for the tag's next
  // record. A line that arrives after the release of its tag is the tracker's to hold back.
  logic [LINE_DEPTH-1:0] line_orphan_q;

  for (genvar entry = 0; entry < LINE_DEPTH; entry++) begin : gen_line_busy
    logic [LINE_PTR_W-1:0] slot;
    logic                  release_here;

    assign slot = LINE_PTR_W'(line_read[LINE_PTR_W-1:0] + LINE_PTR_W'(entry));
    assign release_here = npt_rd_release_valid &&
        (npt_rd_release_tag[TAG_W-1:0] == line_words_q[entry][TAG_W-1:0]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_orphan_q[entry] <= 1'b0;
      end else if (line_push && (line_write[LINE_PTR_W-1:0] == LINE_PTR_W'(entry))) begin
        line_orphan_q[entry] <= npt_rd_release_valid &&
            (npt_rd_release_tag[TAG_W-1:0] == line_pushed[TAG_W-1:0]);
      end else if (release_here) begin
        line_orphan_q[entry] <= 1'b1;
      end
    end

    a_busy_line :
    assert property ((LINE_PTR_W + 1)'(entry) < line_count && line_orphan_q[slot] |->
                     rd_npt_busy[line_words_q[slot][TAG_W-1:0]]);
  end

  for (genvar entry = 0; entry < PREP_DEPTH; entry++) begin : gen_prep_busy
    logic [PREP_PTR_W-1:0] offset;
    assign offset = PREP_PTR_W'(entry) - prep_read[PREP_PTR_W-1:0];
    a_busy_prep :
    assert property ((PREP_PTR_W + 1)'(offset) < prep_write - prep_read && !prep_released[entry]
                     |-> rd_npt_busy[prep_tags[entry]]);
  end

  a_busy_issue :
  assert property (issue_valid |-> rd_npt_busy[issue_tag]);
  a_busy_engine_first :
  assert property (engine_valid[0] |-> rd_npt_busy[engine_tag[0]]);
  a_busy_engine_second :
  assert property (engine_valid[1] |-> rd_npt_busy[engine_tag[1]]);

  // Every L times H block is saved two cycles after it is issued, the cycle after it leaves
  // the first engine stage
  a_length_saved :
  assert property (length_sent |=> length_save);

endmodule

bind gva_seal_read gva_seal_read_sva #(
    .NUM_TAGS    (NUM_TAGS),
    .NUM_CONTEXTS(NUM_CONTEXTS)
) u_gva_seal_read_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .npt_rd_record_valid (npt_rd_record_valid),
    .npt_rd_record       (npt_rd_record),
    .rd_npt_record_ready (rd_npt_record_ready),
    .npt_rd_line_valid   (npt_rd_line_valid),
    .npt_rd_line         (npt_rd_line),
    .rd_npt_line_ready   (rd_npt_line_ready),
    .rd_npt_result_valid (rd_npt_result_valid),
    .rd_npt_result       (rd_npt_result),
    .npt_rd_result_ready (npt_rd_result_ready),
    .npt_rd_release_valid(npt_rd_release_valid),
    .npt_rd_release_tag  (npt_rd_release_tag),
    .rd_npt_busy         (rd_npt_busy),
    .rd_keys_lookup_valid(rd_keys_lookup_valid),
    .keys_rd_lookup_ready(keys_rd_lookup_ready),
    .rd_keys_lookup      (rd_keys_lookup),
    .keys_rd_result_valid(keys_rd_result_valid),
    .rd_aes_req_valid    (rd_aes_req_valid),
    .aes_rd_req_ready    (aes_rd_req_ready),
    .rd_aes_req          (rd_aes_req),
    .aes_rd_rsp_valid    (aes_rd_rsp_valid),
    .aes_rd_rsp          (aes_rd_rsp),
    .keys_seal_zeroize   (keys_seal_zeroize),
    .line_push           (u_hash.queue_push),
    .line_pop            (u_hash.queue_pop),
    .line_write          (u_hash.queue_write_q),
    .line_read           (u_hash.queue_read_q),
    .line_pushed         (u_hash.data_word),
    .line_head           (u_hash.head_q),
    .line_next           (u_hash.next_word),
    .hash_load_data      (u_hash.queue_pop && !u_hash.head_discard),
    .hash_load_tag       (u_hash.load_tag),
    .length_sent         (u_hash.engine_times_q[0]),
    .length_save         (ghash_rd_save_valid),
    .length_saved        (u_hash.times_save),
    .length_saved_tag    (u_hash.save_tag),
    .ekj0_write          (ekj0_write_valid),
    .ekj0_write_tag      (ekj0_write_tag),
    .issue_valid         (u_hash.issue_valid_q),
    .issue_tag           (u_hash.issue_tag_q),
    .engine_valid        (u_hash.engine_valid_q),
    .engine_tag          (u_hash.engine_tag_q),
    .prep_tags           (u_hash.prep_tag_q),
    .prep_released       (u_hash.prep_released_q),
    .prep_write          (u_hash.prep_write_q),
    .prep_read           (u_hash.prep_read_q),
    .zeroize_busy        (zeroize_busy)
);
