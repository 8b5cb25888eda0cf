// Completion buffer final-completion proof harness

module gva_cpl_buf_final_formal
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    localparam int unsigned FormalTags = 4,
    localparam int unsigned SlotW = $clog2(FormalTags),
    // Cycles a held job waits for its pass or its discard in a fair run
    localparam int unsigned HoldBound = 4,
    // Cycles from the take of a job to its last beat in a fair run, StallBound * StepMax
    localparam int unsigned LiveBound = 238
) (
    input logic                          npt_cpb_write_valid,
    input gva_line_write_t               npt_cpb_write,
    input logic                          npt_cpb_job_valid,
    input gva_read_job_t                 npt_cpb_job,
    input gva_read_origin_t              npt_cpb_origin,
    input logic                          npt_cpb_release,
    input logic                          npt_cpb_discard,
    input logic                          txo_cpb_ready,
    input logic             [DATA_W-1:0] rd_cpb_keystream_data,
    input logic                          watch_pick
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

  // Unit under proof
  logic                      cpb_npt_job_ready;
  logic                      cpb_npt_write_stall;
  logic                      cpb_npt_read_valid;
  logic          [SlotW-1:0] cpb_npt_read_slot;
  logic                      cpb_txo_valid;
  gva_beat_t                 cpb_txo_beat;
  gva_cpl_desc_t             cpb_txo_desc;

  gva_cpl_buf #(
      .NUM_TAGS    (FormalTags),
      .SEALED_READS(1'b1)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .npt_cpb_write_valid  (npt_cpb_write_valid),
      .npt_cpb_write        (npt_cpb_write),
      .npt_cpb_job_valid    (npt_cpb_job_valid),
      .npt_cpb_job          (npt_cpb_job),
      .npt_cpb_origin       (npt_cpb_origin),
      .cpb_npt_job_ready    (cpb_npt_job_ready),
      .npt_cpb_release      (npt_cpb_release),
      .npt_cpb_discard      (npt_cpb_discard),
      .cpb_npt_write_stall  (cpb_npt_write_stall),
      .cpb_npt_read_valid   (cpb_npt_read_valid),
      .cpb_npt_read_slot    (cpb_npt_read_slot),
      .cpb_txo_valid        (cpb_txo_valid),
      .cpb_txo_beat         (cpb_txo_beat),
      .cpb_txo_desc         (cpb_txo_desc),
      .txo_cpb_ready        (txo_cpb_ready),
      .cpb_copy_valid       (),
      .cpb_copy_beat        (),
      .cpb_copy_desc        (),
      .copy_cpb_ready       (1'b0),
      .cpb_rd_keystream_read(),
      .cpb_rd_keystream_addr(),
      .rd_cpb_keystream_data(rd_cpb_keystream_data)
  );

  // Fair runs, picked once by a flop without reset
  logic fair_q;

  always_ff @(posedge clk) begin
    fair_q <= fair_q;
  end

  // Watched job: the first job taken while the pick is set
  typedef enum logic [2:0] {
    WATCH_IDLE,
    WATCH_JOB,
    WATCH_DATA,
    WATCH_DONE,
    WATCH_DROPPED
  } watch_state_e;

  watch_state_e watch_state_q;
  gva_read_job_t watch_job_q;
  gva_read_origin_t watch_origin_q;
  logic watch_held_q;
  logic [LINE_INDEX_W:0] watch_lines_q;
  logic [LINE_INDEX_W:0] watch_line_count;
  logic take;
  logic watch_take;
  logic watch_now;
  logic out_fire;
  logic out_header;
  logic out_watched_header;
  logic out_before_header;
  logic in_watched_q;
  logic out_watched_line;
  logic [PAGE_W:0] watch_last_byte;

  assign take = npt_cpb_job_valid && cpb_npt_job_ready;
  assign watch_now = watch_pick && (watch_state_q == WATCH_IDLE);
  assign watch_take = take && watch_now;
  assign out_fire = cpb_txo_valid && txo_cpb_ready;
  assign out_header = out_fire && cpb_txo_beat.sop;
  assign out_watched_header = out_header && cpb_txo_desc.hdr.tag[7];
  assign out_before_header = out_header && !cpb_txo_desc.hdr.tag[7] && !cpb_txo_desc.hdr.tag[6];
  assign out_watched_line = out_fire && !cpb_txo_beat.sop && in_watched_q;
  assign watch_last_byte = watch_job_q.stop - 1'b1;
  assign watch_line_count = (LINE_INDEX_W + 1)'(watch_last_byte[SLOT_OFFSET_W-1:4]) -
      (LINE_INDEX_W + 1)'(watch_job_q.start[SLOT_OFFSET_W-1:4]) + 1'b1;

  // Mark each offered job in its origin tag: bit 7 on the watched job, bit 6 on later jobs
  always_comb begin
    if (rst_n && npt_cpb_job_valid) begin
      assume (npt_cpb_origin.tag[7] == watch_now);
      assume (npt_cpb_origin.tag[6] == (watch_state_q != WATCH_IDLE));
      // Host completions only
      assume (!npt_cpb_origin.internal);
    end
  end

  // A data job covers bytes of one 256-byte block, below the end of its read
  logic [PAGE_W:0] job_last_byte;

  assign job_last_byte = npt_cpb_job.stop - 1'b1;

  always_comb begin
    if (rst_n && npt_cpb_job_valid && !npt_cpb_job.status_only) begin
      job_in_block_m :
      assume (({1'b0, npt_cpb_job.start} < npt_cpb_job.stop) &&
              ({1'b0, npt_cpb_job.start[PAGE_W-1:SLOT_OFFSET_W]} ==
               job_last_byte[PAGE_W:SLOT_OFFSET_W]) &&
              (npt_cpb_job.stop <= npt_cpb_origin.byte_end));
      job_stop_aligned_m :
      assume ((npt_cpb_job.stop == npt_cpb_origin.byte_end) || (npt_cpb_job.stop[1:0] == 2'b00));
    end
    if (rst_n && npt_cpb_job_valid) begin
      origin_page_m : assume (npt_cpb_origin.byte_end <= (PAGE_W + 1)'(4096));
      job_status_m :
      assume (npt_cpb_job.status_only ?
          ((npt_cpb_job.status == CPL_UR) || (npt_cpb_job.status == CPL_CA)) :
          (npt_cpb_job.status == CPL_SC));
    end
  end

  // Follow the watched job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_state_q <= WATCH_IDLE;
      watch_held_q  <= 1'b0;
      watch_lines_q <= '0;
      in_watched_q  <= 1'b0;
    end else begin
      if (out_fire) begin
        in_watched_q <= cpb_txo_beat.sop ? (cpb_txo_desc.hdr.tag[7] && !cpb_txo_beat.eop) :
            (in_watched_q && !cpb_txo_beat.eop);
      end
      if (out_watched_line) begin
        watch_lines_q <= watch_lines_q + 1'b1;
      end
      if (npt_cpb_release) begin
        watch_held_q <= 1'b0;
      end
      case (watch_state_q)
        WATCH_IDLE: begin
          if (watch_take) begin
            watch_state_q <= WATCH_JOB;
            watch_held_q  <= npt_cpb_job.held && !npt_cpb_release;
          end
        end
        WATCH_JOB: begin
          if (npt_cpb_discard && watch_held_q) begin
            watch_state_q <= WATCH_DROPPED;
          end else if (out_watched_header) begin
            watch_state_q <= cpb_txo_beat.eop ? WATCH_DONE : WATCH_DATA;
          end
        end
        WATCH_DATA: begin
          if (out_watched_line && cpb_txo_beat.eop) begin
            watch_state_q <= WATCH_DONE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (watch_take) begin
      watch_job_q    <= npt_cpb_job;
      watch_origin_q <= npt_cpb_origin;
    end
  end

  // Held jobs as the read tracker hands them
  // One prepared piece waits at a time, nothing else is chosen meanwhile, and a discard
  // withdraws the job from the port.
  logic held_in_q;
  logic [2:0] held_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_in_q  <= 1'b0;
      held_age_q <= '0;
    end else begin
      if (take && npt_cpb_job.held && !npt_cpb_release) begin
        held_in_q <= 1'b1;
      end else if (npt_cpb_release || npt_cpb_discard) begin
        held_in_q <= 1'b0;
      end
      held_age_q <= (held_in_q && !npt_cpb_release && !npt_cpb_discard) ? held_age_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      job_held_data_m :
      assume (!(npt_cpb_job_valid && npt_cpb_job.held && npt_cpb_job.status_only));
      job_one_held_m : assume (!(npt_cpb_job_valid && held_in_q));
      release_discard_m : assume (!(npt_cpb_release && npt_cpb_discard));
      discard_withdraws_m : assume (!(npt_cpb_discard && npt_cpb_job_valid));
    end
  end

  // Fairness: TX never refuses two cycles in a row, a held job gets its pass or discard within
  // HoldBound cycles, and writes in consecutive cycles go to different banks, as the lines of
  // one completion do
  logic ready_q;
  logic write_q;
  logic write_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b1;
      write_q      <= 1'b0;
      write_bank_q <= 1'b0;
    end else begin
      ready_q      <= txo_cpb_ready;
      write_q      <= npt_cpb_write_valid;
      write_bank_q <= npt_cpb_write.line[0];
    end
  end

  always_comb begin
    if (rst_n && fair_q) begin
      assume (ready_q || txo_cpb_ready);
      assume (!(write_q && npt_cpb_write_valid && (write_bank_q == npt_cpb_write.line[0])));
      assume (!(held_in_q && (held_age_q == 3'(HoldBound)) && !npt_cpb_release &&
                !npt_cpb_discard));
    end
  end

  // The watched completion leaves exactly once, whole, and after every earlier job
  logic [PAGE_W:0] watch_remaining;
  logic [PAGE_W-1:0] watch_dw_end;
  logic [LENGTH_W-1:0] watch_length;
  logic [PAGE_W+1:0] out_bytes;
  logic [PAGE_W+1:0] out_room;
  logic out_final;
  logic watch_final;

  assign watch_remaining = watch_origin_q.byte_end - {1'b0, watch_job_q.start};
  assign watch_dw_end = watch_job_q.stop[PAGE_W:2] + PAGE_W'(watch_job_q.stop[1:0] != 2'b00);
  assign watch_length = watch_job_q.status_only ? '0 :
      LENGTH_W'(watch_dw_end - {2'b00, watch_job_q.start[PAGE_W-1:2]});

  // A completion is final when its status is not SC or its byte count fits in its payload
  assign out_bytes = (cpb_txo_desc.hdr.byte_count == '0) ? (PAGE_W + 2)'(4096) :
      (PAGE_W + 2)'(cpb_txo_desc.hdr.byte_count);
  assign out_room = (PAGE_W + 2)'({cpb_txo_desc.hdr.length_dw, 2'b00}) -
      (PAGE_W + 2)'(cpb_txo_desc.hdr.lower_addr[1:0]);
  assign out_final = (cpb_txo_desc.hdr.status != CPL_SC) || (out_bytes <= out_room);
  assign watch_final = watch_job_q.status_only || (watch_job_q.stop == watch_origin_q.byte_end);

  always_comb begin
    if (sample) begin
      header_once_a : assert (!(out_watched_header && (watch_state_q != WATCH_JOB)));
      header_released_a : assert (!(out_watched_header && watch_held_q));
      line_in_watched_a : assert (!(out_watched_line && (watch_state_q != WATCH_DATA)));
      line_count_a :
      assert (!(out_watched_line && cpb_txo_beat.eop &&
                (watch_lines_q + 1'b1 != watch_line_count)));
      line_not_early_a :
      assert (!(out_watched_line && !cpb_txo_beat.eop &&
                (watch_lines_q + 1'b1 >= watch_line_count)));
      earlier_before_a :
      assert (!(out_before_header &&
                ((watch_state_q == WATCH_DATA) || (watch_state_q == WATCH_DONE))));
      final_kind_a : assert (!(out_watched_header && (out_final != watch_final)));
      header_fields_a :
      assert (!(out_watched_header && (
          (cpb_txo_desc.hdr.status != watch_job_q.status) ||
          (cpb_txo_desc.hdr.with_data == watch_job_q.status_only) ||
          (cpb_txo_beat.eop != watch_job_q.status_only) ||
          (cpb_txo_desc.hdr.byte_count != watch_remaining[BYTE_COUNT_W-1:0]) ||
          (cpb_txo_desc.hdr.lower_addr != watch_job_q.start[LOWER_ADDR_W-1:0]) ||
          (cpb_txo_desc.hdr.length_dw != watch_length) ||
          (cpb_txo_desc.hdr.requester_id != watch_origin_q.requester_id) ||
          (cpb_txo_desc.hdr.tag != watch_origin_q.tag) ||
          (cpb_txo_desc.stamp != watch_job_q.stamp))));
    end
  end

  // Induction invariants
  // The marks in the origin tag tell the watched job (bit 7) and the jobs after it (bit 6) in
  // the job register and in a header of the output register.
  logic job_watched;
  logic job_before;
  logic out_head;
  logic out_line_held;
  logic head_watched;
  logic head_before;
  logic [LINE_INDEX_W:0] lines_issued;
  logic [LINE_INDEX_W:0] lines_pending;
  logic [PAGE_W:0] out_remaining;

  assign job_watched = u_dut.active_q && u_dut.origin_q.tag[7];
  assign job_before = u_dut.active_q && !u_dut.origin_q.tag[7] && !u_dut.origin_q.tag[6];
  assign out_head = u_dut.out_valid_q && u_dut.out_header_q;
  assign out_line_held = u_dut.out_valid_q && !u_dut.out_header_q;
  assign head_watched = out_head && u_dut.out_desc_q.hdr.tag[7];
  assign head_before = out_head && !u_dut.out_desc_q.hdr.tag[7] && !u_dut.out_desc_q.hdr.tag[6];
  assign lines_issued = {1'b0, LINE_INDEX_W'(u_dut.line_q - u_dut.first_line)};
  assign lines_pending = watch_lines_q + (LINE_INDEX_W + 1)'(out_line_held) +
      (LINE_INDEX_W + 1)'(u_dut.prep_line_q);
  assign out_remaining = watch_origin_q.byte_end - {1'b0, watch_job_q.start};

  always_comb begin
    if (sample) begin
      // Output and issue stage
      header_valid_a : assert (!(u_dut.out_header_q && !u_dut.out_valid_q));
      // Check that no engine completion is in the buffer, because the engine port is tied off
      job_host_a : assert (!(u_dut.active_q && u_dut.origin_q.internal));
      out_host_a : assert (!(u_dut.out_valid_q && u_dut.out_internal_q));
      held_out_a :
      assert (!(u_dut.out_held_q && !(out_head && u_dut.active_q && !u_dut.header_q &&
                                       u_dut.hold_q &&
                                       (u_dut.out_desc_q.hdr.tag[7] == u_dut.origin_q.tag[7]) &&
                                       (u_dut.out_desc_q.hdr.tag[6] == u_dut.origin_q.tag[6]))));
      hold_job_a : assert (!(u_dut.hold_q && !(u_dut.active_q && !u_dut.job_q.status_only)));
      hold_tracked_a : assert (u_dut.hold_q == held_in_q);
      held_header_a : assert (!(u_dut.hold_q && !u_dut.header_q && !u_dut.out_held_q));
      prep_line_a :
      assert (!(u_dut.prep_line_q && !(u_dut.active_q && !u_dut.header_q && out_head &&
                                        (lines_issued == 1))));
      prep_last_flag_a : assert (!(u_dut.prep_line_q && (u_dut.line_last_q != u_dut.prep_last)));
      line_range_a :
      assert (!(u_dut.active_q && !u_dut.job_q.status_only && !u_dut.prep_line_q &&
                ((u_dut.line_q < u_dut.first_line) || (u_dut.line_q > u_dut.last_line))));
      status_header_a : assert (!(u_dut.active_q && u_dut.job_q.status_only && !u_dut.header_q));
      header_line_a :
      assert (!(u_dut.active_q && u_dut.header_q && (u_dut.line_q != u_dut.first_line)));
      job_block_a :
      assert (!(u_dut.active_q && !u_dut.job_q.status_only &&
                !(({1'b0, u_dut.job_q.start} < u_dut.job_q.stop) &&
                  ({1'b0, u_dut.job_q.start[PAGE_W-1:SLOT_OFFSET_W]} ==
                   u_dut.last_byte[PAGE_W:SLOT_OFFSET_W]))));
      // Where the watched job is
      watch_state_a : assert (watch_state_q <= WATCH_DROPPED);
      idle_clean_a :
      assert (!((watch_state_q == WATCH_IDLE) &&
                ((u_dut.active_q && (u_dut.origin_q.tag[7] || u_dut.origin_q.tag[6])) ||
                 (out_head && (u_dut.out_desc_q.hdr.tag[7] || u_dut.out_desc_q.hdr.tag[6])) ||
                 in_watched_q)));
      job_watched_a :
      assert (!(job_watched && !(((watch_state_q == WATCH_JOB) ||
                                  (watch_state_q == WATCH_DATA)) &&
                                 (u_dut.job_q == watch_job_q) &&
                                 (u_dut.origin_q == watch_origin_q) &&
                                 (u_dut.hold_q == watch_held_q))));
      job_after_a :
      assert (!(u_dut.active_q && !u_dut.origin_q.tag[7] && (watch_state_q != WATCH_IDLE) &&
                !u_dut.origin_q.tag[6]));
      job_waits_header_a :
      assert (!((watch_state_q == WATCH_JOB) && !(job_watched && u_dut.header_q) && !head_watched));
      one_header_a : assert (!(job_watched && u_dut.header_q && head_watched));
      head_watched_a :
      assert (!(head_watched && !((watch_state_q == WATCH_JOB) &&
          (u_dut.out_desc_q.hdr.status == watch_job_q.status) &&
          (u_dut.out_desc_q.hdr.with_data != watch_job_q.status_only) &&
          (u_dut.out_desc_q.hdr.byte_count == out_remaining[BYTE_COUNT_W-1:0]) &&
          (u_dut.out_desc_q.hdr.lower_addr == watch_job_q.start[LOWER_ADDR_W-1:0]) &&
          (u_dut.out_desc_q.hdr.length_dw == watch_length) &&
          (u_dut.out_desc_q.hdr.requester_id == watch_origin_q.requester_id) &&
          (u_dut.out_desc_q.hdr.tag == watch_origin_q.tag) &&
          (u_dut.out_desc_q.stamp == watch_job_q.stamp) &&
          (u_dut.out_held_q == watch_held_q))));
      head_watched_job_a :
      assert (!(head_watched && !watch_job_q.status_only &&
                !(job_watched && !u_dut.header_q && (lines_issued == (LINE_INDEX_W + 1)'(u_dut.prep_line_q)))));
      before_gone_a :
      assert (!(((watch_state_q == WATCH_DATA) || (watch_state_q == WATCH_DONE)) &&
                (job_before || head_before)));
      no_lines_yet_a :
      assert (!(((watch_state_q == WATCH_IDLE) || (watch_state_q == WATCH_JOB)) &&
                (watch_lines_q != '0)));
      data_released_a : assert (!((watch_state_q == WATCH_DATA) && watch_held_q));
      data_lines_left_a :
      assert (!((watch_state_q == WATCH_DATA) && (watch_lines_q >= watch_line_count)));
      data_last_flag_a :
      assert (!((watch_state_q == WATCH_DATA) && out_line_held &&
                (u_dut.line_last_q != (watch_lines_q + 1'b1 == watch_line_count))));
      in_watched_a : assert (in_watched_q == (watch_state_q == WATCH_DATA));
      data_count_a :
      assert (!((watch_state_q == WATCH_DATA) && job_watched && (lines_pending != lines_issued)));
      data_all_issued_a :
      assert (!((watch_state_q == WATCH_DATA) && !job_watched &&
                (watch_lines_q + (LINE_INDEX_W + 1)'(out_line_held) != watch_line_count)));
      data_no_head_a : assert (!((watch_state_q == WATCH_DATA) && out_head));
      done_clean_a :
      assert (!(((watch_state_q == WATCH_DONE) || (watch_state_q == WATCH_DROPPED)) &&
                (job_watched || head_watched)));
      watch_shape_a :
      assert (!((watch_state_q != WATCH_IDLE) && !watch_job_q.status_only &&
                !(({1'b0, watch_job_q.start} < watch_job_q.stop) &&
                  ({1'b0, watch_job_q.start[PAGE_W-1:SLOT_OFFSET_W]} ==
                   watch_last_byte[PAGE_W:SLOT_OFFSET_W]))));
      watch_stop_aligned_a :
      assert (!((watch_state_q != WATCH_IDLE) && !watch_job_q.status_only &&
                (watch_job_q.stop != watch_origin_q.byte_end) &&
                (watch_job_q.stop[1:0] != 2'b00)));
      watch_end_a :
      assert (!((watch_state_q != WATCH_IDLE) &&
                ((watch_origin_q.byte_end > (PAGE_W + 1)'(4096)) ||
                 (!watch_job_q.status_only && (watch_job_q.stop > watch_origin_q.byte_end)))));
      watch_status_a :
      assert (!((watch_state_q != WATCH_IDLE) && (watch_job_q.status_only ?
          ((watch_job_q.status != CPL_UR) && (watch_job_q.status != CPL_CA)) :
          (watch_job_q.status != CPL_SC))));
      watch_held_a : assert (!(watch_held_q && watch_job_q.status_only));
      watch_tag_a : assert (!((watch_state_q != WATCH_IDLE) && !watch_origin_q.tag[7]));
    end
  end

  // Count the cycles of the watched job until its last beat
  // The bound is proven through two counters: the steps of the job (a beat issued into the
  // output register or taken by TX), at most two for each of its 17 beats, and the cycles
  // since its last step, which stay below StallBound. The age is at most
  // StallBound * steps + stall, and the job ends with its last step.
  localparam int unsigned StallBound = 7;
  localparam int unsigned StepMax = 2 * (1 + SLOT_BYTES / DATA_BYTES);
  localparam int unsigned AgeW = $clog2(LiveBound + 1);

  logic [AgeW-1:0] watch_age_q;
  logic [5:0] watch_steps_q;
  logic [3:0] watch_stall_q;
  logic watch_open;
  logic watch_step;
  logic watch_issue;
  logic watch_out;

  assign watch_open  = (watch_state_q == WATCH_JOB) || (watch_state_q == WATCH_DATA);
  assign watch_issue = job_watched && (u_dut.issue_header || u_dut.issue_line || u_dut.prep_read);
  assign watch_out   = out_watched_header || out_watched_line;
  assign watch_step  = watch_issue || watch_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_age_q   <= '0;
      watch_steps_q <= '0;
      watch_stall_q <= '0;
    end else if (watch_open) begin
      if (watch_age_q != AgeW'(LiveBound)) begin
        watch_age_q <= watch_age_q + 1'b1;
      end
      if (watch_step) begin
        watch_steps_q <= watch_steps_q + 6'(watch_issue) + 6'(watch_out);
        watch_stall_q <= '0;
      end else if (watch_stall_q != 4'(StallBound)) begin
        watch_stall_q <= watch_stall_q + 1'b1;
      end
    end
  end

  // Steps made so far, from where the job is
  logic [5:0] steps_expected;

  always_comb begin
    steps_expected = '0;
    if ((watch_state_q == WATCH_JOB) && head_watched) begin
      steps_expected = 6'd1 + (job_watched ? 6'(lines_issued) : 6'd0);
    end else if (watch_state_q == WATCH_DATA) begin
      steps_expected = 6'd2 + 6'(watch_lines_q) +
          (job_watched ? 6'(lines_issued) : 6'(watch_line_count));
    end
  end

  always_comb begin
    if (sample) begin
      leaves_within_bound_a : assert (!(fair_q && watch_open && (watch_age_q == AgeW'(LiveBound))));
      // Invariants of the bound
      stall_bound_a : assert (!(fair_q && watch_open && (watch_stall_q == 4'(StallBound))));
      age_steps_a :
      assert (!(fair_q && watch_open &&
                (32'(watch_age_q) > StallBound * 32'(watch_steps_q) + 32'(watch_stall_q))));
      stall_range_a : assert (!(32'(watch_stall_q) > StallBound));
      held_stall_a :
      assert (!(fair_q && (watch_state_q == WATCH_JOB) && watch_held_q &&
                !(job_watched && u_dut.hold_q && (watch_stall_q <= 4'(held_age_q)))));
      idle_counts_a :
      assert (!((watch_state_q == WATCH_IDLE) &&
                ((watch_age_q != '0) || (watch_steps_q != '0) || (watch_stall_q != '0))));
      steps_exact_a : assert (!(watch_open && (watch_steps_q != steps_expected)));
      steps_max_a : assert (!(watch_open && (32'(watch_steps_q) >= StepMax)));
      held_age_a : assert (!(fair_q && (32'(held_age_q) > HoldBound)));
    end
  end

  // Reach
  always_comb begin
    if (sample) begin
      status_left_c : cover (out_watched_header && watch_job_q.status_only);
      data_left_c : cover ((watch_state_q == WATCH_DATA) && out_watched_line && cpb_txo_beat.eop);
      held_left_c :
      cover ((watch_state_q == WATCH_DATA) && out_watched_line && cpb_txo_beat.eop &&
             watch_job_q.held);
      dropped_c : cover (watch_state_q == WATCH_DROPPED);
      full_slot_c :
      cover ((watch_state_q == WATCH_DATA) && out_watched_line && cpb_txo_beat.eop &&
             (watch_line_count == (LINE_INDEX_W + 1)'(SLOT_BYTES / DATA_BYTES)));
      after_left_c : cover (out_header && cpb_txo_desc.hdr.tag[6] && (watch_state_q == WATCH_DONE));
    end
  end

endmodule
