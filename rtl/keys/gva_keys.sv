// Key store, epochs and counters
module gva_keys
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_aes_pkg::aes_rsp_t;
(
    input logic clk,
    input logic rst_n,

    // Key port
    input  logic           kmgr_keys_valid,
    output logic           keys_kmgr_ready,
    input  gva_key_write_t kmgr_keys_write,

    // Enclave link, zeroizes every context when it goes down
    input logic enclave_link_up,

    // Microsecond tick of the time base
    input logic tick_us,

    // Key-store read of the AES engine
    input  logic             aes_keys_rd_valid,
    input  context_t         aes_keys_rd_context,
    input  logic             aes_keys_rd_slot,
    output logic [KEY_W-1:0] keys_aes_rd_key,
    output logic             keys_aes_rd_slot_valid,

    // Key-load client of the AES engine (H = E(K, 0))
    output logic     keys_aes_req_valid,
    input  logic     aes_keys_req_ready,
    output aes_req_t keys_aes_req,
    input  logic     aes_keys_rsp_valid,
    input  aes_rsp_t aes_keys_rsp,

    // Holds both directions off the AES engine while the key store is written
    output logic keys_aes_hold,

    // Lookup of the outbound stage
    input  logic            out_keys_lookup_valid,
    output logic            keys_out_lookup_ready,
    input  gva_key_lookup_t out_keys_lookup,
    output logic            keys_out_result_valid,
    output gva_key_result_t keys_out_result,

    // Lookup of the inbound verifier
    input  logic            inb_keys_lookup_valid,
    output logic            keys_inb_lookup_ready,
    input  gva_key_lookup_t inb_keys_lookup,
    output logic            keys_inb_result_valid,
    output gva_key_result_t keys_inb_result,

    // Lookup of the sealed-read verifier
    input  logic            rd_keys_lookup_valid,
    output logic            keys_rd_lookup_ready,
    input  gva_key_lookup_t rd_keys_lookup,
    output logic            keys_rd_result_valid,
    output gva_key_result_t keys_rd_result,

    // Outbound record closed or abandoned
    input logic     out_keys_record_done,
    input context_t out_keys_record_context,

    // Slot holds released by the verifiers
    input logic          inb_keys_release_valid,
    input gva_slot_ref_t inb_keys_release,
    input logic          rd_keys_release_valid,
    input gva_slot_ref_t rd_keys_release,

    // Contexts zeroized in this cycle
    output context_mask_t keys_seal_zeroize,

    // Sealed-path registers
    input  logic            svc_sec_valid,
    input  gva_sec_req_t    svc_sec_req,
    output logic            keys_svc_rsp_valid,
    output logic     [31:0] keys_svc_rdata,
    output gva_sec_events_t keys_svc_sec_events
);

  // Placeholder until the key store is built
  logic unused_inputs;

  assign unused_inputs = ^{kmgr_keys_valid, kmgr_keys_write, enclave_link_up, tick_us,
      aes_keys_rd_valid, aes_keys_rd_context, aes_keys_rd_slot, aes_keys_req_ready,
      aes_keys_rsp_valid, aes_keys_rsp, out_keys_lookup_valid, out_keys_lookup,
      inb_keys_lookup_valid, inb_keys_lookup, rd_keys_lookup_valid, rd_keys_lookup,
      out_keys_record_done, out_keys_record_context, inb_keys_release_valid, inb_keys_release,
      rd_keys_release_valid, rd_keys_release, svc_sec_valid, svc_sec_req, clk, rst_n};

  assign keys_kmgr_ready = 1'b0;
  assign keys_aes_rd_key = '0;
  assign keys_aes_rd_slot_valid = 1'b0;
  assign keys_aes_req_valid = 1'b0;
  assign keys_aes_req = '0;
  assign keys_aes_hold = 1'b0;
  assign keys_out_lookup_ready = 1'b0;
  assign keys_out_result_valid = 1'b0;
  assign keys_out_result = '0;
  assign keys_inb_lookup_ready = 1'b0;
  assign keys_inb_result_valid = 1'b0;
  assign keys_inb_result = '0;
  assign keys_rd_lookup_ready = 1'b0;
  assign keys_rd_result_valid = 1'b0;
  assign keys_rd_result = '0;
  assign keys_seal_zeroize = '0;
  assign keys_svc_rsp_valid = 1'b0;
  assign keys_svc_rdata = '0;
  assign keys_svc_sec_events = '0;

endmodule
