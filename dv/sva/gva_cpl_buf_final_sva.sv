// Completion buffer final-completion checks

module gva_cpl_buf_final_sva
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Cycles a released job may wait for its last beat to leave
    parameter int unsigned LEAVE_BOUND = 4096
) (
    input logic             clk,
    input logic             rst_n,
    input logic             npt_cpb_job_valid,
    input gva_read_job_t    npt_cpb_job,
    input gva_read_origin_t npt_cpb_origin,
    input logic             cpb_npt_job_ready,
    input logic             npt_cpb_release,
    input logic             npt_cpb_discard,
    input logic             cpb_txo_valid,
    input gva_beat_t        cpb_txo_beat,
    input gva_cpl_desc_t    cpb_txo_desc,
    input logic             txo_cpb_ready,
    input logic             cpb_copy_valid,
    input logic             copy_cpb_ready,
    input logic             hold_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned QUEUE = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE);
  localparam int unsigned AGE_W = $clog2(LEAVE_BOUND + 1);

  // Jobs as the read tracker hands them
  logic held_in_q;
  logic take;
  logic [PAGE_W:0] job_last_byte;

  assign take = npt_cpb_job_valid && cpb_npt_job_ready;
  assign job_last_byte = npt_cpb_job.stop - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_in_q <= 1'b0;
    end else if (take && npt_cpb_job.held && !npt_cpb_release) begin
      held_in_q <= 1'b1;
    end else if (npt_cpb_release || npt_cpb_discard) begin
      held_in_q <= 1'b0;
    end
  end

  a_job_in_block :
  assert property (npt_cpb_job_valid && !npt_cpb_job.status_only |->
                   ({1'b0, npt_cpb_job.start} < npt_cpb_job.stop) &&
                   ({1'b0, npt_cpb_job.start[PAGE_W-1:SLOT_OFFSET_W]} ==
                    job_last_byte[PAGE_W:SLOT_OFFSET_W]) &&
                   (npt_cpb_job.stop <= npt_cpb_origin.byte_end));
  a_job_stop_aligned :
  assert property (npt_cpb_job_valid && !npt_cpb_job.status_only |->
                   (npt_cpb_job.stop == npt_cpb_origin.byte_end) ||
                   (npt_cpb_job.stop[1:0] == 2'b00));
  a_origin_page :
  assert property (npt_cpb_job_valid |-> npt_cpb_origin.byte_end <= (PAGE_W + 1)'(4096));
  a_job_status :
  assert property (npt_cpb_job_valid |-> (npt_cpb_job.status_only ?
                   ((npt_cpb_job.status == CPL_UR) || (npt_cpb_job.status == CPL_CA)) :
                   (npt_cpb_job.status == CPL_SC)));
  a_job_held_data :
  assert property (npt_cpb_job_valid && npt_cpb_job.held |-> !npt_cpb_job.status_only);
  a_job_one_held :
  assert property (!(npt_cpb_job_valid && held_in_q));
  a_release_or_discard :
  assert property (!(npt_cpb_release && npt_cpb_discard));
  a_discard_held :
  assert property (npt_cpb_discard |-> hold_q || npt_cpb_job.held);
  a_discard_withdraws :
  assert property (!(npt_cpb_discard && npt_cpb_job_valid));

  // Taken jobs in order, with the header each must produce
  typedef struct packed {
    logic                    held;
    logic                    internal;
    logic                    final_job;
    cpl_status_e             status;
    logic                    with_data;
    logic [BYTE_COUNT_W-1:0] byte_count;
    logic [LENGTH_W-1:0]     length_dw;
    logic [LINE_INDEX_W:0]   lines;
    bdf_t                    requester_id;
    logic [7:0]              tag;
    pnum_t                   stamp;
  } expect_t;

  expect_t                  queue_q      [QUEUE];
  logic    [     QUEUE_W:0] count_q;
  expect_t                  taken;
  expect_t                  head;
  logic                     drop;
  logic                     out_fire;
  logic                     out_header;
  logic                     out_final;
  logic    [    PAGE_W+1:0] out_bytes;
  logic    [    PAGE_W+1:0] out_room;
  logic    [      PAGE_W:0] remaining;
  logic    [    PAGE_W-1:0] dw_end;
  logic    [LINE_INDEX_W:0] lines_left_q;
  logic                     in_packet_q;
  logic    [     AGE_W-1:0] age_q;

  assign remaining = npt_cpb_origin.byte_end - {1'b0, npt_cpb_job.start};
  assign dw_end = npt_cpb_job.stop[PAGE_W:2] + PAGE_W'(npt_cpb_job.stop[1:0] != 2'b00);

  always_comb begin
    taken              = '0;
    taken.held         = npt_cpb_job.held && !npt_cpb_release;
    taken.internal     = npt_cpb_origin.internal;
    taken.final_job    = npt_cpb_job.status_only || (npt_cpb_job.stop == npt_cpb_origin.byte_end);
    taken.status       = npt_cpb_job.status;
    taken.with_data    = !npt_cpb_job.status_only;
    taken.byte_count   = remaining[BYTE_COUNT_W-1:0];
    taken.requester_id = npt_cpb_origin.requester_id;
    taken.tag          = npt_cpb_origin.tag;
    taken.stamp        = npt_cpb_job.stamp;
    if (!npt_cpb_job.status_only) begin
      taken.length_dw = LENGTH_W'(dw_end - {2'b00, npt_cpb_job.start[PAGE_W-1:2]});
      taken.lines = (LINE_INDEX_W + 1)'(job_last_byte[SLOT_OFFSET_W-1:4]) -
          (LINE_INDEX_W + 1)'(npt_cpb_job.start[SLOT_OFFSET_W-1:4]) + 1'b1;
    end
  end

  assign head = queue_q[0];
  assign drop = npt_cpb_discard && hold_q;
  // Both outputs share one output register, so they form one stream in job order
  assign out_fire = (cpb_txo_valid && txo_cpb_ready) || (cpb_copy_valid && copy_cpb_ready);
  assign out_header = out_fire && cpb_txo_beat.sop;

  // A completion is final when its status is not SC or its byte count fits in its payload
  assign out_bytes = (cpb_txo_desc.hdr.byte_count == '0) ? (PAGE_W + 2)'(4096) :
      (PAGE_W + 2)'(cpb_txo_desc.hdr.byte_count);
  assign out_room = (PAGE_W + 2)'({cpb_txo_desc.hdr.length_dw, 2'b00}) -
      (PAGE_W + 2)'(cpb_txo_desc.hdr.lower_addr[1:0]);
  assign out_final = (cpb_txo_desc.hdr.status != CPL_SC) || (out_bytes <= out_room);

  // Push at the take, pop at the header, and drop the held job, which is the newest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= '0;
      lines_left_q <= '0;
      in_packet_q  <= 1'b0;
    end else begin
      automatic expect_t next_queue[QUEUE] = queue_q;
      automatic logic [QUEUE_W:0] next_count = count_q;
      if (npt_cpb_release) begin
        for (int i = 0; i < QUEUE; i++) begin
          next_queue[i].held = 1'b0;
        end
      end
      if (drop && (next_count != '0)) begin
        next_count = next_count - 1'b1;
      end
      if (out_header && (next_count != '0)) begin
        for (int i = 0; i < QUEUE - 1; i++) begin
          next_queue[i] = next_queue[i+1];
        end
        next_count = next_count - 1'b1;
      end
      if (take && (next_count != (QUEUE_W + 1)'(QUEUE))) begin
        next_queue[next_count[QUEUE_W-1:0]] = taken;
        next_count = next_count + 1'b1;
      end
      queue_q <= next_queue;
      count_q <= next_count;

      if (out_header) begin
        lines_left_q <= head.lines;
        in_packet_q  <= !cpb_txo_beat.eop;
      end else if (out_fire) begin
        lines_left_q <= lines_left_q - 1'b1;
        in_packet_q  <= !cpb_txo_beat.eop;
      end
    end
  end

  // Cycles the oldest job waits while it is not held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if ((count_q != '0) && !head.held && !out_header) begin
      age_q <= age_q + 1'b1;
    end else begin
      age_q <= '0;
    end
  end

  a_queue_room :
  assert property (take |-> count_q != (QUEUE_W + 1)'(QUEUE));
  a_header_has_job :
  assert property (out_header |-> count_q != '0);
  a_header_released :
  assert property (out_header |-> !head.held);
  a_header_fields :
  assert property (out_header |->
                   (cpb_txo_desc.hdr.status == head.status) &&
                   (cpb_txo_desc.hdr.with_data == head.with_data) &&
                   (cpb_txo_beat.eop == !head.with_data) &&
                   (cpb_txo_desc.hdr.byte_count == head.byte_count) &&
                   (cpb_txo_desc.hdr.length_dw == head.length_dw) &&
                   (cpb_txo_desc.hdr.requester_id == head.requester_id) &&
                   (cpb_txo_desc.hdr.tag == head.tag) &&
                   (cpb_txo_desc.stamp == head.stamp));
  a_final_kind :
  assert property (out_header |-> out_final == head.final_job);
  // Completions of copy engine reads go to the copy engine only, and host completions never do
  a_route :
  assert property (out_header |-> cpb_copy_valid == head.internal);
  a_one_port :
  assert property (!(cpb_txo_valid && cpb_copy_valid));
  a_line_count :
  assert property (out_fire && !cpb_txo_beat.sop |->
                   in_packet_q && (lines_left_q != '0) &&
                   (cpb_txo_beat.eop == (lines_left_q == 1)));
  a_leaves_within_bound :
  assert property (age_q != AGE_W'(LEAVE_BOUND));

endmodule

bind gva_cpl_buf gva_cpl_buf_final_sva u_cpl_buf_final_sva (.*);
