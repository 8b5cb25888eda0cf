// Completion header check

module gva_np_match
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter  int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned INDEX_W  = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1
) (
    // Completer ID, BCM and the upper lower-address bits are not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_cpl_hdr_t                   header,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bdf_t                           own_bdf,
    input  logic                           tag_open,
    input  tag_gen_t                       tag_gen,
    input  logic         [SLOT_OFFSET_W:0] tag_next,
    input  logic         [SLOT_OFFSET_W:0] tag_stop,
    output logic                           match_data,
    output logic                           match_error,
    output logic         [SLOT_OFFSET_W:0] next_after
);

  localparam int unsigned AVAIL_W = LENGTH_W + 3;

  logic                   owner_ok;
  logic [SLOT_OFFSET_W:0] remain;
  logic [    AVAIL_W-1:0] length_bytes;
  logic [    AVAIL_W-1:0] avail;
  logic                   final_piece;
  logic [    AVAIL_W-1:0] final_dw;
  logic                   shape_ok;
  logic [SLOT_OFFSET_W:0] count;

  // Tag, generation and requester
  assign owner_ok = tag_open && (header.tag[7:INDEX_W] == (8 - INDEX_W)'(tag_gen)) &&
      (header.requester_id == own_bdf);

  // Bytes this completion carries
  assign remain = tag_stop - tag_next;
  assign length_bytes = {1'b0, header.length_dw, 2'b00};
  assign avail = length_bytes - AVAIL_W'(header.lower_addr[1:0]);
  assign final_piece = (avail >= AVAIL_W'(remain));
  assign final_dw = (AVAIL_W'(header.lower_addr[1:0]) + AVAIL_W'(remain) + AVAIL_W'(3)) >> 2;
  assign count = final_piece ? remain : avail[SLOT_OFFSET_W:0];
  assign next_after = tag_next + count;

  // Continuity of byte count and lower address
  always_comb begin
    shape_ok = header.with_data && (header.length_dw != '0) &&
        (header.lower_addr == tag_next[LOWER_ADDR_W-1:0]) &&
        (header.byte_count == BYTE_COUNT_W'(remain));
    if (final_piece) begin
      shape_ok = shape_ok && (AVAIL_W'(header.length_dw) == final_dw);
    end else begin
      // A partial completion must end on a 64-byte boundary
      shape_ok = shape_ok && (next_after[5:0] == 6'd0);
    end
  end

  assign match_data  = owner_ok && (header.status == CPL_SC) && shape_ok;
  assign match_error = owner_ok && (header.status != CPL_SC);

endmodule
