// Inbound record stage
module gva_seal_inbound
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_seal_inbound_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_aes_pkg::aes_rsp_t;
  import gva_ghash_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    parameter int unsigned NUM_HOLD_BUFFERS = gva_pkg::NUM_HOLD_BUFFERS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES,
    localparam int unsigned CONTEXT_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1,
    localparam int unsigned BUFFER_W = $clog2(NUM_HOLD_BUFFERS),
    localparam int unsigned RECORD_WORDS = RECORD_BYTES / (WORD_W / 8),
    localparam int unsigned WORD_INDEX_W = $clog2(RECORD_WORDS),
    localparam int unsigned BANK_DEPTH = NUM_HOLD_BUFFERS * RECORD_WORDS / NUM_BANKS,
    localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH),
    localparam int unsigned RECORD_QUARTERS = RECORD_BYTES / QUARTER_BYTES,
    localparam int unsigned RECORD_ADDR_W = ADDR_W - $clog2(RECORD_BYTES),
    localparam type buffer_t = logic [BUFFER_W-1:0],
    localparam type buffer_mask_t = logic [NUM_HOLD_BUFFERS-1:0],
    localparam type word_index_t = logic [WORD_INDEX_W-1:0],
    localparam type bank_addr_t = logic [BANK_ADDR_W-1:0],
    localparam type record_addr_t = logic [RECORD_ADDR_W-1:0],
    localparam type quarter_mask_t = logic [RECORD_QUARTERS-1:0],
    localparam type ticket_t = struct packed {
      logic    release_record;
      buffer_t buffer;
      pnum_t   pnum;
      logic    last;
    },
    localparam type verified_record_t = struct packed {
      buffer_t         buffer;
      context_t        context_id;
      logic            slot;
      logic            hold;
      record_verdict_e verdict;
    }
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    // Posted stream from rx_parse(H)
    input  logic      rxp_seal_valid,
    input  gva_beat_t rxp_seal_beat,
    input  gva_desc_t rxp_seal_desc,
    output logic      seal_rxp_ready,

    // Posted stream to tx_order(E)
    output logic      seal_txo_valid,
    output gva_beat_t seal_txo_beat,
    output gva_desc_t seal_txo_desc,
    input  logic      txo_seal_ready,

    // Link state
    input logic host_link_up,

    // Hold timeout
    input logic        tick_us,
    input logic [15:0] ctx_hold_timeout_us,

    // Keys
    output logic                               inb_keys_lookup_valid,
    input  logic                               keys_inb_lookup_ready,
    output gva_key_lookup_t                    inb_keys_lookup,
    input  logic                               keys_inb_result_valid,
    input  gva_key_result_t                    keys_inb_result,
    output logic                               inb_keys_release_valid,
    output gva_slot_ref_t                      inb_keys_release,
    input  logic            [NUM_CONTEXTS-1:0] keys_seal_zeroize,
    input  logic            [NUM_CONTEXTS-1:0] ctx_quarantined,

    // Anti-replay mark restore and read-back
    input  logic            ctx_inb_mark_valid,
    input  context_t        ctx_inb_mark_context,
    input  record_counter_t ctx_inb_mark,
    input  context_t        ctx_inb_read_context,
    output record_counter_t inb_ctx_read_mark,
    output logic            inb_ctx_read_fresh,
    output logic            inb_ctx_read_seen,

    // AES engine, inbound direction
    output logic     in_aes_req_valid,
    input  logic     aes_in_req_ready,
    output aes_req_t in_aes_req,
    input  logic     aes_in_rsp_valid,
    input  aes_rsp_t aes_in_rsp,

    // GHASH engine, inbound-record client
    output logic              inb_ghash_blk_valid,
    output gva_ghash_blk_t    inb_ghash_blk,
    input  logic              ghash_inb_blk_ready,
    output gva_ghash_key_t    inb_ghash_key,
    output gva_ghash_word_t   inb_ghash_ekj0,
    output gva_ghash_word_t   inb_ghash_expected_tag,
    input  logic              ghash_inb_result_valid,
    input  gva_ghash_result_t ghash_inb_result,

    // Events
    output gva_ctx_event_t              inb_ctx_event,
    output logic           [BUFFER_W:0] inb_ctx_free_buffers,
    output gva_events_t                 seal_svc_events,
    output gva_error_log_t              seal_svc_error,
    output logic                        inbound_verify_waiting
);

  // Refuse sizes that the buffer geometry cannot take
  if ((NUM_HOLD_BUFFERS < 2) || (NUM_HOLD_BUFFERS & (NUM_HOLD_BUFFERS - 1)) != 0 ||
      (RECORD_BYTES < QUARTER_BYTES) || (RECORD_BYTES > 256) ||
      (RECORD_BYTES & (RECORD_BYTES - 1)) != 0) begin : gen_size_check
    $error(
        "gva_seal_inbound: %0d hold buffers of %0d bytes are not built",
        NUM_HOLD_BUFFERS,
        RECORD_BYTES
    );
  end

  // Buffer table
  context_t                                query_context;
  logic               [RECORD_INDEX_W-1:0] query_index;
  logic                                    query_hit;
  buffer_t                                 query_buffer;
  logic                                    free_any;
  buffer_t                                 free_buffer;
  logic                                    busy_any;
  logic                                    alloc_valid;
  buffer_t                                 alloc_buffer;
  buffer_t                                 fill_buffer;
  quarter_mask_t                           fill_set_quarters;
  quarter_mask_t                           fill_clear_quarters;
  logic                                    fill_set_metadata;
  logic                                    fill_valid;
  logic                                    fill_open;
  logic                                    fill_closes;
  logic                                    abandon_valid;
  buffer_t                                 abandon_buffer;
  logic                                    done_valid;
  buffer_t                                 done_buffer;
  scrub_reason_e                           done_reason;
  logic               [     NUM_BANKS-1:0] scrub_write;
  bank_addr_t                              scrub_addr               [       NUM_BANKS];
  logic               [     NUM_BANKS-1:0] scrub_grant;
  logic                                    running;
  logic                                    scrub_event_valid;
  scrub_reason_e                           scrub_event_reason;
  context_t                                scrub_event_context;
  logic               [     CONTEXT_W-1:0] buffer_context           [NUM_HOLD_BUFFERS];
  logic               [RECORD_INDEX_W-1:0] buffer_index             [NUM_HOLD_BUFFERS];
  buffer_mask_t                            buffer_doomed;

  // Intake
  logic                                    ticket_push_valid;
  logic                                    ticket_push_ready;
  ticket_t                                 ticket_push;
  logic                                    verify_push_valid;
  buffer_t                                 verify_push_buffer;
  logic                                    pass_valid;
  gva_beat_t                               pass_beat;
  logic                                    pass_ready;
  logic               [        DATA_W-1:0] pass_data;
  gva_desc_t                               pass_desc;
  logic                                    word_write_valid;
  buffer_t                                 word_write_buffer;
  word_index_t                             word_write_word;
  logic               [        WORD_W-1:0] word_write_data;
  logic                                    address_write_valid;
  buffer_t                                 address_write_buffer;
  record_addr_t                            address_write_data;
  logic                                    meta_write_valid;
  buffer_t                                 meta_write_buffer;
  record_meta_t                            meta_write_data;
  logic               [       BLOCK_W-1:0] tag_write_data;
  logic                                    drop_now;
  logic                                    drop_event_valid;
  logic               [               3:0] drop_event_cause;
  context_t                                drop_event_context;

  // Verify
  logic                                    meta_read_enable;
  buffer_t                                 meta_read_buffer;
  record_meta_t                            meta_read_data;
  logic                                    tag_read_enable;
  buffer_t                                 tag_read_buffer;
  logic               [       BLOCK_W-1:0] tag_read_data;
  logic                                    j0_request_valid;
  logic                                    j0_request_ready;
  aes_req_t                                j0_request;
  logic                                    j0_response_valid;
  logic                                    verify_read_valid;
  logic                                    verify_read_bank;
  bank_addr_t                              verify_read_addr;
  logic                                    verify_read_grant;
  logic                                    check_valid;
  logic                                    check_ready;
  context_t                                check_context;
  record_counter_t                         check_counter;
  logic                                    check_result_valid;
  logic                                    check_result_accept;
  logic                                    record_valid;
  logic                                    record_ready;
  verified_record_t                        record;
  logic                                    key_fields_write_valid;
  buffer_t                                 key_fields_write_buffer;
  record_key_fields_t                      key_fields_write_data;

  // Release
  logic                                    keystream_request_valid;
  logic                                    keystream_request_ready;
  aes_req_t                                keystream_request;
  logic                                    keystream_response_valid;
  logic                                    release_read_valid;
  logic                                    release_read_bank;
  bank_addr_t                              release_read_addr;
  logic                                    release_read_grant;
  logic                                    address_read_enable;
  buffer_t                                 address_read_buffer;
  record_addr_t                            address_read_data;
  logic                                    key_fields_read_enable;
  buffer_t                                 key_fields_read_buffer;
  record_key_fields_t                      key_fields;

  // The bound checker reads these, so lint sees them unused
  /* verilator lint_off UNUSEDSIGNAL */
  buffer_state_e                           sva_buffer_state         [NUM_HOLD_BUFFERS];
  buffer_t                                 sva_checked_buffer;
  logic                                    sva_stream_load;
  buffer_t                                 sva_stream_buffer;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold buffer banks
  logic               [     NUM_BANKS-1:0] bank_enable;
  logic               [     NUM_BANKS-1:0] bank_write;
  bank_addr_t                              bank_addr                [       NUM_BANKS];
  logic               [        WORD_W-1:0] bank_write_data          [       NUM_BANKS];
  logic               [        WORD_W-1:0] bank_read_data           [       NUM_BANKS];
  logic               [     NUM_BANKS-1:0] release_grant;
  logic               [     NUM_BANKS-1:0] verify_grant;

  // Grant each bank: write, release read, verify read, scrub
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    logic write_request;
    logic release_request;
    logic verify_request;

    assign write_request = word_write_valid && (word_write_word[0] == 1'(bank));
    assign release_request = release_read_valid && (release_read_bank == 1'(bank));
    assign verify_request = verify_read_valid && (verify_read_bank == 1'(bank));
    assign release_grant[bank] = release_request && !write_request;
    assign verify_grant[bank] = verify_request && !write_request && !release_request;
    assign scrub_grant[bank] = scrub_write[bank] && !write_request && !release_request &&
        !verify_request;

    assign bank_enable[bank] = write_request || release_request || verify_request ||
        scrub_write[bank];
    assign bank_write[bank] = write_request || scrub_grant[bank];
    assign bank_write_data[bank] = write_request ? word_write_data : '0;

    always_comb begin
      if (write_request) begin
        bank_addr[bank] = bank_addr_t'({word_write_buffer, word_write_word} >> 1);
      end else if (release_request) begin
        bank_addr[bank] = release_read_addr;
      end else if (verify_request) begin
        bank_addr[bank] = verify_read_addr;
      end else begin
        bank_addr[bank] = scrub_addr[bank];
      end
    end

    gva_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(BANK_DEPTH),
        .MACRO("fakeram7_64x256")
    ) u_bank (
        .clk       (clk),
        .enable    (bank_enable[bank]),
        .write     (bank_write[bank]),
        .addr      (bank_addr[bank]),
        .write_data(bank_write_data[bank]),
        .read_data (bank_read_data[bank])
    );
  end

  assign release_read_grant = |release_grant;
  assign verify_read_grant  = |verify_grant;

  // Record fields
  gva_ram_1r1w #(
      .WIDTH($bits(record_meta_t)),
      .DEPTH(NUM_HOLD_BUFFERS),
      .MACRO("fakeregfile_32x46")
  ) u_meta (
      .clk         (clk),
      .write_enable(meta_write_valid),
      .write_addr  (meta_write_buffer),
      .write_data  (meta_write_data),
      .read_enable (meta_read_enable),
      .read_addr   (meta_read_buffer),
      .read_data   (meta_read_data)
  );

  gva_ram_1r1w #(
      .WIDTH(BLOCK_W),
      .DEPTH(NUM_HOLD_BUFFERS),
      .MACRO("fakeregfile_32x46")
  ) u_tag (
      .clk         (clk),
      .write_enable(meta_write_valid),
      .write_addr  (meta_write_buffer),
      .write_data  (tag_write_data),
      .read_enable (tag_read_enable),
      .read_addr   (tag_read_buffer),
      .read_data   (tag_read_data)
  );

  gva_ram_1r1w #(
      .WIDTH(RECORD_ADDR_W),
      .DEPTH(NUM_HOLD_BUFFERS),
      .MACRO("fakeregfile_32x46")
  ) u_address (
      .clk         (clk),
      .write_enable(address_write_valid),
      .write_addr  (address_write_buffer),
      .write_data  (address_write_data),
      .read_enable (address_read_enable),
      .read_addr   (address_read_buffer),
      .read_data   (address_read_data)
  );

  gva_ram_1r1w #(
      .WIDTH($bits(record_key_fields_t)),
      .DEPTH(NUM_HOLD_BUFFERS),
      .MACRO("fakeregfile_32x46")
  ) u_key_fields (
      .clk         (clk),
      .write_enable(key_fields_write_valid),
      .write_addr  (key_fields_write_buffer),
      .write_data  (key_fields_write_data),
      .read_enable (key_fields_read_enable),
      .read_addr   (key_fields_read_buffer),
      .read_data   (key_fields)
  );

  gva_seal_inbound_table #(
      .NUM_CONTEXTS    (NUM_CONTEXTS),
      .NUM_HOLD_BUFFERS(NUM_HOLD_BUFFERS),
      .RECORD_BYTES    (RECORD_BYTES)
  ) u_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .query_context      (query_context),
      .query_index        (query_index),
      .query_hit          (query_hit),
      .query_buffer       (query_buffer),
      .free_any           (free_any),
      .free_buffer        (free_buffer),
      .busy_any           (busy_any),
      .alloc_valid        (alloc_valid),
      .alloc_buffer       (alloc_buffer),
      .alloc_context      (query_context),
      .alloc_index        (query_index),
      .fill_buffer        (fill_buffer),
      .fill_set_quarters  (fill_set_quarters),
      .fill_clear_quarters(fill_clear_quarters),
      .fill_set_metadata  (fill_set_metadata),
      .fill_valid         (fill_valid),
      .fill_open          (fill_open),
      .fill_closes        (fill_closes),
      .abandon_valid      (abandon_valid),
      .abandon_buffer     (abandon_buffer),
      .done_valid         (done_valid),
      .done_buffer        (done_buffer),
      .done_reason        (done_reason),
      .keys_seal_zeroize  (keys_seal_zeroize),
      .host_link_up       (host_link_up),
      .tick_us            (tick_us),
      .hold_timeout_us    (ctx_hold_timeout_us),
      .scrub_write        (scrub_write),
      .scrub_addr         (scrub_addr),
      .scrub_grant        (scrub_grant),
      .running            (running),
      .scrub_event_hold   (drop_now),
      .scrub_event_valid  (scrub_event_valid),
      .scrub_event_reason (scrub_event_reason),
      .scrub_event_context(scrub_event_context),
      .buffer_state       (sva_buffer_state),
      .buffer_context     (buffer_context),
      .buffer_index       (buffer_index),
      .buffer_doomed      (buffer_doomed),
      .free_count         (inb_ctx_free_buffers)
  );

  gva_seal_inbound_intake #(
      .NUM_CONTEXTS    (NUM_CONTEXTS),
      .NUM_HOLD_BUFFERS(NUM_HOLD_BUFFERS),
      .RECORD_BYTES    (RECORD_BYTES)
  ) u_intake (
      .clk                 (clk),
      .rst_n               (rst_n),
      .running             (running),
      .rxp_seal_valid      (rxp_seal_valid),
      .rxp_seal_beat       (rxp_seal_beat),
      .rxp_seal_desc       (rxp_seal_desc),
      .seal_rxp_ready      (seal_rxp_ready),
      .ctx_quarantined     (ctx_quarantined),
      .query_context       (query_context),
      .query_index         (query_index),
      .query_hit           (query_hit),
      .query_buffer        (query_buffer),
      .free_any            (free_any),
      .free_buffer         (free_buffer),
      .busy_any            (busy_any),
      .alloc_valid         (alloc_valid),
      .alloc_buffer        (alloc_buffer),
      .fill_buffer         (fill_buffer),
      .fill_set_quarters   (fill_set_quarters),
      .fill_clear_quarters (fill_clear_quarters),
      .fill_set_metadata   (fill_set_metadata),
      .fill_valid          (fill_valid),
      .fill_open           (fill_open),
      .fill_closes         (fill_closes),
      .abandon_valid       (abandon_valid),
      .abandon_buffer      (abandon_buffer),
      .ticket_push_valid   (ticket_push_valid),
      .ticket_push_ready   (ticket_push_ready),
      .ticket_push         (ticket_push),
      .verify_push_valid   (verify_push_valid),
      .verify_push_buffer  (verify_push_buffer),
      .pass_valid          (pass_valid),
      .pass_beat           (pass_beat),
      .pass_ready          (pass_ready),
      .pass_data           (pass_data),
      .pass_desc           (pass_desc),
      .word_write_valid    (word_write_valid),
      .word_write_buffer   (word_write_buffer),
      .word_write_word     (word_write_word),
      .word_write_data     (word_write_data),
      .address_write_valid (address_write_valid),
      .address_write_buffer(address_write_buffer),
      .address_write_data  (address_write_data),
      .meta_write_valid    (meta_write_valid),
      .meta_write_buffer   (meta_write_buffer),
      .meta_write_data     (meta_write_data),
      .tag_write_data      (tag_write_data),
      .drop_now            (drop_now),
      .drop_event_valid    (drop_event_valid),
      .drop_event_cause    (drop_event_cause),
      .drop_event_context  (drop_event_context),
      .seal_svc_error      (seal_svc_error)
  );

  gva_seal_inbound_verify #(
      .NUM_CONTEXTS    (NUM_CONTEXTS),
      .NUM_HOLD_BUFFERS(NUM_HOLD_BUFFERS),
      .RECORD_BYTES    (RECORD_BYTES)
  ) u_verify (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .verify_push_valid      (verify_push_valid),
      .verify_push_buffer     (verify_push_buffer),
      .buffer_context         (buffer_context),
      .buffer_index           (buffer_index),
      .buffer_doomed          (buffer_doomed),
      .meta_read_enable       (meta_read_enable),
      .meta_read_buffer       (meta_read_buffer),
      .meta_read_data         (meta_read_data),
      .tag_read_enable        (tag_read_enable),
      .tag_read_buffer        (tag_read_buffer),
      .tag_read_data          (tag_read_data),
      .key_fields_write_valid (key_fields_write_valid),
      .key_fields_write_buffer(key_fields_write_buffer),
      .key_fields_write_data  (key_fields_write_data),
      .inb_keys_lookup_valid  (inb_keys_lookup_valid),
      .keys_inb_lookup_ready  (keys_inb_lookup_ready),
      .inb_keys_lookup        (inb_keys_lookup),
      .keys_inb_result_valid  (keys_inb_result_valid),
      .keys_inb_result        (keys_inb_result),
      .j0_request_valid       (j0_request_valid),
      .j0_request_ready       (j0_request_ready),
      .j0_request             (j0_request),
      .j0_response_valid      (j0_response_valid),
      .j0_response            (aes_in_rsp),
      .read_valid             (verify_read_valid),
      .read_bank              (verify_read_bank),
      .read_addr              (verify_read_addr),
      .read_grant             (verify_read_grant),
      .bank_read_data         (bank_read_data),
      .inb_ghash_blk_valid    (inb_ghash_blk_valid),
      .inb_ghash_blk          (inb_ghash_blk),
      .ghash_inb_blk_ready    (ghash_inb_blk_ready),
      .inb_ghash_key          (inb_ghash_key),
      .inb_ghash_ekj0         (inb_ghash_ekj0),
      .inb_ghash_expected_tag (inb_ghash_expected_tag),
      .ghash_inb_result_valid (ghash_inb_result_valid),
      .ghash_inb_result       (ghash_inb_result),
      .check_valid            (check_valid),
      .check_ready            (check_ready),
      .check_context          (check_context),
      .check_counter          (check_counter),
      .check_result_valid     (check_result_valid),
      .check_result_accept    (check_result_accept),
      .record_valid           (record_valid),
      .record_ready           (record_ready),
      .record                 (record),
      .checked_buffer         (sva_checked_buffer),
      .verify_waiting         (inbound_verify_waiting)
  );

  gva_seal_replay #(
      .NUM_CONTEXTS(NUM_CONTEXTS)
  ) u_replay (
      .clk            (clk),
      .rst_n          (rst_n),
      .check_valid    (check_valid),
      .check_ready    (check_ready),
      .check_context  (check_context),
      .check_counter  (check_counter),
      .result_valid   (check_result_valid),
      .result_accept  (check_result_accept),
      .restore_valid  (ctx_inb_mark_valid),
      .restore_context(ctx_inb_mark_context),
      .restore_mark   (ctx_inb_mark),
      .read_context   (ctx_inb_read_context),
      .read_mark      (inb_ctx_read_mark),
      .read_fresh     (inb_ctx_read_fresh),
      .read_seen      (inb_ctx_read_seen)
  );

  gva_seal_inbound_release #(
      .NUM_HOLD_BUFFERS(NUM_HOLD_BUFFERS),
      .RECORD_BYTES    (RECORD_BYTES)
  ) u_release (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .record_valid            (record_valid),
      .record_ready            (record_ready),
      .record                  (record),
      .buffer_doomed           (buffer_doomed),
      .key_fields_read_enable  (key_fields_read_enable),
      .key_fields_read_buffer  (key_fields_read_buffer),
      .key_fields              (key_fields),
      .ticket_push_valid       (ticket_push_valid),
      .ticket_push_ready       (ticket_push_ready),
      .ticket_push             (ticket_push),
      .pass_valid              (pass_valid),
      .pass_beat               (pass_beat),
      .pass_ready              (pass_ready),
      .pass_data               (pass_data),
      .pass_desc               (pass_desc),
      .keystream_request_valid (keystream_request_valid),
      .keystream_request_ready (keystream_request_ready),
      .keystream_request       (keystream_request),
      .keystream_response_valid(keystream_response_valid),
      .keystream_response      (aes_in_rsp),
      .read_valid              (release_read_valid),
      .read_bank               (release_read_bank),
      .read_addr               (release_read_addr),
      .read_grant              (release_read_grant),
      .bank_read_data          (bank_read_data),
      .address_read_enable     (address_read_enable),
      .address_read_buffer     (address_read_buffer),
      .address_read_data       (address_read_data),
      .seal_txo_valid          (seal_txo_valid),
      .seal_txo_beat           (seal_txo_beat),
      .seal_txo_desc           (seal_txo_desc),
      .txo_seal_ready          (txo_seal_ready),
      .done_valid              (done_valid),
      .done_buffer             (done_buffer),
      .done_reason             (done_reason),
      .inb_keys_release_valid  (inb_keys_release_valid),
      .inb_keys_release        (inb_keys_release),
      .stream_load             (sva_stream_load),
      .stream_buffer           (sva_stream_buffer)
  );

  // Share the inbound AES direction, J0 first. A keystream request that the engine refused keeps
  // the port until it is taken, so that the request never changes while it waits.
  logic keystream_held_q;
  logic j0_pick;

  assign j0_pick = j0_request_valid && !keystream_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keystream_held_q <= 1'b0;
    end else begin
      keystream_held_q <= keystream_request_valid && !j0_pick && !aes_in_req_ready;
    end
  end

  assign in_aes_req_valid = j0_request_valid || keystream_request_valid;
  assign in_aes_req = j0_pick ? j0_request : keystream_request;
  assign j0_request_ready = aes_in_req_ready && j0_pick;
  assign keystream_request_ready = aes_in_req_ready && !j0_pick;
  assign keystream_response_valid = aes_in_rsp_valid && aes_in_rsp.tag[AES_TAG_KEYSTREAM];
  assign j0_response_valid = aes_in_rsp_valid && !aes_in_rsp.tag[AES_TAG_KEYSTREAM];

  // Side H counters and context events
  always_comb begin
    seal_svc_events = '0;
    if (drop_event_valid) begin
      seal_svc_events[drop_event_cause] = 1'b1;
    end
    if (scrub_event_valid) begin
      case (scrub_event_reason)
        SCRUB_TIMEOUT:   seal_svc_events[EVENT_HOLD_TIMEOUT] = 1'b1;
        SCRUB_LINK_DOWN: seal_svc_events[EVENT_LINK_DOWN_DROP] = 1'b1;
        SCRUB_ZEROIZE:   seal_svc_events[EVENT_ZEROIZE_DISCARD] = 1'b1;
        SCRUB_TAG_FAIL:  seal_svc_events[EVENT_TAG_FAIL] = 1'b1;
        SCRUB_REPLAY:    seal_svc_events[EVENT_REPLAY] = 1'b1;
        default:         ;
      endcase
    end
  end

  always_comb begin
    inb_ctx_event = '0;
    if (drop_event_valid) begin
      inb_ctx_event = '{valid: 1'b1, kind: CTX_EVENT_DROP, context_id: drop_event_context};
    end else if (scrub_event_valid && (scrub_event_reason == SCRUB_TAG_FAIL)) begin
      inb_ctx_event = '{valid: 1'b1, kind: CTX_EVENT_TAG_FAIL, context_id: scrub_event_context};
    end else if (scrub_event_valid && (scrub_event_reason == SCRUB_REPLAY)) begin
      inb_ctx_event = '{valid: 1'b1, kind: CTX_EVENT_REPLAY, context_id: scrub_event_context};
    end
  end

endmodule
