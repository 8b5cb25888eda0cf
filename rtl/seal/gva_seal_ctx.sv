// Quarantine, per-context counters and sealed-path registers of gva_seal
module gva_seal_ctx
  import gva_pkg::*;
  import gva_seal_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    parameter int unsigned NUM_HOLD_BUFFERS = gva_pkg::NUM_HOLD_BUFFERS,
    localparam int unsigned CONTEXT_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1,
    localparam int unsigned FREE_COUNT_W = $clog2(NUM_HOLD_BUFFERS) + 1,
    localparam type context_mask_t = logic [NUM_CONTEXTS-1:0]
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    // Sealed-path registers
    input  logic                   svc_sec_valid,
    input  gva_sec_req_t           svc_sec_req,
    output logic                   seal_svc_rsp_valid,
    output logic            [31:0] seal_svc_rdata,
    output gva_sec_events_t        ctx_svc_sec_events,

    // Per-context events of the stages and the sealed-read verifier
    input  gva_ctx_event_t out_ctx_event,
    input  gva_ctx_event_t inb_ctx_event,
    input  gva_ctx_event_t rd_ctx_event,
    output logic           ctx_rd_event_ready,

    // Settings and state toward the stages
    output context_mask_t ctx_quarantined,
    output logic [15:0]   ctx_hold_timeout_us,
    input  logic [FREE_COUNT_W-1:0] inb_ctx_free_buffers,

    // Anti-replay mark restore and read-back
    output logic            ctx_inb_mark_valid,
    output context_t        ctx_inb_mark_context,
    output record_counter_t ctx_inb_mark,
    output context_t        ctx_inb_read_context,
    input  record_counter_t inb_ctx_read_mark,
    input  logic            inb_ctx_read_fresh,
    input  logic            inb_ctx_read_seen
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned FAILS_W = 8;
  localparam int unsigned INBOUND_W = 56;
  localparam int unsigned FIELD_DROP = 0;
  localparam int unsigned FIELD_TAG_FAIL = 1;
  localparam int unsigned FIELD_REPLAY = 2;
  localparam int unsigned FIELD_FAILS = 3;
  localparam int unsigned NUM_INBOUND_FIELDS = 4;

  // Address bits: one context's block, the block number, and the whole range. The range holds
  // the blocks of every context number that the register map has room for, whatever NUM_CONTEXTS
  // is, so that the blocks of absent contexts are answered here.
  localparam int unsigned WORD_W = $clog2(SEC_CONTEXT_STRIDE);
  localparam int unsigned BLOCK_NUMBER_W = $clog2(SEC_CONTEXT_BLOCKS);
  localparam int unsigned RANGE_LSB = WORD_W + BLOCK_NUMBER_W;

  typedef enum logic [1:0] {
    ACCESS_IDLE,
    ACCESS_APPLY,
    ACCESS_READ
  } access_state_e;

  // Take the requests of this block's ranges
  logic                           owned;
  logic          [REG_ADDR_W-1:0] request_offset;
  access_state_e                  state_q;
  gva_sec_req_t                   request_q;

  assign request_offset = {svc_sec_req.dw_addr, 2'b00};
  assign owned = ((request_offset >= SEC_SEAL_GLOBAL_BASE) &&
                  (request_offset <= SEC_SEAL_GLOBAL_LAST)) ||
      (request_offset[REG_ADDR_W-1:RANGE_LSB] == SEC_SEAL_CONTEXT_BASE[REG_ADDR_W-1:RANGE_LSB]);

  logic request_capture;
  logic request_clk;

  assign request_capture = svc_sec_valid && owned && (state_q == ACCESS_IDLE);

  gva_clock_gate u_request_gate (
      .clk        (clk),
      .enable     (request_capture),
      .test_enable(1'b0),
      .clk_gated  (request_clk)
  );

  always_ff @(posedge request_clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
    end else begin
      request_q <= svc_sec_req;
    end
  end

  // Decode the held request
  logic [    REG_ADDR_W-1:0] offset;
  logic [        WORD_W-1:0] context_word;
  logic [BLOCK_NUMBER_W-1:0] context_block;
  logic                      context_hit;
  logic [              31:0] write_mask;
  logic                      write_any;
  logic [     CONTEXT_W-1:0] access_context;
  logic                      apply_write;

  assign offset = {request_q.dw_addr, 2'b00};
  assign context_block = offset[RANGE_LSB-1:WORD_W];
  assign context_hit =
      (offset[REG_ADDR_W-1:RANGE_LSB] == SEC_SEAL_CONTEXT_BASE[REG_ADDR_W-1:RANGE_LSB]) &&
      (32'(context_block) < NUM_CONTEXTS);
  assign context_word = offset[WORD_W-1:0];
  assign access_context = context_block[CONTEXT_W-1:0];
  assign write_mask = {
    {8{request_q.byte_enable[3]}},
    {8{request_q.byte_enable[2]}},
    {8{request_q.byte_enable[1]}},
    {8{request_q.byte_enable[0]}}
  };
  assign write_any = (request_q.byte_enable != '0);
  assign apply_write = (state_q == ACCESS_APPLY) && request_q.write && write_any;

  logic write_hold_timeout;
  logic write_threshold;
  logic write_quarantine_status;
  logic write_mark_low;
  logic write_mark_high;
  logic write_drop_count;
  logic write_tag_fail_count;
  logic write_replay_count;

  assign write_hold_timeout = apply_write && (offset == OFFSET_HOLD_TIMEOUT);
  assign write_threshold = apply_write && (offset == OFFSET_QUARANTINE_THRESHOLD);
  assign write_quarantine_status = apply_write && (offset == OFFSET_QUARANTINE_STATUS);
  assign write_mark_low = apply_write && context_hit && (context_word == CTX_REPLAY_MARK_LO);
  assign write_mark_high = apply_write && context_hit && (context_word == CTX_REPLAY_MARK_HI);
  assign write_drop_count = apply_write && context_hit && (context_word == CTX_DROP_COUNT);
  assign write_tag_fail_count = apply_write && context_hit && (context_word == CTX_TAG_FAIL_COUNT);
  assign write_replay_count = apply_write && context_hit && (context_word == CTX_REPLAY_COUNT);

  // Hold the global settings by bytes
  logic [       15:0] hold_timeout_q;
  logic [FAILS_W-1:0] threshold_q;

  for (genvar byte_index = 0; byte_index < 2; byte_index++) begin : gen_hold_timeout
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_timeout_q[8*byte_index+:8] <= HOLD_TIMEOUT_RESET[8*byte_index+:8];
      end else if (write_hold_timeout && request_q.byte_enable[byte_index]) begin
        hold_timeout_q[8*byte_index+:8] <= request_q.data[8*byte_index+:8];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_q <= QUARANTINE_THRESHOLD_RESET;
    end else if (write_threshold && request_q.byte_enable[0]) begin
      threshold_q <= request_q.data[FAILS_W-1:0];
    end
  end

  assign ctx_hold_timeout_us = hold_timeout_q;

  // Hold one low half of a mark, shared by every context, for the next
  // high write
  logic [31:0] mark_low_q;

  for (genvar byte_index = 0; byte_index < 4; byte_index++) begin : gen_mark_low
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mark_low_q[8*byte_index+:8] <= '0;
      end else if (write_mark_low && request_q.byte_enable[byte_index]) begin
        mark_low_q[8*byte_index+:8] <= request_q.data[8*byte_index+:8];
      end
    end
  end

  assign ctx_inb_mark_valid = write_mark_high;
  assign ctx_inb_mark_context = context_t'(access_context);
  assign ctx_inb_mark = {request_q.data & write_mask, mark_low_q};
  assign ctx_inb_read_context = context_t'(access_context);

  // Decode the clears
  context_mask_t                                            context_select;
  context_mask_t                                            release_mask;
  logic          [NUM_INBOUND_FIELDS-1:0][NUM_CONTEXTS-1:0] inbound_clear;
  logic          [                   0:0][NUM_CONTEXTS-1:0] outbound_clear;

  assign context_select = context_mask_t'(1) << access_context;
  assign release_mask = write_quarantine_status ?
      (request_q.data[NUM_CONTEXTS-1:0] & write_mask[NUM_CONTEXTS-1:0]) : '0;
  assign inbound_clear[FIELD_DROP] = write_drop_count ? context_select : '0;
  assign inbound_clear[FIELD_TAG_FAIL] = write_tag_fail_count ? context_select : '0;
  assign inbound_clear[FIELD_REPLAY] = write_replay_count ? context_select : '0;
  assign inbound_clear[FIELD_FAILS] = release_mask;
  assign outbound_clear[0] = inbound_clear[FIELD_DROP];

  // Count the events of each stage
  logic                     view_start;
  logic                     inbound_view_ready;
  logic                     outbound_view_ready;
  logic     [INBOUND_W-1:0] inbound_view;
  logic     [  COUNT_W-1:0] outbound_view;
  logic                     count_write_failure;
  logic [CONTEXT_W-1:0] count_write_context;
  logic     [  FAILS_W-1:0] count_write_fails;
  logic                     unused_outbound_failure;
  logic [CONTEXT_W-1:0] unused_outbound_context;
  logic     [  FAILS_W-1:0] unused_outbound_fails;

  assign view_start = (state_q == ACCESS_APPLY) && !request_q.write && context_hit;

  // Count the verifier's events in the cycles that the inbound stage leaves free
  gva_ctx_event_t record_event;

  assign ctx_rd_event_ready = !inb_ctx_event.valid;
  assign record_event = inb_ctx_event.valid ? inb_ctx_event : rd_ctx_event;

  gva_seal_ctx_counts #(
      .NUM_CONTEXTS (NUM_CONTEXTS),
      .RECORD_FIELDS(1'b1)
  ) u_inbound_counts (
      .clk(clk),
      .rst_n(rst_n),
      .stage_event(record_event),
      .clear(inbound_clear),
      .view_start(view_start),
      .view_context(access_context),
      .view_ready(inbound_view_ready),
      .view_value(inbound_view),
      .count_write_failure(count_write_failure),
      .count_write_context(count_write_context),
      .count_write_fails(count_write_fails)
  );

  gva_seal_ctx_counts #(
      .NUM_CONTEXTS (NUM_CONTEXTS),
      .RECORD_FIELDS(1'b0)
  ) u_outbound_counts (
      .clk(clk),
      .rst_n(rst_n),
      .stage_event(out_ctx_event),
      .clear(outbound_clear),
      .view_start(view_start),
      .view_context(access_context),
      .view_ready(outbound_view_ready),
      .view_value(outbound_view),
      .count_write_failure(unused_outbound_failure),
      .count_write_context(unused_outbound_context),
      .count_write_fails(unused_outbound_fails)
  );

  // Quarantine a context on the failure that reaches the threshold. A
  // release in the same cycle is applied first.
  context_mask_t quarantined_q;
  context_mask_t enter_mask;
  logic          enter;
  logic          entered_q;

  assign enter = count_write_failure && (threshold_q != '0) && (count_write_fails >= threshold_q) &&
      (!quarantined_q[count_write_context] || release_mask[count_write_context]);
  assign enter_mask = enter ? (context_mask_t'(1) << count_write_context) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quarantined_q <= '0;
      entered_q <= 1'b0;
    end else begin
      quarantined_q <= (quarantined_q & ~release_mask) | enter_mask;
      entered_q <= enter;
    end
  end

  assign ctx_quarantined = quarantined_q;

  always_comb begin
    ctx_svc_sec_events = '0;
    ctx_svc_sec_events.quarantine_entered = entered_q;
  end

  // Apply a write in the cycle after the request, then read. A context read waits for a mark
  // read that no write overtook.
  logic read_ready;

  assign read_ready = !context_hit ||
      (inbound_view_ready && outbound_view_ready && inb_ctx_read_fresh);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ACCESS_IDLE;
    end else begin
      case (state_q)
        ACCESS_IDLE: begin
          if (svc_sec_valid && owned) begin
            state_q <= ACCESS_APPLY;
          end
        end
        ACCESS_APPLY: state_q <= ACCESS_READ;
        ACCESS_READ: begin
          if (request_q.write || read_ready) begin
            state_q <= ACCESS_IDLE;
          end
        end
        default: state_q <= ACCESS_IDLE;
      endcase
    end
  end

  // Select the read data
  logic [  COUNT_W:0] drop_sum;
  logic [COUNT_W-1:0] drop_total;
  logic [       31:0] read_data;

  // Add the drops of both stages, saturating
  assign drop_sum   = {1'b0, inbound_view[COUNT_W*FIELD_DROP+:COUNT_W]} + {1'b0, outbound_view};
  assign drop_total = drop_sum[COUNT_W] ? '1 : drop_sum[COUNT_W-1:0];

  always_comb begin
    read_data = '0;
    if (context_hit) begin
      case (context_word)
        CTX_REPLAY_MARK_LO: read_data = inb_ctx_read_mark[31:0];
        CTX_REPLAY_MARK_HI: read_data = inb_ctx_read_mark[63:32];
        CTX_REPLAY_STATUS: read_data = 32'(inb_ctx_read_seen);
        CTX_DROP_COUNT: read_data = 32'(drop_total);
        CTX_TAG_FAIL_COUNT: read_data = 32'(inbound_view[COUNT_W*FIELD_TAG_FAIL+:COUNT_W]);
        CTX_REPLAY_COUNT: read_data = 32'(inbound_view[COUNT_W*FIELD_REPLAY+:COUNT_W]);
        CTX_QUARANTINE_FAILS: read_data = 32'(inbound_view[COUNT_W*FIELD_FAILS+:FAILS_W]);
        default: read_data = '0;
      endcase
    end else begin
      case (offset)
        OFFSET_HOLD_TIMEOUT: read_data = 32'(hold_timeout_q);
        OFFSET_QUARANTINE_THRESHOLD: read_data = 32'(threshold_q);
        OFFSET_QUARANTINE_STATUS: read_data = 32'(quarantined_q);
        OFFSET_HOLD_STATUS: read_data = 32'(inb_ctx_free_buffers);
        default: read_data = '0;
      endcase
    end
  end

  // Answer each request once
  logic        rsp_valid_q;
  logic [31:0] rsp_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_data_q  <= '0;
    end else begin
      rsp_valid_q <= (state_q == ACCESS_READ) && (request_q.write || read_ready);
      rsp_data_q  <= request_q.write ? '0 : read_data;
    end
  end

  assign seal_svc_rsp_valid = rsp_valid_q;
  assign seal_svc_rdata = rsp_data_q;

  // Outputs of the outbound counts that the quarantine does not use
  logic unused_outputs;

  assign unused_outputs = ^{unused_outbound_failure, unused_outbound_context, unused_outbound_fails};

endmodule
