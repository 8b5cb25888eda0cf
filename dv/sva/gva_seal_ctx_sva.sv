// Sealed-path register and counter checks
module gva_seal_ctx_sva
  import gva_pkg::*;
  import gva_seal_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS
    /* verilator lint_on VARHIDDEN */
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               svc_sec_valid,
    input gva_sec_req_t                       svc_sec_req,
    input logic                               seal_svc_rsp_valid,
    input gva_sec_events_t                    ctx_svc_sec_events,
    input gva_ctx_event_t                     out_ctx_event,
    input logic            [NUM_CONTEXTS-1:0] ctx_quarantined,
    input logic                               ctx_inb_mark_valid,
    input logic                               inb_ctx_read_fresh
);

  localparam int unsigned RESPONSE_CYCLES = 8;

  // Track the request of this block's ranges
  logic [13:0] offset;
  logic        owned_request;
  logic        outstanding_q;

  assign offset = {svc_sec_req.dw_addr, 2'b00};
  assign owned_request = svc_sec_valid &&
      (((offset >= SEC_SEAL_GLOBAL_BASE) && (offset <= SEC_SEAL_GLOBAL_LAST)) ||
       (offset[13:11] == SEC_SEAL_CONTEXT_BASE[13:11]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
    end else if (owned_request || seal_svc_rsp_valid) begin
      outstanding_q <= owned_request;
    end
  end

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !seal_svc_rsp_valid && !ctx_inb_mark_valid &&
                   (ctx_quarantined == '0));

  // One request at a time, each answered exactly once and in time
  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) owned_request |-> !outstanding_q);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) seal_svc_rsp_valid |-> outstanding_q);

  a_response_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
                   owned_request |-> ##[1:RESPONSE_CYCLES] seal_svc_rsp_valid);

  a_response_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seal_svc_rsp_valid |=> !seal_svc_rsp_valid);

  a_mark_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_inb_mark_valid |=> !ctx_inb_mark_valid);

  // The inbound stage's mark read is stale for one cycle at most
  m_read_fresh :
  assume property (@(posedge clk) disable iff (!rst_n) !inb_ctx_read_fresh |=> inb_ctx_read_fresh);

  // Only the quarantine event is driven here
  a_own_event_only :
  assert property (@(posedge clk) disable iff (!rst_n)
                   {ctx_svc_sec_events.quarantined_drop, ctx_svc_sec_events.exhausted_drop,
                    ctx_svc_sec_events.no_key_drop, ctx_svc_sec_events.key_refused} == '0);

  // A context enters quarantine with the event
  a_quarantine_event :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_quarantined & ~$past(
      ctx_quarantined
  )) != '0 |-> ctx_svc_sec_events.quarantine_entered);

  // The outbound stage reports drops only
  a_outbound_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_ctx_event.valid |-> out_ctx_event.kind == CTX_EVENT_DROP);

endmodule

// Count pipeline checks
module gva_seal_ctx_counts_sva
  import gva_pkg::*;
  import gva_seal_pkg::*;
#(
    parameter bit RECORD_FIELDS = 1'b1,
    localparam int unsigned NUM_FIELDS = RECORD_FIELDS ? 4 : 1,
    localparam int unsigned WIDTH = RECORD_FIELDS ? 56 : 16
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      update_valid_q,
    input context_t                  update_context_q,
    input logic     [     WIDTH-1:0] count_read_data,
    input logic     [     WIDTH-1:0] count_next,
    input logic     [NUM_FIELDS-1:0] field_stale,
    input logic     [NUM_FIELDS-1:0] field_clear,
    input logic                      view_fresh_q,
    input logic                      view_pending_q,
    input logic                      view_start
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned FAILS_W = 8;

  // One context is never written in two consecutive cycles
  a_no_repeat_write :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid_q && $past(
      update_valid_q
  ) |-> update_context_q != $past(
      update_context_q
  ));

  // A register read needs at most one retry
  a_view_retry_once :
  assert property (@(posedge clk) disable iff (!rst_n) view_pending_q |=> !view_pending_q);

  a_view_done :
  assert property (@(posedge clk) disable iff (!rst_n) view_start |-> ##[1:2] view_fresh_q);

  // Each field grows by at most two, saturates instead of wrapping, and
  // restarts from zero on a clear
  for (genvar field = 0; field < NUM_FIELDS; field++) begin : gen_field
    localparam int unsigned FIELD_W = (field == 3) ? FAILS_W : COUNT_W;
    localparam int unsigned LSB = COUNT_W * field;

    logic [FIELD_W-1:0] old_value;
    logic [FIELD_W-1:0] new_value;

    assign old_value = field_stale[field] ? '0 : count_read_data[LSB+:FIELD_W];
    assign new_value = count_next[LSB+:FIELD_W];

    a_grows :
    assert property (@(posedge clk) disable iff (!rst_n)
                     update_valid_q && !field_clear[field] |->
                     (new_value >= old_value) && ({1'b0, new_value} <= {1'b0, old_value} + 2));

    a_restarts :
    assert property (@(posedge clk) disable iff (!rst_n)
                     update_valid_q && field_clear[field] |-> new_value <= 1);
  end

endmodule

bind gva_seal_ctx gva_seal_ctx_sva #(
    .NUM_CONTEXTS(NUM_CONTEXTS)
) u_gva_seal_ctx_sva (
    .clk(clk),
    .rst_n(rst_n),
    .svc_sec_valid(svc_sec_valid),
    .svc_sec_req(svc_sec_req),
    .seal_svc_rsp_valid(seal_svc_rsp_valid),
    .ctx_svc_sec_events(ctx_svc_sec_events),
    .out_ctx_event(out_ctx_event),
    .ctx_quarantined(ctx_quarantined),
    .ctx_inb_mark_valid(ctx_inb_mark_valid),
    .inb_ctx_read_fresh(inb_ctx_read_fresh)
);

bind gva_seal_ctx_counts gva_seal_ctx_counts_sva #(
    .RECORD_FIELDS(RECORD_FIELDS)
) u_gva_seal_ctx_counts_sva (
    .clk(clk),
    .rst_n(rst_n),
    .update_valid_q(update_valid_q),
    .update_context_q(update_context_q),
    .count_read_data(count_read_data),
    .count_next(count_next),
    .field_stale(field_stale),
    .field_clear(field_clear),
    .view_fresh_q(view_fresh_q),
    .view_pending_q(view_pending_q),
    .view_start(view_start)
);
