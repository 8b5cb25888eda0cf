// GHASH engine

module gva_ghash
  import gva_ghash_pkg::*;
#(
    parameter int unsigned KaratsubaLevels = 4
) (
    input  logic               clk,
    input  logic               rst_n,
    // Outbound stage
    input  logic               out_ghash_blk_valid,
    input  gva_ghash_out_blk_t out_ghash_blk,
    output logic               ghash_out_blk_ready,
    input  gva_ghash_key_t     out_ghash_key,
    input  gva_ghash_word_t    out_ghash_ekj0,
    input  gva_ghash_word_t    out_ghash_restore_state,
    output logic               ghash_out_tag_valid,
    output gva_ghash_word_t    ghash_out_tag,
    output logic               ghash_out_save_valid,
    output gva_ghash_word_t    ghash_out_save_state,
    // Inbound-record verifier
    input  logic               inb_ghash_blk_valid,
    input  gva_ghash_blk_t     inb_ghash_blk,
    output logic               ghash_inb_blk_ready,
    input  gva_ghash_key_t     inb_ghash_key,
    input  gva_ghash_word_t    inb_ghash_ekj0,
    input  gva_ghash_word_t    inb_ghash_expected_tag,
    output logic               ghash_inb_result_valid,
    output gva_ghash_result_t  ghash_inb_result,
    // Sealed-read verifier
    input  logic               rd_ghash_blk_valid,
    input  gva_ghash_out_blk_t rd_ghash_blk,
    output logic               ghash_rd_blk_ready,
    input  gva_ghash_key_t     rd_ghash_key,
    input  gva_ghash_word_t    rd_ghash_ekj0,
    input  gva_ghash_word_t    rd_ghash_expected_tag,
    input  gva_ghash_word_t    rd_ghash_restore_state,
    output logic               ghash_rd_result_valid,
    output gva_ghash_result_t  ghash_rd_result,
    output logic               ghash_rd_save_valid,
    output gva_ghash_word_t    ghash_rd_save_state
);

  typedef enum logic {
    DirOutbound = 1'b0,
    DirInbound  = 1'b1
  } direction_e;

  gva_ghash_out_blk_t client_blk[GhashClients];
  gva_ghash_key_t client_key[GhashClients];
  gva_ghash_word_t client_ekj0[GhashClients];
  gva_ghash_word_t client_expected[GhashClients];
  gva_ghash_word_t client_restore[GhashClients];
  logic [GhashClients-1:0] client_valid;
  logic [GhashClients-1:0] request_s0;
  logic [GhashClients-1:0] grant_s0;
  logic [GhashClients-1:0] client_target_s0;
  gva_ghash_word_t client_a_s0[GhashClients];
  gva_ghash_word_t client_b_s0[GhashClients];
  gva_ghash_word_t client_other_s1[GhashClients];
  logic [GhashClients-1:0] write_s1;
  // The bound checker reads these, so lint sees them unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [GhashClients-1:0] sva_sum_form;
  logic [GhashClients-1:0] sva_recent;
  /* verilator lint_on UNUSEDSIGNAL */

  logic run_q;
  direction_e last_direction_q;
  logic inbound_request_s0;
  logic outbound_grant_s0;
  logic inbound_grant_s0;
  logic issue_s0;
  logic issue_target_s0;
  logic issue_last_s0;
  logic issue_pause_s0;
  logic [GhashClientWidth-1:0] issue_client_s0;
  gva_ghash_word_t mul_a_s0;
  gva_ghash_word_t mul_b_s0;
  gva_ghash_word_t ekj0_s0;
  gva_ghash_word_t expected_s0;

  logic pipe_valid_s1;
  logic pipe_target_s1;
  logic pipe_last_s1;
  logic pipe_pause_s1;
  logic [GhashClientWidth-1:0] pipe_client_s1;
  gva_ghash_word_t ekj0_s1;
  gva_ghash_word_t expected_s1;
  gva_ghash_word_t product_s1;
  gva_ghash_word_t other_s1;
  gva_ghash_word_t tag_s1;

  logic [GhashClients-1:0] result_valid_q;
  logic out_save_valid_q;
  logic rd_save_valid_q;
  gva_ghash_word_t result_tag_q;
  logic result_match_q;

  // Gather client inputs
  assign client_valid = {rd_ghash_blk_valid, inb_ghash_blk_valid, out_ghash_blk_valid};
  assign client_blk[GhashClientOut] = out_ghash_blk;
  assign client_blk[GhashClientInb] = widen_blk(inb_ghash_blk);
  assign client_blk[GhashClientRd] = rd_ghash_blk;
  assign client_key[GhashClientOut] = out_ghash_key;
  assign client_key[GhashClientInb] = inb_ghash_key;
  assign client_key[GhashClientRd] = rd_ghash_key;
  assign client_ekj0[GhashClientOut] = out_ghash_ekj0;
  assign client_ekj0[GhashClientInb] = inb_ghash_ekj0;
  assign client_ekj0[GhashClientRd] = rd_ghash_ekj0;
  assign client_expected[GhashClientOut] = '0;
  assign client_expected[GhashClientInb] = inb_ghash_expected_tag;
  assign client_expected[GhashClientRd] = rd_ghash_expected_tag;
  assign client_restore[GhashClientOut] = out_ghash_restore_state;
  assign client_restore[GhashClientInb] = '0;
  assign client_restore[GhashClientRd] = rd_ghash_restore_state;

  // Hold every ready low until the first clock after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Clients
  for (genvar client = 0; client < GhashClients; client++) begin : g_client
    assign write_s1[client] = pipe_valid_s1 && pipe_client_s1 == GhashClientWidth'(client);

    gva_ghash_client #(
        .SaveEnable(client != GhashClientInb)
    ) u_client (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .client_ghash_blk_valid    (client_valid[client] & run_q),
        .client_ghash_blk          (client_blk[client]),
        .client_ghash_key          (client_key[client]),
        .client_ghash_restore_state(client_restore[client]),
        .arb_client_grant_s0       (grant_s0[client]),
        .pipe_client_write_s1      (write_s1[client]),
        .pipe_client_target_s1     (pipe_target_s1),
        .mul_client_product_s1     (product_s1),
        .client_arb_request_s0     (request_s0[client]),
        .client_pipe_target_s0     (client_target_s0[client]),
        .client_mul_a_s0           (client_a_s0[client]),
        .client_mul_b_s0           (client_b_s0[client]),
        .client_pipe_other_s1      (client_other_s1[client]),
        .client_sva_sum_form       (sva_sum_form[client]),
        .client_sva_recent         (sva_recent[client])
    );
  end

  // Alternate directions, sealed reads first within inbound
  assign inbound_request_s0 = request_s0[GhashClientInb] | request_s0[GhashClientRd];
  assign outbound_grant_s0 = request_s0[GhashClientOut] &
      (~inbound_request_s0 | last_direction_q == DirInbound);
  assign inbound_grant_s0 = inbound_request_s0 &
      (~request_s0[GhashClientOut] | last_direction_q == DirOutbound);
  assign grant_s0[GhashClientOut] = outbound_grant_s0;
  assign grant_s0[GhashClientRd] = inbound_grant_s0 & request_s0[GhashClientRd];
  assign grant_s0[GhashClientInb] = inbound_grant_s0 & ~request_s0[GhashClientRd] &
      request_s0[GhashClientInb];
  assign issue_s0 = |grant_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_direction_q <= DirOutbound;
    end else if (issue_s0) begin
      last_direction_q <= inbound_grant_s0 ? DirInbound : DirOutbound;
    end
  end

  assign ghash_out_blk_ready = grant_s0[GhashClientOut];
  assign ghash_inb_blk_ready = grant_s0[GhashClientInb];
  assign ghash_rd_blk_ready  = grant_s0[GhashClientRd];

  // Select the granted client's controls and record keys
  always_comb begin
    ekj0_s0 = '0;
    expected_s0 = '0;
    issue_target_s0 = 1'b0;
    issue_last_s0 = 1'b0;
    issue_pause_s0 = 1'b0;
    issue_client_s0 = '0;
    for (int unsigned client = 0; client < GhashClients; client++) begin
      if (grant_s0[client]) begin
        issue_target_s0 = client_target_s0[client];
        issue_last_s0   = client_blk[client].last;
        issue_pause_s0  = client_blk[client].pause;
        issue_client_s0 = GhashClientWidth'(client);
      end
      if (grant_s0[client] && client_blk[client].last) begin
        ekj0_s0 |= client_ekj0[client];
        expected_s0 |= client_expected[client];
      end
    end
  end

  // Select the operands without zeroing them when idle, because a zero default
  // would add a gate in front of every product register
  assign mul_a_s0 = outbound_grant_s0 ? client_a_s0[GhashClientOut] :
      request_s0[GhashClientRd] ? client_a_s0[GhashClientRd] : client_a_s0[GhashClientInb];
  assign mul_b_s0 = outbound_grant_s0 ? client_b_s0[GhashClientOut] :
      request_s0[GhashClientRd] ? client_b_s0[GhashClientRd] : client_b_s0[GhashClientInb];

  gva_ghash_mul #(
      .KaratsubaLevels(KaratsubaLevels)
  ) u_mul (
      .clk           (clk),
      .mul_a_s0      (mul_a_s0),
      .mul_b_s0      (mul_b_s0),
      .mul_product_s1(product_s1)
  );

  // Pipeline control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_s1  <= 1'b0;
      pipe_target_s1 <= 1'b0;
      pipe_last_s1   <= 1'b0;
      pipe_pause_s1  <= 1'b0;
      pipe_client_s1 <= '0;
    end else begin
      pipe_valid_s1  <= issue_s0;
      pipe_target_s1 <= issue_target_s0;
      pipe_last_s1   <= issue_s0 & issue_last_s0;
      pipe_pause_s1  <= issue_s0 & issue_pause_s0;
      pipe_client_s1 <= issue_client_s0;
    end
  end

  // Record keys travel beside the block and load every cycle, because only a last block reads them
  always_ff @(posedge clk) begin
    ekj0_s1     <= ekj0_s0;
    expected_s1 <= expected_s0;
  end

  // Sum the chains and mask the tag
  always_comb begin
    other_s1 = '0;
    for (int unsigned client = 0; client < GhashClients; client++) begin
      other_s1 |= client_other_s1[client];
    end
  end

  assign tag_s1 = product_s1 ^ other_s1 ^ ekj0_s1;

  // Compare all 128 bits at once so a failing tag takes the same time as a passing one
  always_ff @(posedge clk) begin
    result_tag_q   <= tag_s1;
    result_match_q <= tag_s1 == expected_s1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= '0;
      out_save_valid_q <= 1'b0;
      rd_save_valid_q <= 1'b0;
    end else begin
      result_valid_q <= write_s1 & {GhashClients{pipe_last_s1}};
      out_save_valid_q <= write_s1[GhashClientOut] & pipe_pause_s1 & ~pipe_last_s1;
      rd_save_valid_q <= write_s1[GhashClientRd] & pipe_pause_s1 & ~pipe_last_s1;
    end
  end

  // Results
  assign ghash_out_tag_valid = result_valid_q[GhashClientOut];
  assign ghash_out_tag = result_tag_q;
  assign ghash_out_save_valid = out_save_valid_q;
  assign ghash_out_save_state = result_tag_q;
  assign ghash_inb_result_valid = result_valid_q[GhashClientInb];
  assign ghash_inb_result = '{tag: result_tag_q, match: result_match_q};
  assign ghash_rd_result_valid = result_valid_q[GhashClientRd];
  assign ghash_rd_result = '{tag: result_tag_q, match: result_match_q};
  assign ghash_rd_save_valid = rd_save_valid_q;
  assign ghash_rd_save_state = result_tag_q;

  function automatic gva_ghash_out_blk_t widen_blk(gva_ghash_blk_t blk);
    return '{data: blk.data, first: blk.first, last: blk.last, pause: 1'b0, resume: 1'b0};
  endfunction

endmodule
