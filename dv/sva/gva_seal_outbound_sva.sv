// Outbound sealing stage checks
module gva_seal_outbound_sva
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_ghash_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    localparam int unsigned CONTEXT_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1
    /* verilator lint_on VARHIDDEN */
) (
    input logic               clk,
    input logic               rst_n,
    input logic               rxp_seal_valid,
    input gva_beat_t          rxp_seal_beat,
    input gva_desc_t          rxp_seal_desc,
    input logic               seal_rxp_ready,
    input logic               seal_txo_valid,
    input gva_beat_t          seal_txo_beat,
    input gva_desc_t          seal_txo_desc,
    input logic               txo_seal_ready,
    input logic               out_keys_lookup_valid,
    input logic               keys_out_lookup_ready,
    input gva_key_lookup_t    out_keys_lookup,
    input logic               keys_out_result_valid,
    input gva_key_result_t    keys_out_result,
    input logic               out_keys_record_done,
    input context_t           out_keys_record_context,
    input logic [NUM_CONTEXTS-1:0] keys_seal_zeroize,
    input logic               out_aes_req_valid,
    input logic               aes_out_req_ready,
    input aes_req_t           out_aes_req,
    input logic               out_ghash_blk_valid,
    input gva_ghash_out_blk_t out_ghash_blk,
    input logic               ghash_out_blk_ready,
    input gva_events_t        seal_svc_events,

    // Register-file access of the inner stages
    input logic                    emit_abandon,
    input logic [   CONTEXT_W-1:0] emit_abandon_context,
    input logic [   CONTEXT_W-1:0] emit_context,
    input logic                    entry_open,
    input gva_seal_outbound_pkg::out_entry_t write_entry,
    input logic                    emit_current_valid,
    input gva_seal_outbound_pkg::out_entry_t emit_current_entry,
    input logic                    decide_hand,
    input logic                    decide_check_read,
    input logic                    decide_record_write,
    input logic                    decide_issue_free,
    input logic                    decide_issue_engine,
    input logic                    decide_check_engine,
    input logic                    decide_needs_abandon,

    // Engine outcomes
    input logic                    seal_copy_outcome_valid,
    input logic [             7:0] seal_copy_outcome_tag,

    // Record numbering on arrival
    input logic                                      number_read,
    input logic                                      record_start,
    input gva_seal_outbound_pkg::out_record_number_t arrival_number,
    input logic                                      pending_q
);

  logic output_sop;
  logic aes_fire;
  logic j0_fire;

  assign output_sop = seal_txo_valid && txo_seal_ready && seal_txo_beat.sop;
  assign aes_fire = out_aes_req_valid && aes_out_req_ready;
  assign j0_fire = aes_fire && (out_aes_req.block[31:0] == 32'd1);

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !seal_rxp_ready && !seal_txo_valid &&
                   !out_aes_req_valid && !out_ghash_blk_valid && !out_keys_lookup_valid &&
                   seal_svc_events == '0);

  // Input follows the stream rules
  m_input_stable :
  assume property (@(posedge clk) disable iff (!rst_n)
                   rxp_seal_valid && !seal_rxp_ready |=> rxp_seal_valid && $stable(
      rxp_seal_beat
  ) && (!rxp_seal_beat.sop || $stable(
      rxp_seal_desc
  )));

  // Every request holds until taken
  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seal_txo_valid && !txo_seal_ready |=> seal_txo_valid && $stable(
      seal_txo_beat
  ) && $stable(
      seal_txo_desc
  ));

  a_aes_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_aes_req_valid && !aes_out_req_ready |=> out_aes_req_valid && $stable(
      out_aes_req
  ));

  a_ghash_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_ghash_blk_valid && !ghash_out_blk_ready |=> out_ghash_blk_valid && $stable(
      out_ghash_blk
  ));

  a_lookup_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_keys_lookup_valid && !keys_out_lookup_ready |=> out_keys_lookup_valid &&
                   $stable(
      out_keys_lookup
  ));

  // Known values on every valid
  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) seal_txo_valid |-> !$isunknown(
      {seal_txo_beat.sop, seal_txo_beat.eop, seal_txo_beat.nullify}
  ) && (!seal_txo_beat.sop || !$isunknown(
      {seal_txo_desc.pnum, seal_txo_desc.last, seal_txo_desc.marker}
  )));

  // Posted numbers leave in order, and a TLP with last clear is followed by its own number
  logic  pnum_known_q;
  pnum_t pnum_next_q;
  logic  follow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pnum_known_q <= 1'b0;
      pnum_next_q  <= '0;
      follow_q     <= 1'b0;
    end else if (output_sop) begin
      pnum_known_q <= 1'b1;
      pnum_next_q  <= seal_txo_desc.last ? seal_txo_desc.pnum + 1'b1 : seal_txo_desc.pnum;
      follow_q     <= !seal_txo_desc.last;
    end
  end

  a_pnum_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   output_sop && pnum_known_q |-> seal_txo_desc.pnum == pnum_next_q);

  a_last_followed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   output_sop && follow_q |-> seal_txo_desc.last &&
                   (seal_txo_desc.marker || seal_txo_desc.hdr.kind == KIND_MWR));

  // Counters of a context rise strictly from record to record
  // The counter runs across epochs and key slots, and a restore only raises it, so one running
  // maximum per context covers every key. Keystream blocks are checked as well, because a
  // record abandoned before its J0 has still encrypted data under its counter. An engine record
  // can finish between two pieces of an open record that was allocated before it, so the open
  // record is checked against the enclave's own records only, and an engine record against all.
  logic            [NUM_CONTEXTS-1:0] counter_known_q;
  record_counter_t [NUM_CONTEXTS-1:0] counter_max_q;
  logic            [NUM_CONTEXTS-1:0] enclave_known_q;
  record_counter_t [NUM_CONTEXTS-1:0] enclave_max_q;
  record_counter_t [NUM_CONTEXTS-1:0] counter_last_q;
  record_counter_t                    request_counter;
  logic            [   CONTEXT_W-1:0] request_context;

  assign request_counter = out_aes_req.block[95:32];
  assign request_context = out_aes_req.context_id[CONTEXT_W-1:0];

  // Track whether the key store has handed each context rising counters
  // The rule can only hold while the allocations rise. The key store's own checker asserts that
  // they do, and a unit testbench whose key model breaks that rule turns the check off for the
  // context concerned.
  logic            [   CONTEXT_W-1:0] lookup_context_q;
  logic            [NUM_CONTEXTS-1:0] allocation_known_q;
  logic            [NUM_CONTEXTS-1:0] allocation_rising_q;
  record_counter_t [NUM_CONTEXTS-1:0] allocation_max_q;
  logic                               allocation_fire;

  assign allocation_fire = keys_out_result_valid && (keys_out_result.status == LOOKUP_OK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_context_q    <= '0;
      allocation_known_q  <= '0;
      allocation_rising_q <= '1;
      allocation_max_q    <= '0;
    end else begin
      if (out_keys_lookup_valid && keys_out_lookup_ready) begin
        lookup_context_q <= out_keys_lookup.context_id[CONTEXT_W-1:0];
      end
      if (allocation_fire) begin
        allocation_known_q[lookup_context_q] <= 1'b1;
        allocation_max_q[lookup_context_q]   <= keys_out_result.counter;
        if (allocation_known_q[lookup_context_q] &&
            (keys_out_result.counter <= allocation_max_q[lookup_context_q])) begin
          allocation_rising_q[lookup_context_q] <= 1'b0;
          if (allocation_rising_q[lookup_context_q]) begin
            $display("%m: context %0d got counter %0h after %0h, fresh-counter check off for it",
                     lookup_context_q, keys_out_result.counter, allocation_max_q[lookup_context_q]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_known_q <= '0;
      counter_max_q   <= '0;
      counter_last_q  <= '0;
      enclave_known_q <= '0;
      enclave_max_q   <= '0;
    end else if (j0_fire) begin
      counter_known_q[request_context] <= 1'b1;
      counter_last_q[request_context]  <= request_counter;
      if (!counter_known_q[request_context] || (request_counter > counter_max_q[request_context]))
      begin
        counter_max_q[request_context] <= request_counter;
      end
      if (!decide_issue_engine) begin
        enclave_known_q[request_context] <= 1'b1;
        if (!enclave_known_q[request_context] ||
            (request_counter > enclave_max_q[request_context])) begin
          enclave_max_q[request_context] <= request_counter;
        end
      end
    end
  end

  logic            fresh_known;
  record_counter_t fresh_max;

  assign fresh_known = decide_issue_engine ? counter_known_q[request_context] :
      enclave_known_q[request_context];
  assign fresh_max = decide_issue_engine ? counter_max_q[request_context] :
      enclave_max_q[request_context];

  a_counter_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
                   aes_fire && fresh_known && allocation_rising_q[request_context] |->
                   request_counter > fresh_max)
  else
    $error(
        "context %0d uses counter %0h, not above the highest finished record's %0h",
        request_context,
        request_counter,
        fresh_max
    );

  // Two successive records of a context never share a counter, whatever the key store does
  a_counter_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   j0_fire && counter_known_q[request_context] |->
                   request_counter != counter_last_q[request_context]);

  // A failure names the context whose open record number was read in the cycle before
  a_failure_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   emit_abandon |-> emit_abandon_context == $past(
      emit_context
  ));

  // The piece position is never read in the cycle it is written
  a_piece_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(decide_hand && decide_check_read));

  // The keystream fields are read once per piece, after their write and after the last request
  // of the piece before
  a_issue_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(decide_hand && decide_record_write));

  a_issue_read_free :
  assert property (@(posedge clk) disable iff (!rst_n) decide_hand |-> decide_issue_free);

  // The header word of the entry in flight is never overwritten, so a drop logs its own header
  a_header_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   entry_open |-> !(emit_current_valid && (write_entry == emit_current_entry)));

  // Every sealed entry takes the count of record starts of its context, kept here apart from the
  // register file, its forwarding and its sweep
  gva_seal_outbound_pkg::out_record_number_t [NUM_CONTEXTS-1:0] model_number_q;
  gva_seal_outbound_pkg::out_record_number_t                    model_expected_q;
  logic                                      [   CONTEXT_W-1:0] model_context;

  assign model_context = rxp_seal_desc.context_id[CONTEXT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_number_q   <= '0;
      model_expected_q <= '0;
    end else if (number_read) begin
      model_number_q[model_context] <= model_number_q[model_context] + record_start;
      model_expected_q              <= model_number_q[model_context] + record_start;
    end
  end

  // Arm the report model at the first reset, since a random start state can pulse before it
  bit report_model_armed;
  initial report_model_armed = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      report_model_armed <= 1'b1;
    end
  end

  // Exactly one outcome for each engine TLP, in the order the TLPs arrived
  logic [7:0] outcome_model_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outcome_model_q.delete();
    end else begin
      if (report_model_armed && seal_copy_outcome_valid) begin
        if (outcome_model_q.size() == 0) begin
          $error("engine outcome for tag %0d without an engine TLP", seal_copy_outcome_tag);
        end else begin
          if (outcome_model_q[0] != seal_copy_outcome_tag) begin
            $error("engine outcome for tag %0d, expected tag %0d", seal_copy_outcome_tag,
                   outcome_model_q[0]);
          end
          void'(outcome_model_q.pop_front());
        end
      end
      if (rxp_seal_valid && seal_rxp_ready && rxp_seal_beat.sop && rxp_seal_desc.internal &&
          !rxp_seal_desc.marker) begin
        outcome_model_q.push_back(rxp_seal_desc.hdr.tag);
      end
    end
  end

  a_outcome_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   outcome_model_q.size() <= gva_seal_outbound_pkg::OUT_ENTRIES + 2);

  // An engine record never ends the open record of its context. The abandon request is raised
  // only in the check step, so the engine flag of the entry alone qualifies it.
  a_engine_keeps_open :
  assert property (@(posedge clk) disable iff (!rst_n)
                   decide_check_engine |-> !decide_needs_abandon);

  // An engine record's data is followed by its own metadata write or a marker
  logic       engine_follow_q;
  logic [7:0] engine_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_follow_q <= 1'b0;
      engine_tag_q    <= '0;
    end else if (output_sop) begin
      engine_follow_q <= seal_txo_desc.internal && !seal_txo_desc.last;
      engine_tag_q    <= seal_txo_desc.hdr.tag;
    end
  end

  a_engine_metadata :
  assert property (@(posedge clk) disable iff (!rst_n)
                   output_sop && engine_follow_q |-> seal_txo_desc.marker ||
                   (seal_txo_desc.internal && seal_txo_desc.last &&
                    (seal_txo_desc.hdr.tag == engine_tag_q)));

  // A record's end is reported no later than the cycle in which the next allocation of its context
  // is taken, so that a pending rollover sees the boundary. A zeroize ends the record unreported.
  logic                    allocation_engine_q;
  context_t                allocation_context_q;
  logic [NUM_CONTEXTS-1:0] unreported_q;
  logic                    reported_now;

  always_ff @(posedge clk) begin
    if (out_keys_lookup_valid && keys_out_lookup_ready) begin
      allocation_engine_q  <= out_keys_lookup.engine;
      allocation_context_q <= out_keys_lookup.context_id;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unreported_q <= '0;
    end else begin
      for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
        if (keys_seal_zeroize[context_id]) begin
          unreported_q[context_id] <= 1'b0;
        end else if (keys_out_result_valid && (keys_out_result.status == LOOKUP_OK) &&
                     !allocation_engine_q && (allocation_context_q == context_id)) begin
          unreported_q[context_id] <= 1'b1;
        end else if (out_keys_record_done && (out_keys_record_context == context_id)) begin
          unreported_q[context_id] <= 1'b0;
        end
      end
    end
  end

  assign reported_now = out_keys_record_done &&
      (out_keys_record_context == out_keys_lookup.context_id);

  a_boundary_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_keys_lookup_valid && keys_out_lookup_ready && !out_keys_lookup.engine |->
                   !unreported_q[out_keys_lookup.context_id[CONTEXT_W-1:0]] || reported_now);

  a_number_count :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q |-> arrival_number == model_expected_q);

endmodule

bind gva_seal_outbound gva_seal_outbound_sva #(
    .NUM_CONTEXTS(NUM_CONTEXTS)
) u_gva_seal_outbound_sva (
    .*,
    .emit_current_valid (u_emit.current_valid_q),
    .emit_current_entry (u_emit.current_entry),
    .decide_hand        (u_decide.hand),
    .decide_check_read  (u_decide.check_read),
    .decide_record_write(u_decide.record_write),
    .decide_issue_free  (u_decide.issue_free),
    .decide_issue_engine(u_decide.issue_engine_q),
    .decide_check_engine(u_decide.internal),
    .decide_needs_abandon(u_decide.needs_abandon)
);
