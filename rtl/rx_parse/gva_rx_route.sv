// RX routing stage after translation

module gva_rx_route
  import gva_pkg::*;
#(
    parameter bit          SIDE_IS_HOST   = 1'b0,
    // As many entries as the NPH credits that a controller may advertise
    parameter int unsigned UR_QUEUE_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // Translated stream, with its fields held for every beat of a TLP
    input  logic                           xlt_rte_valid,
    input  gva_beat_t                      xlt_rte_beat,
    input  kind_e                          xlt_rte_kind,
    input  logic      [         BAR_W-1:0] xlt_rte_bar,
    input  window_e                        xlt_rte_window,
    input  verdict_e                       xlt_rte_verdict,
    input  pnum_t                          xlt_rte_pnum,
    input  logic      [        ADDR_W-1:2] xlt_rte_address,
    input  logic                           xlt_rte_sealed,
    input  logic      [     SEGMENT_W-1:0] xlt_rte_segment,
    input  context_t                       xlt_rte_context,
    input  logic      [RECORD_INDEX_W-1:0] xlt_rte_record_index,
    input  logic                           xlt_rte_internal,
    output logic                           rte_xlt_ready,

    // Only bus master enable is used
    /* verilator lint_off UNUSEDSIGNAL */
    input gva_link_status_t peer_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input pnum_t            peer_pnum_next,

    // Posted stream and markers
    output logic      rxp_seal_valid,
    output gva_beat_t rxp_seal_beat,
    output gva_desc_t rxp_seal_desc,
    input  logic      seal_rxp_ready,

    // NP ingress queue
    output logic      rte_npq_valid,
    output gva_desc_t rte_npq_desc,
    input  logic      npq_rte_ready,
    input  logic      npq_rte_copy_ready,

    // Engine read refused
    output logic rte_dec_copy_release,

    // Completions
    output logic          rxp_cpl_valid,
    output gva_beat_t     rxp_cpl_beat,
    output gva_cpl_desc_t rxp_cpl_desc,
    input  logic          cpl_rxp_ready,

    // Register accesses
    output logic         rxp_svc_valid,
    output gva_reg_req_t rxp_svc_req,
    input  logic         svc_rxp_ready,

    // UR completions
    output logic           rxp_txo_cpl_valid,
    output gva_local_cpl_t rxp_txo_cpl,
    input  logic           txo_rxp_cpl_ready,

    // NP credits of UR requests
    output logic                     rte_credit_nph_valid,
    output logic                     rte_credit_npd_valid,
    output logic [DATA_CREDIT_W-1:0] rte_credit_npd_count,

    // Counters and error log
    output gva_events_t    rxp_svc_events,
    output gva_error_log_t rxp_svc_error,

    // Refusals of engine requests
    output logic           rxp_copy_refuse_valid,
    output logic     [7:0] rxp_copy_refuse_tag,
    output verdict_e       rxp_copy_refuse_verdict,
    output logic           rxp_copy_refuse_write
);

  localparam int unsigned LENGTH_FULL_W = LENGTH_W + 1;
  localparam int unsigned HEADER_NOW_W = 96;

  typedef enum logic [2:0] {
    ROUTE_SEAL = 3'd0,
    ROUTE_CPL = 3'd1,
    ROUTE_NP_QUEUE = 3'd2,
    ROUTE_REGISTER = 3'd3,
    ROUTE_UR = 3'd4,
    ROUTE_DROP = 3'd5,
    ROUTE_CPL_DROP = 3'd6,
    ROUTE_COPY_REFUSE = 3'd7
  } route_e;

  // Register request without its data, which stays in the collection registers
  typedef struct packed {
    logic                  write;
    logic [REG_ADDR_W-1:2] dw_addr;
    logic [1:0]            length_dw;
    logic [3:0]            first_be;
    logic [3:0]            last_be;
    bdf_t                  requester_id;
    logic [7:0]            tag;
    logic [2:0]            tc;
    logic [2:0]            attr;
    logic [1:0]            lower_addr_dw;
    pnum_t                 stamp;
  } reg_fields_t;

  // Held state of the TLP in progress
  route_e route_q;
  route_e route_now;
  route_e route_sop;
  gva_desc_t desc_now;
  logic [DATA_W-1:0] header_q;
  logic [HEADER_NOW_W-1:0] header_now;
  event_e event_sop;
  event_e event_q;
  event_e event_now;
  logic peer_master_q;

  // Header fields of the TLP in progress
  // Reserved header bits are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] header_dw0;
  logic [31:0] header_dw1;
  logic [31:0] header_dw2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic posted;
  logic bus_master_blocked;
  logic completion_lock;
  logic memory_read;
  logic io_or_config;
  logic [LENGTH_FULL_W-1:0] length_dw;

  // Beat handling
  logic beat_fire;
  logic beat_eop;
  logic beat_bad;
  logic register_write;
  logic act_seal_beat;
  logic act_cpl_beat;
  logic act_np_queue;
  logic act_register;
  logic act_register_data;
  logic act_marker;
  logic marker_free;
  logic act_ur;
  logic act_event;
  logic act_refuse;
  logic np_room;
  verdict_e refuse_verdict;

  // Register write data
  logic [1:0] first_lane;
  logic payload_seen_q;
  logic [31:0] data_dw0_q;
  logic [31:0] data_dw1_q;
  logic [31:0] data_dw0_now;
  logic [31:0] data_dw1_now;

  // Output registers of the single-transfer outputs
  logic held_clk;
  logic data_clk;
  logic svc_clk;
  logic error_valid_q;
  logic [3:0] error_cause_q;
  logic svc_valid_q;
  logic svc_load;
  logic ur_load;

  // UR completion queue
  typedef struct packed {
    logic [BYTE_COUNT_W-1:0] byte_count;
    bdf_t                    requester_id;
    logic [7:0]              tag;
    logic [LOWER_ADDR_W-1:0] lower_addr;
    logic [2:0]              tc;
    logic [2:0]              attr;
    pnum_t                   stamp;
  } ur_entry_t;

  ur_entry_t ur_entry;
  ur_entry_t ur_head;
  logic ur_head_valid;
  logic ur_pop;

  // UR completion fields
  // A byte count of 4096 is sent as zero, so the top bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BYTE_COUNT_W:0] ur_byte_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LOWER_ADDR_W-1:0] ur_lower_addr;
  logic [1:0] first_byte;
  logic [1:0] last_byte_gap;
  // Reserved header bits of a completion are not passed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] cpl_dw0;
  logic [31:0] cpl_dw1;
  logic [31:0] cpl_dw2;
  /* verilator lint_on UNUSEDSIGNAL */
  reg_fields_t reg_fields;
  reg_fields_t reg_fields_q;

  // Sample the bus master enable of the other side, except while a sop waits, so that a change
  // never moves a TLP that is already offered to another output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_master_q <= 1'b0;
    end else if (!(xlt_rte_valid && xlt_rte_beat.sop && !rte_xlt_ready)) begin
      peer_master_q <= peer_status.bus_master_enable;
    end
  end

  // Pick the route at sop
  assign posted = (xlt_rte_kind == KIND_MWR) || (xlt_rte_kind == KIND_OTHER_POSTED)
      || (xlt_rte_kind == KIND_MALFORMED);
  assign bus_master_blocked = !peer_master_q
      && ((xlt_rte_kind == KIND_MWR) || (xlt_rte_kind == KIND_MRD))
      && ((xlt_rte_verdict == VERDICT_FORWARD) || (xlt_rte_verdict == VERDICT_SEALED)
          || (xlt_rte_verdict == VERDICT_METADATA));
  assign completion_lock = xlt_rte_beat.data[24];

  always_comb begin
    route_sop = ROUTE_DROP;
    event_sop = EVENT_UNSUPPORTED_POSTED;
    if (xlt_rte_internal) begin
      // Engine requests pass only as sealed LUT accesses, and are refused without a UR
      if ((xlt_rte_verdict == VERDICT_SEALED) && !bus_master_blocked) begin
        route_sop = posted ? ROUTE_SEAL : ROUTE_NP_QUEUE;
      end else begin
        route_sop = posted ? ROUTE_DROP : ROUTE_COPY_REFUSE;
      end
    end else if (xlt_rte_kind == KIND_CPL) begin
      if (xlt_rte_verdict == VERDICT_MALFORMED) begin
        route_sop = ROUTE_CPL_DROP;
        event_sop = EVENT_MALFORMED;
      end else if (completion_lock) begin
        route_sop = ROUTE_CPL_DROP;
        event_sop = EVENT_UNEXPECTED_CPL;
      end else begin
        route_sop = ROUTE_CPL;
      end
    end else if (bus_master_blocked) begin
      route_sop = posted ? ROUTE_DROP : ROUTE_UR;
      event_sop = posted ? EVENT_UNSUPPORTED_POSTED : EVENT_UR_SENT;
    end else begin
      case (xlt_rte_verdict)
        VERDICT_FORWARD, VERDICT_METADATA: begin
          route_sop = posted ? ROUTE_SEAL : ROUTE_NP_QUEUE;
          event_sop = posted ? EVENT_UNSUPPORTED_POSTED : EVENT_UR_SENT;
          if (!posted && (xlt_rte_verdict == VERDICT_METADATA)) begin
            route_sop = ROUTE_UR;
          end
        end
        VERDICT_SEALED: begin
          // Sealed reads are served on side E only
          route_sop = posted ? ROUTE_SEAL : (SIDE_IS_HOST ? ROUTE_UR : ROUTE_NP_QUEUE);
          event_sop = posted ? EVENT_UNSUPPORTED_POSTED : EVENT_UR_SENT;
        end
        VERDICT_REGISTER: begin
          route_sop = ROUTE_REGISTER;
        end
        VERDICT_MALFORMED: begin
          route_sop = posted ? ROUTE_DROP : ROUTE_UR;
          event_sop = EVENT_MALFORMED;
        end
        VERDICT_REQUESTER_DENIED: begin
          route_sop = posted ? ROUTE_DROP : ROUTE_UR;
          event_sop = EVENT_REQUESTER_DENIED;
        end
        default: begin
          route_sop = posted ? ROUTE_DROP : ROUTE_UR;
          if (!posted) begin
            event_sop = EVENT_UR_SENT;
          end else if (xlt_rte_window == WIN_REGS) begin
            event_sop = EVENT_REGISTER_UNSUPPORTED;
          end else begin
            event_sop = EVENT_UNSUPPORTED_POSTED;
          end
        end
      endcase
    end
  end

  assign route_now = xlt_rte_beat.sop ? route_sop : route_q;
  assign header_now = xlt_rte_beat.sop ? xlt_rte_beat.data[HEADER_NOW_W-1:0] : header_q[HEADER_NOW_W-1:0];
  assign event_now = xlt_rte_beat.sop ? event_sop : event_q;

  // Hold the TLP in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_q <= ROUTE_DROP;
      event_q <= EVENT_UNSUPPORTED_POSTED;
    end else if (beat_fire && xlt_rte_beat.sop) begin
      route_q <= route_sop;
      event_q <= event_sop;
    end
  end

  // Gate the wide banks, since ASAP7 flops have no enable
  gva_clock_gate u_held_gate (
      .clk        (clk),
      .enable     (beat_fire && xlt_rte_beat.sop),
      .test_enable(1'b0),
      .clk_gated  (held_clk)
  );

  always_ff @(posedge held_clk) begin
    header_q <= xlt_rte_beat.data;
  end

  // Decode the header of the TLP in progress
  assign header_dw0 = header_now[31:0];
  assign header_dw1 = header_now[63:32];
  assign header_dw2 = header_now[95:64];
  assign length_dw = (header_dw0[9:0] == '0) ? LENGTH_FULL_W'(1024) : LENGTH_FULL_W'(header_dw0[9:0]);
  assign memory_read = (header_dw0[31:30] == 2'b00) && (header_dw0[28:25] == 4'b0000);
  assign io_or_config = !header_dw0[31] && !header_dw0[29]
      && ((header_dw0[28:24] == 5'b00010) || (header_dw0[28:25] == 4'b0010));

  // Rebuild the descriptor from the header and the fields of translation
  always_comb begin
    desc_now                  = '0;
    desc_now.hdr.kind         = xlt_rte_kind;
    desc_now.hdr.tc           = header_dw0[22:20];
    desc_now.hdr.attr         = {header_dw0[18], header_dw0[13:12]};
    desc_now.hdr.poisoned     = header_dw0[14];
    desc_now.hdr.length_dw    = header_dw0[9:0];
    desc_now.hdr.requester_id = header_dw1[31:16];
    desc_now.hdr.tag          = header_dw1[15:8];
    desc_now.hdr.last_be      = header_dw1[7:4];
    desc_now.hdr.first_be     = header_dw1[3:0];
    desc_now.hdr.address      = xlt_rte_address;
    desc_now.bar              = xlt_rte_bar;
    desc_now.window           = xlt_rte_window;
    desc_now.verdict          = xlt_rte_verdict;
    desc_now.segment          = xlt_rte_segment;
    desc_now.sealed           = xlt_rte_sealed;
    desc_now.context_id       = xlt_rte_context;
    desc_now.record_index     = xlt_rte_record_index;
    desc_now.pnum             = xlt_rte_pnum;
    desc_now.last             = 1'b1;
    desc_now.internal         = xlt_rte_internal;
  end

  assign first_lane = xlt_rte_address[3:2];

  // Decide the action of this beat
  assign beat_eop = xlt_rte_beat.eop;
  assign beat_bad = xlt_rte_beat.eop && xlt_rte_beat.nullify;
  assign register_write = (xlt_rte_kind == KIND_MWR);
  assign act_seal_beat = (route_now == ROUTE_SEAL);
  assign act_cpl_beat = (route_now == ROUTE_CPL);
  assign act_np_queue = (route_now == ROUTE_NP_QUEUE) && beat_eop && !beat_bad;
  assign act_register = (route_now == ROUTE_REGISTER) && beat_eop && !beat_bad;
  // Write data waits until the request before it is taken, because the request carries the
  // collection registers as its data
  assign act_register_data = (route_now == ROUTE_REGISTER) && !xlt_rte_beat.sop;
  assign act_marker = beat_eop && (((route_now == ROUTE_REGISTER) && register_write)
      || (route_now == ROUTE_DROP));
  assign act_ur = beat_eop && !xlt_rte_internal && ((route_now == ROUTE_UR)
      || (((route_now == ROUTE_NP_QUEUE) || ((route_now == ROUTE_REGISTER) && !register_write))
          && beat_bad));
  assign act_event = beat_eop && !xlt_rte_internal && (beat_bad || (route_now == ROUTE_DROP)
      || (route_now == ROUTE_UR) || (route_now == ROUTE_CPL_DROP));

  // A nullified engine write has already reached the sealing stage, which reports its outcome
  assign act_refuse = beat_eop && xlt_rte_internal && ((route_now == ROUTE_DROP)
      || (route_now == ROUTE_COPY_REFUSE) || ((route_now == ROUTE_NP_QUEUE) && beat_bad));

  // The register output takes a new request only when empty, which keeps the register pipeline
  // of svc off the RX ready path. The UR queue never fills while the controller keeps within its
  // NPH credits, because a UR holds its credit until its completion leaves. A UR that waits at TX
  // for posted writes of the other side therefore never stops this RX stream.
  assign svc_load = !svc_valid_q;

  // Find the outputs that a beat of either route needs. Each ready of an output meets them in the
  // last gates and sop picks the result, because the readies of the sealing stage and the read path
  // arrive late and sop comes with the fields of translation.
  typedef struct packed {
    logic seal;
    logic cpl;
    logic np_queue;
    logic svc;
    logic ur;
  } needs_t;

  function automatic needs_t route_needs(route_e route, logic first);
    needs_t needs;
    needs.seal = (route == ROUTE_SEAL)
        || (beat_eop && (((route == ROUTE_REGISTER) && register_write) || (route == ROUTE_DROP)));
    needs.cpl = (route == ROUTE_CPL);
    needs.np_queue = (route == ROUTE_NP_QUEUE) && beat_eop && !beat_bad;
    needs.svc = (route == ROUTE_REGISTER) && ((beat_eop && !beat_bad) || !first);
    needs.ur = beat_eop && !xlt_rte_internal && ((route == ROUTE_UR)
        || (((route == ROUTE_NP_QUEUE) || ((route == ROUTE_REGISTER) && !register_write))
            && beat_bad));
    return needs;
  endfunction

  function automatic logic needs_met(needs_t needs);
    return (!needs.seal || seal_rxp_ready) && (!needs.cpl || cpl_rxp_ready)
        && (!needs.np_queue || np_room) && (!needs.svc || svc_load) && (!needs.ur || ur_load);
  endfunction

  needs_t needs_sop;
  needs_t needs_held;

  // Engine reads take entries of their own
  assign np_room = xlt_rte_internal ? npq_rte_copy_ready : npq_rte_ready;

  // Evaluate in always_comb, which also wakes on the signals that the functions read beside
  // their arguments, where a continuous assignment would not
  always_comb begin
    needs_sop = route_needs(route_sop, 1'b1);
    needs_held = route_needs(route_q, 1'b0);
    rte_xlt_ready = xlt_rte_beat.sop ? needs_met(needs_sop) : needs_met(needs_held);
  end

  assign beat_fire = xlt_rte_valid && rte_xlt_ready;

  // Collect register write data
  function automatic logic [31:0] lane_of(logic [DATA_W-1:0] data, logic [1:0] lane);
    return data[32*lane+:32];
  endfunction

  always_comb begin
    data_dw0_now = data_dw0_q;
    data_dw1_now = data_dw1_q;
    if (!xlt_rte_beat.sop && !payload_seen_q) begin
      data_dw0_now = lane_of(xlt_rte_beat.data, first_lane);
      if (first_lane != 2'd3) begin
        data_dw1_now = lane_of(xlt_rte_beat.data, first_lane + 2'd1);
      end
    end else if (!xlt_rte_beat.sop) begin
      data_dw1_now = lane_of(xlt_rte_beat.data, 2'd0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_seen_q <= 1'b0;
    end else if (beat_fire) begin
      payload_seen_q <= !xlt_rte_beat.sop && !beat_eop;
    end
  end

  gva_clock_gate u_data_gate (
      .clk        (clk),
      .enable     (beat_fire && (route_now == ROUTE_REGISTER)),
      .test_enable(1'b0),
      .clk_gated  (data_clk)
  );

  always_ff @(posedge data_clk) begin
    data_dw0_q <= data_dw0_now;
    data_dw1_q <= data_dw1_now;
  end

  // Posted stream, straight from the translation registers
  // A marker of a register write is offered only with the register request, because both leave
  // with the same beat. The marker keeps the data of the eop beat, which no unit reads.
  assign marker_free = !(act_register || act_register_data) || svc_load;
  assign rxp_seal_valid = xlt_rte_valid && (act_seal_beat || (act_marker && marker_free));

  always_comb begin
    rxp_seal_beat = xlt_rte_beat;
    rxp_seal_desc = desc_now;
    if (!act_seal_beat) begin
      rxp_seal_beat.sop      = 1'b1;
      rxp_seal_beat.eop      = 1'b1;
      rxp_seal_beat.nullify  = 1'b0;
      rxp_seal_desc.marker   = 1'b1;
      rxp_seal_desc.internal = 1'b0;
    end
  end

  // Completion stream, with the descriptor taken from the sop beat, since the tracker reads it
  // with sop only
  assign rxp_cpl_valid = xlt_rte_valid && act_cpl_beat;
  assign rxp_cpl_beat = xlt_rte_beat;
  assign cpl_dw0 = xlt_rte_beat.data[31:0];
  assign cpl_dw1 = xlt_rte_beat.data[63:32];
  assign cpl_dw2 = xlt_rte_beat.data[95:64];

  always_comb begin
    rxp_cpl_desc                  = '0;
    rxp_cpl_desc.hdr.status       = cpl_status_e'(cpl_dw1[15:13]);
    rxp_cpl_desc.hdr.bcm          = cpl_dw1[12];
    rxp_cpl_desc.hdr.byte_count   = cpl_dw1[11:0];
    rxp_cpl_desc.hdr.completer_id = cpl_dw1[31:16];
    rxp_cpl_desc.hdr.requester_id = cpl_dw2[31:16];
    rxp_cpl_desc.hdr.tag          = cpl_dw2[15:8];
    rxp_cpl_desc.hdr.lower_addr   = cpl_dw2[6:0];
    rxp_cpl_desc.hdr.length_dw    = cpl_dw0[9:0];
    rxp_cpl_desc.hdr.tc           = cpl_dw0[22:20];
    rxp_cpl_desc.hdr.attr         = {cpl_dw0[18], cpl_dw0[13:12]};
    rxp_cpl_desc.hdr.poisoned     = cpl_dw0[14];
    rxp_cpl_desc.hdr.with_data    = cpl_dw0[30];
    rxp_cpl_desc.stamp            = xlt_rte_pnum;
  end

  // NP queue push
  assign rte_npq_valid = xlt_rte_valid && act_np_queue;
  assign rte_npq_desc  = desc_now;

  // Register access output
  always_comb begin
    reg_fields.write         = register_write;
    reg_fields.dw_addr       = xlt_rte_address[REG_ADDR_W-1:2];
    reg_fields.length_dw     = desc_now.hdr.length_dw[1:0];
    reg_fields.first_be      = desc_now.hdr.first_be;
    reg_fields.last_be       = desc_now.hdr.last_be;
    reg_fields.requester_id  = desc_now.hdr.requester_id;
    reg_fields.tag           = desc_now.hdr.tag;
    reg_fields.tc            = desc_now.hdr.tc;
    reg_fields.attr          = desc_now.hdr.attr;
    reg_fields.lower_addr_dw = xlt_rte_address[3:2];
    reg_fields.stamp         = peer_pnum_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      svc_valid_q <= 1'b0;
    end else if (svc_load) begin
      svc_valid_q <= beat_fire && act_register;
    end else if (svc_rxp_ready) begin
      svc_valid_q <= 1'b0;
    end
  end

  gva_clock_gate u_svc_gate (
      .clk        (clk),
      .enable     (beat_fire && act_register),
      .test_enable(1'b0),
      .clk_gated  (svc_clk)
  );

  always_ff @(posedge svc_clk) begin
    reg_fields_q <= reg_fields;
  end

  always_comb begin
    rxp_svc_req               = '0;
    rxp_svc_req.write         = reg_fields_q.write;
    rxp_svc_req.dw_addr       = reg_fields_q.dw_addr;
    rxp_svc_req.length_dw     = reg_fields_q.length_dw;
    rxp_svc_req.first_be      = reg_fields_q.first_be;
    rxp_svc_req.last_be       = reg_fields_q.last_be;
    rxp_svc_req.data          = {data_dw1_q, data_dw0_q};
    rxp_svc_req.requester_id  = reg_fields_q.requester_id;
    rxp_svc_req.tag           = reg_fields_q.tag;
    rxp_svc_req.tc            = reg_fields_q.tc;
    rxp_svc_req.attr          = reg_fields_q.attr;
    rxp_svc_req.lower_addr_dw = reg_fields_q.lower_addr_dw;
    rxp_svc_req.stamp         = reg_fields_q.stamp;
  end

  assign rxp_svc_valid = svc_valid_q;

  // Byte count and lower address of a UR completion
  always_comb begin
    casez (desc_now.hdr.first_be)
      4'b???1: first_byte = 2'd0;
      4'b??10: first_byte = 2'd1;
      4'b?100: first_byte = 2'd2;
      4'b1000: first_byte = 2'd3;
      default: first_byte = 2'd0;
    endcase
    casez (desc_now.hdr.last_be)
      4'b1???: last_byte_gap = 2'd0;
      4'b01??: last_byte_gap = 2'd1;
      4'b001?: last_byte_gap = 2'd2;
      4'b0001: last_byte_gap = 2'd3;
      default: last_byte_gap = 2'd0;
    endcase
  end

  always_comb begin
    ur_lower_addr = '0;
    if (memory_read) begin
      if (length_dw == LENGTH_FULL_W'(1)) begin
        casez (desc_now.hdr.first_be)
          4'b1??1: ur_byte_count = (BYTE_COUNT_W + 1)'(4);
          4'b01?1, 4'b1?10: ur_byte_count = (BYTE_COUNT_W + 1)'(3);
          4'b0011, 4'b0110, 4'b1100: ur_byte_count = (BYTE_COUNT_W + 1)'(2);
          default: ur_byte_count = (BYTE_COUNT_W + 1)'(1);
        endcase
      end else begin
        ur_byte_count = {length_dw, 2'b00} - (BYTE_COUNT_W + 1)'(first_byte)
            - (BYTE_COUNT_W + 1)'(last_byte_gap);
      end
      ur_lower_addr = {xlt_rte_address[6:2], first_byte};
    end else if (io_or_config) begin
      ur_byte_count = (BYTE_COUNT_W + 1)'(4);
    end else begin
      ur_byte_count = {length_dw, 2'b00};
    end
  end

  // Queue UR completions with the number of the next posted TLP of the other side
  always_comb begin
    ur_entry              = '0;
    ur_entry.byte_count   = ur_byte_count[BYTE_COUNT_W-1:0];
    ur_entry.requester_id = desc_now.hdr.requester_id;
    ur_entry.tag          = desc_now.hdr.tag;
    ur_entry.lower_addr   = ur_lower_addr;
    ur_entry.tc           = desc_now.hdr.tc;
    ur_entry.attr         = desc_now.hdr.attr;
    ur_entry.stamp        = peer_pnum_next;
  end

  gva_fifo_ram #(
      .WIDTH($bits(ur_entry_t)),
      .DEPTH(UR_QUEUE_DEPTH),
      .MACRO("fakeregfile_64x64")
  ) u_ur_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(beat_fire && act_ur),
      .push_ready(ur_load),
      .push_data (ur_entry),
      .pop_valid (ur_head_valid),
      .pop_ready (txo_rxp_cpl_ready),
      .pop_data  (ur_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign ur_pop = ur_head_valid && txo_rxp_cpl_ready;

  // UR completion output
  always_comb begin
    rxp_txo_cpl                  = '0;
    rxp_txo_cpl.hdr.status       = CPL_UR;
    rxp_txo_cpl.hdr.byte_count   = ur_head.byte_count;
    rxp_txo_cpl.hdr.requester_id = ur_head.requester_id;
    rxp_txo_cpl.hdr.tag          = ur_head.tag;
    rxp_txo_cpl.hdr.lower_addr   = ur_head.lower_addr;
    rxp_txo_cpl.hdr.tc           = ur_head.tc;
    rxp_txo_cpl.hdr.attr         = ur_head.attr;
    rxp_txo_cpl.stamp            = ur_head.stamp;
  end

  assign rxp_txo_cpl_valid = ur_head_valid;

  // Release NPD of a UR request at once, since its data is dropped, and NPH as its completion
  // leaves. A register read returns its NPH from svc.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rte_credit_nph_valid <= 1'b0;
      rte_credit_npd_valid <= 1'b0;
      rte_credit_npd_count <= '0;
    end else begin
      rte_credit_nph_valid <= ur_pop;
      rte_credit_npd_valid <= beat_fire && act_ur && header_dw0[30];
      rte_credit_npd_count <= DATA_CREDIT_W'((length_dw + LENGTH_FULL_W'(3)) >> 2);
    end
  end

  // Count and log refused TLPs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_svc_events <= '0;
      error_valid_q  <= 1'b0;
      error_cause_q  <= '0;
    end else begin
      rxp_svc_events <= '0;
      error_valid_q  <= 1'b0;
      if (beat_fire && act_event) begin
        rxp_svc_events[beat_bad?EVENT_MALFORMED : event_now] <= 1'b1;
        error_valid_q <= 1'b1;
        error_cause_q <= beat_bad ? 4'(EVENT_MALFORMED) : 4'(event_now);
      end
    end
  end

  // Report a refused engine request with its tag
  always_comb begin
    if (beat_bad) begin
      refuse_verdict = VERDICT_MALFORMED;
    end else if ((xlt_rte_verdict == VERDICT_SEALED) || (xlt_rte_verdict == VERDICT_FORWARD)) begin
      refuse_verdict = VERDICT_UNSUPPORTED;
    end else begin
      refuse_verdict = xlt_rte_verdict;
    end
  end

  assign rte_dec_copy_release = beat_fire && act_refuse && !header_dw0[30];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxp_copy_refuse_valid   <= 1'b0;
      rxp_copy_refuse_tag     <= '0;
      rxp_copy_refuse_verdict <= VERDICT_FORWARD;
      rxp_copy_refuse_write   <= 1'b0;
    end else begin
      rxp_copy_refuse_valid <= beat_fire && act_refuse;
      if (beat_fire && act_refuse) begin
        rxp_copy_refuse_tag     <= desc_now.hdr.tag;
        rxp_copy_refuse_verdict <= refuse_verdict;
        rxp_copy_refuse_write   <= (xlt_rte_kind == KIND_MWR);
      end
    end
  end

  // The held header still names the TLP in the cycle after its eop, because the next sop loads it
  // one cycle later at the earliest.
  assign rxp_svc_error = '{valid: error_valid_q, cause: error_cause_q, header: header_q};

endmodule
