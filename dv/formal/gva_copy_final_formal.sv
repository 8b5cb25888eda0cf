// Request and status proof harness of the copy engine

module gva_copy_final_formal
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_copy_pkg::*;
(
    input logic             svc_copy_valid,
    input gva_sec_req_t     svc_copy_req,
    input gva_link_status_t ectl_copy_status,
    input logic             hctl_copy_link_up,
    input pnum_t            rxp_copy_pnum,
    input logic             rxp_copy_ready,
    input logic             rxp_copy_refuse_valid,
    input copy_tag_t        rxp_copy_refuse_tag,
    input verdict_e         rxp_copy_refuse_verdict,
    input logic             rxp_copy_refuse_write,
    input logic             npt_copy_ready,
    input logic             cpb_copy_valid,
    input gva_beat_t        cpb_copy_beat,
    input gva_cpl_desc_t    cpb_copy_desc,
    input logic             cpb_copy_fill_valid,
    input gva_beat_t        cpb_copy_fill_beat,
    input gva_cpl_desc_t    cpb_copy_fill_desc,
    input logic             seal_copy_outcome_valid,
    input copy_tag_t        seal_copy_outcome_tag,
    input copy_outcome_e    seal_copy_outcome,
    input logic             txo_copy_meta_valid,
    input copy_tag_t        txo_copy_meta_tag,
    input logic             txo_copy_meta_flushed,
    input logic             txo_copy_ready
);

  localparam int unsigned Tags = 1 << COPY_TAG_W;

  // Clock and reset
  logic clk;
  logic rst_n;
  logic sample;

  gva_formal_clock u_clock (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign sample = rst_n && !clk;

  // Unit under proof
  logic                copy_svc_rsp_valid;
  logic         [31:0] copy_svc_rdata;
  logic                copy_rxp_valid;
  gva_beat_t           copy_rxp_beat;
  logic                copy_npt_valid;
  gva_desc_t           copy_npt_desc;
  logic                copy_cpb_ready;
  logic                copy_cpb_fill_ready;
  logic                copy_txo_valid;
  gva_beat_t           copy_txo_beat;
  gva_desc_t           copy_txo_desc;
  copy_events_t        copy_svc_events;
  logic                copy_svc_irq;
  logic [VECTOR_W-1:0] copy_svc_irq_vector;

  gva_copy u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .svc_copy_valid         (svc_copy_valid),
      .svc_copy_req           (svc_copy_req),
      .copy_svc_rsp_valid     (copy_svc_rsp_valid),
      .copy_svc_rdata         (copy_svc_rdata),
      .ectl_copy_status       (ectl_copy_status),
      .hctl_copy_link_up      (hctl_copy_link_up),
      .rxp_copy_pnum          (rxp_copy_pnum),
      .copy_rxp_valid         (copy_rxp_valid),
      .copy_rxp_beat          (copy_rxp_beat),
      .rxp_copy_ready         (rxp_copy_ready),
      .rxp_copy_refuse_valid  (rxp_copy_refuse_valid),
      .rxp_copy_refuse_tag    (rxp_copy_refuse_tag),
      .rxp_copy_refuse_verdict(rxp_copy_refuse_verdict),
      .rxp_copy_refuse_write  (rxp_copy_refuse_write),
      .copy_npt_valid         (copy_npt_valid),
      .copy_npt_desc          (copy_npt_desc),
      .npt_copy_ready         (npt_copy_ready),
      .cpb_copy_valid         (cpb_copy_valid),
      .cpb_copy_beat          (cpb_copy_beat),
      .cpb_copy_desc          (cpb_copy_desc),
      .copy_cpb_ready         (copy_cpb_ready),
      .cpb_copy_fill_valid    (cpb_copy_fill_valid),
      .cpb_copy_fill_beat     (cpb_copy_fill_beat),
      .cpb_copy_fill_desc     (cpb_copy_fill_desc),
      .copy_cpb_fill_ready    (copy_cpb_fill_ready),
      .seal_copy_outcome_valid(seal_copy_outcome_valid),
      .seal_copy_outcome_tag  (seal_copy_outcome_tag),
      .seal_copy_outcome      (seal_copy_outcome),
      .txo_copy_meta_valid    (txo_copy_meta_valid),
      .txo_copy_meta_tag      (txo_copy_meta_tag),
      .txo_copy_meta_flushed  (txo_copy_meta_flushed),
      .copy_txo_valid         (copy_txo_valid),
      .copy_txo_beat          (copy_txo_beat),
      .copy_txo_desc          (copy_txo_desc),
      .txo_copy_ready         (txo_copy_ready),
      .copy_svc_events        (copy_svc_events),
      .copy_svc_irq           (copy_svc_irq),
      .copy_svc_irq_vector    (copy_svc_irq_vector)
  );

  // Open requests, by engine tag
  // npt_open_q holds enclave reads taken by the inbound read path until the
  // header of their one completion is taken. rxp_open_q holds internal TLPs
  // taken by rx_parse until their refusal, their outcome (writes) or the
  // header of their final completion (fill reads). meta_open_q holds spill
  // records sealed by the outbound stage until the metadata report.
  logic [Tags-1:0] npt_open_q;
  logic [Tags-1:0] rxp_open_q;
  logic [Tags-1:0] rxp_write_q;
  logic [Tags-1:0] meta_open_q;
  logic [Tags-1:0] open_any;
  logic [Tags-1:0] ended;
  logic rxp_streaming_q;
  copy_tag_t rxp_stream_tag_q;

  // Decode the engine's requests
  logic npt_take;
  copy_tag_t npt_tag;
  logic rxp_start;
  logic rxp_end;
  copy_tag_t rxp_tag;
  logic rxp_write;

  assign npt_take = copy_npt_valid && npt_copy_ready;
  assign npt_tag = copy_npt_desc.hdr.tag;
  assign rxp_start = copy_rxp_valid && rxp_copy_ready && copy_rxp_beat.sop;
  assign rxp_end = copy_rxp_valid && rxp_copy_ready && copy_rxp_beat.eop;
  assign rxp_tag = copy_rxp_beat.data[47:40];
  assign rxp_write = copy_rxp_beat.data[30];

  // Decode the reports
  logic cpb_header;
  logic cpb_take;
  logic fill_header;
  logic fill_take;
  logic fill_final;
  logic [BYTE_COUNT_W:0] fill_byte_count;
  logic cpb_open_q;
  logic fill_open_q;
  logic cpb_held_q;
  logic fill_held_q;
  gva_beat_t cpb_beat_q;
  gva_cpl_desc_t cpb_desc_q;
  gva_beat_t fill_beat_q;
  gva_cpl_desc_t fill_desc_q;

  assign cpb_header = cpb_copy_valid && cpb_copy_beat.sop;
  assign cpb_take = cpb_header && copy_cpb_ready;
  assign fill_header = cpb_copy_fill_valid && cpb_copy_fill_beat.sop;
  assign fill_take = fill_header && copy_cpb_fill_ready;
  assign fill_byte_count = (cpb_copy_fill_desc.hdr.byte_count == '0) ?
      (BYTE_COUNT_W + 1)'(MAX_READ_BYTES) : (BYTE_COUNT_W + 1)'(cpb_copy_fill_desc.hdr.byte_count);
  assign fill_final = (cpb_copy_fill_desc.hdr.status != CPL_SC) || cpb_copy_fill_desc.hdr.poisoned ||
      (fill_byte_count <= (BYTE_COUNT_W + 1)'({cpb_copy_fill_desc.hdr.length_dw, 2'b00}));

  // Requests open after this cycle's reports
  // A spill write may start in the cycle that its read's completion is taken,
  // so a tag counts as free once its report is in.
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

  // Status writes and the consumer index
  logic status_entered;
  logic [ADDR_W-1:2] status_expected;
  copy_index_t consumer_q;

  assign status_entered = u_dut.status_done;
  assign status_expected = u_dut.ring_base | ((ADDR_W - 2)'(consumer_q &
      copy_index_t'((1 << u_dut.ring_log2) - 1)) << 3) | (ADDR_W - 2)'(COPY_STATUS_DW);

  // Environment: the promises of the paths
  always_comb begin
    if (!rst_n) begin
      assume (!svc_copy_valid);
      assume (!cpb_copy_valid);
      assume (!cpb_copy_fill_valid);
      assume (!rxp_copy_refuse_valid);
      assume (!seal_copy_outcome_valid);
      assume (!txo_copy_meta_valid);
    end
    if (sample) begin
      // One completion per enclave read, framed, held until taken
      if (cpb_copy_valid) begin
        assume (cpb_copy_beat.sop == !cpb_open_q);
        assume (!cpb_copy_beat.nullify);
      end
      if (cpb_header) begin
        assume (npt_open_q[cpb_copy_desc.hdr.tag]);
        // A header ends its completion exactly when it carries no data, which only UR and CA do
        assume (cpb_copy_beat.eop == !cpb_copy_desc.hdr.with_data);
        assume (cpb_copy_desc.hdr.with_data || (cpb_copy_desc.hdr.status != CPL_SC));
      end
      if (cpb_held_q) begin
        assume (cpb_copy_valid && (cpb_copy_beat == cpb_beat_q) && (cpb_copy_desc == cpb_desc_q));
      end

      // Fill completions only for fill reads taken by rx_parse, framed, held until taken
      if (cpb_copy_fill_valid) begin
        assume (cpb_copy_fill_beat.sop == !fill_open_q);
        assume (!cpb_copy_fill_beat.nullify);
      end
      if (fill_header) begin
        assume (rxp_open_q[cpb_copy_fill_desc.hdr.tag] && !rxp_write_q[cpb_copy_fill_desc.hdr.tag]);
        assume (cpb_copy_fill_beat.eop == !cpb_copy_fill_desc.hdr.with_data);
        assume (cpb_copy_fill_desc.hdr.with_data || (cpb_copy_fill_desc.hdr.status != CPL_SC));
      end
      if (fill_held_q) begin
        assume (cpb_copy_fill_valid && (cpb_copy_fill_beat == fill_beat_q) &&
            (cpb_copy_fill_desc == fill_desc_q));
      end

      // Refusals and outcomes only for whole internal TLPs that rx_parse took
      if (rxp_copy_refuse_valid) begin
        assume (rxp_open_q[rxp_copy_refuse_tag]);
        assume (rxp_copy_refuse_write == rxp_write_q[rxp_copy_refuse_tag]);
        assume (!(rxp_streaming_q && (rxp_stream_tag_q == rxp_copy_refuse_tag)));
        assume (!(fill_header && (cpb_copy_fill_desc.hdr.tag == rxp_copy_refuse_tag)));
      end
      if (seal_copy_outcome_valid) begin
        assume (rxp_open_q[seal_copy_outcome_tag] && rxp_write_q[seal_copy_outcome_tag]);
        assume (!(rxp_streaming_q && (rxp_stream_tag_q == seal_copy_outcome_tag)));
        assume (!(rxp_copy_refuse_valid && (rxp_copy_refuse_tag == seal_copy_outcome_tag)));
      end

      // Metadata reports only for sealed spill records
      if (txo_copy_meta_valid) begin
        assume (meta_open_q[txo_copy_meta_tag]);
      end
    end
  end

  // Follow requests and reports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      npt_open_q         <= '0;
      rxp_open_q         <= '0;
      rxp_write_q        <= '0;
      meta_open_q        <= '0;
      rxp_streaming_q    <= 1'b0;
      rxp_stream_tag_q   <= '0;
      cpb_open_q         <= 1'b0;
      fill_open_q        <= 1'b0;
      cpb_held_q         <= 1'b0;
      fill_held_q        <= 1'b0;
      cpb_beat_q         <= '0;
      cpb_desc_q         <= '0;
      fill_beat_q        <= '0;
      fill_desc_q        <= '0;
      consumer_q         <= '0;
    end else begin
      // Open enclave reads and internal TLPs
      if (npt_take) begin
        npt_open_q[npt_tag] <= 1'b1;
      end
      if (cpb_take) begin
        npt_open_q[cpb_copy_desc.hdr.tag] <= 1'b0;
      end
      if (rxp_start) begin
        rxp_open_q[rxp_tag]  <= 1'b1;
        rxp_write_q[rxp_tag] <= rxp_write;
        rxp_streaming_q      <= !copy_rxp_beat.eop;
        rxp_stream_tag_q     <= rxp_tag;
      end else if (rxp_end) begin
        rxp_streaming_q <= 1'b0;
      end

      // End internal TLPs by their reports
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

      // Frame and hold the completions
      if (cpb_copy_valid && copy_cpb_ready) begin
        cpb_open_q <= !cpb_copy_beat.eop;
      end
      if (cpb_copy_fill_valid && copy_cpb_fill_ready) begin
        fill_open_q <= !cpb_copy_fill_beat.eop;
      end
      cpb_held_q  <= cpb_copy_valid && !copy_cpb_ready;
      cpb_beat_q  <= cpb_copy_beat;
      cpb_desc_q  <= cpb_copy_desc;
      fill_held_q <= cpb_copy_fill_valid && !copy_cpb_fill_ready;
      fill_beat_q <= cpb_copy_fill_beat;
      fill_desc_q <= cpb_copy_fill_desc;

      // Follow COPY_CONSUMER
      if (u_dut.consumer_write) begin
        consumer_q <= u_dut.consumer_value;
      end else if (status_entered) begin
        consumer_q <= consumer_q + 1'b1;
      end
    end
  end

  // Reach
  logic status_seen_q;
  logic meta_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_seen_q <= 1'b0;
      meta_seen_q   <= 1'b0;
    end else begin
      if (status_entered) begin
        status_seen_q <= 1'b1;
      end
      if (txo_copy_meta_valid) begin
        meta_seen_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (sample) begin
      fetch_c : cover (npt_take && (copy_tag_fields_t'(npt_tag).kind == COPY_TAG_FETCH));
      request_c : cover ((npt_take && (copy_tag_fields_t'(npt_tag).kind != COPY_TAG_FETCH)) ||
          rxp_start);
      status_c : cover (status_entered);
      second_status_c : cover (status_entered && status_seen_q);
      meta_c : cover (meta_seen_q && status_entered);
    end
  end

  // Every request has its own tag until its final report
  always_comb begin
    if (sample) begin
      npt_tag_free_a : assert (!(npt_take && open_any[npt_tag]));
      rxp_tag_free_a : assert (!(rxp_start && open_any[rxp_tag]));
    end
  end

  // One status write per descriptor, at COPY_CONSUMER, before it advances
  logic status_sop;

  assign status_sop = copy_txo_valid && txo_copy_ready && copy_txo_beat.sop;

  always_comb begin
    if (sample) begin
      status_with_write_a : assert (!status_entered || status_sop);
      status_address_a : assert (!status_entered ||
          (copy_txo_desc.hdr.address == status_expected));
      consumer_follows_a : assert (u_dut.consumer == consumer_q);
    end
  end

  // A descriptor retires only after each of its requests has ended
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

  always_comb begin
    if (sample) begin
      retire_ended_a : assert (!(status_entered &&
          slot_open[consumer_q[COPY_SLOT_W-1:0]]));
    end
  end

endmodule
