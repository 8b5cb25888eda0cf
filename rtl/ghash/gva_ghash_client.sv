// GHASH client accumulators

module gva_ghash_client
  import gva_ghash_pkg::*;
#(
    parameter bit SaveEnable = 1'b0
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               client_ghash_blk_valid,
    input  gva_ghash_out_blk_t client_ghash_blk,
    input  gva_ghash_key_t     client_ghash_key,
    input  gva_ghash_word_t    client_ghash_restore_state,
    input  logic               arb_client_grant_s0,
    input  logic               pipe_client_write_s1,
    input  logic               pipe_client_target_s1,
    input  gva_ghash_word_t    mul_client_product_s1,
    output logic               client_arb_request_s0,
    output logic               client_pipe_target_s0,
    output gva_ghash_word_t    client_mul_a_s0,
    output gva_ghash_word_t    client_mul_b_s0,
    output gva_ghash_word_t    client_pipe_other_s1,
    output logic               client_sva_sum_form,
    output logic               client_sva_recent
);

  localparam int unsigned Chains = 2;

  gva_ghash_word_t acc_q[Chains];
  logic [Chains-1:0] live_q;
  logic [Chains-1:0] live_d;
  logic sum_form_q;
  logic recent_q;
  logic issue_s0;
  logic fresh_s0;
  logic use_h_s0;
  logic restore_s0;
  logic target_s0;
  gva_ghash_word_t chain_s0[Chains];
  gva_ghash_word_t base_s0;

  // Hold a block that reads both chains while one of them is still being written
  assign client_arb_request_s0 = client_ghash_blk_valid &
      (client_ghash_blk.first | ~sum_form_q | ~pipe_client_write_s1);
  assign issue_s0 = arb_client_grant_s0;

  // Choose the chain to extend
  assign fresh_s0 = client_ghash_blk.first | sum_form_q;
  assign target_s0 = fresh_s0 ? recent_q : ~recent_q;
  assign use_h_s0 = client_ghash_blk.last | (SaveEnable & client_ghash_blk.pause);
  assign restore_s0 = SaveEnable & client_ghash_blk.first & client_ghash_blk.resume;

  // Read the live chains
  always_comb begin
    for (int unsigned chain = 0; chain < Chains; chain++) begin
      chain_s0[chain] = live_q[chain] ? acc_q[chain] : '0;
    end
  end

  // Form the operand from the running value
  always_comb begin
    if (client_ghash_blk.first) begin
      base_s0 = restore_s0 ? client_ghash_restore_state : '0;
    end else if (sum_form_q) begin
      base_s0 = chain_s0[0] ^ chain_s0[1];
    end else begin
      base_s0 = chain_s0[~recent_q];
    end
  end

  assign client_mul_a_s0 = client_ghash_blk.data ^ base_s0;
  assign client_mul_b_s0 = use_h_s0 ? client_ghash_key.h : client_ghash_key.h_squared;
  assign client_pipe_target_s0 = target_s0;

  // Track the chain form
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_form_q <= 1'b1;
      recent_q   <= 1'b0;
    end else if (issue_s0) begin
      sum_form_q <= use_h_s0;
      recent_q   <= target_s0;
    end
  end

  // Mark chains live on write and clear the other chain on a fresh start
  always_comb begin
    live_d = live_q;
    if (pipe_client_write_s1) begin
      live_d[pipe_client_target_s1] = 1'b1;
    end
    if (issue_s0 && fresh_s0) begin
      live_d[~target_s0] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      live_q <= live_d;
    end
  end

  // Write back products on a gated clock, because a hold mux on every accumulator bit
  // costs more than one gate per chain
  for (genvar chain = 0; chain < Chains; chain++) begin : g_chain
    logic chain_clk;

    gva_clock_gate u_chain_gate (
        .clk        (clk),
        .enable     (pipe_client_write_s1 && pipe_client_target_s1 == 1'(chain)),
        .test_enable(1'b0),
        .clk_gated  (chain_clk)
    );

    gva_ghash_word_t chain_q;

    always_ff @(posedge chain_clk) begin
      chain_q <= mul_client_product_s1;
    end

    assign acc_q[chain] = chain_q;
  end

  // Other chain for the final sum
  assign client_pipe_other_s1 = pipe_client_write_s1 ? chain_s0[~pipe_client_target_s1] : '0;

  assign client_sva_sum_form = sum_form_q;
  assign client_sva_recent = recent_q;

  // Unused outbound fields on verifier clients
  if (!SaveEnable) begin : g_no_save
    logic unused_save;
    assign unused_save = ^{
        client_ghash_blk.pause, client_ghash_blk.resume, client_ghash_restore_state
    };
  end

endmodule
