// Sealed-read verifier checker

module gva_seal_read_sva
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_read_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_aes_pkg::aes_rsp_t;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS
    /* verilator lint_on VARHIDDEN */
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           npt_rd_record_valid,
    input gva_rd_record_t                 npt_rd_record,
    input logic                           rd_npt_record_ready,
    input logic                           npt_rd_line_valid,
    input gva_rd_line_t                   npt_rd_line,
    input logic                           rd_npt_line_ready,
    input logic                           rd_npt_result_valid,
    input gva_rd_result_t                 rd_npt_result,
    input logic                           npt_rd_result_ready,
    input logic                           npt_rd_release_valid,
    input tag_index_t                     npt_rd_release_tag,
    input logic            [NUM_TAGS-1:0] rd_npt_busy,
    input logic                           rd_keys_lookup_valid,
    input logic                           keys_rd_lookup_ready,
    input gva_key_lookup_t                rd_keys_lookup,
    input logic                           keys_rd_result_valid,
    input logic                           rd_aes_req_valid,
    input logic                           aes_rd_req_ready,
    input aes_req_t                       rd_aes_req,
    input logic                           aes_rd_rsp_valid,
    input aes_rsp_t                       aes_rd_rsp
);

  localparam int unsigned COUNT_W = 6;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic record_fire;
  logic result_fire;
  logic lookup_fire;
  logic aes_fire;
  logic result_released;

  assign record_fire = npt_rd_record_valid && rd_npt_record_ready;
  assign result_fire = rd_npt_result_valid && npt_rd_result_ready;
  assign lookup_fire = rd_keys_lookup_valid && keys_rd_lookup_ready;
  assign aes_fire = rd_aes_req_valid && aes_rd_req_ready;
  assign result_released = npt_rd_release_valid && (npt_rd_release_tag == rd_npt_result.tag);

  // Handshakes hold their offer until it is taken
  a_record_hold :
  assert property (npt_rd_record_valid && !rd_npt_record_ready |=> npt_rd_record_valid && $stable(
      npt_rd_record
  ));
  a_line_hold :
  assert property (npt_rd_line_valid && !rd_npt_line_ready |=> npt_rd_line_valid && $stable(
      npt_rd_line
  ));
  a_lookup_hold :
  assert property (rd_keys_lookup_valid && !keys_rd_lookup_ready |=>
                   rd_keys_lookup_valid && $stable(
      rd_keys_lookup
  ));
  a_aes_hold :
  assert property (rd_aes_req_valid && !aes_rd_req_ready |=> rd_aes_req_valid && $stable(
      rd_aes_req
  ));

  // A result stays offered until taken, unless its record is released
  a_result_hold :
  assert property (rd_npt_result_valid && !npt_rd_result_ready && !result_released |=>
                   rd_npt_result_valid && $stable(
      rd_npt_result
  ));

  // Lookup results come back in order, one at a time, each for the record taken last
  logic       lookup_open_q;
  tag_index_t lookup_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_open_q <= 1'b0;
    end else if (lookup_fire) begin
      lookup_open_q <= 1'b1;
    end else if (keys_rd_result_valid) begin
      lookup_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_tag_q <= '0;
    end else if (record_fire) begin
      lookup_tag_q <= npt_rd_record.tag;
    end
  end

  a_take_after_lookup :
  assert property (record_fire |-> !lookup_open_q && !rd_keys_lookup_valid);

  a_lookup_result_expected :
  assert property (keys_rd_result_valid |-> lookup_open_q);

  a_one_lookup :
  assert property (lookup_open_q && !keys_rd_result_valid |-> !lookup_fire);

  // Per-tag records, results and engine work
  logic [NUM_TAGS-1:0] open_q;
  logic [NUM_TAGS-1:0] owed_q;
  logic [ COUNT_W-1:0] aes_count_q[NUM_TAGS];

  for (genvar tag = 0; tag < NUM_TAGS; tag++) begin : gen_tag
    logic start_here;
    logic release_here;
    logic result_here;
    logic aes_issue_here;
    logic aes_return_here;

    assign start_here = record_fire && (npt_rd_record.tag == tag_index_t'(tag));
    assign release_here = npt_rd_release_valid && (npt_rd_release_tag == tag_index_t'(tag));
    assign result_here = result_fire && (rd_npt_result.tag == tag_index_t'(tag));
    assign aes_issue_here = aes_fire && (rd_aes_req.tag[TAG_INDEX_W-1:0] == tag_index_t'(tag));
    assign aes_return_here = aes_rd_rsp_valid &&
        (aes_rd_rsp.tag[TAG_INDEX_W-1:0] == tag_index_t'(tag));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[tag] <= 1'b0;
        owed_q[tag] <= 1'b0;
        aes_count_q[tag] <= '0;
      end else begin
        if (start_here) begin
          open_q[tag] <= 1'b1;
        end else if (release_here) begin
          open_q[tag] <= 1'b0;
        end
        if (start_here) begin
          owed_q[tag] <= 1'b1;
        end else if (result_here || release_here) begin
          owed_q[tag] <= 1'b0;
        end
        aes_count_q[tag] <= aes_count_q[tag] + COUNT_W'(aes_issue_here) - COUNT_W'(aes_return_here);
      end
    end

    // A record starts only on an idle tag, and gets at most one result
    a_start_idle :
    assert property (start_here |-> !rd_npt_busy[tag]);
    a_result_owed :
    assert property (result_here |-> owed_q[tag]);

    // Busy from the start until the release and while the engines hold work of the tag
    a_busy_open :
    assert property (open_q[tag] |-> rd_npt_busy[tag]);
    a_busy_aes :
    assert property (aes_count_q[tag] != '0 || aes_issue_here |-> rd_npt_busy[tag]);
    a_busy_lookup :
    assert property (lookup_open_q && lookup_tag_q == tag_index_t'(tag) |-> rd_npt_busy[tag]);
    a_aes_balanced :
    assert property (!aes_return_here || aes_count_q[tag] != '0);

    // A pass only once every keystream block of the record is in the buffer
    a_pass_after_keystream :
    assert property (result_here && rd_npt_result.pass |-> aes_count_q[tag] == '0);
  end

endmodule

bind gva_seal_read gva_seal_read_sva #(
    .NUM_TAGS(NUM_TAGS)
) u_gva_seal_read_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .npt_rd_record_valid (npt_rd_record_valid),
    .npt_rd_record       (npt_rd_record),
    .rd_npt_record_ready (rd_npt_record_ready),
    .npt_rd_line_valid   (npt_rd_line_valid),
    .npt_rd_line         (npt_rd_line),
    .rd_npt_line_ready   (rd_npt_line_ready),
    .rd_npt_result_valid (rd_npt_result_valid),
    .rd_npt_result       (rd_npt_result),
    .npt_rd_result_ready (npt_rd_result_ready),
    .npt_rd_release_valid(npt_rd_release_valid),
    .npt_rd_release_tag  (npt_rd_release_tag),
    .rd_npt_busy         (rd_npt_busy),
    .rd_keys_lookup_valid(rd_keys_lookup_valid),
    .keys_rd_lookup_ready(keys_rd_lookup_ready),
    .rd_keys_lookup      (rd_keys_lookup),
    .keys_rd_result_valid(keys_rd_result_valid),
    .rd_aes_req_valid    (rd_aes_req_valid),
    .aes_rd_req_ready    (aes_rd_req_ready),
    .rd_aes_req          (rd_aes_req),
    .aes_rd_rsp_valid    (aes_rd_rsp_valid),
    .aes_rd_rsp          (aes_rd_rsp)
);
