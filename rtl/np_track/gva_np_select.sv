// Request ends and completion selection

module gva_np_select
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Same name as the package size, so that the formal build can shrink it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    /* verilator lint_on VARHIDDEN */
    parameter bit SEALED_READS = 1'b0,
    localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1,
    localparam type tag_t = logic [INDEX_W-1:0]
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         ready,
    // Original-request table
    input  logic          [NUM_TAGS-1:0] request_open,
    input  logic          [NUM_TAGS-1:0] request_end_pending_q,
    input  logic                         requester_down,
    input  logic          [NUM_TAGS-1:0] request_internal,
    input  cpl_status_e                  end_job_status,
    input  logic                         end_job_bcm,
    input  logic          [  PAGE_W-1:0] end_job_start,
    input  pnum_t                        data_job_stamp,
    input  pnum_t                        completer_pnum_next,
    // Request ends: completer error or sealed poison, link down at issue, verifier fail, timeout
    input  logic                         cpl_error,
    input  logic                         cpl_owned,
    input  logic                         cpl_abort,
    input  logic                         cpl_sealed,
    input  tag_t                         cpl_request,
    input  logic                         split_link_down,
    input  tag_t                         split_request,
    input  logic                         walk_end_valid,
    input  tag_t                         walk_end_request,
    input  logic                         rd_npt_result_valid,
    input  logic                         result_pass,
    input  tag_index_t                   result_tag,
    input  logic                         result_live,
    input  tag_t                         result_request,
    output logic                         npt_rd_result_ready,
    output logic                         result_take,
    input  logic                         sweep_end,
    input  tag_t                         sweep_request,
    output logic                         end_valid,
    output tag_t                         end_request,
    output cpl_status_e                  end_status,
    output logic                         end_from_cpl,
    output logic                         end_from_issue,
    output logic                         end_from_result,
    // Piece chosen by the tag table
    input  logic                         select_data,
    input  logic                         prep_pick,
    input  logic                         commit,
    input  tag_t                         select_tag,
    input  tag_t                         select_request,
    input  logic                         select_half_sent,
    input  logic                         select_split,
    input  logic                         select_sealed,
    input  logic          [         1:0] select_poison,
    input  logic                         prep_passed,
    output logic                         select_open,
    output logic                         select_end,
    output tag_t                         select_end_request,
    // Sealed piece prepared before its verdict
    output logic                         prep_pending_q,
    output tag_t                         prep_tag_q,
    output logic                         prep_commit,
    output logic                         prep_discard,
    // Piece table, written at issue
    input  logic                         issue,
    input  tag_t                         issue_tag,
    input  gva_piece_t                   issue_piece,
    // Job for the completion buffer
    output logic                         job_slot_valid,
    output tag_t                         job_slot,
    output logic                         npt_cpb_job_valid,
    output gva_read_job_t                npt_cpb_job,
    input  logic                         cpb_npt_job_ready,
    // Sent bytes, recorded in the cycle after selection
    output logic                         sent_valid_q,
    output tag_t                         sent_request_q
);

  localparam logic [SLOT_OFFSET_W:0] HALF = (SLOT_OFFSET_W + 1)'(SLOT_BYTES / 2);
  localparam string PIECE_MACRO = (NUM_TAGS == 32) ? "fakeregfile_32x46" : "flops";

  tag_t                              issue_end_request;
  logic                              job_load;
  logic                              job_valid_q;
  gva_read_job_t                     job_q;
  logic                              job_held_q;
  logic                              job_clk;
  gva_read_job_t                     job_next;
  logic                              job_half_sent_q;
  logic                              job_split_q;
  gva_piece_t                        piece_read_data;
  logic          [SLOT_OFFSET_W-1:0] job_piece_start;
  tag_t                              prep_request_q;
  logic                              prep_open;

  // First set bit
  function automatic tag_t first_set(logic [NUM_TAGS-1:0] vector);
    tag_t index;
    index = '0;
    for (int i = NUM_TAGS - 1; i >= 0; i--) begin
      if (vector[i]) index = tag_t'(i);
    end
    return index;
  endfunction

  // Verifier results: a pass opens the tag for output, a fail ends the read. A result for a tag
  // that no read uses is left to the release of the tag, which withdraws it, so that the
  // verifier counts only the failure that ends a read.
  assign npt_rd_result_ready = SEALED_READS && !end_from_cpl && !end_from_issue && result_live;
  assign result_take = rd_npt_result_valid && npt_rd_result_ready;
  assign end_from_result = result_take && !result_pass && result_live &&
      request_open[result_request];

  // One request end per cycle: completer error or sealed poison, then link down at issue, then
  // a verifier fail, then timeout
  assign end_from_cpl = cpl_error && cpl_owned;
  assign end_from_issue = (split_link_down || walk_end_valid) && !end_from_cpl;
  assign issue_end_request = split_link_down ? split_request : walk_end_request;
  always_comb begin
    end_valid   = 1'b0;
    end_request = '0;
    end_status  = CPL_CA;
    if (end_from_cpl) begin
      end_valid   = 1'b1;
      end_request = cpl_request;
      // A sealed read ends with a Completer Abort whatever the completer sent
      end_status  = (cpl_abort || cpl_sealed) ? CPL_CA : CPL_UR;
    end else if (end_from_issue) begin
      end_valid   = 1'b1;
      end_request = issue_end_request;
    end else if (end_from_result) begin
      end_valid   = 1'b1;
      end_request = result_request;
    end else if (sweep_end) begin
      end_valid   = 1'b1;
      end_request = sweep_request;
    end
  end

  // Completion selection: request ends first, then ready data in rotation, then a sealed piece
  // prepared before its verdict. Nothing else is chosen while a prepared piece waits.
  // A job is chosen only into an empty job register. Waiting for the buffer's take in the same
  // cycle would put the TX grant in front of every request end, and a data job is never shorter
  // than the two cycles that this costs.
  assign select_open = ready && !prep_pending_q && !job_valid_q;
  assign select_end = select_open && (request_end_pending_q != '0);
  assign select_end_request = first_set(request_end_pending_q);
  assign job_load = select_end || select_data || prep_pick;

  // The prepared piece is committed by the pass of its record, and dropped when its read ends
  // first
  assign prep_open = request_open[prep_request_q] &&
      !(requester_down && !request_internal[prep_request_q]);
  assign prep_commit = prep_pending_q && prep_open &&
      (prep_passed || (result_take && result_pass && result_live &&
      (result_tag == tag_index_t'(prep_tag_q))));
  assign prep_discard = prep_pending_q && !prep_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_pending_q <= 1'b0;
      prep_tag_q     <= '0;
      prep_request_q <= '0;
    end else if (prep_pick) begin
      prep_pending_q <= 1'b1;
      prep_tag_q     <= select_tag;
      prep_request_q <= select_request;
    end else if (prep_commit || prep_discard) begin
      prep_pending_q <= 1'b0;
    end
  end

  // Job for the completion buffer, with the byte range read from the piece table a cycle later
  always_comb begin
    job_next = '0;
    if (select_end) begin
      job_next.status_only = 1'b1;
      job_next.status      = end_job_status;
      job_next.bcm         = end_job_bcm;
      job_next.stamp       = completer_pnum_next;
    end else begin
      job_next.status = CPL_SC;
      job_next.slot   = tag_index_t'(select_tag);
      job_next.sealed = select_sealed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      job_held_q  <= 1'b0;
    end else begin
      if (job_load) begin
        job_valid_q <= 1'b1;
      end else if (cpb_npt_job_ready || prep_discard) begin
        job_valid_q <= 1'b0;
      end
      if (job_load) begin
        job_held_q <= prep_pick;
      end else if (prep_commit) begin
        job_held_q <= 1'b0;
      end
    end
  end

  gva_clock_gate u_job_gate (
      .clk        (clk),
      .enable     (job_load),
      .test_enable(1'b0),
      .clk_gated  (job_clk)
  );

  always_ff @(posedge job_clk) begin
    job_q           <= job_next;
    job_half_sent_q <= select_half_sent;
    job_split_q     <= select_split;
  end

  // Piece table, written at issue and read at selection
  gva_ram_1r1w #(
      .WIDTH($bits(gva_piece_t)),
      .DEPTH(NUM_TAGS),
      .MACRO(PIECE_MACRO)
  ) u_piece (
      .clk         (clk),
      .write_enable(issue),
      .write_addr  (issue_tag[INDEX_W-1:0]),
      .write_data  (issue_piece),
      .read_enable (select_data || prep_pick),
      .read_addr   (select_tag[INDEX_W-1:0]),
      .read_data   (piece_read_data)
  );

  // Record the sent bytes in the cycle after selection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid_q   <= 1'b0;
      sent_request_q <= '0;
    end else begin
      sent_valid_q <= commit;
      if (commit) begin
        sent_request_q <= select_request;
      end
    end
  end

  // Slot that the buffer is about to read
  assign job_slot_valid = job_valid_q && !job_q.status_only;
  assign job_slot = job_q.slot[INDEX_W-1:0];

  // A dropped prepared piece never reaches the buffer
  assign npt_cpb_job_valid = job_valid_q && !prep_discard;
  // Table fields read in the cycle after selection
  assign job_piece_start = job_half_sent_q ? HALF[SLOT_OFFSET_W-1:0] : piece_read_data.start;
  always_comb begin
    npt_cpb_job = job_q;
    npt_cpb_job.held = job_held_q;
    // Poison of a half is only recorded when the piece has bytes in that half
    npt_cpb_job.poisoned = !job_q.status_only &&
        ((select_poison[0] && !job_half_sent_q) || (select_poison[1] && !job_split_q));
    if (job_q.status_only) begin
      npt_cpb_job.start = end_job_start;
    end else begin
      npt_cpb_job.stamp = data_job_stamp;
      npt_cpb_job.start = {piece_read_data.block, job_piece_start};
      npt_cpb_job.stop = {1'b0, piece_read_data.block, 8'd0} +
          (PAGE_W + 1)'(job_split_q ? HALF : piece_read_data.stop);
    end
  end

endmodule
