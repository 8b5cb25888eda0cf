// Register services of one side
module gva_svc
  import gva_pkg::*;
  import gva_svc_pkg::*;
  import gva_seal_pkg::*;
#(
    parameter bit SIDE_IS_HOST = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // BAR0 accesses
    input  logic         rxp_svc_valid,
    input  gva_reg_req_t rxp_svc_req,
    output logic         svc_rxp_ready,

    // Register-read completions
    output logic           svc_txo_cpl_valid,
    output gva_local_cpl_t svc_txo_cpl,
    input  logic           txo_svc_cpl_ready,

    // Interrupt requests
    output logic     svc_txo_irq_valid,
    output gva_irq_t svc_txo_irq,
    input  logic     txo_svc_irq_ready,

    // Stamp source and link status
    input pnum_t            peer_pnum_next,
    input gva_link_status_t ctl_svc_status,
    input gva_link_status_t peer_svc_status,

    // Events and error logs of this side
    input gva_events_t    rxp_svc_events,
    input gva_events_t    seal_svc_events,
    input gva_events_t    txo_svc_events,
    input gva_events_t    npt_svc_requester_events,
    input gva_events_t    npt_svc_completer_events,
    input gva_error_log_t rxp_svc_error,
    input gva_error_log_t seal_svc_error,
    input gva_error_log_t npt_svc_error,

    // Other side
    output logic             [NUM_DOORBELLS-1:0] svc_peer_doorbell_ring,
    input  logic             [NUM_DOORBELLS-1:0] peer_svc_doorbell_ring,
    output svc_word_write_t                      svc_peer_message_write,
    input  svc_word_write_t                      peer_svc_message_write,
    output svc_word_write_t                      svc_peer_scratchpad_write,
    input  svc_word_write_t                      peer_svc_scratchpad_write,
    output svc_scratchpads_t                     svc_peer_scratchpads,
    input  svc_scratchpads_t                     peer_svc_scratchpads,
    output svc_counters_t                        svc_peer_counters,
    input  svc_counters_t                        peer_svc_counters,
    input  gva_xlate_cfg_t                       peer_svc_host_cfg,

    // Translation settings, side E only
    output gva_xlate_cfg_t svc_xlt_enclave_cfg,
    output gva_xlate_cfg_t svc_xlt_host_cfg,

    // Table port of xlate(E), side E only
    output logic                  svc_xlt_enclave_table_valid,
    output gva_table_req_t        svc_xlt_enclave_table_req,
    input  logic                  xlt_svc_enclave_table_ready,
    input  logic                  xlt_svc_enclave_table_rsp_valid,
    input  logic           [31:0] xlt_svc_enclave_table_rdata,

    // Table port of xlate(H), side E only
    output logic                  svc_xlt_host_table_valid,
    output gva_table_req_t        svc_xlt_host_table_req,
    input  logic                  xlt_svc_host_table_ready,
    input  logic                  xlt_svc_host_table_rsp_valid,
    input  logic           [31:0] xlt_svc_host_table_rdata,

    // View port of xlate(H), side H only
    output logic                  svc_xlt_view_valid,
    output gva_table_req_t        svc_xlt_view_req,
    input  logic                  xlt_svc_view_ready,
    input  logic                  xlt_svc_view_rsp_valid,
    input  logic           [31:0] xlt_svc_view_rdata,

    // Completion timeout, side E only
    output logic        svc_npt_tick_us,
    output logic [15:0] svc_npt_timeout_us,

    // Sealed-path registers and events, side E only
    output logic                   svc_sec_valid,
    output gva_sec_req_t           svc_sec_req,
    input  logic                   keys_svc_rsp_valid,
    input  logic            [31:0] keys_svc_rdata,
    input  logic                   seal_svc_rsp_valid,
    input  logic            [31:0] seal_svc_rdata,
    input  gva_sec_events_t        sec_svc_events
);

  typedef enum logic [2:0] {
    TABLE_IDLE,
    TABLE_READ,
    TABLE_WAIT,
    TABLE_WRITE,
    TABLE_DONE
  } table_state_e;

  typedef enum logic [1:0] {
    TARGET_ENCLAVE,
    TARGET_HOST,
    TARGET_VIEW
  } table_target_e;

  localparam logic [1:0] SEGMENT_FIELD_NONE = 2'd3;

  // Accept after reset
  logic running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Request stage, one DW per step
  gva_reg_req_t        req_s1;
  logic                req_valid_s1;
  logic                phase_s1;
  logic         [31:0] read_low_s1;
  svc_access_t         access_s1;
  logic                last_phase_s1;
  logic                step_ready_s1;
  logic                complete_s1;
  logic                cpl_free;
  logic                request_accept;
  logic         [31:0] step_read_data_s1;

  assign access_s1.write = req_s1.write;
  assign access_s1.offset = {req_s1.dw_addr + (REG_ADDR_W - 2)'(phase_s1), 2'b00};
  assign access_s1.byte_enable = phase_s1 ? req_s1.last_be : req_s1.first_be;
  assign access_s1.data = phase_s1 ? req_s1.data[63:32] : req_s1.data[31:0];
  assign last_phase_s1 = (req_s1.length_dw != 2'd2) || phase_s1;

  // Table decode
  logic           segment_enclave_hit;
  logic           segment_host_hit;
  logic           requester_enclave_hit;
  logic           requester_host_hit;
  logic           table_hit_s1;
  logic           table_needed_s1;
  table_target_e  table_target_s1;
  gva_table_req_t table_req_s1;

  assign segment_enclave_hit = (access_s1.offset[13:10] == OFFSET_SEGMENT_ENCLAVE[13:10]) &&
      (access_s1.offset[3:2] != SEGMENT_FIELD_NONE);
  assign segment_host_hit = (access_s1.offset[13:10] == OFFSET_SEGMENT_HOST[13:10]) &&
      (access_s1.offset[3:2] != SEGMENT_FIELD_NONE);
  assign requester_enclave_hit = (access_s1.offset[13:7] == OFFSET_REQUESTER_ENCLAVE[13:7]);
  assign requester_host_hit = (access_s1.offset[13:7] == OFFSET_REQUESTER_HOST[13:7]);

  // Side H only reads its own tables, and its writes there are ignored
  if (SIDE_IS_HOST) begin : gen_table_view
    assign table_hit_s1 = (segment_host_hit || requester_host_hit) && !req_s1.write;
    assign table_target_s1 = TARGET_VIEW;
  end else begin : gen_table_own
    assign table_hit_s1 = segment_enclave_hit || segment_host_hit || requester_enclave_hit ||
        requester_host_hit;
    assign table_target_s1 = (segment_host_hit || requester_host_hit) ? TARGET_HOST : TARGET_ENCLAVE;
  end

  assign table_needed_s1 = table_hit_s1 && (!req_s1.write || (access_s1.byte_enable != '0));

  // Table access, read-modify-write for a partial write
  table_state_e        table_state_q;
  logic         [31:0] table_data_q;
  logic                table_valid;
  logic                table_ready;
  logic                table_rsp_valid;
  logic         [31:0] table_rdata;

  always_comb begin
    table_req_s1 = '0;
    table_req_s1.write = (table_state_q == TABLE_WRITE);
    if (segment_enclave_hit || segment_host_hit) begin
      table_req_s1.index = access_s1.offset[9:4];
      case (access_s1.offset[3:2])
        2'd0: table_req_s1.table_id = TABLE_SEGMENT_CTL;
        2'd1: table_req_s1.table_id = TABLE_SEGMENT_BASE_LO;
        default: table_req_s1.table_id = TABLE_SEGMENT_BASE_HI;
      endcase
    end else begin
      table_req_s1.index = 6'(access_s1.offset[6:2]);
      table_req_s1.table_id = TABLE_REQUESTER;
    end
    if (table_state_q == TABLE_WRITE) begin
      table_req_s1.data = merge_bytes(table_data_q, access_s1.data, access_s1.byte_enable);
    end
  end

  assign table_valid = (table_state_q == TABLE_READ) || (table_state_q == TABLE_WRITE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_state_q <= TABLE_IDLE;
    end else begin
      case (table_state_q)
        TABLE_IDLE: begin
          if (req_valid_s1 && table_needed_s1) begin
            table_state_q <= (req_s1.write && (access_s1.byte_enable == 4'hF)) ? TABLE_WRITE :
                TABLE_READ;
          end
        end
        TABLE_READ: begin
          if (table_ready && table_rsp_valid) begin
            table_state_q <= req_s1.write ? TABLE_WRITE : TABLE_DONE;
          end else if (table_ready) begin
            table_state_q <= TABLE_WAIT;
          end
        end
        TABLE_WAIT: begin
          if (table_rsp_valid) begin
            table_state_q <= req_s1.write ? TABLE_WRITE : TABLE_DONE;
          end
        end
        TABLE_WRITE: begin
          if (table_ready) begin
            table_state_q <= TABLE_IDLE;
          end
        end
        TABLE_DONE: begin
          if (complete_s1) begin
            table_state_q <= TABLE_IDLE;
          end
        end
        default: table_state_q <= TABLE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_data_q <= '0;
    end else if (table_rsp_valid && ((table_state_q == TABLE_READ) || (table_state_q == TABLE_WAIT))) begin
      table_data_q <= table_rdata;
    end
  end

  // Route the table access
  always_comb begin
    svc_xlt_enclave_table_valid = 1'b0;
    svc_xlt_host_table_valid = 1'b0;
    svc_xlt_view_valid = 1'b0;
    svc_xlt_enclave_table_req = table_req_s1;
    svc_xlt_host_table_req = table_req_s1;
    svc_xlt_view_req = table_req_s1;
    case (table_target_s1)
      TARGET_HOST: begin
        svc_xlt_host_table_valid = table_valid;
        table_ready = xlt_svc_host_table_ready;
        table_rsp_valid = xlt_svc_host_table_rsp_valid;
        table_rdata = xlt_svc_host_table_rdata;
      end
      TARGET_VIEW: begin
        svc_xlt_view_valid = table_valid;
        table_ready = xlt_svc_view_ready;
        table_rsp_valid = xlt_svc_view_rsp_valid;
        table_rdata = xlt_svc_view_rdata;
      end
      default: begin
        svc_xlt_enclave_table_valid = table_valid;
        table_ready = xlt_svc_enclave_table_ready;
        table_rsp_valid = xlt_svc_enclave_table_rsp_valid;
        table_rdata = xlt_svc_enclave_table_rdata;
      end
    endcase
  end

  // Sealed-path forwarding, side E only
  logic        sec_hit_s1;
  logic        sec_needed_s1;
  logic        sec_done_s1;
  logic [31:0] sec_read_data_s1;

  gva_svc_sec #(
      .SIDE_IS_HOST(SIDE_IS_HOST)
  ) u_sec (
      .clk(clk),
      .rst_n(rst_n),
      .step_valid(req_valid_s1),
      .access(access_s1),
      .step_complete(complete_s1),
      .sec_hit(sec_hit_s1),
      .sec_needed(sec_needed_s1),
      .sec_done(sec_done_s1),
      .sec_read_data(sec_read_data_s1),
      .svc_sec_valid(svc_sec_valid),
      .svc_sec_req(svc_sec_req),
      .keys_svc_rsp_valid(keys_svc_rsp_valid),
      .keys_svc_rdata(keys_svc_rdata),
      .seal_svc_rsp_valid(seal_svc_rsp_valid),
      .seal_svc_rdata(seal_svc_rdata)
  );

  // Step control
  assign step_ready_s1 = (!table_needed_s1 || (table_state_q == TABLE_DONE) ||
                          ((table_state_q == TABLE_WRITE) && table_ready)) &&
      (!sec_needed_s1 || sec_done_s1);
  assign cpl_free = !svc_txo_cpl_valid || txo_svc_cpl_ready;
  assign complete_s1 = req_valid_s1 && step_ready_s1 && (req_s1.write || !last_phase_s1 || cpl_free);
  assign request_accept = rxp_svc_valid && svc_rxp_ready;
  assign svc_rxp_ready = running_q && (!req_valid_s1 || (complete_s1 && last_phase_s1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_s1 <= 1'b0;
      phase_s1 <= 1'b0;
    end else if (request_accept) begin
      req_valid_s1 <= 1'b1;
      phase_s1 <= 1'b0;
    end else if (complete_s1) begin
      req_valid_s1 <= !last_phase_s1;
      phase_s1 <= !last_phase_s1;
    end
  end

  gva_svc_gated_reg #(
      .WIDTH($bits(gva_reg_req_t))
  ) u_req_s1 (
      .clk(clk),
      .rst_n(rst_n),
      .enable(request_accept),
      .d(rxp_svc_req),
      .q(req_s1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_low_s1 <= '0;
    end else if (complete_s1 && !last_phase_s1 && !req_s1.write) begin
      read_low_s1 <= step_read_data_s1;
    end
  end

  // Register blocks
  logic                                     access_write_valid;
  logic [               31:0]               regs_read_data;
  logic [               31:0]               counters_read_data;
  logic [               31:0]               ctrl_read_data;
  logic [NUM_IRQ_SOURCES-1:0]               regs_irq_raise;
  logic [NUM_IRQ_SOURCES-1:0][VECTOR_W-1:0] regs_irq_vector;

  assign access_write_valid = complete_s1 && req_s1.write && !table_hit_s1 && !sec_hit_s1;
  assign step_read_data_s1 = table_hit_s1 ? (table_needed_s1 ? table_data_q : '0) :
      sec_hit_s1 ? sec_read_data_s1 : (regs_read_data | counters_read_data | ctrl_read_data);

  gva_svc_regs #(
      .SIDE_IS_HOST(SIDE_IS_HOST)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .access_write_valid(access_write_valid),
      .access(access_s1),
      .regs_read_data(regs_read_data),
      .svc_peer_doorbell_ring(svc_peer_doorbell_ring),
      .peer_svc_doorbell_ring(peer_svc_doorbell_ring),
      .svc_peer_message_write(svc_peer_message_write),
      .peer_svc_message_write(peer_svc_message_write),
      .svc_peer_scratchpad_write(svc_peer_scratchpad_write),
      .peer_svc_scratchpad_write(peer_svc_scratchpad_write),
      .svc_peer_scratchpads(svc_peer_scratchpads),
      .peer_svc_scratchpads(peer_svc_scratchpads),
      .peer_svc_status(peer_svc_status),
      .rxp_svc_error(rxp_svc_error),
      .seal_svc_error(seal_svc_error),
      .npt_svc_error(npt_svc_error),
      .sec_svc_events(sec_svc_events),
      .regs_irq_raise(regs_irq_raise),
      .regs_irq_vector(regs_irq_vector)
  );

  gva_svc_counters #(
      .SIDE_IS_HOST(SIDE_IS_HOST)
  ) u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .svc_events({
        npt_svc_completer_events,
        npt_svc_requester_events,
        txo_svc_events,
        seal_svc_events,
        rxp_svc_events
      }),
      .access_write_valid(access_write_valid),
      .access(access_s1),
      .counters_read_data(counters_read_data),
      .svc_peer_counters(svc_peer_counters),
      .peer_svc_counters(peer_svc_counters)
  );

  gva_svc_ctrl #(
      .SIDE_IS_HOST(SIDE_IS_HOST)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .access_write_valid(access_write_valid),
      .access(access_s1),
      .ctrl_read_data(ctrl_read_data),
      .svc_xlt_enclave_cfg(svc_xlt_enclave_cfg),
      .svc_xlt_host_cfg(svc_xlt_host_cfg),
      .peer_svc_host_cfg(peer_svc_host_cfg),
      .svc_npt_tick_us(svc_npt_tick_us),
      .svc_npt_timeout_us(svc_npt_timeout_us)
  );

  gva_svc_irq u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .regs_irq_raise(regs_irq_raise),
      .regs_irq_vector(regs_irq_vector),
      .peer_pnum_next(peer_pnum_next),
      .svc_txo_irq_valid(svc_txo_irq_valid),
      .svc_txo_irq(svc_txo_irq),
      .txo_svc_irq_ready(txo_svc_irq_ready)
  );

  // Completion
  gva_local_cpl_t       cpl_next;
  gva_local_cpl_t       cpl_q;
  logic                 cpl_valid_q;
  logic                 cpl_load;
  logic           [1:0] first_skip;
  logic           [1:0] last_skip;
  logic           [3:0] two_dw_bytes;

  assign cpl_load = complete_s1 && last_phase_s1 && !req_s1.write;

  // Count the disabled bytes at the start and end of the access
  always_comb begin
    casez (req_s1.first_be)
      4'b???1: first_skip = 2'd0;
      4'b??10: first_skip = 2'd1;
      4'b?100: first_skip = 2'd2;
      default: first_skip = 2'd3;
    endcase
    casez (req_s1.last_be)
      4'b1???: last_skip = 2'd0;
      4'b01??: last_skip = 2'd1;
      4'b001?: last_skip = 2'd2;
      default: last_skip = 2'd3;
    endcase
  end

  assign two_dw_bytes = 4'd8 - {2'd0, first_skip} - {2'd0, last_skip};

  always_comb begin
    cpl_next = '0;
    cpl_next.hdr.status = CPL_SC;
    cpl_next.hdr.completer_id = ctl_svc_status.bdf;
    cpl_next.hdr.requester_id = req_s1.requester_id;
    cpl_next.hdr.tag = req_s1.tag;
    cpl_next.hdr.lower_addr = {req_s1.dw_addr[6:2], (req_s1.first_be == '0) ? 2'd0 : first_skip};
    cpl_next.hdr.length_dw = LENGTH_W'(req_s1.length_dw);
    cpl_next.hdr.tc = req_s1.tc;
    cpl_next.hdr.attr = req_s1.attr;
    cpl_next.hdr.with_data = 1'b1;
    cpl_next.stamp = peer_pnum_next;
    if (req_s1.length_dw == 2'd2) begin
      cpl_next.hdr.byte_count = BYTE_COUNT_W'(two_dw_bytes);
      cpl_next.data = {step_read_data_s1, read_low_s1};
    end else begin
      casez (req_s1.first_be)
        4'b1??1: cpl_next.hdr.byte_count = BYTE_COUNT_W'(4);
        4'b01?1, 4'b1?10: cpl_next.hdr.byte_count = BYTE_COUNT_W'(3);
        4'b0011, 4'b0110, 4'b1100: cpl_next.hdr.byte_count = BYTE_COUNT_W'(2);
        default: cpl_next.hdr.byte_count = BYTE_COUNT_W'(1);
      endcase
      cpl_next.data = {32'd0, step_read_data_s1};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_q <= 1'b0;
    end else if (cpl_free) begin
      cpl_valid_q <= cpl_load;
    end
  end

  gva_svc_gated_reg #(
      .WIDTH($bits(gva_local_cpl_t))
  ) u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .enable(cpl_load),
      .d(cpl_next),
      .q(cpl_q)
  );

  assign svc_txo_cpl_valid = cpl_valid_q;

  // Fields that a register access does not need
  logic unused_fields;

  assign unused_fields = ^{ctl_svc_status.link_up, ctl_svc_status.bus_master_enable,
      ctl_svc_status.max_payload, ctl_svc_status.max_read_request, req_s1.lower_addr_dw, req_s1.stamp,
      requester_enclave_hit};
  assign svc_txo_cpl = cpl_q;

endmodule
