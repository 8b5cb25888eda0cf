// Outbound drop counting and error log
module gva_seal_outbound_events
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_seal_outbound_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Drops seen by the output stage
    input logic                        drop_marker,
    input logic                        nullified,
    input out_outcome_e                outcome,
    input out_sec_cause_e              sec_cause,
    input context_t                    context_id,
    input logic           [DATA_W-1:0] header,

    // Events
    output gva_ctx_event_t  out_ctx_event,
    output gva_events_t     seal_svc_events,
    output gva_error_log_t  seal_svc_error,
    output gva_sec_events_t out_svc_sec_events
);

  logic                        drop_event;
  logic           [       3:0] drop_cause;
  out_sec_cause_e              drop_sec;
  logic                        error_valid_q;
  logic           [       3:0] error_cause_q;

  // Name the cause of a drop
  assign drop_event = drop_marker || nullified;

  always_comb begin
    drop_cause = 4'(EVENT_ZEROIZE_DISCARD);
    drop_sec   = SEC_NONE;
    if (drop_marker) begin
      if (outcome == OUTCOME_POISON_DROP) begin
        drop_cause = 4'(EVENT_POISON_DROP);
      end else if (outcome == OUTCOME_SEALED_DROP) begin
        drop_cause = 4'(EVENT_SEALED_DROP);
        drop_sec   = sec_cause;
      end
    end
  end

  // Pulse the counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seal_svc_events    <= '0;
      out_ctx_event      <= '0;
      out_svc_sec_events <= '0;
      error_valid_q      <= 1'b0;
      error_cause_q      <= '0;
    end else begin
      seal_svc_events    <= '0;
      out_ctx_event      <= '0;
      out_svc_sec_events <= '0;
      error_valid_q      <= drop_event;
      if (drop_event) begin
        seal_svc_events[drop_cause]         <= 1'b1;
        out_ctx_event.valid                 <= 1'b1;
        out_ctx_event.kind                  <= CTX_EVENT_DROP;
        out_ctx_event.context_id            <= context_id;
        error_cause_q                       <= drop_cause;
        out_svc_sec_events.no_key_drop      <= (drop_sec == SEC_NO_KEY);
        out_svc_sec_events.exhausted_drop   <= (drop_sec == SEC_EXHAUSTED);
        out_svc_sec_events.quarantined_drop <= (drop_sec == SEC_QUARANTINED);
      end
    end
  end

  // The header comes from the entry of the drop, read a cycle earlier
  assign seal_svc_error = '{valid: error_valid_q, cause: error_cause_q, header: header};

endmodule
