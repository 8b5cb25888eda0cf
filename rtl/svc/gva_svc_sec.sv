// Sealed-path and copy engine register forwarding
module gva_svc_sec
  import gva_pkg::*;
  import gva_svc_pkg::*;
  import gva_seal_pkg::*;
  import gva_copy_pkg::*;
#(
    parameter bit SIDE_IS_HOST = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Current step of the request stage
    input  logic               step_valid,
    input  svc_access_t        access,
    input  logic               step_complete,
    output logic               sec_hit,
    output logic               sec_needed,
    output logic               sec_done,
    output logic               sec_capture,
    output logic        [31:0] sec_capture_data,

    // Request to gva_keys, gva_seal and gva_copy, and their responses
    output logic                svc_sec_valid,
    output gva_sec_req_t        svc_sec_req,
    input  logic                keys_svc_rsp_valid,
    input  logic         [31:0] keys_svc_rdata,
    input  logic                seal_svc_rsp_valid,
    input  logic         [31:0] seal_svc_rdata,
    input  logic                copy_svc_rsp_valid,
    input  logic         [31:0] copy_svc_rdata
);

  typedef enum logic [1:0] {
    SEC_IDLE,
    SEC_WAIT,
    SEC_DONE
  } sec_state_e;

  sec_state_e        state_q;
  logic              rsp_valid;
  logic       [31:0] rsp_data;

  // Decode the forwarded ranges. Side E keeps the copy engine's counters
  // with its own, and side H reads zero across the whole copy range.
  logic              copy_hit;
  logic              copy_counter_hit;

  assign copy_hit = (access.offset >= OFFSET_COPY) && (access.offset <= OFFSET_COPY_LAST);
  assign copy_counter_hit = (access.offset >= OFFSET_COPY_RECORDS_SPILLED) &&
      (access.offset <= OFFSET_COPY_DESCRIPTORS_FAILED);
  assign sec_hit =
      ((access.offset >= OFFSET_SEC_GLOBAL) && (access.offset <= OFFSET_SEC_GLOBAL_LAST)) ||
      ((access.offset >= OFFSET_SEC_CONTEXT) && (access.offset <= OFFSET_SEC_CONTEXT_LAST)) ||
      (copy_hit && (SIDE_IS_HOST || !copy_counter_hit));

  // Side H reads zero there, and a write without byte enables does nothing
  assign sec_needed = !SIDE_IS_HOST && sec_hit && (!access.write || (access.byte_enable != '0));

  // Merge the responses of the three owners
  assign rsp_valid = keys_svc_rsp_valid || seal_svc_rsp_valid || copy_svc_rsp_valid;
  assign rsp_data = (keys_svc_rsp_valid ? keys_svc_rdata : '0) |
      (seal_svc_rsp_valid ? seal_svc_rdata : '0) | (copy_svc_rsp_valid ? copy_svc_rdata : '0);

  // One request at a time, held until its response, which may come in the
  // request cycle from an owner that answers without a register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEC_IDLE;
    end else begin
      case (state_q)
        SEC_IDLE: begin
          if (svc_sec_valid) begin
            state_q <= rsp_valid ? SEC_DONE : SEC_WAIT;
          end
        end
        SEC_WAIT: begin
          if (rsp_valid) begin
            state_q <= SEC_DONE;
          end
        end
        SEC_DONE: begin
          if (step_complete) begin
            state_q <= SEC_IDLE;
          end
        end
        default: state_q <= SEC_IDLE;
      endcase
    end
  end

  // The request stage keeps the read data of the answer
  assign sec_capture = ((state_q == SEC_WAIT) || svc_sec_valid) && rsp_valid;
  assign sec_capture_data = access.write ? '0 : rsp_data;
  assign sec_done = (state_q == SEC_DONE);

  // Drive the request port
  assign svc_sec_valid = (state_q == SEC_IDLE) && step_valid && sec_needed;

  always_comb begin
    svc_sec_req = '0;
    if (!SIDE_IS_HOST) begin
      svc_sec_req.write = access.write;
      svc_sec_req.dw_addr = access.offset[REG_ADDR_W-1:2];
      svc_sec_req.byte_enable = access.byte_enable;
      svc_sec_req.data = access.data;
    end
  end

endmodule
