// Outbound sealing stage
module gva_seal_outbound
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_aes_pkg::aes_rsp_t;
  import gva_ghash_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Posted stream from rx_parse(E)
    input  logic      rxp_seal_valid,
    input  gva_beat_t rxp_seal_beat,
    input  gva_desc_t rxp_seal_desc,
    output logic      seal_rxp_ready,

    // Posted stream to tx_order(H)
    output logic      seal_txo_valid,
    output gva_beat_t seal_txo_beat,
    output gva_desc_t seal_txo_desc,
    input  logic      txo_seal_ready,

    // Metadata region on the host
    input logic [       ADDR_W-1:0] metadata_base,
    input logic [WINDOW_LOG2_W-1:0] metadata_size_log2,

    // Keys
    output logic            out_keys_lookup_valid,
    input  logic            keys_out_lookup_ready,
    output gva_key_lookup_t out_keys_lookup,
    input  logic            keys_out_result_valid,
    input  gva_key_result_t keys_out_result,
    output logic            out_keys_record_done,
    output context_t        out_keys_record_context,
    input  context_mask_t   keys_seal_zeroize,
    input  context_mask_t   ctx_quarantined,

    // AES engine, outbound direction
    output logic     out_aes_req_valid,
    input  logic     aes_out_req_ready,
    output aes_req_t out_aes_req,
    input  logic     aes_out_rsp_valid,
    input  aes_rsp_t aes_out_rsp,

    // GHASH engine, outbound client
    output logic               out_ghash_blk_valid,
    output gva_ghash_out_blk_t out_ghash_blk,
    input  logic               ghash_out_blk_ready,
    output gva_ghash_key_t     out_ghash_key,
    output gva_ghash_word_t    out_ghash_ekj0,
    output gva_ghash_word_t    out_ghash_restore_state,
    input  logic               ghash_out_tag_valid,
    input  gva_ghash_word_t    ghash_out_tag,
    input  logic               ghash_out_save_valid,
    input  gva_ghash_word_t    ghash_out_save_state,

    // Events
    output gva_ctx_event_t  out_ctx_event,
    output gva_events_t     seal_svc_events,
    output gva_error_log_t  seal_svc_error,
    output gva_sec_events_t out_svc_sec_events
);

  // Placeholder until sealing is built: drop sealed writes as before
  logic unused_inputs;

  assign unused_inputs = ^{metadata_base, metadata_size_log2, keys_out_lookup_ready,
      keys_out_result_valid, keys_out_result, keys_seal_zeroize, ctx_quarantined,
      aes_out_req_ready, aes_out_rsp_valid, aes_out_rsp, ghash_out_blk_ready, ghash_out_tag_valid,
      ghash_out_tag, ghash_out_save_valid, ghash_out_save_state};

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

  assign out_keys_lookup_valid = 1'b0;
  assign out_keys_lookup = '0;
  assign out_keys_record_done = 1'b0;
  assign out_keys_record_context = '0;
  assign out_aes_req_valid = 1'b0;
  assign out_aes_req = '0;
  assign out_ghash_blk_valid = 1'b0;
  assign out_ghash_blk = '0;
  assign out_ghash_key = '0;
  assign out_ghash_ekj0 = '0;
  assign out_ghash_restore_state = '0;
  assign out_ctx_event = '0;
  assign out_svc_sec_events = '0;

endmodule
