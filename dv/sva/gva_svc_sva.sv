// Register service checks
module gva_svc_sva
  import gva_pkg::*;
  import gva_svc_pkg::*;
  import gva_seal_pkg::*;
  import gva_copy_pkg::*;
#(
    parameter bit SIDE_IS_HOST = 1'b0
) (
    input logic           clk,
    input logic           rst_n,
    input logic           rxp_svc_valid,
    input gva_reg_req_t   rxp_svc_req,
    input logic           svc_rxp_ready,
    input logic           svc_txo_cpl_valid,
    input gva_local_cpl_t svc_txo_cpl,
    input logic           txo_svc_cpl_ready,
    input logic           svc_txo_irq_valid,
    input gva_irq_t       svc_txo_irq,
    input logic           txo_svc_irq_ready,
    input logic           svc_xlt_enclave_table_valid,
    input gva_table_req_t svc_xlt_enclave_table_req,
    input logic           xlt_svc_enclave_table_ready,
    input logic           svc_xlt_host_table_valid,
    input gva_table_req_t svc_xlt_host_table_req,
    input logic           xlt_svc_host_table_ready,
    input logic           svc_xlt_view_valid,
    input gva_table_req_t svc_xlt_view_req,
    input logic           xlt_svc_view_ready,
    input logic           svc_sec_valid,
    input gva_sec_req_t   svc_sec_req,
    input logic           keys_svc_rsp_valid,
    input logic           seal_svc_rsp_valid,
    input logic           copy_svc_rsp_valid,
    input logic           svc_peer_word_valid,
    input svc_word_op_t   svc_peer_word,
    input logic           peer_svc_word_ready,
    input logic           peer_svc_word_rsp_valid,
    input logic           svc_peer_word_ready,
    input logic           words_swept,
    input logic           svc_rxp_credit_nph_valid,
    input logic           req_valid_s1,
    input gva_reg_req_t   req_s1,
    input logic           step_ready_s1,
    input logic           cpl_free
);

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !svc_rxp_ready && !svc_txo_cpl_valid &&
                   !svc_txo_irq_valid && !svc_xlt_enclave_table_valid &&
                   !svc_xlt_host_table_valid && !svc_xlt_view_valid && !svc_peer_word_valid &&
                   !svc_peer_word_ready);

  // Nothing is taken before the stored words are swept
  a_sweep_quiet :
  assert property (@(posedge clk) !words_swept |-> !svc_rxp_ready && !svc_peer_word_ready &&
                   !svc_peer_word_valid);

  // Offers hold until taken
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   svc_txo_cpl_valid && !txo_svc_cpl_ready |=>
                   svc_txo_cpl_valid && $stable(
      svc_txo_cpl
  ));

  a_irq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   svc_txo_irq_valid && !txo_svc_irq_ready |=>
                   svc_txo_irq_valid && $stable(
      svc_txo_irq
  ));

  a_enclave_table_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   svc_xlt_enclave_table_valid && !xlt_svc_enclave_table_ready |=>
                   svc_xlt_enclave_table_valid && $stable(
      svc_xlt_enclave_table_req
  ));

  a_host_table_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   svc_xlt_host_table_valid && !xlt_svc_host_table_ready |=>
                   svc_xlt_host_table_valid && $stable(
      svc_xlt_host_table_req
  ));

  a_view_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   svc_xlt_view_valid && !xlt_svc_view_ready |=>
                   svc_xlt_view_valid && $stable(
      svc_xlt_view_req
  ));

  // One table access at a time, and the view port only reads
  a_one_table :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {svc_xlt_enclave_table_valid, svc_xlt_host_table_valid, svc_xlt_view_valid}
  ));

  a_view_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
                   svc_xlt_view_valid |-> !svc_xlt_view_req.write);

  // Completions describe a successful 1 or 2 DW read
  a_cpl_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   svc_txo_cpl_valid |-> svc_txo_cpl.hdr.status == CPL_SC &&
                   svc_txo_cpl.hdr.with_data && svc_txo_cpl.hdr.byte_count >= 1 &&
                   svc_txo_cpl.hdr.byte_count <= 8 &&
                   (svc_txo_cpl.hdr.length_dw == 1 || svc_txo_cpl.hdr.length_dw == 2));

  // Sealed-path and copy engine forwarding: one request at a time, each with
  // exactly one response, and the request held until then
  logic         sec_outstanding_q;
  gva_sec_req_t sec_req_q;
  logic         sec_response;

  assign sec_response = keys_svc_rsp_valid || seal_svc_rsp_valid || copy_svc_rsp_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_outstanding_q <= 1'b0;
      sec_req_q <= '0;
    end else begin
      if (svc_sec_valid) begin
        sec_outstanding_q <= !sec_response;
        sec_req_q <= svc_sec_req;
      end else if (sec_response) begin
        sec_outstanding_q <= 1'b0;
      end
    end
  end

  a_sec_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !svc_sec_valid);

  a_sec_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) svc_sec_valid |-> !sec_outstanding_q);

  a_sec_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sec_response |-> sec_outstanding_q || svc_sec_valid);

  a_sec_one_responder :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {keys_svc_rsp_valid, seal_svc_rsp_valid, copy_svc_rsp_valid}
  ));

  a_sec_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sec_outstanding_q |-> svc_sec_req == sec_req_q);

  a_sec_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   svc_sec_valid |-> ({svc_sec_req.dw_addr, 2'b00} >= SEC_KEYS_GLOBAL_BASE &&
                                      {svc_sec_req.dw_addr, 2'b00} <= SEC_SEAL_GLOBAL_LAST) ||
                   svc_sec_req.dw_addr[13:12] == SEC_KEYS_CONTEXT_BASE[13:12] ||
                   ({svc_sec_req.dw_addr, 2'b00} >= OFFSET_COPY &&
                    {svc_sec_req.dw_addr, 2'b00} <= OFFSET_COPY_LAST &&
                    !({svc_sec_req.dw_addr, 2'b00} >= OFFSET_COPY_RECORDS_SPILLED &&
                      {svc_sec_req.dw_addr, 2'b00} <= OFFSET_COPY_DESCRIPTORS_FAILED)));

  if (SIDE_IS_HOST) begin : gen_host
    a_sec_host_silent :
    assert property (@(posedge clk) !svc_sec_valid);
  end

  // The copy engine answers only the requests of its own range
  a_copy_response_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   copy_svc_rsp_valid |-> (svc_sec_req.dw_addr >= OFFSET_COPY[REG_ADDR_W-1:2]) &&
                   (svc_sec_req.dw_addr <= OFFSET_COPY_LAST[REG_ADDR_W-1:2]));

  // Word accesses to the other side hold until taken, and each read taken
  // there is answered in the next cycle
  logic peer_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_read_q <= 1'b0;
    end else begin
      peer_read_q <= svc_peer_word_valid && peer_svc_word_ready && !svc_peer_word.write;
    end
  end

  a_peer_word_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   svc_peer_word_valid && !peer_svc_word_ready |=>
                   svc_peer_word_valid && $stable(
      svc_peer_word
  ));

  a_peer_word_answered :
  assert property (@(posedge clk) disable iff (!rst_n) peer_svc_word_rsp_valid == peer_read_q);

  // A read step never waits for room in the completion queue, as long as the controller keeps
  // within its NPH credits
  a_cpl_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid_s1 && !req_s1.write && step_ready_s1 |-> cpl_free);

  // One NPH per completion that leaves
  a_cpl_credit_on_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
                   svc_txo_cpl_valid && txo_svc_cpl_ready |=> svc_rxp_credit_nph_valid);

  a_cpl_credit_only_on_pop :
  assert property (@(posedge clk) disable iff (!rst_n) svc_rxp_credit_nph_valid |-> $past(
      svc_txo_cpl_valid && txo_svc_cpl_ready
  ));

  // Requests are 1 or 2 DW
  a_req_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rxp_svc_valid |-> rxp_svc_req.length_dw == 1 || rxp_svc_req.length_dw == 2);

endmodule

bind gva_svc gva_svc_sva #(
    .SIDE_IS_HOST(SIDE_IS_HOST)
) u_gva_svc_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rxp_svc_valid(rxp_svc_valid),
    .rxp_svc_req(rxp_svc_req),
    .svc_rxp_ready(svc_rxp_ready),
    .svc_txo_cpl_valid(svc_txo_cpl_valid),
    .svc_txo_cpl(svc_txo_cpl),
    .txo_svc_cpl_ready(txo_svc_cpl_ready),
    .svc_txo_irq_valid(svc_txo_irq_valid),
    .svc_txo_irq(svc_txo_irq),
    .txo_svc_irq_ready(txo_svc_irq_ready),
    .svc_xlt_enclave_table_valid(svc_xlt_enclave_table_valid),
    .svc_xlt_enclave_table_req(svc_xlt_enclave_table_req),
    .xlt_svc_enclave_table_ready(xlt_svc_enclave_table_ready),
    .svc_xlt_host_table_valid(svc_xlt_host_table_valid),
    .svc_xlt_host_table_req(svc_xlt_host_table_req),
    .xlt_svc_host_table_ready(xlt_svc_host_table_ready),
    .svc_xlt_view_valid(svc_xlt_view_valid),
    .svc_xlt_view_req(svc_xlt_view_req),
    .xlt_svc_view_ready(xlt_svc_view_ready),
    .svc_sec_valid(svc_sec_valid),
    .svc_sec_req(svc_sec_req),
    .keys_svc_rsp_valid(keys_svc_rsp_valid),
    .seal_svc_rsp_valid(seal_svc_rsp_valid),
    .copy_svc_rsp_valid(copy_svc_rsp_valid),
    .svc_peer_word_valid(svc_peer_word_valid),
    .svc_peer_word(svc_peer_word),
    .peer_svc_word_ready(peer_svc_word_ready),
    .peer_svc_word_rsp_valid(peer_svc_word_rsp_valid),
    .svc_peer_word_ready(svc_peer_word_ready),
    .words_swept(words_swept),
    .svc_rxp_credit_nph_valid(svc_rxp_credit_nph_valid),
    .req_valid_s1(req_valid_s1),
    .req_s1(req_s1),
    .step_ready_s1(step_ready_s1),
    .cpl_free(cpl_free)
);

// Event counter checks
module gva_svc_counters_sva
  import gva_pkg::*;
  import gva_svc_pkg::*;
#(
    parameter int unsigned PENDING_W = 7,
    parameter int unsigned NUM_COUNTERS = NUM_EVENTS
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   clear_valid,
    input logic              [COUNTER_INDEX_W-1:0]                clear_index,
    input svc_counter_view_t                                      counter_view,
    input logic              [   NUM_COUNTERS-1:0][PENDING_W-1:0] pending_q
);

  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] last_value_q;
  logic [NUM_COUNTERS-1:0]                seen_q;
  logic [NUM_COUNTERS-1:0]                cleared_q;

  // Remember the last value offered for each counter and any clear since
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_value_q <= '0;
      seen_q <= '0;
      cleared_q <= '0;
    end else begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        if (clear_valid && (clear_index == COUNTER_INDEX_W'(index))) begin
          cleared_q[index] <= 1'b1;
        end else if (counter_view.valid && (counter_view.index == COUNTER_INDEX_W'(index))) begin
          cleared_q[index] <= 1'b0;
        end
      end
      if (counter_view.valid) begin
        last_value_q[counter_view.index] <= counter_view.value;
        seen_q[counter_view.index] <= 1'b1;
      end
    end
  end

  // A counter never decreases except when it is cleared
  a_counter_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
                   counter_view.valid && seen_q[counter_view.index] &&
                   !cleared_q[counter_view.index] |->
                   counter_view.value >= last_value_q[counter_view.index]);

  // No pending count reaches its limit, so no event is lost
  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : gen_pending
    a_pending_below_limit :
    assert property (@(posedge clk) disable iff (!rst_n) pending_q[index] != '1);
  end

endmodule

bind gva_svc_counters gva_svc_counters_sva #(
    .PENDING_W(PENDING_W),
    .NUM_COUNTERS(NUM_COUNTERS)
) u_gva_svc_counters_sva (
    .clk(clk),
    .rst_n(rst_n),
    .clear_valid(clear_valid),
    .clear_index(clear_index),
    .counter_view(counter_view),
    .pending_q(pending_q)
);
