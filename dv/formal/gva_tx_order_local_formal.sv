// Local stamp proof harness of the TX orderer

module gva_tx_order_local_formal
  import gva_pkg::*;
  import gva_tx_order_pkg::*;
(
    input logic             seal_txo_valid,
    input gva_beat_t        seal_txo_beat,
    input gva_desc_t        seal_txo_desc,
    input logic             copy_txo_valid,
    input gva_beat_t        copy_txo_beat,
    input gva_desc_t        copy_txo_desc,
    input logic             npt_txo_valid,
    input gva_desc_t        npt_txo_desc,
    input logic             cpb_txo_valid,
    input gva_beat_t        cpb_txo_beat,
    input gva_cpl_desc_t    cpb_txo_desc,
    input logic             rxp_txo_cpl_valid,
    input gva_local_cpl_t   rxp_txo_cpl,
    input logic             svc_txo_cpl_valid,
    input gva_local_cpl_t   svc_txo_cpl,
    input logic             svc_txo_irq_valid,
    input gva_irq_t         svc_txo_irq,
    input logic             ctl_txo_ready,
    input logic             ctl_txo_irq_ready,
    input gva_tx_credit_t   ctl_txo_credit,
    input gva_link_status_t ctl_txo_status,
    input logic             number_made
);

  localparam pnum_t HalfRange = pnum_t'(1 << (PNUM_W - 1));
  localparam int unsigned RecordDw = 64;

  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_PENDING,
    WATCH_FINAL,
    WATCH_GONE
  } watch_e;

  // Clock and reset
  // The clock toggles every solver step and every check is made in the low
  // half, as in the other harnesses of the orderer.
  logic clk;
  logic rst_n;
  logic sample;

  gva_formal_clock u_clock (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign sample = rst_n && !clk;

  // Unit under proof
  logic                txo_seal_ready;
  logic                txo_copy_ready;
  logic                txo_npt_ready;
  logic                txo_cpb_ready;
  logic                txo_rxp_cpl_ready;
  logic                txo_svc_cpl_ready;
  logic                txo_svc_irq_ready;
  logic                txo_ctl_valid;
  gva_beat_t           txo_ctl_beat;
  logic                txo_ctl_nullify;
  logic                txo_ctl_irq_valid;
  logic [VECTOR_W-1:0] txo_ctl_irq_vector;
  pnum_t               txo_pnum_done;
  logic                txo_copy_meta_valid;
  logic [7:0]          txo_copy_meta_tag;
  logic                txo_copy_meta_flushed;
  gva_events_t         txo_svc_events;

  gva_tx_order #(
      .SIDE_IS_HOST(1'b0)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seal_txo_valid       (seal_txo_valid),
      .seal_txo_beat        (seal_txo_beat),
      .seal_txo_desc        (seal_txo_desc),
      .txo_seal_ready       (txo_seal_ready),
      .copy_txo_valid       (copy_txo_valid),
      .copy_txo_beat        (copy_txo_beat),
      .copy_txo_desc        (copy_txo_desc),
      .txo_copy_ready       (txo_copy_ready),
      .npt_txo_valid        (npt_txo_valid),
      .npt_txo_desc         (npt_txo_desc),
      .txo_npt_ready        (txo_npt_ready),
      .cpb_txo_valid        (cpb_txo_valid),
      .cpb_txo_beat         (cpb_txo_beat),
      .cpb_txo_desc         (cpb_txo_desc),
      .txo_cpb_ready        (txo_cpb_ready),
      .rxp_txo_cpl_valid    (rxp_txo_cpl_valid),
      .rxp_txo_cpl          (rxp_txo_cpl),
      .txo_rxp_cpl_ready    (txo_rxp_cpl_ready),
      .svc_txo_cpl_valid    (svc_txo_cpl_valid),
      .svc_txo_cpl          (svc_txo_cpl),
      .txo_svc_cpl_ready    (txo_svc_cpl_ready),
      .svc_txo_irq_valid    (svc_txo_irq_valid),
      .svc_txo_irq          (svc_txo_irq),
      .txo_svc_irq_ready    (txo_svc_irq_ready),
      .txo_ctl_valid        (txo_ctl_valid),
      .txo_ctl_beat         (txo_ctl_beat),
      .txo_ctl_nullify      (txo_ctl_nullify),
      .ctl_txo_ready        (ctl_txo_ready),
      .txo_ctl_irq_valid    (txo_ctl_irq_valid),
      .txo_ctl_irq_vector   (txo_ctl_irq_vector),
      .ctl_txo_irq_ready    (ctl_txo_irq_ready),
      .ctl_txo_credit       (ctl_txo_credit),
      .ctl_txo_status       (ctl_txo_status),
      .txo_pnum_done        (txo_pnum_done),
      .txo_copy_meta_valid  (txo_copy_meta_valid),
      .txo_copy_meta_tag    (txo_copy_meta_tag),
      .txo_copy_meta_flushed(txo_copy_meta_flushed),
      .txo_svc_events       (txo_svc_events)
  );

  // Shadow counters of the posted numbers
  pnum_t number_next_q;
  pnum_t posted_next_q;
  logic link_q;
  gva_link_status_t status_q;

  // Framing of the two posted inputs
  logic seal_open_q;
  logic [5:0] seal_beats_q;
  logic [5:0] seal_expected_q;
  logic copy_open_q;
  logic [5:0] copy_beats_q;
  logic [5:0] copy_expected_q;

  // Watched engine write
  // One engine write, picked freely by address bit 12 as it enters, is
  // followed until its final piece has left TX or the link drops. Every
  // request, completion and interrupt is marked when it first becomes valid
  // after the watched write entered: reads in tag bit 0, completions in
  // requester ID bit 0 and interrupts in vector bit 0.
  watch_e watch_state_q;
  logic [LENGTH_W:0] watch_end_q;
  logic watch_pending;
  logic after_watch;

  assign watch_pending = (watch_state_q == WATCH_PENDING) || (watch_state_q == WATCH_FINAL);
  assign after_watch = (watch_state_q != WATCH_IDLE);

  // Stamp not ahead of the numbers made
  function automatic logic stamp_made(pnum_t stamp, pnum_t made);
    return (pnum_t'(made - stamp) < HalfRange);
  endfunction

  // Input handshakes
  logic seal_fire;
  logic seal_sop;
  logic [LENGTH_W:0] seal_length;
  logic [LENGTH_W+1:0] seal_end;
  logic [6:0] seal_beats;
  logic copy_fire;
  logic copy_sop;
  logic [LENGTH_W:0] copy_length;
  logic [LENGTH_W+1:0] copy_end;
  logic [6:0] copy_beats;

  assign seal_fire = seal_txo_valid && txo_seal_ready;
  assign seal_sop = seal_txo_valid && !seal_open_q;
  assign seal_length = full_length(seal_txo_desc.hdr.length_dw);
  assign seal_end = (LENGTH_W + 2)'(seal_txo_desc.hdr.address[11:2]) + (LENGTH_W + 2)'(seal_length);
  assign seal_beats = 7'((8'(seal_txo_desc.hdr.address[3:2]) + 8'(seal_length) + 8'd3) >> 2);

  assign copy_fire = copy_txo_valid && txo_copy_ready;
  assign copy_sop = copy_txo_valid && !copy_open_q;
  assign copy_length = full_length(copy_txo_desc.hdr.length_dw);
  assign copy_end = (LENGTH_W + 2)'(copy_txo_desc.hdr.address[11:2]) + (LENGTH_W + 2)'(copy_length);
  assign copy_beats = 7'((8'(copy_txo_desc.hdr.address[3:2]) + 8'(copy_length) + 8'd3) >> 2);

  // Held requests
  // A source holds its request and its header until ready, so a mark is
  // fixed in the cycle the request first shows.
  logic npt_held_q;
  logic cpb_held_q;
  logic rxp_held_q;
  logic svc_held_q;
  logic irq_held_q;
  gva_desc_t npt_desc_q;
  gva_cpl_desc_t cpb_desc_q;
  gva_local_cpl_t rxp_cpl_q;
  gva_local_cpl_t svc_cpl_q;
  gva_irq_t irq_q;

  // Decode TX headers
  logic out_fire;
  logic out_header;
  logic [31:0] out_dw0;
  logic [31:0] out_dw1;
  logic [31:0] out_dw2;
  logic [31:0] out_address_low;
  logic out_posted;
  logic out_read;
  logic out_completion;
  logic [LENGTH_W:0] out_piece_end;
  logic watched_final_out;

  assign out_fire = txo_ctl_valid && ctl_txo_ready;
  assign out_header = out_fire && txo_ctl_beat.sop;
  assign out_dw0 = txo_ctl_beat.data[31:0];
  assign out_dw1 = txo_ctl_beat.data[63:32];
  assign out_dw2 = txo_ctl_beat.data[95:64];
  assign out_address_low = out_dw0[29] ? txo_ctl_beat.data[127:96] : out_dw2;
  assign out_posted = out_header && out_dw0[30] && (out_dw0[28:24] == 5'h00);
  assign out_read = out_header && !out_dw0[30] && (out_dw0[28:24] == 5'h00);
  assign out_completion = out_header && (out_dw0[28:24] == 5'h0A);
  assign out_piece_end = (LENGTH_W + 1)'(out_address_low[11:2]) + full_length(out_dw0[LENGTH_W-1:0]);
  assign watched_final_out = (watch_state_q == WATCH_PENDING) && out_posted && out_address_low[12] &&
      (out_piece_end == watch_end_q);

  // Environment
  always_comb begin
    if (!rst_n) begin
      assume (!seal_txo_valid);
      assume (!copy_txo_valid);
      assume (!npt_txo_valid);
      assume (!cpb_txo_valid);
      assume (!rxp_txo_cpl_valid);
      assume (!svc_txo_cpl_valid);
      assume (!svc_txo_irq_valid);
    end
    if (sample) begin
      // Numbers made stay within half the number space of the oldest open one
      if (number_made) begin
        assume (pnum_t'(number_next_q + 1'b1 - txo_pnum_done) < HalfRange);
      end

      // Inbound posted stream: number order, markers alone, payload by length
      if (seal_txo_valid) begin
        assume (seal_txo_beat.sop == !seal_open_q);
        assume (!seal_txo_beat.nullify || seal_txo_beat.eop);
      end
      if (seal_sop) begin
        assume (seal_txo_desc.pnum == posted_next_q);
        assume (posted_next_q != number_next_q);
        assume (seal_txo_desc.marker == seal_txo_beat.eop);
        assume (!seal_txo_desc.internal);
        assume (!seal_txo_beat.nullify);
        assume (seal_length <= (LENGTH_W + 1)'(MAX_PAYLOAD_BYTES / 4));
        assume (seal_end <= (LENGTH_W + 2)'(1024));
        assume (!seal_txo_desc.hdr.address[12]);
      end
      if (seal_txo_valid && seal_open_q) begin
        assume (seal_txo_beat.nullify || (seal_txo_beat.eop == (seal_beats_q + 1'b1 == seal_expected_q)));
      end

      // Engine writes: one record at most, last flag, no number, payload by length
      if (copy_txo_valid) begin
        assume (copy_txo_beat.sop == !copy_open_q);
        assume (!copy_txo_beat.nullify);
      end
      if (copy_sop) begin
        assume (copy_txo_desc.internal);
        assume (copy_txo_desc.last);
        assume (!copy_txo_desc.marker);
        assume (copy_txo_desc.hdr.kind == KIND_MWR);
        assume (copy_length <= (LENGTH_W + 1)'(RecordDw));
        assume (copy_end <= (LENGTH_W + 2)'(1024));
        assume (!copy_txo_desc.hdr.address[12] || (watch_state_q == WATCH_IDLE));
        assume (!copy_txo_beat.eop);
      end
      if (copy_txo_valid && copy_open_q) begin
        assume (copy_txo_beat.eop == (copy_beats_q + 1'b1 == copy_expected_q));
      end

      // Requests, completions and interrupts: stamps made, held until taken, marked when shown
      if (npt_txo_valid) begin
        assume (stamp_made(npt_txo_desc.pnum, number_next_q));
        assume (npt_held_q ? (npt_txo_desc == npt_desc_q) : (npt_txo_desc.hdr.tag[0] == after_watch));
      end
      if (npt_held_q) begin
        assume (npt_txo_valid);
      end
      if (cpb_txo_valid && cpb_txo_beat.sop) begin
        assume (stamp_made(cpb_txo_desc.stamp, number_next_q));
        assume (cpb_held_q ? (cpb_txo_desc == cpb_desc_q) :
            (cpb_txo_desc.hdr.requester_id[0] == after_watch));
      end
      if (cpb_held_q) begin
        assume (cpb_txo_valid && cpb_txo_beat.sop);
      end
      if (rxp_txo_cpl_valid) begin
        assume (stamp_made(rxp_txo_cpl.stamp, number_next_q));
        assume (rxp_held_q ? (rxp_txo_cpl == rxp_cpl_q) :
            (rxp_txo_cpl.hdr.requester_id[0] == after_watch));
      end
      if (rxp_held_q) begin
        assume (rxp_txo_cpl_valid);
      end
      if (svc_txo_cpl_valid) begin
        assume (stamp_made(svc_txo_cpl.stamp, number_next_q));
        assume (svc_held_q ? (svc_txo_cpl == svc_cpl_q) :
            (svc_txo_cpl.hdr.requester_id[0] == after_watch));
      end
      if (svc_held_q) begin
        assume (svc_txo_cpl_valid);
      end
      if (svc_txo_irq_valid) begin
        assume (stamp_made(svc_txo_irq.stamp, number_next_q));
        assume (irq_held_q ? (svc_txo_irq == irq_q) : (svc_txo_irq.vector[0] == after_watch));
      end
      if (irq_held_q) begin
        assume (svc_txo_irq_valid);
      end

      // Payload size changes only while the link is down
      assume (ctl_txo_status.max_payload <= SIZE_4096);
      if (ctl_txo_status.link_up && status_q.link_up) begin
        assume (ctl_txo_status.max_payload == status_q.max_payload);
      end
    end
  end

  // Track numbers, framing, held requests and the watch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      number_next_q   <= '0;
      posted_next_q   <= '0;
      link_q          <= 1'b0;
      status_q        <= '0;
      seal_open_q     <= 1'b0;
      seal_beats_q    <= '0;
      seal_expected_q <= '0;
      copy_open_q     <= 1'b0;
      copy_beats_q    <= '0;
      copy_expected_q <= '0;
      npt_held_q      <= 1'b0;
      cpb_held_q      <= 1'b0;
      rxp_held_q      <= 1'b0;
      svc_held_q      <= 1'b0;
      irq_held_q      <= 1'b0;
      npt_desc_q      <= '0;
      cpb_desc_q      <= '0;
      rxp_cpl_q       <= '0;
      svc_cpl_q       <= '0;
      irq_q           <= '0;
      watch_state_q   <= WATCH_IDLE;
      watch_end_q     <= '0;
    end else begin
      link_q   <= ctl_txo_status.link_up;
      status_q <= ctl_txo_status;

      // Count numbers made and received
      if (number_made) begin
        number_next_q <= number_next_q + 1'b1;
      end
      if (seal_fire && !seal_open_q && seal_txo_desc.last) begin
        posted_next_q <= posted_next_q + 1'b1;
      end

      // Frame the inbound posted stream
      if (seal_fire && !seal_open_q) begin
        seal_open_q     <= !seal_txo_beat.eop;
        seal_beats_q    <= '0;
        seal_expected_q <= 6'(seal_beats);
      end else if (seal_fire) begin
        seal_beats_q <= seal_beats_q + 1'b1;
        if (seal_txo_beat.eop) begin
          seal_open_q <= 1'b0;
        end
      end

      // Frame the engine writes
      if (copy_fire && !copy_open_q) begin
        copy_open_q     <= !copy_txo_beat.eop;
        copy_beats_q    <= '0;
        copy_expected_q <= 6'(copy_beats);
      end else if (copy_fire) begin
        copy_beats_q <= copy_beats_q + 1'b1;
        if (copy_txo_beat.eop) begin
          copy_open_q <= 1'b0;
        end
      end

      // Hold what a source shows until it is taken
      npt_held_q <= npt_txo_valid && !txo_npt_ready;
      npt_desc_q <= npt_txo_desc;
      cpb_held_q <= cpb_txo_valid && cpb_txo_beat.sop && !txo_cpb_ready;
      cpb_desc_q <= cpb_txo_desc;
      rxp_held_q <= rxp_txo_cpl_valid && !txo_rxp_cpl_ready;
      rxp_cpl_q  <= rxp_txo_cpl;
      svc_held_q <= svc_txo_cpl_valid && !txo_svc_cpl_ready;
      svc_cpl_q  <= svc_txo_cpl;
      irq_held_q <= svc_txo_irq_valid && !txo_svc_irq_ready;
      irq_q      <= svc_txo_irq;

      // Follow the watched write until it has left or the link drops
      if (!link_q && watch_pending) begin
        watch_state_q <= WATCH_GONE;
      end else if (copy_fire && !copy_open_q && copy_txo_desc.hdr.address[12]) begin
        watch_state_q <= link_q ? WATCH_PENDING : WATCH_GONE;
        watch_end_q   <= (LENGTH_W + 1)'(copy_end);
      end else if (watched_final_out) begin
        watch_state_q <= txo_ctl_beat.eop ? WATCH_GONE : WATCH_FINAL;
      end else if ((watch_state_q == WATCH_FINAL) && out_fire && txo_ctl_beat.eop) begin
        watch_state_q <= WATCH_GONE;
      end
    end
  end

  // Reach
  logic watch_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_left_q <= 1'b0;
    end else if (out_fire && txo_ctl_beat.eop &&
                 ((watch_state_q == WATCH_FINAL) || watched_final_out)) begin
      watch_left_q <= 1'b1;
    end
  end

  always_comb begin
    if (sample) begin
      watched_left_c : cover (watch_left_q);
      read_after_engine_c : cover (out_read && out_dw1[8] && watch_left_q);
      completion_after_engine_c : cover (out_completion && out_dw2[16] && watch_left_q);
      irq_after_engine_c : cover (txo_ctl_irq_valid && ctl_txo_irq_ready &&
          txo_ctl_irq_vector[0] && watch_left_q);
    end
  end

  // Nothing that entered after the watched engine write passes it
  always_comb begin
    if (sample) begin
      read_after_engine_a : assert (!(out_read && out_dw1[8] && watch_pending));
      completion_after_engine_a : assert (!(out_completion && out_dw2[16] && watch_pending));
      irq_after_engine_a : assert (!(txo_ctl_irq_valid && ctl_txo_irq_ready &&
          txo_ctl_irq_vector[0] && watch_pending));
    end
  end

endmodule
