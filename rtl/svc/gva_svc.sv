// Register services of one side
module gva_svc
  import gva_pkg::*;
  import gva_svc_pkg::*;
  import gva_seal_pkg::*;
  import gva_copy_pkg::*;
#(
    parameter bit SIDE_IS_HOST = 1'b0,
    // As many entries as the NPH credits that a controller may advertise
    parameter int unsigned CPL_QUEUE_DEPTH = 16,
    // Same names as the package sizes, so that the formal builds can shrink them
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    parameter int unsigned NUM_HOLD_BUFFERS = gva_pkg::NUM_HOLD_BUFFERS
    /* verilator lint_on VARHIDDEN */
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
    output logic           svc_rxp_credit_nph_valid,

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
    output logic              [NUM_DOORBELLS-1:0] svc_peer_doorbell_ring,
    input  logic              [NUM_DOORBELLS-1:0] peer_svc_doorbell_ring,
    output logic                                  svc_peer_word_valid,
    output svc_word_op_t                          svc_peer_word,
    input  logic                                  peer_svc_word_ready,
    input  logic                                  peer_svc_word_rsp_valid,
    input  logic              [             31:0] peer_svc_word_rdata,
    input  logic                                  peer_svc_word_valid,
    input  svc_word_op_t                          peer_svc_word,
    output logic                                  svc_peer_word_ready,
    output logic                                  svc_peer_word_rsp_valid,
    output logic              [             31:0] svc_peer_word_rdata,
    output svc_counter_view_t                     svc_peer_counter_view,
    input  svc_counter_view_t                     peer_svc_counter_view,
    input  gva_xlate_cfg_t                        peer_svc_host_cfg,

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
    input  gva_sec_events_t        sec_svc_events,

    // Copy engine registers, interrupt and events, side E only
    input logic                        copy_svc_rsp_valid,
    input logic         [        31:0] copy_svc_rdata,
    input logic                        copy_svc_irq,
    input logic         [VECTOR_W-1:0] copy_svc_irq_vector,
    input copy_events_t                copy_svc_events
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

  // Request stage, one DW per step
  gva_reg_req_t        req_s1;
  logic                req_valid_s1;
  logic                phase_s1;
  svc_access_t         access_s1;
  logic                last_phase_s1;
  logic                step_ready_s1;
  logic                complete_s1;
  logic                cpl_free;
  logic                request_accept;
  logic         [31:0] step_read_data_s1;
  logic         [31:0] step_data_q;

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
      table_req_s1.data = merge_bytes(step_data_q, access_s1.data, access_s1.byte_enable);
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
  logic        sec_capture_s1;
  logic [31:0] sec_capture_data_s1;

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
      .sec_capture(sec_capture_s1),
      .sec_capture_data(sec_capture_data_s1),
      .svc_sec_valid(svc_sec_valid),
      .svc_sec_req(svc_sec_req),
      .keys_svc_rsp_valid(keys_svc_rsp_valid),
      .keys_svc_rdata(keys_svc_rdata),
      .seal_svc_rsp_valid(seal_svc_rsp_valid),
      .seal_svc_rdata(seal_svc_rdata),
      .copy_svc_rsp_valid(copy_svc_rsp_valid),
      .copy_svc_rdata(copy_svc_rdata)
  );

  // Stored words, counters and the logged header
  typedef enum logic [1:0] {
    LOCAL_IDLE,
    LOCAL_WAIT,
    LOCAL_DONE
  } local_state_e;

  logic                                    scratchpad_hit;
  logic                                    message_in_hit;
  logic                                    message_out_hit;
  logic                                    header_hit;
  logic                                    counter_hit;
  logic                                    peer_counter_hit;
  logic                                    copy_counter_hit;
  logic              [COUNTER_INDEX_W-1:0] counter_index;
  logic                                    word_access;
  logic                                    own_word_needed;
  logic                                    peer_word_needed;
  logic                                    counter_needed;
  logic                                    header_needed;
  logic                                    local_needed;
  svc_word_op_t                            word_op;
  local_state_e                            local_state_q;
  logic                                    local_capture;
  logic              [               31:0] local_capture_data;
  logic                                    own_word_valid;
  logic                                    own_word_ready;
  logic                                    own_word_rsp_valid;
  logic              [               31:0] words_rdata;
  logic                                    words_swept;
  logic              [   NUM_MESSAGES-1:0] message_arrived;
  logic                                    error_header_read;
  logic              [               31:0] error_header_rdata;
  svc_counter_view_t                       counter_view;
  svc_counter_view_t                       view_read;
  logic                                    view_match;

  assign scratchpad_hit = (access_s1.offset[13:6] == OFFSET_SCRATCHPAD[13:6]);
  assign message_in_hit = (access_s1.offset[13:4] == OFFSET_MESSAGE_IN[13:4]);
  assign message_out_hit = (access_s1.offset[13:4] == OFFSET_MESSAGE_OUT[13:4]);
  assign header_hit = (access_s1.offset[13:4] == OFFSET_FIRST_ERROR_HEADER[13:4]);
  assign counter_hit = (access_s1.offset[13:6] == OFFSET_COUNTER[13:6]);
  assign peer_counter_hit = !SIDE_IS_HOST && (access_s1.offset[13:6] == OFFSET_PEER_COUNTER[13:6]);
  assign copy_counter_hit = !SIDE_IS_HOST && (access_s1.offset >= OFFSET_COPY_RECORDS_SPILLED) &&
      (access_s1.offset <= OFFSET_COPY_DESCRIPTORS_FAILED);
  assign counter_index = copy_counter_hit ? COUNTER_COPY_FIRST + COUNTER_INDEX_W'(access_s1.offset[3:2]) :
      COUNTER_INDEX_W'(access_s1.offset[5:2]);

  // Side E holds the scratchpads, and every message goes to the words of the other side
  assign word_access = !req_s1.write || (access_s1.byte_enable != '0);
  assign own_word_needed = word_access &&
      ((!SIDE_IS_HOST && scratchpad_hit) || (message_in_hit && !req_s1.write));
  assign peer_word_needed = word_access &&
      ((SIDE_IS_HOST && scratchpad_hit) || (message_out_hit && req_s1.write));
  assign counter_needed = !req_s1.write && (counter_hit || peer_counter_hit || copy_counter_hit);
  assign header_needed = !req_s1.write && header_hit;
  assign local_needed = own_word_needed || peer_word_needed || counter_needed || header_needed;

  always_comb begin
    word_op = '0;
    word_op.write = req_s1.write;
    word_op.index = scratchpad_hit ? WORD_SCRATCHPAD + WORD_INDEX_W'(access_s1.offset[5:2]) :
        WORD_MESSAGE_IN + WORD_INDEX_W'(access_s1.offset[3:2]);
    word_op.byte_enable = access_s1.byte_enable;
    word_op.data = access_s1.data;
  end

  assign own_word_valid = req_valid_s1 && own_word_needed && (local_state_q == LOCAL_IDLE);
  assign svc_peer_word_valid = req_valid_s1 && peer_word_needed && (local_state_q == LOCAL_IDLE);
  assign svc_peer_word = word_op;
  assign error_header_read = req_valid_s1 && header_needed && (local_state_q == LOCAL_IDLE);

  // Pick the counter pipeline of the accessed side
  assign view_read = peer_counter_hit ? peer_svc_counter_view : counter_view;
  assign view_match = view_read.valid && (view_read.index == counter_index);

  // Issue, wait for the answer and hold its data until the step completes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_state_q <= LOCAL_IDLE;
    end else begin
      case (local_state_q)
        LOCAL_IDLE: begin
          if (req_valid_s1) begin
            if ((own_word_valid && own_word_ready) || (svc_peer_word_valid && peer_svc_word_ready)) begin
              local_state_q <= req_s1.write ? LOCAL_DONE : LOCAL_WAIT;
            end else if (header_needed) begin
              local_state_q <= LOCAL_WAIT;
            end else if (counter_needed && view_match) begin
              local_state_q <= LOCAL_DONE;
            end
          end
        end
        LOCAL_WAIT: begin
          if (local_capture) begin
            local_state_q <= LOCAL_DONE;
          end
        end
        LOCAL_DONE: begin
          if (complete_s1) begin
            local_state_q <= LOCAL_IDLE;
          end
        end
        default: local_state_q <= LOCAL_IDLE;
      endcase
    end
  end

  always_comb begin
    local_capture = 1'b0;
    local_capture_data = view_read.value;
    if (local_state_q == LOCAL_IDLE) begin
      local_capture = req_valid_s1 && counter_needed && view_match;
    end else if (local_state_q == LOCAL_WAIT) begin
      if (header_needed) begin
        local_capture = 1'b1;
        local_capture_data = error_header_rdata;
      end else if (own_word_needed) begin
        local_capture = own_word_rsp_valid;
        local_capture_data = words_rdata;
      end else begin
        local_capture = peer_svc_word_rsp_valid;
        local_capture_data = peer_svc_word_rdata;
      end
    end
  end

  // Keep the answer of a table, forwarded or local read until the step completes
  logic        table_capture;
  logic        step_capture;
  logic [31:0] step_capture_data;

  assign table_capture = table_rsp_valid &&
      ((table_state_q == TABLE_READ) || (table_state_q == TABLE_WAIT));
  assign step_capture = table_capture || sec_capture_s1 || local_capture;
  assign step_capture_data = table_capture ? table_rdata :
      sec_capture_s1 ? sec_capture_data_s1 : local_capture_data;

  gva_svc_gated_reg #(
      .WIDTH(32)
  ) u_step_data (
      .clk(clk),
      .rst_n(rst_n),
      .enable(step_capture),
      .d(step_capture_data),
      .q(step_data_q)
  );

  // Step control
  assign step_ready_s1 = (!table_needed_s1 || (table_state_q == TABLE_DONE) ||
                          ((table_state_q == TABLE_WRITE) && table_ready)) &&
      (!sec_needed_s1 || sec_done_s1) && (!local_needed || (local_state_q == LOCAL_DONE));
  assign complete_s1 = req_valid_s1 && step_ready_s1 && (req_s1.write || cpl_free);
  assign request_accept = rxp_svc_valid && svc_rxp_ready;

  // Take no request until the stored words have been swept after reset
  assign svc_rxp_ready = words_swept && (!req_valid_s1 || (complete_s1 && last_phase_s1));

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

  // Register blocks
  logic                                     access_write_valid;
  logic [               31:0]               regs_read_data;
  logic [               31:0]               ctrl_read_data;
  logic [NUM_IRQ_SOURCES-1:0]               regs_irq_raise;
  logic [NUM_IRQ_SOURCES-1:0][VECTOR_W-1:0] regs_irq_vector;

  assign access_write_valid = complete_s1 && req_s1.write && !table_hit_s1 && !sec_hit_s1;
  assign step_read_data_s1 = (table_needed_s1 || sec_needed_s1 || local_needed) ? step_data_q :
      (table_hit_s1 || sec_hit_s1) ? '0 : (regs_read_data | ctrl_read_data);

  gva_svc_regs #(
      .SIDE_IS_HOST(SIDE_IS_HOST),
      .NUM_CONTEXTS(NUM_CONTEXTS),
      .NUM_TAGS(NUM_TAGS),
      .NUM_HOLD_BUFFERS(NUM_HOLD_BUFFERS)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .access_write_valid(access_write_valid),
      .access(access_s1),
      .regs_read_data(regs_read_data),
      .svc_peer_doorbell_ring(svc_peer_doorbell_ring),
      .peer_svc_doorbell_ring(peer_svc_doorbell_ring),
      .message_arrived(message_arrived),
      .peer_svc_status(peer_svc_status),
      .error_header_read(error_header_read),
      .error_header_rdata(error_header_rdata),
      .rxp_svc_error(rxp_svc_error),
      .seal_svc_error(seal_svc_error),
      .npt_svc_error(npt_svc_error),
      .sec_svc_events(sec_svc_events),
      .regs_irq_raise(regs_irq_raise),
      .regs_irq_vector(regs_irq_vector)
  );

  gva_svc_words u_words (
      .clk(clk),
      .rst_n(rst_n),
      .words_swept(words_swept),
      .own_valid(own_word_valid),
      .own_op(word_op),
      .own_ready(own_word_ready),
      .own_rsp_valid(own_word_rsp_valid),
      .peer_valid(peer_svc_word_valid),
      .peer_op(peer_svc_word),
      .peer_ready(svc_peer_word_ready),
      .peer_rsp_valid(svc_peer_word_rsp_valid),
      .words_rdata(words_rdata),
      .message_arrived(message_arrived)
  );

  assign svc_peer_word_rdata = words_rdata;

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
      .copy_events(copy_svc_events),
      .clear_valid(access_write_valid && (counter_hit || copy_counter_hit) &&
                   (access_s1.byte_enable != '0)),
      .clear_index(counter_index),
      .counter_view(counter_view)
  );

  assign svc_peer_counter_view = counter_view;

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

  // Add the copy engine's source on side E, with the vector of its newest raise
  localparam int unsigned NUM_REQUEST_SOURCES = SIDE_IS_HOST ? NUM_IRQ_SOURCES :
      NUM_ENCLAVE_IRQ_SOURCES;

  logic [NUM_REQUEST_SOURCES-1:0]               irq_raise;
  logic [NUM_REQUEST_SOURCES-1:0][VECTOR_W-1:0] irq_vector;

  if (SIDE_IS_HOST) begin : gen_irq_host
    logic unused_copy_irq;

    assign irq_raise = regs_irq_raise;
    assign irq_vector = regs_irq_vector;
    assign unused_copy_irq = ^{copy_svc_irq, copy_svc_irq_vector};
  end else begin : gen_irq_enclave
    logic [VECTOR_W-1:0] copy_vector_q;

    gva_svc_gated_reg #(
        .WIDTH(VECTOR_W)
    ) u_copy_vector (
        .clk(clk),
        .rst_n(rst_n),
        .enable(copy_svc_irq),
        .d(copy_svc_irq_vector),
        .q(copy_vector_q)
    );

    assign irq_raise[NUM_IRQ_SOURCES-1:0] = regs_irq_raise;
    assign irq_raise[IRQ_COPY] = copy_svc_irq;
    assign irq_vector[NUM_IRQ_SOURCES-1:0] = regs_irq_vector;
    assign irq_vector[IRQ_COPY] = copy_vector_q;
  end

  gva_svc_irq #(
      .NUM_SOURCES(NUM_REQUEST_SOURCES)
  ) u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .regs_irq_raise(irq_raise),
      .regs_irq_vector(irq_vector),
      .peer_pnum_next(peer_pnum_next),
      .svc_txo_irq_valid(svc_txo_irq_valid),
      .svc_txo_irq(svc_txo_irq),
      .txo_svc_irq_ready(txo_svc_irq_ready)
  );

  // Completion queue
  gva_svc_cpl #(
      .QUEUE_DEPTH(CPL_QUEUE_DEPTH)
  ) u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .step_complete(complete_s1),
      .step_last(last_phase_s1),
      .step_req(req_s1),
      .step_read_data(step_read_data_s1),
      .cpl_free(cpl_free),
      .peer_pnum_next(peer_pnum_next),
      .completer_id(ctl_svc_status.bdf),
      .svc_txo_cpl_valid(svc_txo_cpl_valid),
      .svc_txo_cpl(svc_txo_cpl),
      .txo_svc_cpl_ready(txo_svc_cpl_ready),
      .svc_rxp_credit_nph_valid(svc_rxp_credit_nph_valid)
  );

  // Fields that a register access does not need
  logic unused_fields;

  assign unused_fields = ^{ctl_svc_status.link_up, ctl_svc_status.bus_master_enable,
      ctl_svc_status.max_payload, ctl_svc_status.max_read_request, req_s1.lower_addr_dw, req_s1.stamp,
      requester_enclave_hit, peer_svc_counter_view};

endmodule
