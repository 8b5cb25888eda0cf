// Read request splitter

module gva_np_split
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1,
    localparam type tag_t = logic [INDEX_W-1:0]
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // Request at the head of the ingress queue, held there until its last sub-request
    input  logic                   take,
    // Routing fields of the request are not forwarded
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_desc_t              take_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tag_t                   take_request,
    // Issue of the current sub-request
    input  logic                   issue,
    input  logic                   abandon,
    input  logic                   max_read_128,
    output logic                   split_valid,
    output tag_t                   split_request,
    output logic                   split_first,
    output tag_t                   split_prev_tag,
    output logic                   split_head_pending,
    input  logic                   prev_sent,
    input  tag_t                   issue_tag,
    output logic                   sub_last,
    output gva_desc_t              sub_desc,
    output logic      [PAGE_W-1:0] sub_start,
    output logic      [  PAGE_W:0] sub_stop,
    // Byte range of the request just taken
    output logic      [PAGE_W-1:0] take_byte_start,
    output logic      [  PAGE_W:0] take_byte_end
);

  localparam int unsigned DW_W = PAGE_W - 2;

  logic              valid_q;
  tag_t              request_q;
  logic              first_q;
  tag_t              prev_tag_q;
  logic              head_pending_q;
  logic [PAGE_W-1:0] cursor_q;
  logic [  PAGE_W:0] end_q;

  logic [    DW_W:0] take_length;
  logic [  DW_W-1:0] take_dw_first;
  // A legal request never crosses 4 KiB, so the carry out is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    DW_W:0] take_dw_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       3:0] take_first_be;
  logic [       3:0] take_last_be;
  logic [       1:0] take_first_offset;
  logic [       1:0] take_last_offset;

  logic [  PAGE_W:0] boundary;
  logic [  PAGE_W:0] sub_end;
  logic [    DW_W:0] sub_dw_end;
  logic [    DW_W:0] sub_length;

  // Lowest and highest enabled byte of a DW
  function automatic logic [1:0] first_enabled(logic [3:0] be);
    logic [1:0] index;
    index = 2'd0;
    for (int i = 3; i >= 0; i--) begin
      if (be[i]) index = 2'(i);
    end
    return index;
  endfunction

  function automatic logic [1:0] last_enabled(logic [3:0] be);
    logic [1:0] index;
    index = 2'd0;
    for (int i = 0; i < 4; i++) begin
      if (be[i]) index = 2'(i);
    end
    return index;
  endfunction

  // Byte range of the incoming request
  assign take_length = (take_desc.hdr.length_dw == '0) ?
      (DW_W + 1)'(1024) : (DW_W + 1)'(take_desc.hdr.length_dw);
  assign take_dw_first = take_desc.hdr.address[PAGE_W-1:2];
  assign take_dw_last = (DW_W + 1)'(take_dw_first) + take_length - 1'b1;
  assign take_first_be = (take_desc.hdr.first_be == '0) ? 4'b0001 : take_desc.hdr.first_be;
  assign take_last_be = (take_length == (DW_W + 1)'(1)) ? take_first_be : take_desc.hdr.last_be;
  assign take_first_offset = first_enabled(take_first_be);
  assign take_last_offset = last_enabled(take_last_be);
  assign take_byte_start = {take_dw_first, take_first_offset};
  assign take_byte_end = {take_dw_last[DW_W-1:0], 2'b00} + (PAGE_W + 1)'(take_last_offset) + 1'b1;

  // Next sub-request boundary
  always_comb begin
    if (max_read_128) begin
      boundary = {1'b0, cursor_q[PAGE_W-1:7], 7'd0} + (PAGE_W + 1)'(128);
    end else begin
      boundary = {1'b0, cursor_q[PAGE_W-1:8], 8'd0} + (PAGE_W + 1)'(256);
    end
  end

  assign sub_last = (end_q <= boundary);
  assign sub_end = sub_last ? end_q : boundary;
  assign sub_dw_end = sub_end[PAGE_W:2] + (DW_W + 1)'(sub_end[1:0] != 2'b00);
  assign sub_length = sub_dw_end - (DW_W + 1)'(cursor_q[PAGE_W-1:2]);
  assign sub_start = cursor_q;
  assign sub_stop = sub_end;

  // Sub-request descriptor
  always_comb begin
    sub_desc = '0;
    sub_desc.hdr = take_desc.hdr;
    sub_desc.pnum = take_desc.pnum;
    sub_desc.hdr.address[PAGE_W-1:2] = cursor_q[PAGE_W-1:2];
    sub_desc.hdr.length_dw = LENGTH_W'(sub_length);
    sub_desc.hdr.tag = 8'(issue_tag);
    if (take_length == (DW_W + 1)'(1)) begin
      sub_desc.hdr.first_be = take_desc.hdr.first_be;
      sub_desc.hdr.last_be  = 4'b0000;
    end else if (sub_length == (DW_W + 1)'(1)) begin
      sub_desc.hdr.first_be = first_q ? take_desc.hdr.first_be : take_desc.hdr.last_be;
      sub_desc.hdr.last_be  = 4'b0000;
    end else begin
      sub_desc.hdr.first_be = first_q ? take_desc.hdr.first_be : 4'hF;
      sub_desc.hdr.last_be  = sub_last ? take_desc.hdr.last_be : 4'hF;
    end
  end

  assign split_valid = valid_q;
  assign split_request = request_q;
  assign split_first = first_q;
  assign split_prev_tag = prev_tag_q;
  assign split_head_pending = head_pending_q;

  // Walk the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q        <= 1'b0;
      request_q      <= '0;
      first_q        <= 1'b0;
      prev_tag_q     <= '0;
      head_pending_q <= 1'b0;
      cursor_q       <= '0;
      end_q          <= '0;
    end else begin
      if (valid_q && prev_sent) begin
        head_pending_q <= 1'b1;
      end
      if (issue) begin
        cursor_q       <= sub_end[PAGE_W-1:0];
        first_q        <= 1'b0;
        prev_tag_q     <= issue_tag;
        head_pending_q <= 1'b0;
        if (sub_last) begin
          valid_q <= 1'b0;
        end
      end else if (abandon) begin
        valid_q <= 1'b0;
      end
      if (take) begin
        valid_q        <= 1'b1;
        request_q      <= take_request;
        first_q        <= 1'b1;
        head_pending_q <= 1'b0;
        cursor_q       <= take_byte_start;
        end_q          <= take_byte_end;
      end
    end
  end

endmodule
