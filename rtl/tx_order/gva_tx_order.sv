// TX orderer of one side

module gva_tx_order
  import gva_pkg::*;
  import gva_tx_order_pkg::*;
#(
    // Side H builds the metadata reports, side E the engine input and its local stamp
    parameter bit SIDE_IS_HOST = 1'b0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            seal_txo_valid,
    input  gva_beat_t                       seal_txo_beat,
    input  gva_desc_t                       seal_txo_desc,
    output logic                            txo_seal_ready,
    input  logic                            copy_txo_valid,
    input  gva_beat_t                       copy_txo_beat,
    input  gva_desc_t                       copy_txo_desc,
    output logic                            txo_copy_ready,
    input  logic                            npt_txo_valid,
    input  gva_desc_t                       npt_txo_desc,
    output logic                            txo_npt_ready,
    output logic                            txo_npt_sent_valid,
    output logic             [         7:0] txo_npt_sent_tag,
    output logic                            txo_npt_held_valid,
    output logic             [         7:0] txo_npt_held_tag,
    input  logic                            cpb_txo_valid,
    input  gva_beat_t                       cpb_txo_beat,
    input  gva_cpl_desc_t                   cpb_txo_desc,
    output logic                            txo_cpb_ready,
    input  logic                            rxp_txo_cpl_valid,
    input  gva_local_cpl_t                  rxp_txo_cpl,
    output logic                            txo_rxp_cpl_ready,
    input  logic                            svc_txo_cpl_valid,
    input  gva_local_cpl_t                  svc_txo_cpl,
    output logic                            txo_svc_cpl_ready,
    input  logic                            svc_txo_irq_valid,
    input  gva_irq_t                        svc_txo_irq,
    output logic                            txo_svc_irq_ready,
    output logic                            txo_ctl_valid,
    output gva_beat_t                       txo_ctl_beat,
    output logic                            txo_ctl_nullify,
    input  logic                            ctl_txo_ready,
    output logic                            txo_ctl_irq_valid,
    output logic             [VECTOR_W-1:0] txo_ctl_irq_vector,
    input  logic                            ctl_txo_irq_ready,
    // NPD is never needed because forwarded reads carry no data
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_tx_credit_t                  ctl_txo_credit,
    input  gva_link_status_t                ctl_txo_status,
    /* verilator lint_on UNUSEDSIGNAL */
    output pnum_t                           txo_pnum_done,
    output logic                            txo_copy_meta_valid,
    output logic             [         7:0] txo_copy_meta_tag,
    output logic                            txo_copy_meta_flushed,
    output gva_events_t                     txo_svc_events
);

  localparam int unsigned OutSlots = 2;

  typedef enum logic [1:0] {
    STREAM_NONE,
    STREAM_POSTED,
    STREAM_CPB,
    STREAM_LOCAL
  } stream_e;

  typedef enum logic [1:0] {
    CLASS_POSTED,
    CLASS_CPL,
    CLASS_NP
  } class_e;

  typedef enum logic [1:0] {
    CPL_CPB,
    CPL_RXP,
    CPL_SVC
  } cpl_source_e;

  // Link and reset state
  logic active_q;
  logic link_up_q;
  logic link_up_prev_q;
  logic link_down;
  // The bridge sends no non-posted request with data, so the NPD credits are never read
  /* verilator lint_off UNUSEDSIGNAL */
  gva_tx_credit_t credit_q;
  gva_tx_credit_t credit_use;
  /* verilator lint_on UNUSEDSIGNAL */
  logic link_fall;
  size_code_e max_payload_q;
  bdf_t bdf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      link_up_q      <= 1'b0;
      link_up_prev_q <= 1'b0;
      max_payload_q  <= SIZE_128;
      bdf_q          <= '0;
    end else begin
      active_q       <= 1'b1;
      link_up_q      <= ctl_txo_status.link_up;
      link_up_prev_q <= link_up_q;
      max_payload_q  <= ctl_txo_status.max_payload;
      bdf_q          <= ctl_txo_status.bdf;
    end
  end

  assign link_down = !link_up_q;
  assign link_fall = link_down && link_up_prev_q;

  // Posted queue
  logic posted_head_valid;
  gva_txo_req_t posted_head_req;
  logic [DATA_CREDIT_W-1:0] posted_head_credits;
  logic posted_data_valid;
  logic posted_data_eop;
  logic posted_data_nullify;
  logic [DATA_CREDIT_W-1:0] posted_data_credits;
  logic [DATA_W-1:0] posted_ram_data;
  pnum_t pnum_issued;
  logic posted_drop_event;
  // Queue levels are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] posted_desc_count;
  logic [6:0] posted_data_count;
  logic [4:0] np_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic grant_posted;
  logic issue_posted_data;
  logic posted_data_report;
  logic posted_data_local;
  logic [WAIT_SOURCES-1:0] local_ok;
  logic [WAIT_SOURCES-1:0] wait_valid;
  logic [WAIT_SOURCES-1:0] wait_done;
  logic np_head_valid;
  logic stage_local_end;
  logic out_local_end;
  logic out_local_step;
  logic report_sent;

  gva_tx_order_posted #(
      .DESC_DEPTH  (4),
      .DATA_DEPTH  (64),
      .SIDE_IS_HOST(SIDE_IS_HOST)
  ) u_posted (
      .clk                  (clk),
      .rst_n                (rst_n),
      .active               (active_q),
      .link_down            (link_down),
      .max_payload          (max_payload_q),
      .seal_txo_valid       (seal_txo_valid),
      .seal_txo_beat        (seal_txo_beat),
      .seal_txo_desc        (seal_txo_desc),
      .txo_seal_ready       (txo_seal_ready),
      .copy_txo_valid       (copy_txo_valid),
      .copy_txo_beat        (copy_txo_beat),
      .copy_txo_desc        (copy_txo_desc),
      .txo_copy_ready       (txo_copy_ready),
      .wait_valid           (wait_valid),
      .wait_done            (wait_done),
      .stage_local_end      (stage_local_end),
      .out_local_end        (out_local_end),
      .out_local_step       (out_local_step),
      .local_ok             (local_ok),
      .posted_data_report   (posted_data_report),
      .posted_data_local    (posted_data_local),
      .report_sent          (report_sent),
      .txo_copy_meta_valid  (txo_copy_meta_valid),
      .txo_copy_meta_tag    (txo_copy_meta_tag),
      .txo_copy_meta_flushed(txo_copy_meta_flushed),
      .posted_head_valid    (posted_head_valid),
      .posted_head_req      (posted_head_req),
      .posted_head_credits  (posted_head_credits),
      .sched_head_take      (grant_posted),
      .posted_data_valid    (posted_data_valid),
      .posted_data_eop      (posted_data_eop),
      .posted_data_nullify  (posted_data_nullify),
      .posted_data_credits  (posted_data_credits),
      .sched_data_take      (issue_posted_data),
      .posted_ram_data      (posted_ram_data),
      .posted_pnum_issued   (pnum_issued),
      .posted_drop_event    (posted_drop_event),
      .posted_desc_count    (posted_desc_count),
      .posted_data_count    (posted_data_count)
  );

  // Non-posted queue
  gva_txo_req_t np_head_req;
  pnum_t np_head_stamp;
  logic grant_np;
  logic np_commit;

  gva_tx_order_np #(
      .DEPTH(16)
  ) u_np (
      .clk          (clk),
      .rst_n        (rst_n),
      .active       (active_q),
      .link_down    (link_down),
      .npt_txo_valid(npt_txo_valid),
      .npt_txo_desc (npt_txo_desc),
      .txo_npt_ready(txo_npt_ready),
      .local_hold   (!local_ok[WAIT_NP]),
      .np_head_valid(np_head_valid),
      .np_head_req  (np_head_req),
      .np_head_stamp(np_head_stamp),
      .sched_np_take(np_commit),
      .np_count     (np_count)
  );

  // Consumed credits
  logic [HDR_CREDIT_W-1:0] consumed_ph_q;
  logic [DATA_CREDIT_W-1:0] consumed_pd_q;
  logic [HDR_CREDIT_W-1:0] consumed_nph_q;
  logic [HDR_CREDIT_W-1:0] consumed_cplh_q;
  logic [DATA_CREDIT_W-1:0] consumed_cpld_q;

  // Completion candidates
  logic [DATA_CREDIT_W-1:0] cpb_credits;
  logic [DATA_CREDIT_W-1:0] rxp_credits;
  logic [DATA_CREDIT_W-1:0] svc_credits;
  logic cpb_drop_q;
  logic cpb_open_q;
  logic posted_ok;
  logic np_ok;
  logic cpb_ok;
  logic rxp_ok;
  logic svc_ok;
  logic cpl_ok;
  cpl_source_e cpl_pick;
  cpl_source_e cpl_last_q;
  class_e class_pick;
  class_e class_last_q;
  logic class_any;

  assign cpb_credits = cpb_txo_desc.hdr.with_data ? data_credits(
      full_length(cpb_txo_desc.hdr.length_dw)
  ) : '0;
  assign rxp_credits = DATA_CREDIT_W'(rxp_txo_cpl.hdr.with_data);
  assign svc_credits = DATA_CREDIT_W'(svc_txo_cpl.hdr.with_data);

  // Register the controller's credit port
  // The port arrives late in the cycle, so the grant works from a copy one cycle old. A limit one
  // cycle old never admits more than the current one. An own count one cycle old can admit a TLP
  // that the controller's own TLP of this cycle leaves without credit, and the recheck at the
  // output register, which uses the live own counts, holds such a header until it fits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      credit_q <= ctl_txo_credit;
    end
  end

  always_comb begin
    credit_use = credit_q;
    credit_use.ph.own_consumed = ctl_txo_credit.ph.own_consumed;
    credit_use.pd.own_consumed = ctl_txo_credit.pd.own_consumed;
    credit_use.nph.own_consumed = ctl_txo_credit.nph.own_consumed;
    credit_use.cplh.own_consumed = ctl_txo_credit.cplh.own_consumed;
    credit_use.cpld.own_consumed = ctl_txo_credit.cpld.own_consumed;
  end

  // Hold NP requests, completions and interrupts behind the engine writes that entered before them
  logic irq_take;

  assign wait_valid[WAIT_CPB] = cpb_txo_valid && cpb_txo_beat.sop && !cpb_open_q;
  assign wait_valid[WAIT_RXP] = rxp_txo_cpl_valid;
  assign wait_valid[WAIT_SVC] = svc_txo_cpl_valid;
  assign wait_valid[WAIT_IRQ] = svc_txo_irq_valid;
  assign wait_valid[WAIT_NP]  = npt_txo_valid;
  assign wait_done[WAIT_CPB]  = txo_cpb_ready;
  assign wait_done[WAIT_RXP]  = txo_rxp_cpl_ready;
  assign wait_done[WAIT_SVC]  = txo_svc_cpl_ready;
  assign wait_done[WAIT_IRQ]  = txo_svc_irq_ready;
  assign wait_done[WAIT_NP]   = txo_npt_ready;

  // Admit by credit and stamp
  // A read header stays at the head of its queue from its grant until it is offered, so that one
  // whose credit is gone by then goes back and lets the other classes pass.
  logic np_claim_q;

  assign posted_ok = posted_head_valid && header_credit_fits(
      credit_q.ph, consumed_ph_q, HDR_CREDIT_W'(1)
  ) && data_credit_fits(
      credit_q.pd, consumed_pd_q, posted_head_credits
  );
  assign np_ok = np_head_valid && !np_claim_q && pnum_reached(
      pnum_issued, np_head_stamp
  ) && header_credit_fits(
      credit_q.nph, consumed_nph_q, HDR_CREDIT_W'(1)
  );
  assign cpb_ok = cpb_txo_valid && cpb_txo_beat.sop && !cpb_drop_q && !cpb_open_q &&
      local_ok[WAIT_CPB] && pnum_reached(
      pnum_issued, cpb_txo_desc.stamp
  ) && header_credit_fits(
      credit_q.cplh, consumed_cplh_q, HDR_CREDIT_W'(1)
  ) && data_credit_fits(
      credit_q.cpld, consumed_cpld_q, cpb_credits
  );
  assign rxp_ok = rxp_txo_cpl_valid && local_ok[WAIT_RXP] && pnum_reached(
      pnum_issued, rxp_txo_cpl.stamp
  ) && header_credit_fits(
      credit_q.cplh, consumed_cplh_q, HDR_CREDIT_W'(1)
  ) && data_credit_fits(
      credit_q.cpld, consumed_cpld_q, rxp_credits
  );
  assign svc_ok = svc_txo_cpl_valid && local_ok[WAIT_SVC] && pnum_reached(
      pnum_issued, svc_txo_cpl.stamp
  ) && header_credit_fits(
      credit_q.cplh, consumed_cplh_q, HDR_CREDIT_W'(1)
  ) && data_credit_fits(
      credit_q.cpld, consumed_cpld_q, svc_credits
  );
  assign cpl_ok = cpb_ok || rxp_ok || svc_ok;

  // Rotate among completion sources
  always_comb begin
    cpl_pick = CPL_CPB;
    unique case (cpl_last_q)
      CPL_CPB: cpl_pick = rxp_ok ? CPL_RXP : svc_ok ? CPL_SVC : CPL_CPB;
      CPL_RXP: cpl_pick = svc_ok ? CPL_SVC : cpb_ok ? CPL_CPB : CPL_RXP;
      default: cpl_pick = cpb_ok ? CPL_CPB : rxp_ok ? CPL_RXP : CPL_SVC;
    endcase
  end

  // Rotate among classes
  always_comb begin
    class_pick = CLASS_POSTED;
    unique case (class_last_q)
      CLASS_POSTED: class_pick = cpl_ok ? CLASS_CPL : np_ok ? CLASS_NP : CLASS_POSTED;
      CLASS_CPL:    class_pick = np_ok ? CLASS_NP : posted_ok ? CLASS_POSTED : CLASS_CPL;
      default:      class_pick = posted_ok ? CLASS_POSTED : cpl_ok ? CLASS_CPL : CLASS_NP;
    endcase
  end

  assign class_any = posted_ok || np_ok || cpl_ok;

  // Issue slot
  stream_e stream_q;
  cpl_source_e local_source_q;
  logic [1:0] local_beat_q;
  logic [1:0] local_beats_q;
  logic out_fire;
  logic abort_pending_q;
  logic stage_valid_q;
  logic stage_free;
  gva_txo_stage_t stage_q;
  gva_txo_stage_t stage_next;
  logic issue_room;
  logic pick;
  logic pick_posted;
  logic pick_np;
  logic pick_cpb;
  logic pick_rxp;
  logic pick_svc;
  logic pick_posted_data;
  logic pick_cpb_data;
  logic pick_local_data;
  logic grant;
  logic grant_cpb;
  logic grant_rxp;
  logic grant_svc;
  logic issue_cpb_data;
  logic issue_local_data;
  logic local_done;
  // Only the header of the granted local completion is read here
  /* verilator lint_off UNUSEDSIGNAL */
  gva_local_cpl_t local_cpl;
  /* verilator lint_on UNUSEDSIGNAL */
  gva_local_cpl_t stream_cpl;
  logic [2*DATA_W-1:0] stream_payload;
  logic [1:0] local_grant_beats;

  // Issue into a free stage, or into one whose beat moves to the output register in this cycle
  assign issue_room = active_q && !link_down && stage_free;

  // Pick the next beat apart from the room, which arrives late with the TX ready
  assign pick = (stream_q == STREAM_NONE) && class_any;
  assign pick_posted = pick && (class_pick == CLASS_POSTED);
  assign pick_np = pick && (class_pick == CLASS_NP);
  assign pick_cpb = pick && (class_pick == CLASS_CPL) && (cpl_pick == CPL_CPB);
  assign pick_rxp = pick && (class_pick == CLASS_CPL) && (cpl_pick == CPL_RXP);
  assign pick_svc = pick && (class_pick == CLASS_CPL) && (cpl_pick == CPL_SVC);
  assign pick_posted_data = (stream_q == STREAM_POSTED) && posted_data_valid;
  assign pick_cpb_data = (stream_q == STREAM_CPB) && cpb_txo_valid;
  assign pick_local_data = (stream_q == STREAM_LOCAL);

  assign grant = issue_room && pick;
  assign grant_posted = issue_room && pick_posted;
  assign grant_np = issue_room && pick_np;
  assign grant_cpb = issue_room && pick_cpb;
  assign grant_rxp = issue_room && pick_rxp;
  assign grant_svc = issue_room && pick_svc;
  assign issue_posted_data = issue_room && pick_posted_data;
  assign issue_cpb_data = issue_room && pick_cpb_data;
  assign issue_local_data = issue_room && pick_local_data;
  assign local_cpl = pick_rxp ? rxp_txo_cpl : svc_txo_cpl;
  assign local_grant_beats = local_beats(local_cpl.hdr);
  assign stream_cpl = (local_source_q == CPL_RXP) ? rxp_txo_cpl : svc_txo_cpl;
  assign stream_payload = local_payload(stream_cpl);
  assign local_done = issue_local_data && (local_beat_q == local_beats_q);

  // Input handshakes of the completion sources
  assign txo_cpb_ready = active_q && (link_down || cpb_drop_q ||
      (issue_room && (pick_cpb || pick_cpb_data)));
  assign txo_rxp_cpl_ready = active_q && (link_down ||
      (grant_rxp && local_grant_beats == 2'd0) || (local_done && local_source_q == CPL_RXP));
  assign txo_svc_cpl_ready = active_q && (link_down ||
      (grant_svc && local_grant_beats == 2'd0) || (local_done && local_source_q == CPL_SVC));

  // Build the picked beat, which the stage takes only when it is issued
  always_comb begin
    stage_next = '0;
    if (pick_posted) begin
      stage_next.sop  = 1'b1;
      stage_next.data = request_header(posted_head_req, 1'b1, bdf_q);
    end else if (pick_np) begin
      stage_next.sop  = 1'b1;
      stage_next.eop  = 1'b1;
      stage_next.data = request_header(np_head_req, 1'b0, bdf_q);
    end else if (pick_cpb) begin
      stage_next.sop  = 1'b1;
      stage_next.eop  = cpb_txo_beat.eop;
      stage_next.data = completion_header(cpb_txo_desc.hdr, bdf_q);
    end else if (pick_rxp || pick_svc) begin
      stage_next.sop  = 1'b1;
      stage_next.eop  = (local_grant_beats == 2'd0);
      stage_next.data = completion_header(local_cpl.hdr, bdf_q);
    end else if (pick_posted_data) begin
      stage_next.from_ram  = 1'b1;
      stage_next.eop       = posted_data_eop;
      stage_next.nullify   = posted_data_eop && posted_data_nullify;
      stage_next.retire    = posted_data_eop;
      stage_next.report    = posted_data_eop && posted_data_report;
      stage_next.local_end = posted_data_eop && posted_data_local;
    end else if (pick_cpb_data) begin
      stage_next.eop     = cpb_txo_beat.eop;
      stage_next.nullify = cpb_txo_beat.eop && cpb_txo_beat.nullify;
      stage_next.data    = cpb_txo_beat.data;
    end else if (pick_local_data) begin
      stage_next.eop = (local_beat_q == local_beats_q);
      stage_next.data = (local_beat_q == 2'd1) ? stream_payload[DATA_W-1:0] :
          stream_payload[2*DATA_W-1:DATA_W];
    end
  end

  // Stream and arbitration state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_q       <= STREAM_NONE;
      local_source_q <= CPL_RXP;
      local_beat_q   <= '0;
      local_beats_q  <= '0;
      class_last_q   <= CLASS_NP;
      cpl_last_q     <= CPL_SVC;
      stage_valid_q  <= 1'b0;
    end else if (link_down) begin
      stream_q      <= STREAM_NONE;
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= grant || issue_posted_data || issue_cpb_data || issue_local_data
          || (stage_valid_q && !stage_free);
      if (grant) begin
        class_last_q <= class_pick;
      end
      if (grant && class_pick == CLASS_CPL) begin
        cpl_last_q <= cpl_pick;
      end
      if (grant_posted) begin
        stream_q <= STREAM_POSTED;
      end else if (grant_cpb && !cpb_txo_beat.eop) begin
        stream_q <= STREAM_CPB;
      end else if ((grant_rxp || grant_svc) && local_grant_beats != 2'd0) begin
        stream_q       <= STREAM_LOCAL;
        local_source_q <= cpl_pick;
        local_beat_q   <= 2'd1;
        local_beats_q  <= local_grant_beats;
      end else if (issue_posted_data && posted_data_eop) begin
        stream_q <= STREAM_NONE;
      end else if (issue_cpb_data && cpb_txo_beat.eop) begin
        stream_q <= STREAM_NONE;
      end else if (issue_local_data) begin
        local_beat_q <= local_beat_q + 1'b1;
        if (local_done) begin
          stream_q <= STREAM_NONE;
        end
      end
    end
  end

  // Load the issue stage whenever it is free
  // A held posted data beat keeps only its flags here. Its payload stays on the RAM output,
  // because the RAM holds its data between reads and no read is issued while the stage is held.
  always_ff @(posedge clk) begin
    if (stage_free) begin
      stage_q <= stage_next;
    end
  end

  // Mark an NP header and the class of a header in the issue stage
  logic   stage_np_q;
  class_e stage_class_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_np_q    <= 1'b0;
      stage_class_q <= CLASS_POSTED;
    end else if (stage_free) begin
      stage_np_q    <= grant_np;
      stage_class_q <= class_pick;
    end
  end

  // Completion stream framing, so that a flushed TLP is discarded to its end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpb_open_q <= 1'b0;
      cpb_drop_q <= 1'b0;
    end else begin
      if (cpb_txo_valid && txo_cpb_ready) begin
        cpb_open_q <= !cpb_txo_beat.eop;
      end
      if (cpb_txo_valid && txo_cpb_ready && cpb_txo_beat.eop) begin
        cpb_drop_q <= 1'b0;
      end else if (link_down && (cpb_open_q || (cpb_txo_valid && txo_cpb_ready))) begin
        cpb_drop_q <= 1'b1;
      end
    end
  end

  // Output register, loaded from the issue stage
  gva_txo_out_t landing;
  logic out_sop_q;
  logic out_eop_q;
  logic out_nullify_q;
  logic out_retire_q;
  logic out_report_q;
  logic out_local_q;
  logic out_np_q;
  class_e out_class_q;
  logic [DATA_W-1:0] out_data_q;
  logic [DATA_W-1:0] out_data_next;
  logic landing_valid;
  logic out_valid_q;
  logic out_wait_q;
  logic out_free;
  logic out_load;
  logic tx_open_q;
  logic load_abort;
  logic load_landing;

  assign landing_valid = stage_valid_q && !link_down;
  always_comb begin
    landing.sop     = stage_q.sop;
    landing.eop     = stage_q.eop;
    landing.nullify = stage_q.nullify;
    landing.retire  = stage_q.retire;
    landing.report  = stage_q.report;
    landing.data    = stage_q.from_ram ? posted_ram_data : stage_q.data;
  end

  // A pending abort beat takes the output register ahead of the stage, which waits behind it
  assign out_fire = out_valid_q && ctl_txo_ready;
  assign out_free = (!out_valid_q && !out_wait_q) || out_fire;
  assign load_abort = out_free && abort_pending_q;
  assign load_landing = out_free && !abort_pending_q && landing_valid;
  assign out_load = load_abort || load_landing;
  assign stage_free = !stage_valid_q || (out_free && !abort_pending_q);

  // Recheck the credits of a header before it is offered
  // The header was charged at its grant, and the controller may have committed TLPs of its own while
  // it waited in the stage. It is offered only when its class still fits with the live own counts
  // and no further need, so TX first sees it with the own counts of the cycle before. A posted or
  // completion header that fails waits unoffered in the output register. A read header that fails
  // is not loaded: it goes back to the head of its queue and its charge is returned, so the TLPs
  // behind it pass. The check ends at the output register and stays off the grant, whose timing
  // the TX ready already limits.
  class_e offer_class;
  logic   offer_fits;
  logic   np_return;
  logic   np_return_q;

  assign offer_class = out_wait_q ? out_class_q : stage_class_q;

  always_comb begin
    unique case (offer_class)
      CLASS_POSTED: begin
        offer_fits = header_credit_fits(credit_use.ph, consumed_ph_q, '0) &&
            data_credit_fits(credit_use.pd, consumed_pd_q, '0);
      end
      CLASS_NP: begin
        offer_fits = header_credit_fits(credit_use.nph, consumed_nph_q, '0);
      end
      default: begin
        offer_fits = header_credit_fits(credit_use.cplh, consumed_cplh_q, '0) &&
            data_credit_fits(credit_use.cpld, consumed_cpld_q, '0);
      end
    endcase
  end

  assign np_commit = load_landing && stage_np_q && offer_fits;
  assign np_return = load_landing && stage_np_q && !offer_fits;

  // Read header claim and its return
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      np_claim_q  <= 1'b0;
      np_return_q <= 1'b0;
    end else if (link_down) begin
      np_claim_q  <= 1'b0;
      np_return_q <= 1'b0;
    end else begin
      np_return_q <= np_return;
      if (grant_np) begin
        np_claim_q <= 1'b1;
      end else if (np_commit || np_return_q) begin
        np_claim_q <= 1'b0;
      end
    end
  end

  // Output register control
  // A waiting header is dropped while the link is down. TX never saw it, so it needs no abort.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_wait_q    <= 1'b0;
      out_sop_q     <= 1'b0;
      out_eop_q     <= 1'b0;
      out_nullify_q <= 1'b0;
      out_retire_q  <= 1'b0;
      out_report_q  <= 1'b0;
      out_local_q   <= 1'b0;
      out_np_q      <= 1'b0;
      out_class_q   <= CLASS_POSTED;
    end else begin
      if (load_abort) begin
        out_valid_q   <= 1'b1;
        out_wait_q    <= 1'b0;
        out_sop_q     <= 1'b0;
        out_eop_q     <= 1'b1;
        out_nullify_q <= 1'b1;
        out_retire_q  <= 1'b0;
        out_report_q  <= 1'b0;
        out_local_q   <= 1'b0;
        out_np_q      <= 1'b0;
      end else if (load_landing) begin
        out_valid_q   <= !landing.sop || offer_fits;
        out_wait_q    <= landing.sop && !offer_fits && !stage_np_q;
        out_sop_q     <= landing.sop;
        out_eop_q     <= landing.eop;
        out_nullify_q <= landing.nullify;
        out_retire_q  <= landing.retire;
        out_report_q  <= landing.report;
        out_local_q   <= stage_q.local_end;
        out_np_q      <= stage_np_q;
        out_class_q   <= stage_class_q;
      end else if (out_fire) begin
        out_valid_q <= 1'b0;
      end else if (out_wait_q) begin
        out_valid_q <= offer_fits && !link_down;
        out_wait_q  <= !offer_fits && !link_down;
      end
      if (link_down && !load_abort) begin
        out_retire_q <= 1'b0;
        out_report_q <= 1'b0;
        out_local_q  <= 1'b0;
      end
    end
  end

  // Count consumed credits, returning those of a nullified posted write
  // While the link is down the counts stay at zero, except that a TLP of one beat still offered on
  // TX keeps its header credit (NPH, or CPLH with no data). TX may still take it whole, and when it
  // does so with the port's link_up high again, it has left on the new link. Taken while the port's
  // link_up is low, it counts nowhere.
  logic refund_posted;
  logic held_charge;

  assign refund_posted = issue_posted_data && posted_data_eop && posted_data_nullify;
  assign held_charge = out_valid_q && out_sop_q && out_eop_q &&
      !(out_fire && !ctl_txo_status.link_up);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumed_ph_q   <= '0;
      consumed_pd_q   <= '0;
      consumed_nph_q  <= '0;
      consumed_cplh_q <= '0;
      consumed_cpld_q <= '0;
    end else if (link_down) begin
      consumed_ph_q   <= '0;
      consumed_pd_q   <= '0;
      consumed_nph_q  <= HDR_CREDIT_W'(held_charge && (out_class_q == CLASS_NP));
      consumed_cplh_q <= HDR_CREDIT_W'(held_charge && (out_class_q == CLASS_CPL));
      consumed_cpld_q <= '0;
    end else begin
      if (grant_posted) begin
        consumed_ph_q <= consumed_ph_q + 1'b1;
        consumed_pd_q <= consumed_pd_q + posted_head_credits;
      end else if (refund_posted) begin
        consumed_ph_q <= consumed_ph_q - 1'b1;
        consumed_pd_q <= consumed_pd_q - posted_data_credits;
      end
      if (grant_np) begin
        consumed_nph_q <= consumed_nph_q + 1'b1;
      end else if (np_return_q) begin
        consumed_nph_q <= consumed_nph_q - 1'b1;
      end
      if (grant_cpb || grant_rxp || grant_svc) begin
        consumed_cplh_q <= consumed_cplh_q + 1'b1;
      end
      if (grant_cpb) begin
        consumed_cpld_q <= consumed_cpld_q + cpb_credits;
      end else if (grant_rxp || grant_svc) begin
        consumed_cpld_q <= consumed_cpld_q + DATA_CREDIT_W'(local_cpl.hdr.with_data);
      end
    end
  end

  // Output data on a gated clock
  logic out_clk;

  assign out_data_next = load_abort ? '0 : landing.data;

  gva_clock_gate u_out_clock_gate (
      .clk        (clk),
      .enable     (out_load),
      .test_enable(1'b0),
      .clk_gated  (out_clk)
  );

  always_ff @(posedge out_clk) begin
    out_data_q <= out_data_next;
  end

  // End a started TLP with nullify when the link drops
  // The abort beat ends the TLP, also when it loads in the cycle of a later fall.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_open_q       <= 1'b0;
      abort_pending_q <= 1'b0;
    end else begin
      if (out_fire) begin
        tx_open_q <= !out_eop_q;
      end
      if (load_abort) begin
        abort_pending_q <= 1'b0;
      end else if (link_fall) begin
        abort_pending_q <= out_valid_q ? !out_eop_q : tx_open_q;
      end
    end
  end

  assign txo_ctl_valid        = out_valid_q;
  assign txo_ctl_beat.data    = out_data_q;
  assign txo_ctl_beat.sop     = out_sop_q;
  assign txo_ctl_beat.eop     = out_eop_q;
  assign txo_ctl_beat.nullify = out_nullify_q;
  assign txo_ctl_nullify      = out_nullify_q;

  // Numbers of posted writes still on their way out
  logic  retire_valid;
  pnum_t retire_head;

  gva_fifo #(
      .WIDTH(PNUM_W),
      .DEPTH(OutSlots)
  ) u_retire_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (link_down),
      .push_valid(issue_posted_data && posted_data_eop),
      // Room is guaranteed by the issue slot count
      /* verilator lint_off PINCONNECTEMPTY */
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data (pnum_issued),
      .pop_valid (retire_valid),
      .pop_ready (out_fire && out_retire_q),
      .pop_data  (retire_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign txo_pnum_done = retire_valid ? retire_head : pnum_issued;

  // Engine writes between the issue stage and the controller
  assign stage_local_end = stage_valid_q && stage_q.local_end;
  assign out_local_end = out_valid_q && out_local_q;
  assign out_local_step = out_fire && out_eop_q && out_local_q && !link_down;

  // A metadata write counts as sent when its last beat leaves with the link up
  assign report_sent = out_fire && out_eop_q && out_report_q && !link_down;

  // Report each NP request to the read tracker when TX takes its header with the port's link_up
  // high, so that its completion timeout starts there. The tag is taken from DW1 of the header.
  // The port's link_up is used unregistered, because a header held over a link down and taken in
  // the cycle of the rise leaves on the new link.
  localparam int unsigned HeaderTagLsb = 40;
  logic np_sent;
  logic np_sent_valid_q;
  logic [7:0] np_sent_tag_q;

  assign np_sent = out_fire && out_np_q && ctl_txo_status.link_up;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      np_sent_valid_q <= 1'b0;
      np_sent_tag_q   <= '0;
    end else begin
      np_sent_valid_q <= np_sent;
      if (np_sent) begin
        np_sent_tag_q <= out_data_q[HeaderTagLsb+:8];
      end
    end
  end

  assign txo_npt_sent_valid = np_sent_valid_q;
  assign txo_npt_sent_tag   = np_sent_tag_q;

  // Show the tracker a read header that TX still offers while the link is down
  assign txo_npt_held_valid = out_valid_q && out_np_q && link_down;
  assign txo_npt_held_tag   = out_data_q[HeaderTagLsb+:8];

  // Interrupt requests
  logic irq_valid_q;
  logic [VECTOR_W-1:0] irq_vector_q;

  assign txo_svc_irq_ready = active_q && (link_down || (!irq_valid_q && local_ok[WAIT_IRQ] &&
      pnum_reached(
      txo_pnum_done, svc_txo_irq.stamp
  )));
  assign irq_take = svc_txo_irq_valid && txo_svc_irq_ready && !link_down;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_valid_q  <= 1'b0;
      irq_vector_q <= '0;
    end else if (irq_take) begin
      irq_valid_q  <= 1'b1;
      irq_vector_q <= svc_txo_irq.vector;
    end else if (ctl_txo_irq_ready) begin
      irq_valid_q <= 1'b0;
    end
  end

  assign txo_ctl_irq_valid  = irq_valid_q;
  assign txo_ctl_irq_vector = irq_vector_q;

  // Events
  always_comb begin
    txo_svc_events = '0;
    txo_svc_events[EVENT_LINK_DOWN_DROP] = posted_drop_event;
  end

endmodule
