// AES engine checker

module gva_aes_ctr_sva
  import gva_aes_pkg::*;
#(
    parameter int unsigned NUM_CONTEXTS = AES_NUM_CONTEXTS,
    parameter int unsigned TAG_W = AES_TAG_W,
    localparam int unsigned CONTEXT_W = $clog2(NUM_CONTEXTS)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     out_aes_req_valid,
    input logic                     aes_out_req_ready,
    input aes_req_t                 out_aes_req,
    input logic                     aes_out_rsp_valid,
    input aes_rsp_t                 aes_out_rsp,
    input logic                     in_aes_req_valid,
    input logic                     aes_in_req_ready,
    input aes_req_t                 in_aes_req,
    input logic                     aes_in_rsp_valid,
    input aes_rsp_t                 aes_in_rsp,
    input logic                     kld_aes_req_valid,
    input logic                     aes_kld_req_ready,
    input aes_req_t                 kld_aes_req,
    input logic                     aes_kld_rsp_valid,
    input aes_rsp_t                 aes_kld_rsp,
    input logic                     aes_keys_rd_valid,
    input logic     [CONTEXT_W-1:0] aes_keys_rd_context,
    input logic                     aes_keys_rd_slot,
    input logic                     keys_aes_rd_slot_valid,
    input logic                     keys_aes_hold
);

  // Fixed request-to-response latency
  localparam int unsigned LATENCY = AES_ROUNDS + 2;

  logic out_accept;
  logic in_accept;
  logic kld_accept;
  logic active_q;
  logic last_grant_out_q;

  assign out_accept = out_aes_req_valid & aes_out_req_ready;
  assign in_accept  = in_aes_req_valid & aes_in_req_ready;
  assign kld_accept = kld_aes_req_valid & aes_kld_req_ready;

  // Track the arbiter's reference state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant_out_q <= 1'b0;
    end else if (out_accept || in_accept) begin
      last_grant_out_q <= out_accept;
    end
  end

  // Nothing is accepted or returned in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_quiet :
      assert (!aes_out_req_ready && !aes_in_req_ready && !aes_kld_req_ready && !aes_keys_rd_valid
              && !aes_out_rsp_valid && !aes_in_rsp_valid && !aes_kld_rsp_valid)
      else $error("gva_aes_ctr_sva: port active in reset");
    end
  end

  // Control outputs are never unknown
  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        aes_out_req_ready,
        aes_in_req_ready,
        aes_kld_req_ready,
        aes_keys_rd_valid,
        aes_out_rsp_valid,
        aes_in_rsp_valid,
        aes_kld_rsp_valid
      }
  ));

  // Requests hold until accepted
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_aes_req_valid && !aes_out_req_ready |=> out_aes_req_valid && $stable(
      out_aes_req
  ));
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_aes_req_valid && !aes_in_req_ready |=> in_aes_req_valid && $stable(
      in_aes_req
  ));
  a_kld_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    kld_aes_req_valid && !aes_kld_req_ready |=> kld_aes_req_valid && $stable(
      kld_aes_req
  ));

  // Contexts stay in range
  a_context_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_aes_req_valid -> 32'(out_aes_req.context_id) < NUM_CONTEXTS)
    && (in_aes_req_valid -> 32'(in_aes_req.context_id) < NUM_CONTEXTS)
    && (kld_aes_req_valid -> 32'(kld_aes_req.context_id) < NUM_CONTEXTS));

  // One grant a cycle, and one key read per grant
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {out_accept, in_accept, kld_accept}
  ));
  a_read_per_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    aes_keys_rd_valid == (out_accept || in_accept || kld_accept));
  a_read_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_accept |-> aes_keys_rd_context == out_aes_req.context_id[CONTEXT_W-1:0]
                   && aes_keys_rd_slot == out_aes_req.slot);
  a_read_in :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_accept |-> aes_keys_rd_context == in_aes_req.context_id[CONTEXT_W-1:0]
                  && aes_keys_rd_slot == in_aes_req.slot);
  a_read_kld :
  assert property (@(posedge clk) disable iff (!rst_n)
    kld_accept |-> aes_keys_rd_context == kld_aes_req.context_id[CONTEXT_W-1:0]
                   && aes_keys_rd_slot == kld_aes_req.slot);

  // A lone direction is never refused, except while the key store is written
  a_out_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    active_q && out_aes_req_valid && !in_aes_req_valid && !kld_accept && !keys_aes_hold
    |-> aes_out_req_ready);
  a_in_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    active_q && in_aes_req_valid && !out_aes_req_valid && !kld_accept && !keys_aes_hold
    |-> aes_in_req_ready);

  // Neither direction reads the key store while it is written
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) keys_aes_hold |-> !out_accept && !in_accept);

  // Both directions alternate
  a_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
    active_q && out_aes_req_valid && in_aes_req_valid && !kld_accept && !keys_aes_hold
    |-> (last_grant_out_q ? in_accept : out_accept));

  // Key load waits at most the limit
  a_kld_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (kld_aes_req_valid && !aes_kld_req_ready) [* AES_KLD_WAIT_LIMIT] |=> aes_kld_req_ready);
  a_kld_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    active_q && kld_aes_req_valid && !out_aes_req_valid && !in_aes_req_valid |-> aes_kld_req_ready);

  // Responses return after the fixed latency
  a_rsp_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {aes_out_rsp_valid, aes_in_rsp_valid, aes_kld_rsp_valid}
  ));
  a_out_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_accept |-> ##LATENCY aes_out_rsp_valid);
  a_in_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_accept |-> ##LATENCY aes_in_rsp_valid);
  a_kld_latency :
  assert property (@(posedge clk) disable iff (!rst_n) kld_accept |-> ##LATENCY aes_kld_rsp_valid);
  a_out_origin :
  assert property (@(posedge clk) disable iff (!rst_n) aes_out_rsp_valid |-> $past(
      out_accept, LATENCY
  ) && aes_out_rsp.tag[TAG_W-1:0] == $past(
      out_aes_req.tag[TAG_W-1:0], LATENCY
  ));
  a_in_origin :
  assert property (@(posedge clk) disable iff (!rst_n) aes_in_rsp_valid |-> $past(
      in_accept, LATENCY
  ) && aes_in_rsp.tag[TAG_W-1:0] == $past(
      in_aes_req.tag[TAG_W-1:0], LATENCY
  ));
  a_kld_origin :
  assert property (@(posedge clk) disable iff (!rst_n) aes_kld_rsp_valid |-> $past(
      kld_accept, LATENCY
  ) && aes_kld_rsp.tag[TAG_W-1:0] == $past(
      kld_aes_req.tag[TAG_W-1:0], LATENCY
  ));

  // Slot valid travels with the block
  a_out_slot_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    aes_out_rsp_valid |-> aes_out_rsp.slot_valid == $past(
      keys_aes_rd_slot_valid, LATENCY - 1
  ));
  a_in_slot_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    aes_in_rsp_valid |-> aes_in_rsp.slot_valid == $past(
      keys_aes_rd_slot_valid, LATENCY - 1
  ));
  a_kld_slot_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    aes_kld_rsp_valid |-> aes_kld_rsp.slot_valid == $past(
      keys_aes_rd_slot_valid, LATENCY - 1
  ));

  // An invalid slot returns zeros
  a_out_invalid_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    aes_out_rsp_valid && !aes_out_rsp.slot_valid |-> aes_out_rsp.block == '0);
  a_in_invalid_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    aes_in_rsp_valid && !aes_in_rsp.slot_valid |-> aes_in_rsp.block == '0);
  a_kld_invalid_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    aes_kld_rsp_valid && !aes_kld_rsp.slot_valid |-> aes_kld_rsp.block == '0);

  // Valid responses carry known data
  a_out_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) aes_out_rsp_valid |-> !$isunknown(aes_out_rsp));
  a_in_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) aes_in_rsp_valid |-> !$isunknown(aes_in_rsp));
  a_kld_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) aes_kld_rsp_valid |-> !$isunknown(aes_kld_rsp));

