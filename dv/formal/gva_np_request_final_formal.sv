// Request table final-completion proof harness

module gva_np_request_final_formal
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    localparam int unsigned FormalTags = 4,
    localparam int unsigned IndexW = $clog2(FormalTags),
    // Cycles from the take to the last piece or the first end in a fair run
    localparam int unsigned FinishBound = 704,
    // Cycles an ended read waits for its status completion to be chosen in a fair run, which
    // covers a job that waits for the one in the completion buffer to leave
    localparam int unsigned SelectBound = 256,
    // Cycles from the take to the final completion in a fair run
    localparam int unsigned LiveBound = FinishBound + SelectBound + 2
) (
    input logic                     take,
    input logic        [IndexW-1:0] take_index,
    input gva_desc_t                take_desc,
    input logic        [PAGE_W-1:0] take_byte_start,
    input logic        [  PAGE_W:0] take_byte_end,
    input logic                     data_valid,
    input logic        [IndexW-1:0] data_index,
    input pnum_t                    data_stamp,
    input logic                     end_valid,
    input logic        [IndexW-1:0] end_index,
    input cpl_status_e              end_status,
    input logic                     select_data,
    input logic                     commit,
    input logic        [IndexW-1:0] select_data_index,
    input logic                     select_done,
    input logic                     sent_valid,
    input logic        [IndexW-1:0] sent_index,
    input logic        [PAGE_W-1:0] sent_stop,
    input logic                     select_end,
    input logic        [IndexW-1:0] select_end_index,
    input logic                     completer_down,
    input logic                     requester_down,
    input logic                     watch_pick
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
  logic [FormalTags-1:0] request_active_q;
  logic [FormalTags-1:0] request_ended_q;
  logic [FormalTags-1:0] request_end_pending_q;
  logic [FormalTags-1:0] request_internal_q;
  cpl_status_e end_job_status;

  gva_np_request #(
      .NUM_TAGS(FormalTags)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .take                 (take),
      .take_index           (take_index),
      .take_desc            (take_desc),
      .take_byte_start      (take_byte_start),
      .take_byte_end        (take_byte_end),
      .data_valid           (data_valid),
      .data_index           (data_index),
      .data_stamp           (data_stamp),
      .end_valid            (end_valid),
      .end_index            (end_index),
      .end_status           (end_status),
      .end_bridge           (1'b0),
      .select_data          (select_data),
      .commit               (commit),
      .select_data_index    (select_data_index),
      .select_done          (select_done),
      .sent_valid           (sent_valid),
      .sent_index           (sent_index),
      .sent_stop            (sent_stop),
      .select_end           (select_end),
      .select_end_index     (select_end_index),
      .completer_down       (completer_down),
      .requester_down       (requester_down),
      .request_active_q     (request_active_q),
      .request_ended_q      (request_ended_q),
      .request_end_pending_q(request_end_pending_q),
      .request_internal_q   (request_internal_q),
      .end_job_status       (end_job_status),
      .end_job_bcm          (),
      .end_job_start        (),
      .data_job_stamp       (),
      .origin               ()
  );

  // Host reads only
  always_comb begin
    if (rst_n && take) begin
      assume (!take_desc.internal);
    end
  end

  // Neighbours as the read tracker connects them
  // A read is taken into a free entry, a piece is committed only for an open read, the last
  // piece only with its commit, a status completion only for a read whose end waits, never in
  // the cycle of a commit, and an end carries UR or CA.
  always_comb begin
    if (rst_n) begin
      take_free_m : assume (!(take && request_active_q[take_index]));
      commit_open_m :
      assume (!(commit && !(request_active_q[select_data_index] &&
                            !request_ended_q[select_data_index])));
      done_with_commit_m : assume (!(select_done && !commit));
      end_pending_m : assume (!(select_end && !request_end_pending_q[select_end_index]));
      end_alone_m : assume (!(select_end && commit));
      end_status_m : assume (!(end_valid && (end_status != CPL_UR) && (end_status != CPL_CA)));
    end
  end

  // Reference of each entry: open from its take to its final completion or a requester link
  // down, ended by the first error, abort or completer link down that is not in the cycle of
  // its last piece, with the status of that end
  logic [FormalTags-1:0] open_q;
  logic [FormalTags-1:0] ended_q;
  logic [FormalTags-1:0] ur_q;
  logic [FormalTags-1:0] final_data;
  logic [FormalTags-1:0] final_status;
  logic [FormalTags-1:0] end_now;

  always_comb begin
    for (int r = 0; r < FormalTags; r++) begin
      final_data[r] = commit && select_done && (select_data_index == IndexW'(r));
      final_status[r] = select_end && (select_end_index == IndexW'(r));
      end_now[r] = open_q[r] && !ended_q[r] && !final_data[r] &&
          ((end_valid && (end_index == IndexW'(r))) || completer_down);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= '0;
      ended_q <= '0;
      ur_q    <= '0;
    end else begin
      for (int r = 0; r < FormalTags; r++) begin
        if (take && (take_index == IndexW'(r))) begin
          open_q[r]  <= 1'b1;
          ended_q[r] <= 1'b0;
        end else if (requester_down || final_data[r] || final_status[r]) begin
          open_q[r] <= 1'b0;
        end else if (end_now[r]) begin
          ended_q[r] <= 1'b1;
          ur_q[r]    <= !completer_down && (end_status == CPL_UR);
        end
      end
    end
  end

  // Exactly one final completion: none outside an open read, a status completion only after
  // its end and with the status of its first end, and no data completion after an end
  for (genvar r = 0; r < FormalTags; r++) begin : gen_entry
    always_comb begin
      if (sample) begin
        final_open_a : assert (!((final_data[r] || final_status[r]) && !open_q[r]));
        status_after_end_a : assert (!(final_status[r] && !ended_q[r]));
        status_first_end_a :
        assert (!(final_status[r] && (end_job_status != (ur_q[r] ? CPL_UR : CPL_CA))));
        data_before_end_a : assert (!(final_data[r] && ended_q[r]));
        // The table's own state
        active_open_a : assert (request_active_q[r] == open_q[r]);
        ended_flag_a : assert (!(open_q[r] && (request_ended_q[r] != ended_q[r])));
        pending_ended_a : assert (request_end_pending_q[r] == (open_q[r] && ended_q[r]));
        status_kept_a : assert (!(open_q[r] && ended_q[r] && (u_dut.end_ur_q[r] != ur_q[r])));
        // Only host reads are taken, so no entry is exempt from a requester link down
        host_entry_a : assert (!request_internal_q[r]);
      end
    end
  end

  // The same rules in the form the neighbours' proofs can assume: an entry opens only by its
  // take and closes only by its final completion or a requester link down, and its end flag
  // rises only by an end or a completer link down while it is open
  logic [FormalTags-1:0] active_prev_q;
  logic [FormalTags-1:0] ended_prev_q;
  logic [FormalTags-1:0] open_by_q;
  logic [FormalTags-1:0] close_by_q;
  logic [FormalTags-1:0] end_by_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_prev_q <= '0;
      ended_prev_q  <= '0;
      open_by_q     <= '0;
      close_by_q    <= '0;
      end_by_q      <= '0;
    end else begin
      active_prev_q <= request_active_q;
      ended_prev_q  <= request_ended_q;
      for (int r = 0; r < FormalTags; r++) begin
        open_by_q[r] <= take && (take_index == IndexW'(r));
        close_by_q[r] <= final_data[r] || final_status[r] || requester_down;
        end_by_q[r] <= request_active_q[r] &&
            ((end_valid && (end_index == IndexW'(r))) || completer_down);
      end
    end
  end

  for (genvar r = 0; r < FormalTags; r++) begin : gen_edge
    always_comb begin
      if (sample) begin
        active_rise_a : assert (!(request_active_q[r] && !active_prev_q[r] && !open_by_q[r]));
        active_fall_a : assert (!(!request_active_q[r] && active_prev_q[r] && !close_by_q[r]));
        ended_rise_a : assert (!(request_ended_q[r] && !ended_prev_q[r] && !end_by_q[r]));
        ended_kept_a :
        assert (!(!request_ended_q[r] && ended_prev_q[r] && request_active_q[r] && !open_by_q[r]));
      end
    end
  end

  // Watched read, taken while the pick is set
  logic watch_q;
  logic watch_done_q;
  logic [IndexW-1:0] watch_index_q;
  logic watch_open;
  logic watch_ended;
  logic watch_finish;
  logic watch_end_in;

  assign watch_open   = watch_q && !watch_done_q && open_q[watch_index_q];
  assign watch_ended  = watch_open && ended_q[watch_index_q];
  assign watch_finish = final_data[watch_index_q];
  assign watch_end_in = completer_down || (end_valid && (end_index == watch_index_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q       <= 1'b0;
      watch_done_q  <= 1'b0;
      watch_index_q <= '0;
    end else if (take && watch_pick && !watch_q) begin
      watch_q       <= 1'b1;
      watch_index_q <= take_index;
    end else if (watch_open &&
                 (requester_down || watch_finish || final_status[watch_index_q])) begin
      watch_done_q <= 1'b1;
    end
  end

  // Fair runs, picked once by a flop without reset
  logic fair_q;

  always_ff @(posedge clk) begin
    fair_q <= fair_q;
  end

  // Age of the watched read, and cycles its end has waited
  localparam int unsigned AgeW = $clog2(LiveBound + 1);

  logic [AgeW-1:0] watch_age_q;
  logic [AgeW-1:0] wait_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_age_q <= '0;
      wait_age_q  <= '0;
    end else begin
      if (watch_open && (watch_age_q != AgeW'(LiveBound))) begin
        watch_age_q <= watch_age_q + 1'b1;
      end
      if (watch_ended && (wait_age_q != AgeW'(LiveBound))) begin
        wait_age_q <= wait_age_q + 1'b1;
      end
    end
  end

  // Fairness: the tag table ends the last piece, or an end arrives, within FinishBound cycles
  // of the take, and an ended read is chosen for its status completion within SelectBound
  // cycles
  always_comb begin
    if (rst_n && fair_q) begin
      finish_fair_m :
      assume (!(watch_open && !ended_q[watch_index_q] && (watch_age_q >= AgeW'(FinishBound)) &&
                !watch_finish && !watch_end_in && !requester_down));
      select_fair_m :
      assume (!(watch_ended && (wait_age_q >= AgeW'(SelectBound)) &&
                !final_status[watch_index_q] && !requester_down));
    end
  end

  // At least one final completion within the bound in a fair run
  always_comb begin
    if (sample) begin
      final_within_bound_a : assert (!(fair_q && watch_open && (watch_age_q == AgeW'(LiveBound))));
      // Invariants of the bound
      finish_age_a :
      assert (!(fair_q && watch_open && !ended_q[watch_index_q] &&
                (watch_age_q > AgeW'(FinishBound))));
      wait_age_a :
      assert (!(fair_q && watch_ended &&
                ((wait_age_q > AgeW'(SelectBound)) ||
                 (32'(watch_age_q) > FinishBound + 32'(wait_age_q) + 1))));
      wait_idle_a :
      assert (!(!(watch_q && (watch_done_q || ended_q[watch_index_q])) && (wait_age_q != '0)));
      age_idle_a : assert (!(!watch_q && (watch_age_q != '0)));
      watch_taken_a : assert (!(watch_q && !watch_done_q && !open_q[watch_index_q]));
    end
  end

  // Reach
  always_comb begin
    if (sample) begin
      data_final_c : cover (watch_open && watch_finish);
      status_final_c : cover (watch_open && final_status[watch_index_q]);
      ur_final_c : cover (watch_open && final_status[watch_index_q] && (end_job_status == CPL_UR));
      late_end_c : cover (watch_open && watch_finish && watch_end_in);
      fair_final_c :
      cover (fair_q && watch_open && final_status[watch_index_q] && (wait_age_q > AgeW'(8)));
    end
  end

endmodule
