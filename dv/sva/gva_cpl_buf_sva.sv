// Completion buffer checks

module gva_cpl_buf_sva
  import gva_pkg::*;
  import gva_read_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   npt_cpb_write_valid,
    input gva_line_write_t                        npt_cpb_write,
    input logic                                   npt_cpb_job_valid,
    input gva_read_job_t                          npt_cpb_job,
    input logic                                   cpb_npt_job_ready,
    input logic                                   cpb_npt_write_stall,
    input logic                                   cpb_txo_valid,
    input gva_beat_t                              cpb_txo_beat,
    input gva_cpl_desc_t                          cpb_txo_desc,
    input logic                                   txo_cpb_ready,
    input logic                                   cpb_copy_valid,
    input gva_beat_t                              cpb_copy_beat,
    input gva_cpl_desc_t                          cpb_copy_desc,
    input logic                                   copy_cpb_ready,
    input logic                                   out_valid_q,
    input logic                                   issue_line,
    input logic                                   issue_header,
    input logic                                   prep_read,
    input logic                                   prep_show,
    input logic                                   hold_q,
    input logic                                   out_held_q,
    input logic                                   out_header_q,
    input logic                                   npt_cpb_release,
    input logic                                   npt_cpb_discard,
    input logic            [    LINE_INDEX_W-1:0] first_line,
    input logic            [    LINE_INDEX_W-1:0] last_line,
    input logic                                   write_go,
    input logic                                   write_bank,
    input logic                                   read_bank,
    input logic                                   active_q,
    input logic                                   header_q,
    input gva_read_job_t                          job_q,
    input logic                                   cpb_rd_keystream_read,
    input logic            [KEYSTREAM_ADDR_W-1:0] cpb_rd_keystream_addr,
    input logic            [    LINE_INDEX_W-1:0] line_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic in_packet_q;
  logic [LINE_INDEX_W:0] beats_left_q;

  // Completions leave whole and in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
    end else if (cpb_txo_valid && txo_cpb_ready) begin
      in_packet_q <= !cpb_txo_beat.eop;
    end
  end

  a_out_stable :
  assert property (cpb_txo_valid && !txo_cpb_ready |=> cpb_txo_valid && $stable(
      cpb_txo_beat
  ) && $stable(
      cpb_txo_desc
  ));
  a_out_sop_first :
  assert property (cpb_txo_valid && !in_packet_q |-> cpb_txo_beat.sop);
  a_out_no_sop_inside :
  assert property (cpb_txo_valid && in_packet_q |-> !cpb_txo_beat.sop);
  a_out_no_nullify :
  assert property (cpb_txo_valid |-> !cpb_txo_beat.nullify);
  a_header_only_status :
  assert property (cpb_txo_valid && cpb_txo_beat.sop |->
                   (cpb_txo_desc.hdr.status == CPL_SC) == cpb_txo_desc.hdr.with_data);
  a_header_only_eop :
  assert property (cpb_txo_valid && cpb_txo_beat.sop && !cpb_txo_desc.hdr.with_data |->
                   cpb_txo_beat.eop);

  // A beat is issued only into an output that is free in the next cycle
  a_out_room :
  assert property (issue_header || issue_line |-> !out_valid_q || (cpb_txo_valid && txo_cpb_ready) ||
                   (cpb_copy_valid && copy_cpb_ready));

  // The copy engine output keeps the handshake rules of the requester output, and only a
  // status completion carries the bridge-made abort mark
  logic copy_packet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_packet_q <= 1'b0;
    end else if (cpb_copy_valid && copy_cpb_ready) begin
      copy_packet_q <= !cpb_copy_beat.eop;
    end
  end

  a_copy_stable :
  assert property (cpb_copy_valid && !copy_cpb_ready |=> cpb_copy_valid && $stable(
      cpb_copy_beat
  ) && $stable(
      cpb_copy_desc
  ));
  a_copy_sop_first :
  assert property (cpb_copy_valid && !copy_packet_q |-> cpb_copy_beat.sop);
  a_copy_no_sop_inside :
  assert property (cpb_copy_valid && copy_packet_q |-> !cpb_copy_beat.sop);
  a_copy_bcm_abort :
  assert property (cpb_copy_valid && cpb_copy_beat.sop && cpb_copy_desc.hdr.bcm |->
                   (cpb_copy_desc.hdr.status == CPL_CA) && !cpb_copy_desc.hdr.with_data);
  a_txo_no_bcm :
  assert property (cpb_txo_valid && cpb_txo_beat.sop |-> !cpb_txo_desc.hdr.bcm);

  // A held header stays hidden until its release, and its prepared line waits behind it
  a_held_hidden :
  assert property (out_held_q |-> !cpb_txo_valid && out_valid_q && out_header_q && hold_q);
  a_prep_behind_header :
  assert property (prep_read |-> out_held_q);
  a_release_discard :
  assert property (!(npt_cpb_release && npt_cpb_discard));

  // Job handshake
  // A waiting job holds, except that a prepared job loses its hold at its pass, and is
  // withdrawn when its read ends
  gva_read_job_t job_fixed;

  always_comb begin
    job_fixed      = npt_cpb_job;
    job_fixed.held = 1'b0;
  end

  a_job_stable :
  assert property (npt_cpb_job_valid && !cpb_npt_job_ready |=> (npt_cpb_job_valid && $stable(
      job_fixed
  )) || ($past(
      npt_cpb_job.held
  ) && npt_cpb_discard));
  a_job_hold_once :
  assert property (npt_cpb_job_valid && !cpb_npt_job_ready && !npt_cpb_job.held |=>
                   !npt_cpb_job_valid || !npt_cpb_job.held);
  a_job_in_range :
  assert property (npt_cpb_job_valid && !npt_cpb_job.status_only |->
                   ({1'b0, npt_cpb_job.start} < npt_cpb_job.stop) &&
                   ((npt_cpb_job.stop - {1'b0, npt_cpb_job.start}) <= (PAGE_W + 1)'(SLOT_BYTES)));

  // One bank access per cycle, and a write never races a read of its line
  a_bank_single :
  assert property ((issue_line || prep_read) && write_go |-> write_bank != read_bank);
  // Lines are read inside the job's range
  a_line_in_job :
  assert property (issue_line || prep_read |-> (line_q >= first_line) && (line_q <= last_line));
  a_read_owner :
  assert property (issue_line |-> active_q && !header_q && !job_q.status_only);

  // The keystream of a sealed line is read with the line, at its slot and line
  a_keystream_with_line :
  assert property (cpb_rd_keystream_read |-> job_q.sealed &&
                   ((issue_line && (cpb_rd_keystream_addr == {job_q.slot, line_q})) ||
                    (prep_show && (cpb_rd_keystream_addr == {job_q.slot, first_line}))));
  a_keystream_every_line :
  assert property ((issue_line || prep_show) && job_q.sealed |-> cpb_rd_keystream_read);

endmodule

bind gva_cpl_buf gva_cpl_buf_sva u_cpl_buf_sva (.*);
