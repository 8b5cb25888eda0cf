// AES-256 counter-mode engine

module gva_aes_ctr
  import gva_aes_pkg::*;
#(
    parameter int unsigned NUM_CONTEXTS = AES_NUM_CONTEXTS,
    parameter int unsigned TAG_W = AES_TAG_W,
    localparam int unsigned CONTEXT_W = $clog2(NUM_CONTEXTS)
) (
    input logic clk,
    input logic rst_n,

    // Outbound direction
    input  logic     out_aes_req_valid,
    output logic     aes_out_req_ready,
    input  aes_req_t out_aes_req,
    output logic     aes_out_rsp_valid,
    output aes_rsp_t aes_out_rsp,

    // Inbound direction
    input  logic     in_aes_req_valid,
    output logic     aes_in_req_ready,
    input  aes_req_t in_aes_req,
    output logic     aes_in_rsp_valid,
    output aes_rsp_t aes_in_rsp,

    // Key load
    input  logic     kld_aes_req_valid,
    output logic     aes_kld_req_ready,
    input  aes_req_t kld_aes_req,
    output logic     aes_kld_rsp_valid,
    output aes_rsp_t aes_kld_rsp,

    // Key store read
    output logic                 aes_keys_rd_valid,
    output logic [CONTEXT_W-1:0] aes_keys_rd_context,
    output logic                 aes_keys_rd_slot,
    input  logic [AES_KEY_W-1:0] keys_aes_rd_key,
    input  logic                 keys_aes_rd_slot_valid,

    // Key-store write in this cycle, so neither direction may read it
    input logic keys_aes_hold
);

  localparam int unsigned KLD_WAIT_W = $clog2(AES_KLD_WAIT_LIMIT + 1);
  localparam int unsigned REQ_W = $bits(aes_req_t);

  // The request and response structs are sized in the package, so the
  // parameters can narrow the context but must match the tag.
  if (NUM_CONTEXTS < 2 || NUM_CONTEXTS > AES_NUM_CONTEXTS) begin : gen_bad_contexts
    $error("gva_aes_ctr: NUM_CONTEXTS must lie in 2 to %0d", AES_NUM_CONTEXTS);
  end
  if (TAG_W != AES_TAG_W) begin : gen_bad_tag
    $error("gva_aes_ctr: TAG_W must equal %0d", AES_TAG_W);
  end

  typedef struct packed {
    logic [AES_BLOCK_W-1:0] state;
    logic [AES_KEY_W-1:0]   key_window;
    logic                   slot_valid;
    logic [TAG_W-1:0]       tag;
  } stage_t;

  typedef logic [AES_NUM_CLIENTS-1:0] client_mask_t;

  // Arbitration state
  logic                           accept_enable_q;
  logic                           turn_inbound_q;
  logic         [ KLD_WAIT_W-1:0] kld_wait_q;
  logic         [ KLD_WAIT_W-1:0] kld_wait_d;
  logic                           kld_urgent;
  logic                           kld_grant;
  logic                           out_grant;
  logic                           in_grant;
  logic                           turn_enable;
  client_mask_t                   issue_grant;
  aes_req_t                       issue_req;

  // Pipeline registers
  client_mask_t                   issue_client_q;
  logic         [AES_BLOCK_W-1:0] issue_block_q;
  logic         [      TAG_W-1:0] issue_tag_q;
  client_mask_t                   round_client_q  [1:AES_ROUNDS];
  stage_t                         round_stage_q   [1:AES_ROUNDS];
  stage_t                         round_stage_d   [1:AES_ROUNDS];
  client_mask_t                   rsp_client_n_q;
  aes_rsp_t                       rsp_n_q;
  client_mask_t                   round_client    [1:AES_ROUNDS];
  logic                           last_slot_valid;
  logic         [      TAG_W-1:0] last_tag;
  logic         [AES_BLOCK_W-1:0] last_state;
  logic         [AES_BLOCK_W-1:0] rsp_block_mask;
  aes_rsp_t                       rsp_d;

  // Hold every port off until the first clock after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_enable_q <= 1'b0;
    end else begin
      accept_enable_q <= 1'b1;
    end
  end

  // Grant key load when idle or after its wait limit
  assign kld_urgent = kld_wait_q >= KLD_WAIT_W'(AES_KLD_WAIT_LIMIT);
  assign kld_grant = accept_enable_q & kld_aes_req_valid
      & (kld_urgent | ~(out_aes_req_valid | in_aes_req_valid));

  // Alternate the directions when both request
  assign aes_out_req_ready = accept_enable_q & ~keys_aes_hold & ~kld_grant & (~in_aes_req_valid | ~turn_inbound_q);
  assign aes_in_req_ready = accept_enable_q & ~keys_aes_hold & ~kld_grant & (~out_aes_req_valid | turn_inbound_q);
  assign aes_kld_req_ready = kld_grant;
  assign out_grant = out_aes_req_valid & aes_out_req_ready;
  assign in_grant = in_aes_req_valid & aes_in_req_ready;
  assign turn_enable = out_grant | in_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_inbound_q <= 1'b0;
    end else if (turn_enable) begin
      turn_inbound_q <= out_grant;
    end
  end

  // Count key-load wait cycles
  assign kld_wait_d = (kld_aes_req_valid & ~kld_grant) ? kld_wait_q + 1'b1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kld_wait_q <= '0;
    end else begin
      kld_wait_q <= kld_wait_d;
    end
  end

  // Select the granted request
  assign issue_grant[AES_CLIENT_OUT] = out_grant;
  assign issue_grant[AES_CLIENT_IN] = in_grant;
  assign issue_grant[AES_CLIENT_KLD] = kld_grant;
  assign issue_req = ({REQ_W{out_grant}} & out_aes_req) | ({REQ_W{in_grant}} & in_aes_req)
      | ({REQ_W{kld_grant}} & kld_aes_req);

  // Read the key one cycle ahead of round 1
  assign aes_keys_rd_valid = |issue_grant;
  assign aes_keys_rd_context = issue_req.context_id[CONTEXT_W-1:0];
  assign aes_keys_rd_slot = issue_req.slot;

  // Issue stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_client_q <= '0;
    end else begin
      issue_client_q <= issue_grant;
    end
  end

  always_ff @(posedge clk) begin
    issue_block_q <= issue_req.block;
    issue_tag_q   <= issue_req.tag[TAG_W-1:0];
  end

  // Add the first round key
  assign round_stage_d[1] = '{
          state: issue_block_q ^ keys_aes_rd_key[AES_KEY_W-1:AES_BLOCK_W],
          key_window: keys_aes_rd_key,
          slot_valid: keys_aes_rd_slot_valid,
          tag: issue_tag_q
      };

  // Round stages
  for (genvar round = 1; round <= AES_ROUNDS; round++) begin : gen_round
    localparam bit COPY_INVERTED = (round % 2) == 1;
    localparam client_mask_t CLIENT_POLARITY = {AES_NUM_CLIENTS{COPY_INVERTED}};
    localparam stage_t POLARITY = '{
        state: '0,
        key_window: {{AES_BLOCK_W{round > 1}}, AES_BLOCK_W'(0)},
        slot_valid: COPY_INVERTED,
        tag: {TAG_W{COPY_INVERTED}}
    };

    client_mask_t                   round_client_d;
    stage_t                         stage;
    logic         [AES_BLOCK_W-1:0] round_state;

    // Restore the stored polarity
    // The flops have only an inverted output, so a bit copied unchanged from one
    // stage to the next would need an inverter. Copied fields are stored inverted
    // in odd stages and the previous round key from stage 2 on, to avoid them.
    assign round_client[round] = round_client_q[round] ^ CLIENT_POLARITY;
    assign stage = round_stage_q[round] ^ POLARITY;

    assign round_client_d = ((round == 1) ? issue_client_q : round_client[round-1]) ^ CLIENT_POLARITY;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        round_client_q[round] <= CLIENT_POLARITY;
      end else begin
        round_client_q[round] <= round_client_d;
      end
    end

    always_ff @(posedge clk) begin
      round_stage_q[round] <= round_stage_d[round] ^ POLARITY;
    end

    gva_aes_round #(
        .LAST_ROUND(round == AES_ROUNDS)
    ) u_round (
        .round_state_in (stage.state),
        .round_key      (stage.key_window[AES_BLOCK_W-1:0]),
        .round_state_out(round_state)
    );

    if (round < AES_ROUNDS) begin : gen_key_step
      logic [AES_KEY_W-1:0] key_window;

      gva_aes_key_step #(
          .KEY_INDEX(round + 1)
      ) u_key_step (
          .key_window_in (stage.key_window),
          .key_window_out(key_window)
      );

      assign round_stage_d[round+1] = '{
              state: round_state,
              key_window: key_window,
              slot_valid: stage.slot_valid,
              tag: stage.tag
          };
    end else begin : gen_last
      assign last_state = round_state;
      assign last_slot_valid = stage.slot_valid;
      assign last_tag = stage.tag;
    end
  end

  // Zero the block of an invalid slot
  assign rsp_block_mask = {AES_BLOCK_W{last_slot_valid}};
  assign rsp_d = '{
          block: last_state & rsp_block_mask,
          slot_valid: last_slot_valid,
          tag: last_tag
      };

  // Output stage
  // The response is stored inverted so that the inverted flop outputs drive the
  // ports without an inverter.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_client_n_q <= '1;
    end else begin
      rsp_client_n_q <= ~round_client[AES_ROUNDS];
    end
  end

  always_ff @(posedge clk) begin
    rsp_n_q <= ~rsp_d;
  end

  assign aes_out_rsp_valid = ~rsp_client_n_q[AES_CLIENT_OUT];
  assign aes_in_rsp_valid = ~rsp_client_n_q[AES_CLIENT_IN];
  assign aes_kld_rsp_valid = ~rsp_client_n_q[AES_CLIENT_KLD];
  assign aes_out_rsp = ~rsp_n_q;
  assign aes_in_rsp = ~rsp_n_q;
  assign aes_kld_rsp = ~rsp_n_q;

endmodule