endmodule

bind gva_aes_ctr gva_aes_ctr_sva #(
    .NUM_CONTEXTS(NUM_CONTEXTS),
    .TAG_W       (TAG_W)
) u_gva_aes_ctr_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .out_aes_req_valid     (out_aes_req_valid),
    .aes_out_req_ready     (aes_out_req_ready),
    .out_aes_req           (out_aes_req),
    .aes_out_rsp_valid     (aes_out_rsp_valid),
    .aes_out_rsp           (aes_out_rsp),
    .in_aes_req_valid      (in_aes_req_valid),
    .aes_in_req_ready      (aes_in_req_ready),
    .in_aes_req            (in_aes_req),
    .aes_in_rsp_valid      (aes_in_rsp_valid),
    .aes_in_rsp            (aes_in_rsp),
    .kld_aes_req_valid     (kld_aes_req_valid),
    .aes_kld_req_ready     (aes_kld_req_ready),
    .kld_aes_req           (kld_aes_req),
    .aes_kld_rsp_valid     (aes_kld_rsp_valid),
    .aes_kld_rsp           (aes_kld_rsp),
    .aes_keys_rd_valid     (aes_keys_rd_valid),
    .aes_keys_rd_context   (aes_keys_rd_context),
    .aes_keys_rd_slot      (aes_keys_rd_slot),
    .keys_aes_rd_slot_valid(keys_aes_rd_slot_valid),
    .keys_aes_hold         (keys_aes_hold)
);
