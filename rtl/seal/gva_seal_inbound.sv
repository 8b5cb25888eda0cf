// Inbound record stage
module gva_seal_inbound
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_aes_pkg::aes_rsp_t;
  import gva_ghash_pkg::*;
(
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
    output logic            inb_keys_lookup_valid,
    input  logic            keys_inb_lookup_ready,
    output gva_key_lookup_t inb_keys_lookup,
    input  logic            keys_inb_result_valid,
    input  gva_key_result_t keys_inb_result,
    output logic            inb_keys_release_valid,
    output gva_slot_ref_t   inb_keys_release,
    input  context_mask_t   keys_seal_zeroize,
    input  context_mask_t   ctx_quarantined,

    // Anti-replay mark restore and read-back
    input  logic            ctx_inb_mark_valid,
    input  context_t        ctx_inb_mark_context,
    input  record_counter_t ctx_inb_mark,
    input  context_t        ctx_inb_read_context,
    output record_counter_t inb_ctx_read_mark,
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
    output gva_ctx_event_t inb_ctx_event,
    output logic [4:0]     inb_ctx_free_buffers,
    output gva_events_t    seal_svc_events,
    output gva_error_log_t seal_svc_error
);

  // Placeholder until the hold buffers are built: drop sealed writes as before
  logic unused_inputs;

  assign unused_inputs = ^{host_link_up, tick_us, ctx_hold_timeout_us, keys_inb_lookup_ready,
      keys_inb_result_valid, keys_inb_result, keys_seal_zeroize, ctx_quarantined,
      ctx_inb_mark_valid, ctx_inb_mark_context, ctx_inb_mark, ctx_inb_read_context,
      aes_in_req_ready, aes_in_rsp_valid, aes_in_rsp, ghash_inb_blk_ready, ghash_inb_result_valid,
      ghash_inb_result};

  gva_seal_pass u_pass (
      .clk            (clk),
      .rst_n          (rst_n),
      .rxp_seal_valid (rxp_seal_valid),
      .rxp_seal_beat  (rxp_seal_beat),
      .rxp_seal_desc  (rxp_seal_desc),
      .seal_rxp_ready (seal_rxp_ready),
      .seal_txo_valid (seal_txo_valid),
      .seal_txo_beat  (seal_txo_beat),
      .seal_txo_desc  (seal_txo_desc),
      .txo_seal_ready (txo_seal_ready),
      .seal_svc_events(seal_svc_events),
      .seal_svc_error (seal_svc_error)
  );

  assign inb_keys_lookup_valid = 1'b0;
  assign inb_keys_lookup = '0;
  assign inb_keys_release_valid = 1'b0;
  assign inb_keys_release = '0;
  assign inb_ctx_read_mark = '0;
  assign inb_ctx_read_seen = 1'b0;
  assign in_aes_req_valid = 1'b0;
  assign in_aes_req = '0;
  assign inb_ghash_blk_valid = 1'b0;
  assign inb_ghash_blk = '0;
  assign inb_ghash_key = '0;
  assign inb_ghash_ekj0 = '0;
  assign inb_ghash_expected_tag = '0;
  assign inb_ctx_event = '0;
  assign inb_ctx_free_buffers = 5'd16;

endmodule
