// Sub-request output register

module gva_np_txo
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Same name as the package size, so that the formal build can shrink it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1,
    localparam type tag_t = logic [INDEX_W-1:0]
) (
    input  logic      clk,
    input  logic      rst_n,
    // Sub-request issued, or the second half of a sealed record
    input  logic      sub_issue,
    // Only the fields sent to the completer side are registered
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_desc_t issue_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tag_gen_t  issue_gen,
    input  tag_t      issue_tag,
    // Sub-requests to the completer side
    output logic      npt_txo_valid,
    output gva_desc_t npt_txo_desc,
    input  logic      txo_npt_ready,
    output logic      txo_room
);

  // Sub-request fields read by the transmit side
  typedef struct packed {
    logic [2:0]          tc;
    logic [2:0]          attr;
    logic                poisoned;
    logic [LENGTH_W-1:0] length_dw;
    bdf_t                requester_id;
    logic [7:0]          tag;
    logic [3:0]          last_be;
    logic [3:0]          first_be;
    logic [ADDR_W-1:2]   address;
    pnum_t               pnum;
  } sub_request_t;

  logic         txo_valid_q;
  logic         txo_clk;
  sub_request_t txo_sub_q;

  // The register is free, or is taken in this cycle
  assign txo_room = !txo_valid_q || txo_npt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txo_valid_q <= 1'b0;
    end else if (sub_issue) begin
      txo_valid_q <= 1'b1;
    end else if (txo_npt_ready) begin
      txo_valid_q <= 1'b0;
    end
  end

  gva_clock_gate u_txo_gate (
      .clk        (clk),
      .enable     (sub_issue),
      .test_enable(1'b0),
      .clk_gated  (txo_clk)
  );

  always_ff @(posedge txo_clk) begin
    txo_sub_q.tc           <= issue_desc.hdr.tc;
    txo_sub_q.attr         <= issue_desc.hdr.attr;
    txo_sub_q.poisoned     <= issue_desc.hdr.poisoned;
    txo_sub_q.length_dw    <= issue_desc.hdr.length_dw;
    txo_sub_q.requester_id <= issue_desc.hdr.requester_id;
    txo_sub_q.tag          <= 8'({issue_gen, issue_tag});
    txo_sub_q.last_be      <= issue_desc.hdr.last_be;
    txo_sub_q.first_be     <= issue_desc.hdr.first_be;
    txo_sub_q.address      <= issue_desc.hdr.address;
    txo_sub_q.pnum         <= issue_desc.pnum;
  end

  assign npt_txo_valid = txo_valid_q;
  always_comb begin
    npt_txo_desc                  = '0;
    npt_txo_desc.hdr.tc           = txo_sub_q.tc;
    npt_txo_desc.hdr.attr         = txo_sub_q.attr;
    npt_txo_desc.hdr.poisoned     = txo_sub_q.poisoned;
    npt_txo_desc.hdr.length_dw    = txo_sub_q.length_dw;
    npt_txo_desc.hdr.requester_id = txo_sub_q.requester_id;
    npt_txo_desc.hdr.tag          = txo_sub_q.tag;
    npt_txo_desc.hdr.last_be      = txo_sub_q.last_be;
    npt_txo_desc.hdr.first_be     = txo_sub_q.first_be;
    npt_txo_desc.hdr.address      = txo_sub_q.address;
    npt_txo_desc.pnum             = txo_sub_q.pnum;
  end

endmodule
