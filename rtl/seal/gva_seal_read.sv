// Sealed-read verifier
module gva_seal_read
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_read_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_aes_pkg::aes_rsp_t;
  import gva_ghash_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    // Read tracker
    input  logic                                  npt_rd_record_valid,
    input  gva_rd_record_t                        npt_rd_record,
    output logic                                  rd_npt_record_ready,
    input  logic                                  npt_rd_line_valid,
    input  gva_rd_line_t                          npt_rd_line,
    output logic                                  rd_npt_line_ready,
    output logic                                  rd_npt_result_valid,
    output gva_rd_result_t                        rd_npt_result,
    input  logic                                  npt_rd_result_ready,
    input  logic                                  npt_rd_release_valid,
    input  tag_index_t                            npt_rd_release_tag,
    output logic           [        NUM_TAGS-1:0] rd_npt_busy,
    input  logic                                  cpb_rd_keystream_read,
    input  logic           [KEYSTREAM_ADDR_W-1:0] cpb_rd_keystream_addr,
    output logic           [          DATA_W-1:0] rd_cpb_keystream_data,

    // Keys
    output logic                               rd_keys_lookup_valid,
    input  logic                               keys_rd_lookup_ready,
    output gva_key_lookup_t                    rd_keys_lookup,
    input  logic                               keys_rd_result_valid,
    input  gva_key_result_t                    keys_rd_result,
    output logic                               rd_keys_release_valid,
    output gva_slot_ref_t                      rd_keys_release,
    input  logic            [NUM_CONTEXTS-1:0] keys_seal_zeroize,
    input  logic            [NUM_CONTEXTS-1:0] ctx_quarantined,

    // AES engine
    output logic     rd_aes_req_valid,
    input  logic     aes_rd_req_ready,
    output aes_req_t rd_aes_req,
    input  logic     aes_rd_rsp_valid,
    input  aes_rsp_t aes_rd_rsp,

    // GHASH engine
    output logic               rd_ghash_blk_valid,
    output gva_ghash_out_blk_t rd_ghash_blk,
    input  logic               ghash_rd_blk_ready,
    output gva_ghash_key_t     rd_ghash_key,
    output gva_ghash_word_t    rd_ghash_ekj0,
    output gva_ghash_word_t    rd_ghash_expected_tag,
    output gva_ghash_word_t    rd_ghash_restore_state,
    input  logic               ghash_rd_result_valid,
    input  gva_ghash_result_t  ghash_rd_result,
    input  logic               ghash_rd_save_valid,
    input  gva_ghash_word_t    ghash_rd_save_state,

    // Events
    output gva_ctx_event_t rd_ctx_event,
    input  logic           ctx_rd_event_ready,
    output gva_events_t    rd_svc_events
);

  localparam int unsigned EVENT_DEPTH = 4;
  localparam int unsigned TAG_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;
  localparam int unsigned CONTEXT_BITS = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1;
  localparam int unsigned LINES = RECORD_BYTES / DATA_BYTES;
  localparam int unsigned LINE_W = (LINES > 1) ? $clog2(LINES) : 1;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [NUM_TAGS-1:0] tag_mask_t;
  typedef logic [CONTEXT_BITS-1:0] context_index_t;

  // Lowest set bit of a tag mask
  function automatic tag_t first_tag(tag_mask_t mask);
    tag_t index;
    index = '0;
    for (int tag = NUM_TAGS - 1; tag >= 0; tag--) begin
      if (mask[tag]) begin
        index = tag_t'(tag);
      end
    end
    return index;
  endfunction

  function automatic tag_mask_t tag_bit(logic valid, tag_t tag);
    return valid ? (tag_mask_t'(1) << tag) : '0;
  endfunction

  // Split the lines by kind
  logic line_fire;
  logic meta_line_valid;
  logic data_line_valid;

  assign line_fire = npt_rd_line_valid && rd_npt_line_ready;
  assign meta_line_valid = line_fire && (npt_rd_line.kind == READ_META);
  assign data_line_valid = line_fire && (npt_rd_line.kind == READ_DATA);

  // Record start, lookup and AES requests
  logic                          start_valid;
  tag_t                          start_tag;
  context_t                      start_context;
  logic     [RECORD_INDEX_W-1:0] start_record_index;
  logic                          record_write_valid;
  tag_t                          record_write_tag;
  logic     [       BLOCK_W-1:0] record_write_expected;
  logic                          epoch_write_valid;
  epoch_t                        epoch_write_data;
  logic                          lookup_done_valid;
  tag_t                          lookup_done_tag;
  logic                          lookup_done_ok;
  logic                          lookup_done_slot;
  context_t                      lookup_done_context;
  logic     [       BLOCK_W-1:0] lookup_done_h;
  logic     [       BLOCK_W-1:0] lookup_done_h_squared;
  logic                          ekj0_write_valid;
  tag_t                          ekj0_write_tag;
  logic     [       BLOCK_W-1:0] ekj0_write_data;
  logic                          keystream_write_valid;
  logic     [  TAG_W+LINE_W-1:0] keystream_write_addr;
  logic     [        DATA_W-1:0] keystream_write_data;
  logic                          response_bad_valid;
  tag_t                          response_tag;
  logic                          response_last_valid;
  logic                          response_open;
  tag_t                          response_open_tag;
  logic                          lookup_open;
  tag_t                          lookup_open_tag;
  logic                          prep_room;
  logic                          zeroize_busy;

  gva_seal_read_start #(
      .NUM_TAGS    (NUM_TAGS),
      .RECORD_BYTES(RECORD_BYTES)
  ) u_start (
      .clk                  (clk),
      .rst_n                (rst_n),
      .npt_rd_record_valid  (npt_rd_record_valid),
      .npt_rd_record        (npt_rd_record),
      .rd_npt_record_ready  (rd_npt_record_ready),
      .meta_line_valid      (meta_line_valid),
      .meta_line            (npt_rd_line),
      .prep_room            (prep_room),
      .zeroize_busy         (zeroize_busy),
      .rd_keys_lookup_valid (rd_keys_lookup_valid),
      .keys_rd_lookup_ready (keys_rd_lookup_ready),
      .rd_keys_lookup       (rd_keys_lookup),
      .keys_rd_result_valid (keys_rd_result_valid),
      .keys_rd_result       (keys_rd_result),
      .rd_aes_req_valid     (rd_aes_req_valid),
      .aes_rd_req_ready     (aes_rd_req_ready),
      .rd_aes_req           (rd_aes_req),
      .aes_rd_rsp_valid     (aes_rd_rsp_valid),
      .aes_rd_rsp           (aes_rd_rsp),
      .start_valid          (start_valid),
      .start_tag            (start_tag),
      .start_context        (start_context),
      .start_record_index   (start_record_index),
      .record_write_valid   (record_write_valid),
      .record_write_tag     (record_write_tag),
      .record_write_expected(record_write_expected),
      .epoch_write_valid    (epoch_write_valid),
      .epoch_write_data     (epoch_write_data),
      .lookup_done_valid    (lookup_done_valid),
      .lookup_done_tag      (lookup_done_tag),
      .lookup_done_ok       (lookup_done_ok),
      .lookup_done_slot     (lookup_done_slot),
      .lookup_done_context  (lookup_done_context),
      .lookup_done_h        (lookup_done_h),
      .lookup_done_h_squared(lookup_done_h_squared),
      .ekj0_write_valid     (ekj0_write_valid),
      .ekj0_write_tag       (ekj0_write_tag),
      .ekj0_write_data      (ekj0_write_data),
      .keystream_write_valid(keystream_write_valid),
      .keystream_write_addr (keystream_write_addr),
      .keystream_write_data (keystream_write_data),
      .response_bad_valid   (response_bad_valid),
      .response_tag         (response_tag),
      .response_last_valid  (response_last_valid),
      .response_open        (response_open),
      .response_open_tag    (response_open_tag),
      .lookup_open          (lookup_open),
      .lookup_open_tag      (lookup_open_tag)
  );

  // Keystream buffer, read by the completion buffer at {tag, line}
  gva_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(NUM_TAGS * LINES),
      .MACRO("fakeregfile_128x64")
  ) u_keystream (
      .clk(clk),
      .write_enable(keystream_write_valid),
      .write_addr(keystream_write_addr),
      .write_data(keystream_write_data),
      .read_enable(cpb_rd_keystream_read),
      .read_addr({cpb_rd_keystream_addr[LINE_INDEX_W+:TAG_W], cpb_rd_keystream_addr[LINE_W-1:0]}),
      .read_data(rd_cpb_keystream_data)
  );

  // Per-tag record state
  tag_mask_t      live_q;
  tag_mask_t      owed_q;
  tag_mask_t      release_due_q;
  tag_mask_t      checked_q;
  tag_mask_t      failed_q;
  tag_mask_t      aes_pending_q;
  tag_mask_t      live_d;
  tag_mask_t      owed_d;
  tag_mask_t      release_due_d;
  tag_mask_t      checked_d;
  tag_mask_t      failed_d;
  tag_mask_t      aes_pending_d;
  context_index_t context_q         [NUM_TAGS];
  tag_mask_t      dead;
  tag_mask_t      start_mask;
  tag_mask_t      release_mask;
  tag_mask_t      result_done_mask;
  tag_mask_t      result_load_mask;
  tag_mask_t      lookup_mask;
  tag_mask_t      lookup_fail_mask;
  tag_mask_t      check_mask;
  tag_mask_t      check_fail_mask;
  tag_mask_t      zeroize_hit;
  tag_mask_t      release_pick_mask;
  tag_mask_t      lookup_open_mask;
  tag_mask_t      settle_mask;
  tag_mask_t      hash_busy;
  tag_t           release_pick;
  logic           release_fire;
  tag_t           release_tag;

  // Lines, GHASH and tag check
  logic           lookup_done_live;
  logic           check_valid;
  tag_t           check_tag;
  logic           check_match;
  tag_t           check_next_tag;
  context_t       check_context;

  gva_seal_read_hash #(
      .NUM_TAGS    (NUM_TAGS),
      .RECORD_BYTES(RECORD_BYTES)
  ) u_hash (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .data_line_valid       (data_line_valid),
      .data_line             (npt_rd_line),
      .line_ready            (rd_npt_line_ready),
      .start_valid           (start_valid),
      .start_tag             (start_tag),
      .start_context         (start_context),
      .start_record_index    (start_record_index),
      .record_write_valid    (record_write_valid),
      .record_write_tag      (record_write_tag),
      .record_write_expected (record_write_expected),
      .epoch_write_valid     (epoch_write_valid),
      .epoch_write_data      (epoch_write_data),
      .lookup_done_valid     (lookup_done_valid),
      .lookup_done_tag       (lookup_done_tag),
      .lookup_done_ok        (lookup_done_ok),
      .lookup_done_h         (lookup_done_h),
      .lookup_done_h_squared (lookup_done_h_squared),
      .ekj0_write_valid      (ekj0_write_valid),
      .ekj0_write_tag        (ekj0_write_tag),
      .ekj0_write_data       (ekj0_write_data),
      .prep_room             (prep_room),
      .dead                  (dead),
      .lookup_open           (lookup_open),
      .lookup_open_tag       (lookup_open_tag),
      .aes_pending           (aes_pending_q),
      .response_open         (response_open),
      .response_open_tag     (response_open_tag),
      .lookup_done_live      (lookup_done_live),
      .release_valid         (release_fire),
      .release_tag           (release_tag),
      .rd_ghash_blk_valid    (rd_ghash_blk_valid),
      .rd_ghash_blk          (rd_ghash_blk),
      .ghash_rd_blk_ready    (ghash_rd_blk_ready),
      .rd_ghash_key          (rd_ghash_key),
      .rd_ghash_ekj0         (rd_ghash_ekj0),
      .rd_ghash_expected_tag (rd_ghash_expected_tag),
      .rd_ghash_restore_state(rd_ghash_restore_state),
      .ghash_rd_result_valid (ghash_rd_result_valid),
      .ghash_rd_result       (ghash_rd_result),
      .ghash_rd_save_valid   (ghash_rd_save_valid),
      .ghash_rd_save_state   (ghash_rd_save_state),
      .check_valid           (check_valid),
      .check_tag             (check_tag),
      .check_match           (check_match),
      .check_next_tag        (check_next_tag),
      .check_context         (check_context),
      .hash_busy             (hash_busy)
  );

  // Result register
  logic                                       result_valid_q;
  tag_t                                       result_tag_q;
  logic                                       result_pass_q;
  logic                                       result_drop_q;
  context_index_t                             result_context_q;
  logic                                       result_fire;
  logic                                       result_live;
  logic                                       result_load;
  tag_t                                       result_load_tag;
  logic                                       result_load_pass;
  logic                                       result_load_drop;
  context_index_t                             result_load_context;
  tag_mask_t                                  result_candidates;
  logic                                       check_now;
  logic                                       event_room;
  logic           [$clog2(EVENT_DEPTH+1)-1:0] event_count;

  assign release_fire = npt_rd_release_valid;
  assign release_tag = tag_t'(npt_rd_release_tag);
  assign result_fire = result_live && npt_rd_result_ready;

  // A result whose record was released meanwhile is withdrawn
  assign result_live = result_valid_q && owed_q[result_tag_q];

  assign start_mask = tag_bit(start_valid, start_tag);
  assign release_mask = tag_bit(release_fire, release_tag);

  // A lookup of a released record queues no preparation
  assign lookup_done_live = live_q[lookup_done_tag] && !release_mask[lookup_done_tag];
  assign result_done_mask = tag_bit(result_fire, result_tag_q);
  assign result_load_mask = tag_bit(result_load, result_load_tag);
  assign lookup_mask = tag_bit(lookup_done_valid, lookup_done_tag);
  assign lookup_fail_mask = lookup_done_ok ? '0 : lookup_mask;
  assign check_mask = tag_bit(check_valid, check_tag);
  assign check_fail_mask = check_match ? '0 : check_mask;
  // A record settles when its result is taken or it is released, and its hold is then given
  // back once its lookup is done. A lookup that comes back after that gives its hold back at
  // once. Every settled record goes through the release pick, which gives back only a hold
  // that the record's lookup took.
  assign lookup_open_mask = tag_bit(lookup_open && !lookup_done_valid, lookup_open_tag);
  assign settle_mask = ((release_mask | result_done_mask) & owed_q & ~lookup_open_mask) |
      (lookup_mask & ~owed_q);

  // Lines of a released or failed record are dropped
  assign dead = ~live_q | failed_q;

  // Zeroized contexts are taken one per cycle, lowest first, and the records of the one taken
  // fail. Until the last is taken, no record starts and no record of a waiting context passes.
  logic           [NUM_CONTEXTS-1:0] zeroize_pending_q;
  logic           [NUM_CONTEXTS-1:0] zeroize_pick_mask;
  context_index_t                    zeroize_pick;

  always_comb begin
    zeroize_pick = '0;
    for (int index = NUM_CONTEXTS - 1; index >= 0; index--) begin
      if (zeroize_pending_q[index]) begin
        zeroize_pick = context_index_t'(index);
      end
    end
  end

  assign zeroize_busy = zeroize_pending_q != '0;
  assign zeroize_pick_mask = zeroize_busy ? (NUM_CONTEXTS'(1) << zeroize_pick) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zeroize_pending_q <= '0;
    end else begin
      zeroize_pending_q <= (zeroize_pending_q & ~zeroize_pick_mask) | keys_seal_zeroize;
    end
  end

  always_comb begin
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      zeroize_hit[tag] = zeroize_busy && (context_q[tag] == zeroize_pick);
    end
  end

  always_comb begin
    live_d = (live_q | start_mask) & ~release_mask;
    owed_d = (owed_q | start_mask) & ~release_mask & ~result_done_mask;

    release_due_d = (release_due_q & ~release_pick_mask) | settle_mask;

    // A failure decides the record at once, a check when the keystream is complete
    failed_d = (failed_q & ~start_mask) | lookup_fail_mask | check_fail_mask |
        tag_bit(response_bad_valid, response_tag) | (zeroize_hit & owed_q);
    checked_d = (checked_q | check_mask | lookup_fail_mask) & ~start_mask & ~result_load_mask;

    aes_pending_d = (aes_pending_q |
                     start_mask) & ~tag_bit(response_last_valid, response_tag) & ~lookup_fail_mask;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q        <= '0;
      owed_q        <= '0;
      release_due_q <= '0;
      checked_q     <= '0;
      failed_q      <= '0;
      aes_pending_q <= '0;
    end else begin
      live_q        <= live_d;
      owed_q        <= owed_d;
      release_due_q <= release_due_d;
      checked_q     <= checked_d;
      failed_q      <= failed_d;
      aes_pending_q <= aes_pending_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        context_q[tag] <= '0;
      end
    end else if (start_valid) begin
      context_q[start_tag] <= context_index_t'(start_context);
    end
  end

  // Report one outcome at a time, a tag check straight from the engine first. A failure goes
  // out at once, and a pass waits until every keystream block of the record is in. The state of
  // the record in the engine's last stage is looked up a cycle ahead, from the next-state bits,
  // because the tag check arrives late in the cycle.
  logic check_ready_q;
  tag_t candidate_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_ready_q <= 1'b0;
    end else begin
      check_ready_q <= owed_d[check_next_tag] && !aes_pending_d[check_next_tag];
    end
  end

  assign check_now = check_valid && check_ready_q;
  assign result_candidates = (checked_q | failed_q) & owed_q & (failed_q | ~aes_pending_q);
  assign candidate_tag = first_tag(result_candidates);
  assign event_room = event_count < ($clog2(EVENT_DEPTH + 1))'(EVENT_DEPTH - 1);
  assign result_load = (!result_live || npt_rd_result_ready) &&
      (check_now || result_candidates != '0) && event_room;
  assign result_load_tag = check_now ? check_tag : candidate_tag;
  assign result_load_context = check_now ? context_index_t'(check_context) : context_q[candidate_tag];
  assign result_load_drop = ctx_quarantined[result_load_context];
  assign result_load_pass = !result_load_drop && !zeroize_pending_q[result_load_context] &&
      !failed_q[result_load_tag] && (!check_now || check_match);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q   <= 1'b0;
      result_tag_q     <= '0;
      result_pass_q    <= 1'b0;
      result_drop_q    <= 1'b0;
      result_context_q <= '0;
    end else if (result_load) begin
      result_valid_q   <= 1'b1;
      result_tag_q     <= result_load_tag;
      result_pass_q    <= result_load_pass;
      result_drop_q    <= result_load_drop;
      result_context_q <= result_load_context;
    end else if (result_fire || !result_live) begin
      result_valid_q <= 1'b0;
    end
  end

  assign rd_npt_result_valid = result_live;
  assign rd_npt_result = '{tag: tag_index_t'(result_tag_q), pass: result_pass_q};

  // Give back one hold per cycle, from registers because the key store reads its count table
  // with the release. Every lookup writes its outcome, context and slot into a register file,
  // which is read with the pick.
  typedef struct packed {
    logic          held;
    gva_slot_ref_t slot_ref;
  } hold_word_t;

  logic       release_valid_q;
  tag_t       release_tag_q;
  hold_word_t release_word;

  assign release_pick = first_tag(release_due_q);
  assign release_pick_mask = tag_bit(release_due_q != '0, release_pick);

  gva_ram_1r1w #(
      .WIDTH($bits(hold_word_t)),
      .DEPTH(NUM_TAGS),
      .MACRO("fakeregfile_32x46")
  ) u_holds (
      .clk(clk),
      .write_enable(lookup_done_valid),
      .write_addr(lookup_done_tag),
      .write_data(hold_word_t
'{
          held: lookup_done_ok,
          slot_ref: gva_slot_ref_t'{context_id: lookup_done_context, slot: lookup_done_slot}
      }
      ),
      .read_enable(release_due_q != '0),
      .read_addr(release_pick),
      .read_data(release_word)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_tag_q   <= '0;
    end else begin
      release_valid_q <= release_due_q != '0;
      release_tag_q   <= release_pick;
    end
  end

  assign rd_keys_release_valid = release_valid_q && release_word.held;
  assign rd_keys_release = release_word.slot_ref;

  // Busy until every response of the record is back and its hold is given back. A record
  // whose lookup is open has responses due, which covers the lookup.
  assign rd_npt_busy = live_q | aes_pending_q | release_due_q | tag_bit(
      release_valid_q, release_tag_q
  ) | hash_busy;

  // Failure events wait for a free cycle of the context counters
  typedef struct packed {
    logic     drop;
    context_t context_id;
  } read_event_t;

  logic        event_push;
  logic        event_valid;
  read_event_t event_head;
  logic        event_pop;
  logic        event_push_ready;

  assign event_push = result_fire && !result_pass_q;

  gva_fifo_ram #(
      .WIDTH($bits(read_event_t)),
      .DEPTH(EVENT_DEPTH),
      .MACRO("fakeregfile_32x46")
  ) u_events (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(event_push),
      .push_ready(event_push_ready),
      .push_data (read_event_t'{drop: result_drop_q, context_id: context_t'(result_context_q)}),
      .pop_valid (event_valid),
      .pop_ready (event_pop),
      .pop_data  (event_head),
      .count     (event_count)
  );

  assign event_pop = event_valid && ctx_rd_event_ready;
  assign rd_ctx_event = '{
          valid: event_pop,
          kind: event_head.drop ? CTX_EVENT_DROP : CTX_EVENT_TAG_FAIL,
          context_id: event_head.context_id
      };

  always_comb begin
    rd_svc_events = '0;
    rd_svc_events[EVENT_SEALED_DROP] = event_pop && event_head.drop;
    rd_svc_events[EVENT_TAG_FAIL] = event_pop && !event_head.drop;
  end

  // Queue flag covered by the room check, and tag bits above the local width
  logic unused_signals;
  assign unused_signals = ^{
    event_push_ready,
    npt_rd_line.meta_slot,
    npt_rd_release_tag,
    cpb_rd_keystream_addr
  };

endmodule
