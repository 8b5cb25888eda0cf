// Copy engine request and status checker

module gva_copy_proof_sva
  import gva_pkg::*;
  import gva_copy_pkg::*;
// The checker reads only the tags, framing and addresses of the requests
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   copy_npt_valid,
    input gva_desc_t              copy_npt_desc,
    input logic                   npt_copy_ready,
    input logic                   copy_rxp_valid,
    input gva_beat_t              copy_rxp_beat,
    input logic                   rxp_copy_ready,
    input logic                   rxp_copy_refuse_valid,
    input copy_tag_t              rxp_copy_refuse_tag,
    input logic                   cpb_copy_valid,
    input gva_beat_t              cpb_copy_beat,
    input gva_cpl_desc_t          cpb_copy_desc,
    input logic                   copy_cpb_ready,
    input logic                   cpb_copy_fill_valid,
    input gva_beat_t              cpb_copy_fill_beat,
    input gva_cpl_desc_t          cpb_copy_fill_desc,
    input logic                   copy_cpb_fill_ready,
    input logic                   seal_copy_outcome_valid,
    input copy_tag_t              seal_copy_outcome_tag,
    input copy_outcome_e          seal_copy_outcome,
    input logic                   txo_copy_meta_valid,
    input copy_tag_t              txo_copy_meta_tag,
    input logic                   copy_txo_valid,
    input gva_beat_t              copy_txo_beat,
    input gva_desc_t              copy_txo_desc,
    input logic                   txo_copy_ready,
    input logic                   status_done,
    input logic                   consumer_write,
    input copy_index_t            consumer_value,
    input copy_index_t            consumer,
    input logic      [ADDR_W-1:2] ring_base,
    input logic      [       3:0] ring_log2
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned Tags = 1 << COPY_TAG_W;

  logic [Tags-1:0] npt_open_q;
  logic [Tags-1:0] rxp_open_q;
  logic [Tags-1:0] meta_open_q;
  logic [Tags-1:0] ended;
  logic [Tags-1:0] open_any;
  copy_index_t consumer_q;

  // Decode requests and reports
  logic npt_take;
  copy_tag_t npt_tag;
  logic rxp_start;
  copy_tag_t rxp_tag;
  logic cpb_take;
  logic fill_take;
  logic fill_final;
  logic [BYTE_COUNT_W:0] fill_byte_count;

  assign npt_take = copy_npt_valid && npt_copy_ready;
  assign npt_tag = copy_npt_desc.hdr.tag;
  assign rxp_start = copy_rxp_valid && rxp_copy_ready && copy_rxp_beat.sop;
  assign rxp_tag = copy_rxp_beat.data[47:40];
  assign cpb_take = cpb_copy_valid && cpb_copy_beat.sop && copy_cpb_ready;
  assign fill_take = cpb_copy_fill_valid && cpb_copy_fill_beat.sop && copy_cpb_fill_ready;
  assign fill_byte_count = (cpb_copy_fill_desc.hdr.byte_count == '0) ?
      (BYTE_COUNT_W + 1)'(MAX_READ_BYTES) : (BYTE_COUNT_W + 1)'(cpb_copy_fill_desc.hdr.byte_count);
  assign fill_final = (cpb_copy_fill_desc.hdr.status != CPL_SC) || cpb_copy_fill_desc.hdr.poisoned ||
      (fill_byte_count <= (BYTE_COUNT_W + 1)'({cpb_copy_fill_desc.hdr.length_dw, 2'b00}));

  // Tags whose final report comes in this cycle
  always_comb begin
    ended = '0;
    if (cpb_take) begin
      ended[cpb_copy_desc.hdr.tag] = 1'b1;
    end
    if (rxp_copy_refuse_valid) begin
      ended[rxp_copy_refuse_tag] = 1'b1;
    end
    if (seal_copy_outcome_valid && (seal_copy_outcome != OUTCOME_SEALED)) begin
      ended[seal_copy_outcome_tag] = 1'b1;
    end
    if (fill_take && fill_final) begin
      ended[cpb_copy_fill_desc.hdr.tag] = 1'b1;
    end
    if (txo_copy_meta_valid) begin
      ended[txo_copy_meta_tag] = 1'b1;
    end
  end

  assign open_any = (npt_open_q | rxp_open_q | meta_open_q) & ~ended;

  // Follow open requests and COPY_CONSUMER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      npt_open_q  <= '0;
      rxp_open_q  <= '0;
      meta_open_q <= '0;
      consumer_q  <= '0;
    end else begin
      if (npt_take) begin
        npt_open_q[npt_tag] <= 1'b1;
      end
      if (cpb_take) begin
        npt_open_q[cpb_copy_desc.hdr.tag] <= 1'b0;
      end
      if (rxp_start) begin
        rxp_open_q[rxp_tag] <= 1'b1;
      end
      if (rxp_copy_refuse_valid) begin
        rxp_open_q[rxp_copy_refuse_tag] <= 1'b0;
      end
      if (seal_copy_outcome_valid) begin
        rxp_open_q[seal_copy_outcome_tag] <= 1'b0;
        if (seal_copy_outcome == OUTCOME_SEALED) begin
          meta_open_q[seal_copy_outcome_tag] <= 1'b1;
        end
      end
      if (fill_take && fill_final) begin
        rxp_open_q[cpb_copy_fill_desc.hdr.tag] <= 1'b0;
      end
      if (txo_copy_meta_valid) begin
        meta_open_q[txo_copy_meta_tag] <= 1'b0;
      end
      if (consumer_write) begin
        consumer_q <= consumer_value;
      end else if (status_done) begin
        consumer_q <= consumer_q + 1'b1;
      end
    end
  end

  // Slots with a request still open
  logic [COPY_SLOTS-1:0] slot_open;

  always_comb begin
    copy_tag_fields_t fields;
    slot_open = '0;
    for (int tag = 0; tag < Tags; tag++) begin
      fields = copy_tag_fields_t'(COPY_TAG_W'(tag));
      if (open_any[tag] && (fields.kind != COPY_TAG_FETCH)) begin
        slot_open[fields.slot] = 1'b1;
      end
    end
  end

  // Status address of the descriptor at COPY_CONSUMER
  logic [ADDR_W-1:2] status_expected;

  assign status_expected = ring_base | ((ADDR_W - 2)'(consumer_q &
      copy_index_t'((1 << ring_log2) - 1)) << 3) | (ADDR_W - 2)'(COPY_STATUS_DW);

  // Every request has its own tag until its final report
  npt_tag_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) npt_take |-> !open_any[npt_tag])
  else $error("enclave read issued with the tag of an open request");

  rxp_tag_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) rxp_start |-> !open_any[rxp_tag])
  else $error("internal TLP issued with the tag of an open request");

  // One status write per descriptor, at COPY_CONSUMER, before it advances
  status_with_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_done |-> copy_txo_valid && txo_copy_ready && copy_txo_beat.sop)
  else $error("status write counted without entering the orderer");

  status_address_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_done |-> copy_txo_desc.hdr.address == status_expected)
  else $error("status write to a descriptor other than the one at COPY_CONSUMER");

  consumer_follows_a :
  assert property (@(posedge clk) disable iff (!rst_n) consumer == consumer_q)
  else $error("COPY_CONSUMER moved without a status write");

  // A descriptor retires only after each of its requests has ended
  retire_ended_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_done |-> !slot_open[consumer_q[COPY_SLOT_W-1:0]])
  else $error("descriptor retired with a request open");

endmodule

bind gva_copy gva_copy_proof_sva u_gva_copy_proof_sva (
    .*,
    .status_done   (status_done),
    .consumer_write(consumer_write),
    .consumer_value(consumer_value),
    .consumer      (consumer),
    .ring_base     (ring_base),
    .ring_log2     (ring_log2)
);
