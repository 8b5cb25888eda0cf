// Key store registers
module gva_keys_registers
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_keys_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    localparam int unsigned CONTEXT_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned GRACE_W = 16,
    localparam int unsigned WORD_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Sealed-path register bus
    input logic         svc_sec_valid,
    input gva_sec_req_t svc_sec_req,

    // Request waiting for the pipeline, decoded
    output logic                         request_pending,
    output gva_sec_req_t                 request,
    output target_e                      request_target,
    output logic         [CONTEXT_W-1:0] request_context,
    input  logic                         request_taken,

    // Read data of the global registers
    input  logic [NUM_CONTEXTS-1:0] context_enabled,
    output logic [      WORD_W-1:0] global_read_data,

    // Register write of stage 2
    input logic                 register_write,
    input target_e              register_target,
    input logic    [WORD_W-1:0] register_data,

    // Refused key write
    input logic                 refusal_valid,
    input logic [CONTEXT_W-1:0] refusal_context,
    input logic                 refusal_slot,
    input logic [          1:0] refusal_reason,

    // SEAL_GRACE and SEAL_LIMIT
    output logic            [GRACE_W-1:0] grace_us,
    output record_counter_t               limit
);

  localparam int unsigned NUM_GLOBALS = 3;

  typedef struct packed {
    logic                 valid;
    logic [CONTEXT_W-1:0] context_id;
    logic                 slot;
    logic [1:0]           reason;
  } refusal_t;

  logic                           request_pending_q;
  gva_sec_req_t                   request_q;
  logic         [ REG_ADDR_W-1:0] request_offset;
  logic                           request_in_range;
  logic                           request_capture;
  logic                           request_clk;

  logic         [    GRACE_W-1:0] grace_us_q;
  logic         [     WORD_W-1:0] limit_low_q;
  logic         [     WORD_W-1:0] limit_high_q;
  refusal_t                       refusal_q;
  logic         [NUM_GLOBALS-1:0] global_write;
  logic         [NUM_GLOBALS-1:0] global_clk;

  // Capture a register request in our ranges
  assign request_offset = {svc_sec_req.dw_addr, 2'b00};
  assign request_in_range = ((request_offset >= SEC_KEYS_GLOBAL_BASE) &&
      (request_offset <= SEC_KEYS_GLOBAL_LAST)) ||
      (request_offset[REG_ADDR_W-1:REG_ADDR_W-3] == SEC_KEYS_CONTEXT_BASE[REG_ADDR_W-1:REG_ADDR_W-3]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_pending_q <= 1'b0;
    end else begin
      if (request_capture) begin
        request_pending_q <= 1'b1;
      end else if (request_taken) begin
        request_pending_q <= 1'b0;
      end
    end
  end

  // Gate the request clock instead of a hold mux on every bit
  assign request_capture = svc_sec_valid && request_in_range;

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

  assign request_pending = request_pending_q;
  assign request = request_q;
  assign request_context = request_q.dw_addr[CONTEXT_W+5:6];

  // Decode the offset
  always_comb begin
    logic [REG_ADDR_W-1:0] offset;
    offset = {request_q.dw_addr, 2'b00};
    request_target = TARGET_NONE;
    if (offset[REG_ADDR_W-1:REG_ADDR_W-3] == SEC_KEYS_CONTEXT_BASE[REG_ADDR_W-1:REG_ADDR_W-3]) begin
      if (offset[REG_ADDR_W-4:CONTEXT_W+6] == '0) begin
        unique case (offset[5:0])
          CTX_SALT_SEND: request_target = TARGET_SALT_SEND;
          CTX_SALT_RECEIVE: request_target = TARGET_SALT_RECEIVE;
          CTX_EPOCH: request_target = TARGET_EPOCH;
          CTX_KEY_STATUS: request_target = TARGET_CONTEXT_STATUS;
          CTX_COUNTER_LO: request_target = TARGET_COUNTER_LOW;
          CTX_COUNTER_HI: request_target = TARGET_COUNTER_HIGH;
          CTX_CONTROL: request_target = TARGET_CONTROL;
          CTX_HOLDS: request_target = TARGET_HOLDS;
          default: request_target = TARGET_NONE;
        endcase
      end
    end else begin
      unique case (offset)
        OFFSET_SEAL_GRACE: request_target = TARGET_GRACE;
        OFFSET_SEAL_LIMIT_LO: request_target = TARGET_LIMIT_LOW;
        OFFSET_SEAL_LIMIT_HI: request_target = TARGET_LIMIT_HIGH;
        OFFSET_KEY_REFUSAL: request_target = TARGET_KEY_REFUSAL;
        OFFSET_KEY_STATUS: request_target = TARGET_KEY_STATUS;
        default: request_target = TARGET_NONE;
      endcase
    end
  end

  // Read a global register
  always_comb begin
    global_read_data = '0;
    unique case (request_target)
      TARGET_GRACE: global_read_data = WORD_W'(grace_us_q);
      TARGET_LIMIT_LOW: global_read_data = limit_low_q;
      TARGET_LIMIT_HIGH: global_read_data = limit_high_q;
      TARGET_KEY_REFUSAL: begin
        global_read_data[31] = refusal_q.valid;
        global_read_data[16+:CONTEXT_W] = refusal_q.context_id;
        global_read_data[8] = refusal_q.slot;
        global_read_data[1:0] = refusal_q.reason;
      end
      TARGET_KEY_STATUS: global_read_data = WORD_W'(context_enabled);
      default: global_read_data = '0;
    endcase
  end

  // Gate the clocks of the grace and limit registers
  assign global_write[0] = register_write && (register_target == TARGET_GRACE);
  assign global_write[1] = register_write && (register_target == TARGET_LIMIT_LOW);
  assign global_write[2] = register_write && (register_target == TARGET_LIMIT_HIGH);

  for (genvar index = 0; index < NUM_GLOBALS; index++) begin : gen_global_gate
    gva_clock_gate u_global_gate (
        .clk        (clk),
        .enable     (global_write[index]),
        .test_enable(1'b0),
        .clk_gated  (global_clk[index])
    );
  end

  always_ff @(posedge global_clk[0] or negedge rst_n) begin
    if (!rst_n) begin
      grace_us_q <= SEAL_GRACE_RESET;
    end else begin
      grace_us_q <= register_data[GRACE_W-1:0];
    end
  end

  always_ff @(posedge global_clk[1] or negedge rst_n) begin
    if (!rst_n) begin
      limit_low_q <= '1;
    end else begin
      limit_low_q <= register_data;
    end
  end

  always_ff @(posedge global_clk[2] or negedge rst_n) begin
    if (!rst_n) begin
      limit_high_q <= '1;
    end else begin
      limit_high_q <= register_data;
    end
  end

  assign grace_us = grace_us_q;
  assign limit = {limit_high_q, limit_low_q};

  // Latest refused key write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refusal_q <= '0;
    end else begin
      if (refusal_valid) begin
        refusal_q <= '{
            valid: 1'b1,
            context_id: refusal_context,
            slot: refusal_slot,
            reason: refusal_reason
        };
      end else if (register_write && register_target == TARGET_KEY_REFUSAL &&
                   request_q.byte_enable[3] && request_q.data[31]) begin
        refusal_q <= '0;
      end
    end
  end

endmodule
