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
      .copy_txo_valid    (1'b0),
      .copy_txo_beat     ('0),
      .copy_txo_desc     ('0),
      .txo_copy_ready    (),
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
      .txo_copy_meta_valid(),
      .txo_copy_meta_tag (),
      .txo_copy_meta_flushed(),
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
        assume (pnum_t'(number_next_q + 1'b1 - txo_pnum_done) < HalfRange);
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

  // A marked read or completion leaves after the watched TLP has left
  logic watch_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_left_q <= 1'b0;
    end else if ((watch_state_q != WATCH_GONE) && out_fire && txo_ctl_beat.eop &&
                 ((watch_state_q == WATCH_FINAL) || ((watch_state_q == WATCH_PENDING) &&
                 out_posted && out_address_low[12] && (out_piece_end == watch_end_q)))) begin
      watch_left_q <= 1'b1;
    end
  end

  always_comb begin
    if (sample) begin
      watched_left_c : cover (watch_left_q);
      read_after_posted_c : cover (out_read && out_dw1[8] && watch_left_q);
      completion_after_posted_c : cover (out_completion && out_dw2[16] && watch_left_q);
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

  // Induction invariants
  // k-induction needs the shadow counters and the watch tied to the queues,
  // the output path and the retire FIFO of the unit. Each of these holds in
  // every reachable state, so the bmc task checks them from reset as well.
  localparam int unsigned DescDepth = 4;
  localparam int unsigned NpDepth = 16;
  localparam int unsigned RetireDepth = 2;
  localparam int unsigned Slots = 2;

  // Mark the watched final beat through the output path
  // The flags follow the stage, the output register and the retire FIFO
  // exactly as the unit moves their entries.
  logic ghost_next;
  logic ghost_stage_q;
  logic ghost_out_q;
  logic [RetireDepth-1:0] ghost_retire_q;
  logic active_seen_q;

  assign ghost_next = u_dut.u_posted.entry_done && u_dut.u_posted.head.req.address[12];

  always_ff @(posedge clk) begin
    if (u_dut.stage_free) begin
      ghost_stage_q <= ghost_next;
    end
    if (u_dut.load_abort) begin
      ghost_out_q <= 1'b0;
    end else if (u_dut.load_landing) begin
      ghost_out_q <= ghost_stage_q;
    end
    if (u_dut.u_retire_fifo.push_fire) begin
      ghost_retire_q[u_dut.u_retire_fifo.write_index] <= ghost_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_seen_q <= 1'b0;
    end else begin
      active_seen_q <= 1'b1;
    end
  end

  // Output path slots, oldest first
  logic [Slots-1:0] slot_valid;
  logic [Slots-1:0] slot_sop;
  logic [Slots-1:0] slot_eop;
  logic [Slots-1:0] slot_retire;
  logic [Slots-1:0] slot_ghost;
  logic [DATA_W-1:0] slot_data[Slots];

  always_comb begin
    slot_valid[0]  = u_dut.out_valid_q || u_dut.out_wait_q;
    slot_sop[0]    = u_dut.out_sop_q;
    slot_eop[0]    = u_dut.out_eop_q;
    slot_retire[0] = u_dut.out_retire_q;
    slot_ghost[0]  = ghost_out_q;
    slot_data[0]   = u_dut.out_data_q;
    slot_valid[1]  = u_dut.landing_valid;
    slot_sop[1]    = u_dut.stage_q.sop;
    slot_eop[1]    = u_dut.stage_q.eop;
    slot_retire[1] = u_dut.stage_q.retire;
    slot_ghost[1]  = ghost_stage_q;
    slot_data[1]   = u_dut.landing.data;
  end

  // Decode the header of each slot
  logic [Slots-1:0] slot_read_mark;
  logic [Slots-1:0] slot_cpl_mark;
  logic [Slots-1:0] slot_posted;
  logic [Slots-1:0] slot_after_mark;
  logic [Slots-1:0] slot_watch_final;
  logic [Slots-1:0] slot_marked;
  logic [Slots-1:0] slot_watch_any;
  logic [Slots-1:0] ghost_before;
  logic ghost_in_pipe;
  logic final_in_pipe;
  logic [2:0] retire_beats;
  logic [1:0] retire_rank[Slots];

  always_comb begin
    retire_beats = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      logic [31:0] dw0;
      logic [31:0] address_low;
      dw0 = slot_data[slot][31:0];
      address_low = dw0[29] ? slot_data[slot][127:96] : slot_data[slot][95:64];
      slot_read_mark[slot] = slot_valid[slot] && slot_sop[slot] && !dw0[30] &&
          (dw0[28:24] == 5'h00) && slot_data[slot][40];
      slot_cpl_mark[slot] = slot_valid[slot] && slot_sop[slot] && (dw0[28:24] == 5'h0A) &&
          slot_data[slot][80];
      slot_posted[slot] = slot_valid[slot] && slot_sop[slot] && dw0[30] &&
          (dw0[28:24] == 5'h00);
      slot_after_mark[slot] = slot_posted[slot] && address_low[13];
      slot_watch_any[slot] = slot_posted[slot] && address_low[12];
      slot_watch_final[slot] = slot_posted[slot] && address_low[12] &&
          ((LENGTH_W + 1)'(address_low[11:2]) + full_length(dw0[LENGTH_W-1:0]) == watch_end_q);
      slot_marked[slot] = slot_read_mark[slot] || slot_cpl_mark[slot] || slot_after_mark[slot];
      if (slot + 1 < Slots) begin
        retire_beats = retire_beats + 3'(slot_valid[slot] && slot_retire[slot]);
      end
    end
    for (int slot = 0; slot < Slots; slot++) begin
      retire_rank[slot] = '0;
      for (int older = 0; older < slot; older++) begin
        retire_rank[slot] = retire_rank[slot] + 2'(slot_valid[older] && slot_retire[older]);
      end
    end
    // A stage beat still counts in the cycle in which the link falls
    retire_beats = retire_beats + 3'(u_dut.stage_valid_q && u_dut.stage_q.retire);
    ghost_before[0] = 1'b0;
    for (int slot = 1; slot < Slots; slot++) begin
      ghost_before[slot] = ghost_before[slot-1] || (slot_valid[slot-1] && slot_ghost[slot-1]);
    end
  end

  // Read headers in the issue stage and the output register
  logic stage_read;
  logic out_read_held;

  assign stage_read = u_dut.stage_q.sop && !u_dut.stage_q.data[30] &&
      (u_dut.stage_q.data[28:24] == 5'h00);
  assign out_read_held = u_dut.out_sop_q && !u_dut.out_data_q[30] &&
      (u_dut.out_data_q[28:24] == 5'h00);

  assign ghost_in_pipe = |(slot_valid & slot_ghost);
  assign final_in_pipe = |slot_watch_final;

  // Posted descriptor queue, oldest first
  logic [2:0] desc_count;
  logic [DescDepth-1:0] desc_valid;
  gva_txo_posted_entry_t desc_entry[DescDepth];
  logic [DescDepth-1:0] desc_watched;
  logic [DescDepth-1:0] desc_tail_valid;
  logic [DescDepth-1:0] desc_tail_nullify;
  logic watch_in_queue;
  logic watch_live;
  logic head_watched;
  logic head_final_piece;

  assign desc_count = u_dut.u_posted.desc_write_q - u_dut.u_posted.desc_read_q;

  always_comb begin
    for (int position = 0; position < DescDepth; position++) begin
      logic [1:0] index;
      index = 2'(u_dut.u_posted.desc_read_q) + 2'(position);
      desc_valid[position] = (3'(position) < desc_count);
      desc_entry[position] = u_dut.u_posted.entry_q[index];
      desc_tail_valid[position] = u_dut.u_posted.tail_valid_q[index];
      desc_tail_nullify[position] = u_dut.u_posted.tail_nullify_q[index];
      desc_watched[position] = desc_valid[position] && desc_entry[position].req.address[12];
    end
  end

  assign watch_in_queue = |desc_watched;
  assign watch_live = watch_pending && link_q;
  assign head_watched = desc_watched[0];
  assign head_final_piece = !desc_entry[0].split || u_dut.u_posted.piece_final_q;

  // Non-posted queue entries and the head register
  // The entry layout must follow the queue's own, stamp below the request, so
  // that the mark (tag bit 0) and the stamp are read in place.
  typedef struct packed {
    gva_txo_req_t req;
    pnum_t        stamp;
  } np_word_t;

  np_word_t np_head_word;
  logic [4:0] np_count;
  logic [NpDepth-1:0] np_valid;
  logic [NpDepth-1:0] np_mark_ok;
  logic np_head_mark_ok;

  assign np_count = u_dut.u_np.write_q - u_dut.u_np.read_q;

  // Decode the read word as the entries are decoded, to check the layout
  assign np_head_word = u_dut.u_np.u_request_ram.read_data;

  always_comb begin
    for (int index = 0; index < NpDepth; index++) begin
      np_word_t word;
      logic [3:0] offset;
      word = u_dut.u_np.u_request_ram.gen_exact.memory[index];
      offset = 4'(index) - 4'(u_dut.u_np.read_q);
      np_valid[index] = (5'(offset) < np_count);
      np_mark_ok[index] = !word.req.tag[0] ||
          stamp_above(word.stamp, watch_chosen_q, watch_number_q, number_next_q);
    end
  end

  assign np_head_mark_ok = !u_dut.u_np.np_head_req.tag[0] ||
      stamp_above(u_dut.u_np.np_head_stamp, watch_chosen_q, watch_number_q, number_next_q);

  // Retire FIFO entries, oldest first
  logic [1:0] retire_count;
  logic [RetireDepth-1:0] retire_valid;
  pnum_t retire_value[RetireDepth];
  logic [RetireDepth-1:0] retire_ghost;

  assign retire_count = u_dut.u_retire_fifo.count;

  always_comb begin
    for (int position = 0; position < RetireDepth; position++) begin
      logic index;
      index = u_dut.u_retire_fifo.read_index + 1'(position);
      retire_valid[position] = (2'(position) < retire_count);
      retire_value[position] = u_dut.u_retire_fifo.entries[index];
      retire_ghost[position] = ghost_retire_q[index];
    end
  end

  // Number relations
  pnum_t issued;
  pnum_t done;
  logic issued_above_watch;
  logic done_above_watch;

  assign issued = u_dut.u_posted.pnum_issued_q;
  assign done = txo_pnum_done;
  assign issued_above_watch = watch_chosen_q &&
      (pnum_t'(issued - watch_number_q - 1'b1) < HalfRange);
  assign done_above_watch = watch_chosen_q && (pnum_t'(done - watch_number_q - 1'b1) < HalfRange);

  always_comb begin
    if (sample) begin
      // Link, framing and counters
      link_a : assert (link_q == u_dut.link_up_q);
      status_a : assert (status_q.link_up == link_q);
      active_a : assert (u_dut.active_q == active_seen_q);
      framing_a : assert (in_open_q == (u_dut.u_posted.in_open_q || u_dut.u_posted.in_drop_q));
      framing_one_a : assert (!(u_dut.u_posted.in_open_q && u_dut.u_posted.in_drop_q));
      accepted_a : assert (posted_next_q == u_dut.u_posted.pnum_accepted_q);
      open_numbers_a : assert (pnum_t'(number_next_q - done) < HalfRange);
      done_issued_a : assert (pnum_t'(issued - done) <= pnum_t'(posted_next_q - done));
      issued_posted_a : assert (pnum_t'(posted_next_q - done) <= pnum_t'(number_next_q - done));
      watch_made_a : assert (!watch_chosen_q || (pnum_t'(number_next_q - watch_number_q) < HalfRange));
      in_watched_open_a : assert (!in_watched_q || (in_open_q && watch_chosen_q &&
          (watch_state_q != WATCH_IDLE)));
      watch_picked_a : assert (watch_chosen_q || (watch_state_q == WATCH_IDLE));

      // Posted queue chain
      desc_count_a : assert (desc_count <= 3'(DescDepth));
      desc_head_a : assert (!desc_valid[0] || (desc_entry[0].pnum == issued));
      desc_empty_a : assert (desc_valid[0] || (posted_next_q == issued));
      for (int position = 0; position < DescDepth; position++) begin
        if (position + 1 < DescDepth) begin
          assert (!desc_valid[position+1] ||
              (desc_entry[position+1].pnum == desc_entry[position].pnum +
              pnum_t'(desc_entry[position].last)));
        end
        assert (!(desc_count == 3'(position + 1)) ||
            (posted_next_q == desc_entry[position].pnum + pnum_t'(desc_entry[position].last)));
        assert (!desc_watched[position] || (watch_chosen_q &&
            (desc_entry[position].pnum == watch_number_q) && !desc_entry[position].retire_only &&
            !desc_entry[position].req.address[13] &&
            (watch_state_q != WATCH_IDLE)));
        assert (!desc_valid[position] ||
            ((full_length(desc_entry[position].req.length_dw) <=
            (LENGTH_W + 1)'(MAX_PAYLOAD_BYTES / 4)) &&
            ((LENGTH_W + 2)'(desc_entry[position].req.address[11:2]) +
            (LENGTH_W + 2)'(full_length(desc_entry[position].req.length_dw)) <=
            (LENGTH_W + 2)'(1024))));
        assert (!(desc_watched[position] && watch_pending) || (watch_end_q ==
            (LENGTH_W + 1)'(desc_entry[position].req.address[11:2]) +
            full_length(desc_entry[position].req.length_dw)));
        assert (!(desc_watched[position] && desc_tail_valid[position] &&
            desc_tail_nullify[position]) || (watch_state_q == WATCH_GONE));
        assert (!(desc_valid[position] && (watch_state_q == WATCH_IDLE)) ||
            (!desc_entry[position].req.address[12] && !desc_entry[position].req.address[13]));
        assert (!(watch_live && desc_valid[position] && !watch_in_queue) ||
            desc_entry[position].req.address[13]);
        for (int other = 0; other < DescDepth; other++) begin
          if (other != position) begin
            assert (!(desc_watched[position] && desc_valid[other]) ||
                (desc_entry[other].req.address[13] == (other > position)));
          end
        end
      end

      // Arriving TLP
      in_slot_a : assert (!u_dut.u_posted.in_open_q || ((desc_count != '0) &&
          (u_dut.u_posted.in_index_q == 2'(u_dut.u_posted.desc_write_q - 1'b1)) &&
          !u_dut.u_posted.tail_valid_q[u_dut.u_posted.in_index_q] &&
          !u_dut.u_posted.entry_q[u_dut.u_posted.in_index_q].retire_only));
      in_watched_a : assert (!u_dut.u_posted.in_open_q || (in_watched_q ==
          u_dut.u_posted.entry_q[u_dut.u_posted.in_index_q].req.address[12]));

      // Streaming and split pieces
      stream_a : assert ((u_dut.stream_q == 2'd1) == u_dut.u_posted.streaming_q);
      streaming_head_a : assert (!u_dut.u_posted.streaming_q || desc_valid[0]);
      piece_head_a : assert (!u_dut.u_posted.piece_ready_q || (desc_valid[0] && desc_entry[0].split));
      piece_offset_a : assert (!link_q || (u_dut.u_posted.piece_offset_q == '0) || (desc_valid[0] &&
          desc_entry[0].split && (u_dut.u_posted.piece_offset_q <
          full_length(desc_entry[0].req.length_dw))));
      payload_a : assert (u_dut.max_payload_q == status_q.max_payload);
      piece_tail_a : assert (!(u_dut.u_posted.piece_ready_q ||
          (u_dut.u_posted.piece_offset_q != '0)) || (desc_tail_valid[0] && !desc_tail_nullify[0] &&
          !desc_entry[0].retire_only));
      streaming_retire_a : assert (!u_dut.u_posted.streaming_q || !desc_entry[0].retire_only);
      piece_stream_a : assert (!(u_dut.u_posted.streaming_q && desc_entry[0].split) ||
          u_dut.u_posted.piece_ready_q);
      piece_exact_a : assert (!(link_q && u_dut.u_posted.piece_ready_q) ||
          ((u_dut.u_posted.piece_address_q == u_dut.u_posted.piece_address) &&
          (u_dut.u_posted.piece_length_q == u_dut.u_posted.piece_length) &&
          (u_dut.u_posted.piece_final_q == u_dut.u_posted.piece_final)));
      for (int position = 0; position < DescDepth; position++) begin
        assert (!(link_q && desc_valid[position]) || (desc_entry[position].split ==
            (full_length(desc_entry[position].req.length_dw) >
            payload_limit_dw(u_dut.max_payload_q))));
      end
      piece_final_a : assert (!(head_watched && u_dut.u_posted.piece_ready_q &&
          u_dut.u_posted.piece_final_q) || ((LENGTH_W + 1)'(u_dut.u_posted.piece_address_q) +
          u_dut.u_posted.piece_length_q == (LENGTH_W + 1)'(desc_entry[0].req.address[11:2]) +
          full_length(desc_entry[0].req.length_dw)));

      // Output path
      stage_ram_a : assert (!(u_dut.stage_valid_q && u_dut.stage_q.from_ram) || !u_dut.stage_q.sop);
      out_wait_a : assert (!u_dut.out_wait_q || (!u_dut.out_valid_q && u_dut.out_sop_q));
      stage_np_a : assert (!u_dut.stage_valid_q || (u_dut.stage_np_q == stage_read));
      out_np_a : assert (!(u_dut.out_valid_q || u_dut.out_wait_q) || (u_dut.out_np_q == out_read_held));
      out_wait_np_a : assert (!(u_dut.out_wait_q && u_dut.out_np_q));
      np_claim_a : assert (u_dut.np_claim_q == ((u_dut.stage_valid_q && u_dut.stage_np_q) ||
          u_dut.np_return_q));
      np_return_a : assert (!u_dut.np_return_q || !(u_dut.stage_valid_q && u_dut.stage_np_q));
      np_claim_head_a : assert (!u_dut.np_claim_q || u_dut.u_np.head_valid_q);
      retire_beats_a : assert (3'(retire_count) == retire_beats);
      retire_one_a : assert (retire_count <= 2'd1);
      stage_retire_a : assert (!(u_dut.stage_valid_q && u_dut.stage_q.retire) ||
          (u_dut.stage_q.eop && !u_dut.stage_q.sop));
      for (int slot = 0; slot < Slots; slot++) begin
        assert (!(slot_valid[slot] && slot_retire[slot]) || (slot_eop[slot] && !slot_sop[slot]));
        assert (!(slot_valid[slot] && slot_retire[slot] && u_dut.u_posted.streaming_q) ||
            |(slot_valid & slot_sop & ~((Slots'(2) << slot) - 1'b1)) ||
            ((slot + 1 < Slots) && u_dut.stage_valid_q && u_dut.stage_q.sop));
        assert (!(slot_valid[slot] && slot_ghost[slot]) ||
            (slot_eop[slot] && !slot_sop[slot] && (slot_retire[slot] || !watch_live)));
        assert (!(watch_pending && slot_valid[slot] && slot_ghost[slot] && ghost_before[slot]));
        assert (!(watch_pending && slot_marked[slot]) || ghost_before[slot]);
        assert (!(slot_watch_any[slot] && slot_after_mark[slot]));
        assert (!(slot_read_mark[slot] || slot_cpl_mark[slot]) ||
            issued_above_watch);
        assert (!(watch_state_q == WATCH_IDLE) ||
            !(slot_after_mark[slot] || slot_watch_any[slot]));
        assert (!(slot_watch_final[slot] && (watch_state_q == WATCH_PENDING)) ||
            !ghost_before[slot]);
        assert (!((watch_state_q == WATCH_PENDING) && slot_valid[slot] &&
            slot_ghost[slot]) || |(slot_watch_final & ~ghost_before & ((Slots'(1) << slot) - 1'b1)));
      end
      idle_ghost_a : assert (!(watch_state_q == WATCH_IDLE) ||
          !(ghost_in_pipe || (u_dut.stage_valid_q && ghost_stage_q) ||
          |(retire_valid & retire_ghost)));
      final_one_a : assert (((slot_watch_final & (slot_watch_final - 1'b1)) == '0) || (watch_state_q == WATCH_GONE));
      final_where_a : assert (!(watch_live && (watch_state_q == WATCH_FINAL)) || ghost_in_pipe ||
          (head_watched && u_dut.u_posted.streaming_q && head_final_piece));
      final_a : assert ((watch_state_q != WATCH_FINAL) || !final_in_pipe);

      // Where the watched TLP is
      pending_where_a : assert (!watch_live || (watch_in_queue != ghost_in_pipe));
      streaming_final_a : assert (!(watch_live && (watch_state_q == WATCH_PENDING) && head_watched &&
          u_dut.u_posted.streaming_q && head_final_piece) || final_in_pipe);
      queued_final_a : assert (!(watch_in_queue && !(head_watched &&
          u_dut.u_posted.streaming_q && head_final_piece)) || !final_in_pipe ||
          (watch_state_q == WATCH_GONE));

      // Retire FIFO
      for (int position = 0; position < RetireDepth; position++) begin
        if (position + 1 < RetireDepth) begin
          assert (!retire_valid[position+1] || (pnum_t'(retire_value[position] - done) <=
              pnum_t'(retire_value[position+1] - done)));
        end
        assert (!retire_valid[position] ||
            (pnum_t'(retire_value[position] - done) <= pnum_t'(issued - done)));
        assert (!(retire_valid[position] && retire_ghost[position]) ||
            (retire_value[position] == watch_number_q));
      end
      retire_count_a : assert (retire_count <= 2'(RetireDepth));
      retire_pointer_a : assert (u_dut.u_retire_fifo.write_index ==
          1'(u_dut.u_retire_fifo.read_index + retire_count));
      for (int slot = 0; slot < Slots; slot++) begin
        assert (!(watch_live && slot_valid[slot] && slot_retire[slot]) ||
            ((retire_rank[slot] < 2'(RetireDepth)) &&
            (slot_ghost[slot] == retire_ghost[1'(retire_rank[slot])])));
      end
      retire_ghost_pipe_a : assert (!watch_live ||
          (ghost_in_pipe == |(retire_valid & retire_ghost)));
      done_watch_a : assert (!watch_pending || !done_above_watch);
      issued_watch_a : assert (!(watch_pending && watch_in_queue) || !issued_above_watch);
      idle_done_a : assert (!((watch_state_q == WATCH_IDLE) && issued_above_watch) ||
          (pnum_t'(posted_next_q - watch_number_q - 1'b1) < HalfRange));

      // Non-posted queue
      np_layout_a : assert ((np_head_word.req == u_dut.u_np.np_head_req) &&
          (np_head_word.stamp == u_dut.u_np.np_head_stamp));
      np_count_a : assert (np_count <= 5'(NpDepth));
      np_fetch_a : assert (!(u_dut.u_np.fetch_q && u_dut.u_np.head_valid_q));
      np_head_a : assert (!(u_dut.u_np.fetch_q || u_dut.u_np.head_valid_q) || np_head_mark_ok);
      for (int index = 0; index < NpDepth; index++) begin
        assert (!np_valid[index] || np_mark_ok[index]);
      end

      // Interrupt
      irq_a : assert (!(u_dut.irq_valid_q && irq_above_q) || done_above_watch);
    end
  end

endmodule
