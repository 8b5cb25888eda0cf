// Ordering proof harness of the TX orderer

module gva_tx_order_formal
  import gva_pkg::*;
  import gva_tx_order_pkg::*;
(
    input logic             seal_txo_valid,
    input gva_beat_t        seal_txo_beat,
    input gva_desc_t        seal_txo_desc,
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
    input logic             number_made,
    input logic             watch_pick
);

  localparam pnum_t HalfRange = pnum_t'(1 << (PNUM_W - 1));

  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_PENDING,
    WATCH_FINAL,
    WATCH_GONE
  } watch_e;

  // Clock and reset
  // The design gates clocks, so the proof runs on the solver step: the clock
  // toggles every step and every check is made in the low half, where the
  // values are those that the next rising edge samples.
  (* gclk *) logic global_clock;
  logic clk = 1'b0;
  logic [1:0] reset_steps = '0;
  logic rst_n;
  logic sample;

  always_ff @(posedge global_clock) begin
    clk <= !clk;
    if (reset_steps != 2'd3) begin
      reset_steps <= reset_steps + 1'b1;
    end
  end

  assign rst_n  = (reset_steps == 2'd3);
  assign sample = rst_n && !clk;

  // Unit under proof
  logic                txo_seal_ready;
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
  gva_events_t         txo_svc_events;

  gva_tx_order #(
      .SIDE_IS_HOST(1'b0)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .seal_txo_valid    (seal_txo_valid),
      .seal_txo_beat     (seal_txo_beat),
      .seal_txo_desc     (seal_txo_desc),
      .txo_seal_ready    (txo_seal_ready),
      .npt_txo_valid     (npt_txo_valid),
      .npt_txo_desc      (npt_txo_desc),
      .txo_npt_ready     (txo_npt_ready),
      .cpb_txo_valid     (cpb_txo_valid),
      .cpb_txo_beat      (cpb_txo_beat),
      .cpb_txo_desc      (cpb_txo_desc),
      .txo_cpb_ready     (txo_cpb_ready),
      .rxp_txo_cpl_valid (rxp_txo_cpl_valid),
      .rxp_txo_cpl       (rxp_txo_cpl),
      .txo_rxp_cpl_ready (txo_rxp_cpl_ready),
      .svc_txo_cpl_valid (svc_txo_cpl_valid),
      .svc_txo_cpl       (svc_txo_cpl),
      .txo_svc_cpl_ready (txo_svc_cpl_ready),
      .svc_txo_irq_valid (svc_txo_irq_valid),
      .svc_txo_irq       (svc_txo_irq),
      .txo_svc_irq_ready (txo_svc_irq_ready),
      .txo_ctl_valid     (txo_ctl_valid),
      .txo_ctl_beat      (txo_ctl_beat),
      .txo_ctl_nullify   (txo_ctl_nullify),
      .ctl_txo_ready     (ctl_txo_ready),
      .txo_ctl_irq_valid (txo_ctl_irq_valid),
      .txo_ctl_irq_vector(txo_ctl_irq_vector),
      .ctl_txo_irq_ready (ctl_txo_irq_ready),
      .ctl_txo_credit    (ctl_txo_credit),
      .ctl_txo_status    (ctl_txo_status),
      .txo_pnum_done     (txo_pnum_done),
      .txo_svc_events    (txo_svc_events)
  );

  // Shadow counters
  // number_next_q counts the numbers that rx_parse has handed out, and
  // posted_next_q the next number that TX may receive.
  pnum_t number_next_q;
  pnum_t posted_next_q;
  logic link_q;
  logic in_open_q;
  logic [5:0] in_beats_q;
  logic [5:0] in_expected_q;
  logic in_watched_q;

  // Watched number and watched TLP
  // One number (watch_number_q) is picked as it is made, and one TLP of that
  // number is picked as it arrives. Every request, completion and interrupt
  // carries a mark that tells whether its stamp lies above the watched
  // number, and every posted TLP a mark that tells whether it arrived after
  // the watched TLP. Because both picks are free, the checks below cover
  // every number and every TLP.
  logic watch_chosen_q;
  pnum_t watch_number_q;
  watch_e watch_state_q;
  logic [LENGTH_W:0] watch_end_q;
  logic watch_pending;
  logic irq_above_q;

  assign watch_pending = (watch_state_q == WATCH_PENDING) || (watch_state_q == WATCH_FINAL);

  // Stamp above the watched number
  function automatic logic stamp_above(pnum_t stamp, logic chosen, pnum_t watched, pnum_t made);
    pnum_t offset;
    pnum_t span;
    offset = stamp - watched;
    span   = made - watched;
    return chosen && (offset != '0) && (offset <= span);
  endfunction

  // Stamp not ahead of the numbers made
  function automatic logic stamp_made(pnum_t stamp, pnum_t made);
    return (pnum_t'(made - stamp) < HalfRange);
  endfunction

  // Input handshakes
  logic posted_fire;
  logic posted_sop;
  logic [2:0] posted_lane;
  logic [LENGTH_W:0] posted_length;
  logic [LENGTH_W+1:0] posted_end;
  logic [6:0] posted_beats;

  assign posted_fire = seal_txo_valid && txo_seal_ready;
  assign posted_sop = seal_txo_valid && !in_open_q;
  assign posted_lane = 3'(seal_txo_desc.hdr.address[3:2]);
  assign posted_length = full_length(seal_txo_desc.hdr.length_dw);
  assign posted_end = (LENGTH_W + 2)'(seal_txo_desc.hdr.address[11:2]) +
      (LENGTH_W + 2)'(posted_length);
  assign posted_beats = 7'((8'(posted_lane) + 8'(posted_length) + 8'd3) >> 2);

  // Decode TX headers
  logic out_fire;
  logic out_header;
  logic [31:0] out_dw0;
  logic [31:0] out_dw1;
  logic [31:0] out_dw2;
  logic [31:0] out_dw3;
  logic [31:0] out_address_low;
  logic out_posted;
  logic out_read;
  logic out_completion;
  logic [LENGTH_W:0] out_piece_end;

  assign out_fire = txo_ctl_valid && ctl_txo_ready;
  assign out_header = out_fire && txo_ctl_beat.sop;
  assign out_dw0 = txo_ctl_beat.data[31:0];
  assign out_dw1 = txo_ctl_beat.data[63:32];
  assign out_dw2 = txo_ctl_beat.data[95:64];
  assign out_dw3 = txo_ctl_beat.data[127:96];
  assign out_address_low = out_dw0[29] ? out_dw3 : out_dw2;
  assign out_posted = out_header && out_dw0[30] && (out_dw0[28:24] == 5'h00);
  assign out_read = out_header && !out_dw0[30] && (out_dw0[28:24] == 5'h00);
  assign out_completion = out_header && (out_dw0[28:24] == 5'h0A);
  assign out_piece_end = (LENGTH_W + 1)'(out_address_low[11:2]) +
      full_length(out_dw0[LENGTH_W-1:0]);

  // Environment
  always_comb begin
    if (!rst_n) begin
      assume (!seal_txo_valid);
      assume (!npt_txo_valid);
      assume (!cpb_txo_valid);
      assume (!rxp_txo_cpl_valid);
      assume (!svc_txo_cpl_valid);
      assume (!svc_txo_irq_valid);
    end
    if (sample) begin
      // Numbers made stay within half the number space of every open one
      if (number_made) begin
        assume (pnum_t'(number_next_q + 1'b1 - posted_next_q) < HalfRange);
        assume (!watch_chosen_q || (pnum_t'(number_next_q + 1'b1 - watch_number_q) < HalfRange));
      end

      // Posted framing: in number order, markers alone, payload by length
      if (seal_txo_valid) begin
        assume (seal_txo_beat.sop == !in_open_q);
        assume (!seal_txo_beat.nullify || seal_txo_beat.eop);
      end
      if (posted_sop) begin
        assume (seal_txo_desc.pnum == posted_next_q);
        assume (posted_next_q != number_next_q);
        assume (seal_txo_desc.marker == seal_txo_beat.eop);
        assume (!seal_txo_beat.nullify);
        assume (posted_length <= (LENGTH_W + 1)'(MAX_PAYLOAD_BYTES / 4));
        assume (posted_end <= (LENGTH_W + 2)'(1024));
        assume (!seal_txo_desc.hdr.address[12] || (watch_chosen_q &&
            (seal_txo_desc.pnum == watch_number_q) && (watch_state_q == WATCH_IDLE) &&
            !seal_txo_desc.marker));
        assume (seal_txo_desc.hdr.address[13] == (watch_state_q != WATCH_IDLE));
      end
      if (seal_txo_valid && in_open_q) begin
        assume (seal_txo_beat.nullify || (seal_txo_beat.eop == (in_beats_q + 1'b1 == in_expected_q)));
        assume (in_beats_q < in_expected_q + 1'b1);
      end

      // Stamps and their marks
      if (npt_txo_valid) begin
        assume (stamp_made(npt_txo_desc.pnum, number_next_q));
        assume (npt_txo_desc.hdr.tag[0] == stamp_above(
            npt_txo_desc.pnum, watch_chosen_q, watch_number_q, number_next_q
        ));
      end
      if (cpb_txo_valid && cpb_txo_beat.sop) begin
        assume (stamp_made(cpb_txo_desc.stamp, number_next_q));
        assume (cpb_txo_desc.hdr.requester_id[0] == stamp_above(
            cpb_txo_desc.stamp, watch_chosen_q, watch_number_q, number_next_q
        ));
      end
      if (rxp_txo_cpl_valid) begin
        assume (stamp_made(rxp_txo_cpl.stamp, number_next_q));
        assume (rxp_txo_cpl.hdr.requester_id[0] == stamp_above(
            rxp_txo_cpl.stamp, watch_chosen_q, watch_number_q, number_next_q
        ));
      end
      if (svc_txo_cpl_valid) begin
        assume (stamp_made(svc_txo_cpl.stamp, number_next_q));
        assume (svc_txo_cpl.hdr.requester_id[0] == stamp_above(
            svc_txo_cpl.stamp, watch_chosen_q, watch_number_q, number_next_q
        ));
      end
      if (svc_txo_irq_valid) begin
        assume (stamp_made(svc_txo_irq.stamp, number_next_q));
      end

      // Payload size changes only while the link is down
      assume (ctl_txo_status.max_payload <= SIZE_4096);
    end
  end

  // Track numbers, TLPs and the watch
  gva_link_status_t status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      number_next_q  <= '0;
      posted_next_q  <= '0;
      link_q         <= 1'b0;
      status_q       <= '0;
      in_open_q      <= 1'b0;
      in_beats_q     <= '0;
      in_expected_q  <= '0;
      in_watched_q   <= 1'b0;
      watch_chosen_q <= 1'b0;
      watch_number_q <= '0;
      watch_state_q  <= WATCH_IDLE;
      watch_end_q    <= '0;
      irq_above_q    <= 1'b0;
    end else begin
      link_q   <= ctl_txo_status.link_up;
      status_q <= ctl_txo_status;

      // Count numbers made and received
      if (number_made) begin
        number_next_q <= number_next_q + 1'b1;
        if (watch_pick && !watch_chosen_q) begin
          watch_chosen_q <= 1'b1;
          watch_number_q <= number_next_q;
        end
      end
      if (posted_fire && !in_open_q && seal_txo_desc.last) begin
        posted_next_q <= posted_next_q + 1'b1;
      end

      // Frame the posted stream
      if (posted_fire && !in_open_q) begin
        in_open_q     <= !seal_txo_beat.eop;
        in_beats_q    <= '0;
        in_expected_q <= 6'(posted_beats);
        in_watched_q  <= seal_txo_desc.hdr.address[12];
      end else if (posted_fire) begin
        in_beats_q <= in_beats_q + 1'b1;
        if (seal_txo_beat.eop) begin
          in_open_q    <= 1'b0;
          in_watched_q <= 1'b0;
        end
      end

      // Follow the watched TLP until it has left or is retired
      if (!link_q && watch_pending) begin
        watch_state_q <= WATCH_GONE;
      end else if (posted_fire && !in_open_q && seal_txo_desc.hdr.address[12]) begin
        watch_state_q <= link_q ? WATCH_PENDING : WATCH_GONE;
        watch_end_q   <= (LENGTH_W + 1)'(posted_end);
      end else if (posted_fire && in_watched_q && seal_txo_beat.eop && seal_txo_beat.nullify) begin
        watch_state_q <= WATCH_GONE;
      end else if ((watch_state_q == WATCH_PENDING) && out_posted && out_address_low[12] &&
                   (out_piece_end == watch_end_q)) begin
        watch_state_q <= txo_ctl_beat.eop ? WATCH_GONE : WATCH_FINAL;
      end else if ((watch_state_q == WATCH_FINAL) && out_fire && txo_ctl_beat.eop) begin
        watch_state_q <= WATCH_GONE;
      end

      // Mark of the interrupt taken last
      if (svc_txo_irq_valid && txo_svc_irq_ready && link_q) begin
        irq_above_q <= stamp_above(
            svc_txo_irq.stamp, watch_chosen_q, watch_number_q, number_next_q
        );
      end
    end
  end

  // Payload size stays while the link is up
  always_comb begin
    if (sample && ctl_txo_status.link_up && status_q.link_up) begin
      assume (ctl_txo_status.max_payload == status_q.max_payload);
    end
  end

  // Nothing passes an earlier posted TLP
  always_comb begin
    if (sample) begin
      read_after_posted_a : assert (!(out_read && out_dw1[8] && watch_pending));
      completion_after_posted_a : assert (!(out_completion && out_dw2[16] && watch_pending));
      irq_after_posted_a : assert (!(txo_ctl_irq_valid && irq_above_q && watch_pending));
      posted_in_order_a : assert (!(out_posted && out_address_low[13] && watch_pending));
    end
  end

endmodule
