// Register-read completions
module gva_svc_cpl
  import gva_pkg::*;
#(
    // As many entries as the NPH credits that a controller may advertise
    parameter int unsigned QUEUE_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // Steps of the request stage, of whose request only the header fields are used
    input  logic                step_complete,
    input  logic                step_last,
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_reg_req_t        step_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [31:0] step_read_data,
    output logic                cpl_free,

    // Completion fields that are not in the request
    input pnum_t peer_pnum_next,
    input bdf_t  completer_id,

    // Completions toward TX
    output logic           svc_txo_cpl_valid,
    output gva_local_cpl_t svc_txo_cpl,
    input  logic           txo_svc_cpl_ready,

    // NPH of reads whose completions have left
    output logic svc_rxp_credit_nph_valid
);

  localparam int unsigned SHORT_COUNT_W = 4;

  // Queue entry, with the fields that every completion of this block has in common left out
  typedef struct packed {
    bdf_t                     completer_id;
    bdf_t                     requester_id;
    logic [7:0]               tag;
    logic [LOWER_ADDR_W-1:0]  lower_addr;
    logic [1:0]               length_dw;
    logic [SHORT_COUNT_W-1:0] byte_count;
    logic [2:0]               tc;
    logic [2:0]               attr;
    pnum_t                    stamp;
    logic [63:0]              data;
  } cpl_entry_t;

  cpl_entry_t        entry;
  cpl_entry_t        head;
  logic              push;
  logic              dw0_load;
  logic       [31:0] dw0_q;
  logic       [ 1:0] first_skip;
  logic       [ 1:0] last_skip;
  logic       [ 3:0] two_dw_bytes;
  logic              pop;

  // A read enters the queue on its last step. The first step of a 2 DW read keeps DW0 here.
  assign push = step_complete && step_last && !step_req.write;
  assign dw0_load = step_complete && !step_last && !step_req.write;

  gva_svc_gated_reg #(
      .WIDTH(32)
  ) u_dw0 (
      .clk(clk),
      .rst_n(rst_n),
      .enable(dw0_load),
      .d(step_read_data),
      .q(dw0_q)
  );

  // Count the disabled bytes at the start and end of the access
  always_comb begin
    casez (step_req.first_be)
      4'b???1: first_skip = 2'd0;
      4'b??10: first_skip = 2'd1;
      4'b?100: first_skip = 2'd2;
      default: first_skip = 2'd3;
    endcase
    casez (step_req.last_be)
      4'b1???: last_skip = 2'd0;
      4'b01??: last_skip = 2'd1;
      4'b001?: last_skip = 2'd2;
      default: last_skip = 2'd3;
    endcase
  end

  assign two_dw_bytes = 4'd8 - {2'd0, first_skip} - {2'd0, last_skip};

  // Build the entry, stamped with the next posted number of the other side
  always_comb begin
    entry = '0;
    entry.completer_id = completer_id;
    entry.requester_id = step_req.requester_id;
    entry.tag = step_req.tag;
    entry.lower_addr = {step_req.dw_addr[6:2], (step_req.first_be == '0) ? 2'd0 : first_skip};
    entry.length_dw = step_req.length_dw;
    entry.tc = step_req.tc;
    entry.attr = step_req.attr;
    entry.stamp = peer_pnum_next;
    if (step_req.length_dw == 2'd2) begin
      entry.byte_count = two_dw_bytes;
      entry.data = {step_read_data, dw0_q};
    end else begin
      casez (step_req.first_be)
        4'b1??1: entry.byte_count = SHORT_COUNT_W'(4);
        4'b01?1, 4'b1?10: entry.byte_count = SHORT_COUNT_W'(3);
        4'b0011, 4'b0110, 4'b1100: entry.byte_count = SHORT_COUNT_W'(2);
        default: entry.byte_count = SHORT_COUNT_W'(1);
      endcase
      entry.data = {32'd0, step_read_data};
    end
  end

  // Queue completions toward TX
  gva_fifo_ram #(
      .WIDTH($bits(cpl_entry_t)),
      .DEPTH(QUEUE_DEPTH),
      .MACRO("fakeregfile_32x46")
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push),
      .push_ready(cpl_free),
      .push_data (entry),
      .pop_valid (svc_txo_cpl_valid),
      .pop_ready (txo_svc_cpl_ready),
      .pop_data  (head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Rebuild the completion
  always_comb begin
    svc_txo_cpl                  = '0;
    svc_txo_cpl.hdr.status       = CPL_SC;
    svc_txo_cpl.hdr.byte_count   = BYTE_COUNT_W'(head.byte_count);
    svc_txo_cpl.hdr.completer_id = head.completer_id;
    svc_txo_cpl.hdr.requester_id = head.requester_id;
    svc_txo_cpl.hdr.tag          = head.tag;
    svc_txo_cpl.hdr.lower_addr   = head.lower_addr;
    svc_txo_cpl.hdr.length_dw    = LENGTH_W'(head.length_dw);
    svc_txo_cpl.hdr.tc           = head.tc;
    svc_txo_cpl.hdr.attr         = head.attr;
    svc_txo_cpl.hdr.with_data    = 1'b1;
    svc_txo_cpl.stamp            = head.stamp;
    svc_txo_cpl.data             = head.data;
  end

  // Release NPH as a completion leaves
  assign pop = svc_txo_cpl_valid && txo_svc_cpl_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      svc_rxp_credit_nph_valid <= 1'b0;
    end else begin
      svc_rxp_credit_nph_valid <= pop;
    end
  end

endmodule
