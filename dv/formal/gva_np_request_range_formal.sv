// Plain-read job range proof harness

module gva_np_request_range_formal
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    localparam int unsigned FormalTags = 4,
    localparam int unsigned FormalRecordBytes = 64
) (
    input logic                                 rxp_npt_valid,
    input gva_desc_t                            rxp_npt_desc,
    input logic                                 txo_npt_ready,
    // TX reports of sent and held sub-requests, free because the request table's rules hold for
    // any report
    input logic                                 txo_npt_sent_valid,
    input logic             [              7:0] txo_npt_sent_tag,
    input logic                                 txo_npt_held_valid,
    input logic             [              7:0] txo_npt_held_tag,
    input logic                                 rxp_cpl_valid,
    input gva_beat_t                            rxp_cpl_beat,
    input gva_cpl_desc_t                        rxp_cpl_desc,
    input logic                                 txo_cpb_ready,
    input gva_link_status_t                     requester_status,
    input gva_link_status_t                     completer_status,
    input pnum_t                                completer_pnum_next,
    input logic                                 svc_npt_tick_us,
    input logic             [             15:0] svc_npt_timeout_us,
    input logic             [       ADDR_W-1:0] metadata_base,
    input logic             [WINDOW_LOG2_W-1:0] metadata_size_log2,
    input logic                                 rd_npt_record_ready,
    input logic                                 sea_npt_verify_waiting,
    input logic                                 rd_npt_line_ready,
    input logic                                 rd_npt_result_valid,
    input gva_rd_result_t                       rd_npt_result,
    input logic             [   FormalTags-1:0] rd_npt_busy,
    input logic             [       DATA_W-1:0] rd_cpb_keystream_data
);

  // Clock and reset
  logic clk;
  logic rst_n;
  logic sample;

  gva_formal_clock u_clock (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign sample = rst_n && !clk;

  // Follow the offered request, which stays offered until it is taken
  logic npt_rxp_ready;
  logic request_held_q;
  gva_desc_t request_desc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_held_q <= 1'b0;
      request_desc_q <= '0;
    end else begin
      request_held_q <= rxp_npt_valid && !npt_rxp_ready;
      request_desc_q <= rxp_npt_desc;
    end
  end

  // Read path without sealed reads
  gva_read_dir #(
      .NUM_TAGS      (FormalTags),
      .RECORD_BYTES  (FormalRecordBytes),
      .SEALED_READS  (1'b0),
      .TIMEOUT_MIN_US(16'd2)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rxp_npt_valid         (rxp_npt_valid),
      .rxp_npt_desc          (rxp_npt_desc),
      .npt_rxp_ready         (npt_rxp_ready),
      .copy_npt_valid        (1'b0),
      .copy_npt_desc         ('0),
      .npt_copy_ready        (),
      .npt_txo_valid         (),
      .npt_txo_desc          (),
      .txo_npt_ready         (txo_npt_ready),
      .txo_npt_sent_valid    (txo_npt_sent_valid),
      .txo_npt_sent_tag      (txo_npt_sent_tag),
      .txo_npt_held_valid    (txo_npt_held_valid),
      .txo_npt_held_tag      (txo_npt_held_tag),
      .rxp_cpl_valid         (rxp_cpl_valid),
      .rxp_cpl_beat          (rxp_cpl_beat),
      .rxp_cpl_desc          (rxp_cpl_desc),
      .cpl_rxp_ready         (),
      .cpb_txo_valid         (),
      .cpb_txo_beat          (),
      .cpb_txo_desc          (),
      .txo_cpb_ready         (txo_cpb_ready),
      .cpb_copy_valid        (),
      .cpb_copy_beat         (),
      .cpb_copy_desc         (),
      .copy_cpb_ready        (1'b0),
      .requester_status      (requester_status),
      .completer_status      (completer_status),
      .completer_pnum_next   (completer_pnum_next),
      .svc_npt_tick_us       (svc_npt_tick_us),
      .svc_npt_timeout_us    (svc_npt_timeout_us),
      .npt_requester_events  (),
      .npt_completer_events  (),
      .npt_completer_error   (),
      .metadata_base         (metadata_base),
      .metadata_size_log2    (metadata_size_log2),
      .npt_rd_record_valid   (),
      .npt_rd_record         (),
      .rd_npt_record_ready   (rd_npt_record_ready),
      .sea_npt_verify_waiting(sea_npt_verify_waiting),
      .npt_rd_line_valid     (),
      .npt_rd_line           (),
      .rd_npt_line_ready     (rd_npt_line_ready),
      .rd_npt_result_valid   (rd_npt_result_valid),
      .rd_npt_result         (rd_npt_result),
      .npt_rd_result_ready   (),
      .npt_rd_release_valid  (),
      .npt_rd_release_tag    (),
      .rd_npt_busy           (rd_npt_busy),
      .cpb_rd_keystream_read (),
      .cpb_rd_keystream_addr (),
      .rd_cpb_keystream_data (rd_cpb_keystream_data)
  );

  // Host requests stay offered until taken and never cross 4 KiB, as the interface requires
  always_comb begin
    if (rst_n) begin
      assume (!(rxp_npt_valid && rxp_npt_desc.internal));
      request_held_m :
      assume (!(request_held_q && !(rxp_npt_valid && (rxp_npt_desc == request_desc_q))));
      request_page_m :
      assume (!(rxp_npt_valid &&
                ((11'(rxp_npt_desc.hdr.address[PAGE_W-1:2]) +
                  ((rxp_npt_desc.hdr.length_dw == '0) ? 11'd1024 :
                   11'(rxp_npt_desc.hdr.length_dw))) > 11'd1024)));
    end
  end

  // Job at the buffer's port
  logic job_valid;
  gva_read_job_t job;
  logic [PAGE_W:0] job_last_byte;

  assign job_valid = u_dut.u_cpl_buf.npt_cpb_job_valid;
  assign job = u_dut.u_cpl_buf.npt_cpb_job;
  assign job_last_byte = job.stop - 1'b1;

  always_comb begin
    if (sample) begin
      job_in_block_a :
      assert (!(job_valid && !job.status_only &&
                !(({1'b0, job.start} < job.stop) &&
                  ({1'b0, job.start[PAGE_W-1:SLOT_OFFSET_W]} ==
                   job_last_byte[PAGE_W:SLOT_OFFSET_W]))));
    end
  end

  // Induction invariants: a waiting tag's piece lies inside its block and straddles the middle
  // exactly when the tag says so, a half sent belongs to a straddling piece, and the piece read
  // for the job register agrees with the tag it was read for
  localparam logic [SLOT_OFFSET_W:0] Half = (SLOT_OFFSET_W + 1)'(SLOT_BYTES / 2);

  function automatic logic piece_good(gva_piece_t piece);
    return ({1'b0, piece.start} < piece.stop) && (piece.stop <= (SLOT_OFFSET_W + 1)'(SLOT_BYTES));
  endfunction

  function automatic logic piece_straddles(gva_piece_t piece);
    return (piece.start < Half[SLOT_OFFSET_W-1:0]) && (piece.stop > Half);
  endfunction

  for (genvar t = 0; t < FormalTags; t++) begin : gen_tag
    always_comb begin
      if (sample) begin
        piece_good_a :
        assert (!(u_dut.u_np_track.tag_wait_vector[t] && !piece_good(
            u_dut.u_np_track.u_select.u_piece.gen_exact.memory[t]
        )));
        straddle_flag_a :
        assert (!(u_dut.u_np_track.tag_wait_vector[t] &&
                  (u_dut.u_np_track.u_tags.tag_straddle_q[t] !=
                   piece_straddles(
            u_dut.u_np_track.u_select.u_piece.gen_exact.memory[t]
        ))));
        half_sent_a :
        assert (!(u_dut.u_np_track.u_tags.tag_half_sent_q[t] &&
                  !u_dut.u_np_track.u_tags.tag_straddle_q[t]));
      end
    end
  end

  // Induction invariants: the read being split is a host read that is still offered, and no
  // request or tag is the copy engine's
  always_comb begin
    if (sample) begin
      split_offered_a :
      assert (!(u_dut.u_np_track.split_valid &&
                !(request_held_q && !u_dut.u_np_track.split_engine_q)));
      host_requests_a : assert (u_dut.u_np_track.request_internal_q == '0);
      host_tags_a : assert (u_dut.u_np_track.tag_internal_vector == '0);
      no_partner_a : assert (u_dut.u_np_track.u_tags.tag_partner_q == '0);
    end
  end

  always_comb begin
    if (sample) begin
      split_cursor_a :
      assert (!(u_dut.u_np_track.u_issue.u_split.valid_q &&
                !(({1'b0, u_dut.u_np_track.u_issue.u_split.cursor_q} <
                   u_dut.u_np_track.u_issue.u_split.end_q) &&
                  (u_dut.u_np_track.u_issue.u_split.end_q <= (PAGE_W + 1)'(4096)))));
      job_piece_a :
      assert (!(u_dut.u_np_track.u_select.job_valid_q &&
                !u_dut.u_np_track.u_select.job_q.status_only &&
                !(piece_good(
          u_dut.u_np_track.u_select.piece_read_data
      ) && (!(u_dut.u_np_track.u_select.job_half_sent_q || u_dut.u_np_track.u_select.job_split_q) ||
            piece_straddles(
          u_dut.u_np_track.u_select.piece_read_data
      )))));
    end
  end

  // Reach
  always_comb begin
    if (sample) begin
      data_job_c : cover (job_valid && !job.status_only);
      split_job_c : cover (job_valid && !job.status_only && u_dut.u_np_track.u_select.job_split_q);
      second_half_c :
      cover (job_valid && !job.status_only && u_dut.u_np_track.u_select.job_half_sent_q);
    end
  end

endmodule
