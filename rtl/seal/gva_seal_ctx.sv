// Quarantine, per-context counters and sealed-path registers of gva_seal
module gva_seal_ctx
  import gva_pkg::*;
  import gva_seal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sealed-path registers
    input  logic            svc_sec_valid,
    input  gva_sec_req_t    svc_sec_req,
    output logic            seal_svc_rsp_valid,
    output logic     [31:0] seal_svc_rdata,
    output gva_sec_events_t ctx_svc_sec_events,

    // Per-context events of both stages
    input gva_ctx_event_t out_ctx_event,
    input gva_ctx_event_t inb_ctx_event,

    // Settings and state toward the stages
    output context_mask_t ctx_quarantined,
    output logic [15:0]   ctx_hold_timeout_us,
    input  logic [4:0]    inb_ctx_free_buffers,

    // Anti-replay mark restore and read-back
    output logic            ctx_inb_mark_valid,
    output context_t        ctx_inb_mark_context,
    output record_counter_t ctx_inb_mark,
    output context_t        ctx_inb_read_context,
    input  record_counter_t inb_ctx_read_mark,
    input  logic            inb_ctx_read_seen
);

  // Placeholder until the registers are built
  logic unused_inputs;

  assign unused_inputs = ^{clk, rst_n, svc_sec_valid, svc_sec_req, out_ctx_event, inb_ctx_event,
      inb_ctx_free_buffers, inb_ctx_read_mark, inb_ctx_read_seen};

  assign seal_svc_rsp_valid = 1'b0;
  assign seal_svc_rdata = '0;
  assign ctx_svc_sec_events = '0;
  assign ctx_quarantined = '0;
  assign ctx_hold_timeout_us = HOLD_TIMEOUT_RESET;
  assign ctx_inb_mark_valid = 1'b0;
  assign ctx_inb_mark_context = '0;
  assign ctx_inb_mark = '0;
  assign ctx_inb_read_context = '0;

endmodule
