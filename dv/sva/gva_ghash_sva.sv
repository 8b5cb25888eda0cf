// GHASH engine checker

module gva_ghash_sva
  import gva_ghash_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  run,
    input logic               [GhashClients-1:0] valid,
    input logic               [GhashClients-1:0] ready,
    input logic               [GhashClients-1:0] request,
    input logic               [GhashClients-1:0] first,
    input logic               [GhashClients-1:0] last,
    input gva_ghash_out_blk_t                    out_blk,
    input gva_ghash_blk_t                        inb_blk,
    input gva_ghash_out_blk_t                    rd_blk,
    input gva_ghash_key_t                        out_key,
    input gva_ghash_key_t                        inb_key,
    input gva_ghash_key_t                        rd_key,
    input logic               [GhashClients-1:0] busy,
    input logic               [GhashClients-1:0] sum_form,
    input logic               [GhashClients-1:0] recent,
    input logic                                  pipe_target,
    input logic               [GhashClients-1:0] result_valid,
    input logic                                  save_valid,
    input logic                                  rd_save_valid
);

  localparam int unsigned Out = int'(GhashClientOut);
  localparam int unsigned Inb = int'(GhashClientInb);
  localparam int unsigned Rd = int'(GhashClientRd);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Handshake stability
  a_out_hold :
  assert property (valid[Out] && !ready[Out] |=> valid[Out] && $stable(
      out_blk
  ) && $stable(
      out_key
  ));
  a_inb_hold :
  assert property (valid[Inb] && !ready[Inb] |=> valid[Inb] && $stable(
      inb_blk
  ) && $stable(
      inb_key
  ));
  a_rd_hold :
  assert property (valid[Rd] && !ready[Rd] |=> valid[Rd] && $stable(rd_blk) && $stable(rd_key));

  a_ready_needs_valid :
  assert property ((ready & ~valid) == '0);

  // No transfer before the first clock after reset
  a_ready_after_reset :
  assert property (!run |-> ready == '0);

  // One grant per cycle
  a_one_grant :
  assert property ($onehot0(ready));

  // Directions alternate when both request, judged by the grants seen here
  logic last_inbound;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_inbound <= 1'b0;
    end else if (ready != '0) begin
      last_inbound <= !ready[Out];
    end
  end

  a_alternate_to_inbound :
  assert property (request[Out] && (request[Inb] || request[Rd]) && !last_inbound |-> !ready[Out]);
  a_alternate_to_outbound :
  assert property (request[Out] && (request[Inb] || request[Rd]) && last_inbound |-> ready[Out]);

  // Sealed reads first within inbound
  a_read_first :
  assert property (request[Rd] |-> !ready[Inb]);

  // Work conserving
  a_no_idle_slot :
  assert property (request != '0 |-> ready != '0);

  // Accumulator ownership
  for (genvar client = 0; client < GhashClients; client++) begin : g_client
    a_pipe_owner :
    assert property (ready[client] |=> busy[client]);

    a_lagged_reads_settled_chain :
    assert property (ready[client] && !first[client] && !sum_form[client] && busy[client]
        |-> pipe_target == recent[client]);

    a_sum_reads_idle_chains :
    assert property (ready[client] && !first[client] && sum_form[client] |-> !busy[client]);

    a_result_after_last :
    assert property (ready[client] && last[client] |-> ##2 result_valid[client]);

    a_result_has_last :
    assert property (result_valid[client] |-> $past(ready[client] && last[client], 2));
  end

  a_one_write :
  assert property ($onehot0(busy));

  a_save_has_pause :
  assert property (save_valid |-> $past(ready[Out] && out_blk.pause && !out_blk.last, 2));

  a_rd_save_has_pause :
  assert property (rd_save_valid |-> $past(ready[Rd] && rd_blk.pause && !rd_blk.last, 2));

  a_rd_pause_makes_save :
  assert property (ready[Rd] && rd_blk.pause && !rd_blk.last |-> ##2 rd_save_valid);

endmodule

bind gva_ghash gva_ghash_sva u_gva_ghash_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .run         (run_q),
    .valid       (client_valid),
    .ready       (grant_s0),
    .request     (request_s0),
    .first       ({rd_ghash_blk.first, inb_ghash_blk.first, out_ghash_blk.first}),
    .last        ({rd_ghash_blk.last, inb_ghash_blk.last, out_ghash_blk.last}),
    .out_blk     (out_ghash_blk),
    .inb_blk     (inb_ghash_blk),
    .rd_blk      (rd_ghash_blk),
    .out_key     (out_ghash_key),
    .inb_key     (inb_ghash_key),
    .rd_key      (rd_ghash_key),
    .busy        (write_s1),
    .sum_form    (sva_sum_form),
    .recent      (sva_recent),
    .pipe_target (pipe_target_s1),
    .result_valid(result_valid_q),
    .save_valid  (out_save_valid_q),
    .rd_save_valid(rd_save_valid_q)
);
