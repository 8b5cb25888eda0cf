// Read tracker connection proof harness

module gva_np_request_glue_formal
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

  // Read path with every input free
  gva_read_dir #(
      .NUM_TAGS      (FormalTags),
      .RECORD_BYTES  (FormalRecordBytes),
      .SEALED_READS  (1'b1),
      .TIMEOUT_MIN_US(16'd2)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rxp_npt_valid         (rxp_npt_valid),
      .rxp_npt_desc          (rxp_npt_desc),
      .npt_rxp_ready         (),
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

  // Read tracker state named by the assertions below
  logic register_valid;
  logic register_held;
  gva_read_job_t register_job;
  logic prep_waits;
  logic walk_hold;
  logic [1:0] walk_hold_tag;

  assign register_valid = u_dut.u_np_track.u_select.job_valid_q;
  assign register_held = u_dut.u_np_track.u_select.job_held_q;
  assign register_job = u_dut.u_np_track.u_select.job_q;
  assign prep_waits = u_dut.u_np_track.prep_pending_q;
  assign walk_hold = u_dut.u_np_track.u_issue.walk_hold;
  assign walk_hold_tag = u_dut.u_np_track.walk_hold_tag;

  // Request table ports, as its proof assumes them
  logic request_take;
  logic [1:0] request_take_index;
  logic [FormalTags-1:0] request_active;
  logic [FormalTags-1:0] request_ended;
  logic [FormalTags-1:0] request_pending;
  logic request_commit;
  logic request_done;
  logic [1:0] request_data_index;
  logic request_select_end;
  logic [1:0] request_end_index;
  logic request_end_valid;
  cpl_status_e request_end_status;

  assign request_take = u_dut.u_np_track.u_request.take;
  assign request_take_index = u_dut.u_np_track.u_request.take_index;
  assign request_active = u_dut.u_np_track.u_request.request_active_q;
  assign request_ended = u_dut.u_np_track.u_request.request_ended_q;
  assign request_pending = u_dut.u_np_track.u_request.request_end_pending_q;
  assign request_commit = u_dut.u_np_track.u_request.commit;
  assign request_done = u_dut.u_np_track.u_request.select_done;
  assign request_data_index = u_dut.u_np_track.u_request.select_data_index;
  assign request_select_end = u_dut.u_np_track.u_request.select_end;
  assign request_end_index = u_dut.u_np_track.u_request.select_end_index;
  assign request_end_valid = u_dut.u_np_track.u_request.end_valid;
  assign request_end_status = u_dut.u_np_track.u_request.end_status;

  always_comb begin
    if (sample) begin
      take_free_a : assert (!(request_take && request_active[request_take_index]));
      done_with_commit_a : assert (!(request_done && !request_commit));
      end_pending_a : assert (!(request_select_end && !request_pending[request_end_index]));
      end_alone_a : assert (!(request_select_end && request_commit));
      end_status_a :
      assert (!(request_end_valid && (request_end_status != CPL_UR) &&
                (request_end_status != CPL_CA)));
    end
  end

  // Splitter ports, as its proof assumes them
  logic split_take;
  logic split_issue;
  logic split_abandon;
  logic split_valid;

  assign split_take = u_dut.u_np_track.u_issue.u_split.take;
  assign split_issue = u_dut.u_np_track.u_issue.u_split.issue;
  assign split_abandon = u_dut.u_np_track.u_issue.u_split.abandon;
  assign split_valid = u_dut.u_np_track.u_issue.u_split.split_valid;

  always_comb begin
    if (sample) begin
      take_idle_a : assert (!(split_take && split_valid));
      issue_valid_a : assert (!((split_issue || split_abandon) && !split_valid));
      issue_alone_a : assert (!(split_issue && split_abandon));
    end
  end

  // Completion buffer ports, as its proof assumes them
  logic job_valid;
  gva_read_job_t job;
  logic job_ready;
  logic release_pulse;
  logic discard;
  logic buffer_held;
  logic held_in_q;

  assign job_valid = u_dut.u_cpl_buf.npt_cpb_job_valid;
  assign job = u_dut.u_cpl_buf.npt_cpb_job;
  assign job_ready = u_dut.u_cpl_buf.cpb_npt_job_ready;
  assign release_pulse = u_dut.u_cpl_buf.npt_cpb_release;
  assign discard = u_dut.u_cpl_buf.npt_cpb_discard;
  assign buffer_held = u_dut.u_cpl_buf.hold_q;

  // Held job taken by the buffer and not yet passed or discarded, as that proof counts it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_in_q <= 1'b0;
    end else if (job_valid && job_ready && job.held && !release_pulse) begin
      held_in_q <= 1'b1;
    end else if (release_pulse || discard) begin
      held_in_q <= 1'b0;
    end
  end

  always_comb begin
    if (sample) begin
      job_status_a :
      assert (!(job_valid && (job.status_only ?
          ((job.status != CPL_UR) && (job.status != CPL_CA)) : (job.status != CPL_SC))));
      job_held_data_a : assert (!(job_valid && job.held && job.status_only));
      job_one_held_a : assert (!(job_valid && held_in_q));
      release_discard_a : assert (!(release_pulse && discard));
      discard_withdraws_a : assert (!(discard && job_valid));
      // A chosen job never overwrites a waiting one, and a discard drops only the held job
      job_kept_a :
      assert (!((request_select_end || u_dut.u_np_track.select_data ||
                 u_dut.u_np_track.prep_pick) && register_valid && !job_ready));
      prep_place_a : assert (!(prep_waits && !((register_valid && register_held) || buffer_held)));
      discard_held_a : assert (!(discard && !((register_valid && register_held) || buffer_held)));
      // Invariants
      held_tracked_a : assert (held_in_q == buffer_held);
      job_register_a :
      assert (!(register_valid && (register_job.status_only ?
          ((register_job.status != CPL_UR) &&
           (register_job.status != CPL_CA)) :
          (register_job.status != CPL_SC))));
      job_register_held_a :
      assert (!(register_held && register_valid &&
                !(prep_waits && !register_job.status_only &&
                  !buffer_held)));
      buffer_held_a : assert (!(buffer_held && !(prep_waits && !register_valid)));
    end
  end

  // Issue and selection rules that the tag-table proof assumes
  logic issue;
  logic reissue;
  logic [1:0] issue_tag;
  logic [1:0] issue_request;
  gva_tag_issue_t issue_fields;
  logic [FormalTags-1:0] tag_free;
  logic prep_pending;
  logic prep_commit;
  logic [1:0] prep_request;

  assign issue = u_dut.u_np_track.issue;
  assign reissue = u_dut.u_np_track.reissue;
  assign issue_tag = u_dut.u_np_track.issue_tag;
  assign issue_request = u_dut.u_np_track.u_issue.issue_request;
  assign issue_fields = u_dut.u_np_track.issue_fields;
  assign tag_free = u_dut.u_np_track.tag_free_vector;
  assign prep_pending = prep_waits;
  assign prep_commit = u_dut.u_np_track.prep_commit;
  assign prep_request = u_dut.u_np_track.u_select.prep_request_q;

  always_comb begin
    if (sample) begin
      issue_free_a : assert (!(issue && !tag_free[issue_tag]));
      hold_free_a : assert (!(walk_hold && !tag_free[walk_hold_tag]));
      issue_alone_tag_a : assert (!(issue && reissue));
      split_attached_open_a :
      assert (!(u_dut.u_np_track.split_issue && !issue_fields.detached &&
                !(request_active[issue_request] && !request_ended[issue_request])));
      prep_alone_a :
      assert (!(prep_pending && (u_dut.u_np_track.select_data || u_dut.u_np_track.prep_pick ||
                                 request_select_end)));
      prep_commit_open_a :
      assert (!(prep_commit && !(request_active[prep_request] && !request_ended[prep_request])));
    end
  end

  // Reach
  always_comb begin
    if (sample) begin
      job_taken_c : cover (job_valid && job_ready && !job.status_only);
      status_taken_c : cover (job_valid && job_ready && job.status_only);
      status_chosen_c : cover (request_select_end);
      abandon_c : cover (split_abandon);
    end
  end

endmodule
