// Read path final completion checker

module gva_read_dir_final_sva
  import gva_pkg::*;
#(
    // Timeout floor of the read path
    parameter int unsigned TIMEOUT_MIN_US = 50
)
// The checker reads only the fields that name a request and its completions
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    rxp_npt_valid,
    input gva_desc_t               rxp_npt_desc,
    input logic                    npt_rxp_ready,
    input logic                    cpb_txo_valid,
    input gva_beat_t               cpb_txo_beat,
    input gva_cpl_desc_t           cpb_txo_desc,
    input logic                    txo_cpb_ready,
    input logic                    cpb_copy_valid,
    input logic                    copy_cpb_ready,
    input gva_link_status_t        requester_status,
    input logic                    svc_npt_tick_us,
    input logic             [15:0] svc_npt_timeout_us,
    input logic                    copy_npt_valid,
    input gva_desc_t               copy_npt_desc,
    input logic                    npt_copy_ready
);
  /* verilator lint_on UNUSEDSIGNAL */

  // Copy engine reads are told apart by their owner bit
  typedef logic [BDF_W+8:0] request_key_t;

  // A read must end within this many timeout periods of its offer. The
  // formal harness shows about 20 with the shortest timeout and every
  // interface fair, and the bound here counts microsecond ticks, so it does
  // not depend on the tick rate of a testbench.
  localparam int unsigned LIVE_TIMEOUTS = 20;
  localparam int unsigned TIMEOUT_MAX_US = 50000;

  // Requests offered and not yet ended
  bit                          open_q           [request_key_t];
  bit                          excused_q        [request_key_t];
  int unsigned                 age_q            [request_key_t];
  logic                        offer_held_q;
  logic                        copy_held_q;
  request_key_t                copy_key;
  logic                        overdue_q;
  int unsigned                 live_ticks;

  request_key_t                offer_key;
  request_key_t                completion_key;
  logic                        completion_fire;
  logic                        completion_final;
  logic                        completion_known;
  logic         [LENGTH_W+2:0] completion_room;
  logic         [LENGTH_W+2:0] completion_bytes;

  assign offer_key = {rxp_npt_desc.internal, rxp_npt_desc.hdr.requester_id, rxp_npt_desc.hdr.tag};
  assign copy_key = {1'b1, copy_npt_desc.hdr.requester_id, copy_npt_desc.hdr.tag};
  assign completion_key = {cpb_copy_valid, cpb_txo_desc.hdr.requester_id, cpb_txo_desc.hdr.tag};
  // Copy engine completions share the output stage, so their beat and header are the same
  assign completion_fire = rst_n && ((cpb_txo_valid && txo_cpb_ready) ||
      (cpb_copy_valid && copy_cpb_ready)) && cpb_txo_beat.sop;
  // Byte count zero stands for 4096 bytes
  assign completion_bytes = (cpb_txo_desc.hdr.byte_count == '0) ? (LENGTH_W + 3)'(4096) :
      (LENGTH_W + 3)'(cpb_txo_desc.hdr.byte_count);
  assign completion_room = (LENGTH_W + 3)'({cpb_txo_desc.hdr.length_dw, 2'b00}) -
      (LENGTH_W + 3)'(cpb_txo_desc.hdr.lower_addr[1:0]);
  assign completion_final = (cpb_txo_desc.hdr.status != CPL_SC) ||
      (completion_bytes <= completion_room);

  always_comb begin
    completion_known = open_q.exists(completion_key) || excused_q.exists(completion_key);
  end

  // Clamp the timeout as the read path does
  always_comb begin
    if (svc_npt_timeout_us < TIMEOUT_MIN_US) begin
      live_ticks = LIVE_TIMEOUTS * TIMEOUT_MIN_US;
    end else if (svc_npt_timeout_us > TIMEOUT_MAX_US) begin
      live_ticks = LIVE_TIMEOUTS * TIMEOUT_MAX_US;
    end else begin
      live_ticks = LIVE_TIMEOUTS * int'(svc_npt_timeout_us);
    end
  end

  // Open a request when it is first offered, close it at its final completion
  // A read whose requester link goes down may get nothing, and what the read
  // path still sends for it is dropped on TX, so it is no longer checked.
  // A read can be answered before its last sub-request leaves the queue, so
  // the request is opened on offer rather than on the handshake.
  /* verilator lint_off BLKSEQ */
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q.delete();
      excused_q.delete();
      age_q.delete();
      offer_held_q <= 1'b0;
      copy_held_q <= 1'b0;
      overdue_q <= 1'b0;
    end else begin
      offer_held_q <= rxp_npt_valid && !npt_rxp_ready;
      copy_held_q  <= copy_npt_valid && !npt_copy_ready;

      // Age the open reads by microsecond ticks
      if (svc_npt_tick_us) begin
        foreach (age_q[key]) begin
          age_q[key] = age_q[key] + 1;
          if (age_q[key] > live_ticks) begin
            overdue_q <= 1'b1;
          end
        end
      end

      if (completion_fire && completion_final && completion_known) begin
        open_q.delete(completion_key);
        excused_q.delete(completion_key);
        age_q.delete(completion_key);
      end
      if (rxp_npt_valid && !offer_held_q) begin
        open_q[offer_key] = 1'b1;
        age_q[offer_key]  = 0;
        excused_q.delete(offer_key);
      end
      if (copy_npt_valid && !copy_held_q) begin
        open_q[copy_key] = 1'b1;
        age_q[copy_key]  = 0;
        excused_q.delete(copy_key);
      end

      // Excuse the open reads when the requester link goes down
      if (!requester_status.link_up) begin
        foreach (open_q[key]) begin
          excused_q[key] = 1'b1;
        end
        open_q.delete();
        age_q.delete();
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // Every completion belongs to an open request, so none follows the final one
  completion_has_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) completion_fire |-> completion_known)
  else $error("completion to the requester after the final one or without a request");

  // Every read open on a live requester link ends within the bound
  final_within_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) !overdue_q)
  else $error("a read got no final completion within %0d microsecond ticks", live_ticks);

endmodule

bind gva_read_dir gva_read_dir_final_sva #(
    .TIMEOUT_MIN_US(TIMEOUT_MIN_US)
) u_gva_read_dir_final_sva (.*);
