// TX ordering checker

module gva_tx_order_order_sva
  import gva_pkg::*;
// The checker reads only the fields that identify a TLP
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic             clk,
    input logic             rst_n,
    input logic             side_is_host,
    input logic             seal_txo_valid,
    input gva_beat_t        seal_txo_beat,
    input gva_desc_t        seal_txo_desc,
    input logic             txo_seal_ready,
    input logic             npt_txo_valid,
    input gva_desc_t        npt_txo_desc,
    input logic             txo_npt_ready,
    input logic             cpb_txo_valid,
    input gva_beat_t        cpb_txo_beat,
    input gva_cpl_desc_t    cpb_txo_desc,
    input logic             txo_cpb_ready,
    input logic             rxp_txo_cpl_valid,
    input gva_local_cpl_t   rxp_txo_cpl,
    input logic             txo_rxp_cpl_ready,
    input logic             svc_txo_cpl_valid,
    input gva_local_cpl_t   svc_txo_cpl,
    input logic             txo_svc_cpl_ready,
    input logic             svc_txo_irq_valid,
    input gva_irq_t         svc_txo_irq,
    input logic             txo_svc_irq_ready,
    input logic             txo_ctl_valid,
    input gva_beat_t        txo_ctl_beat,
    input logic             ctl_txo_ready,
    input logic             txo_ctl_irq_valid,
    input gva_link_status_t ctl_txo_status,

    // Posted stream after the merge of engine writes on side E
    input logic             merge_valid,
    input gva_beat_t        merge_beat,
    input gva_desc_t        merge_desc,
    input logic             merge_ready,
    input logic             merge_local
);

  typedef struct {
    pnum_t                   pnum;
    logic [ADDR_W-1:12]      page;
    logic [LENGTH_W:0]       start;
    logic [LENGTH_W:0]       finish;
    logic                    dead;
    logic                    flushed;
    logic                    local_write;
    int                      local_index;
  } posted_t;

  typedef struct {
    logic [7:0]  tag;
    logic [31:2] address;
    pnum_t       stamp;
    int          local_need;
  } read_t;

  typedef struct {
    bdf_t                    requester_id;
    logic [7:0]              tag;
    logic [LOWER_ADDR_W-1:0] lower_addr;
    logic [BYTE_COUNT_W-1:0] byte_count;
    pnum_t                   stamp;
    int                      local_need;
  } completion_t;

  posted_t     posted_q[$];
  read_t       read_q[$];
  completion_t completion_q[$];
  pnum_t       arrived_next_q;
  logic        link_q;
  logic        in_open_q;
  logic        final_open_q;
  logic        flush_window_q;
  logic        rxp_held_q;
  logic        svc_held_q;
  pnum_t       irq_stamp_q;
  logic        irq_shown_q;
  logic        link_dropped_q;
  logic        record_wait_q;
  logic        record_lost_q;
  logic        record_follower_lost;
  int          local_entered_q;
  int          cpb_need_q;
  int          np_need_q;
  int          local_before;
  int          irq_need_q;
  int          irq_local_q;
  logic        cpb_seen_q;
  logic        np_seen_q;
  logic        irq_seen_q;

  // Decode the TX header
  logic              out_header;
  logic [31:0]       out_dw0;
  logic [31:0]       out_dw1;
  logic [31:0]       out_dw2;
  logic [31:0]       out_dw3;
  logic              out_wide;
  logic [ADDR_W-1:2] out_address;
  logic              out_posted;
  logic              out_read;
  logic              out_completion;
  logic [LENGTH_W:0] out_length;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_header = rst_n && txo_ctl_valid && ctl_txo_ready && txo_ctl_beat.sop;
  assign out_dw0 = txo_ctl_beat.data[31:0];
  assign out_dw1 = txo_ctl_beat.data[63:32];
  assign out_dw2 = txo_ctl_beat.data[95:64];
  assign out_dw3 = txo_ctl_beat.data[127:96];
  assign out_wide = out_dw0[29];
  assign out_address = out_wide ? {out_dw2, out_dw3[31:2]} : {32'h0, out_dw2[31:2]};
  assign out_posted = out_header && out_dw0[30] && (out_dw0[28:24] == 5'h00);
  assign out_read = out_header && !out_dw0[30] && (out_dw0[28:24] == 5'h00);
  assign out_completion = out_header && (out_dw0[28:24] == 5'h0A);
  assign out_length = (out_dw0[9:0] == '0) ? (LENGTH_W + 1)'(1024) : (LENGTH_W + 1)'(out_dw0[9:0]);

  // Length field with zero meaning 1024 DWs
  function automatic logic [LENGTH_W:0] field_length(logic [LENGTH_W-1:0] length_dw);
    return (length_dw == '0) ? (LENGTH_W + 1)'(1024) : (LENGTH_W + 1)'(length_dw);
  endfunction

  // Check a stamp against the posted TLPs still owed
  function automatic logic stamp_clear(pnum_t stamp);
    if (!pnum_reached(arrived_next_q, stamp)) begin
      return 1'b0;
    end
    foreach (posted_q[index]) begin
      if (!posted_q[index].dead && !posted_q[index].local_write &&
          !pnum_reached(posted_q[index].pnum, stamp)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Check that every engine write entered before a request has left or was flushed
  function automatic logic local_clear(int need);
    foreach (posted_q[index]) begin
      if (posted_q[index].local_write && !posted_q[index].dead &&
          posted_q[index].local_index < need) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Find the stamp of a leaving read
  function automatic logic read_stamp(output pnum_t stamp, output int found, output int need);
    found = -1;
    stamp = '0;
    need = 0;
    foreach (read_q[index]) begin
      if (found < 0 && read_q[index].tag == out_dw1[15:8] &&
          read_q[index].address == out_address[31:2]) begin
        found = index;
        stamp = read_q[index].stamp;
        need  = read_q[index].local_need;
      end
    end
    return found >= 0;
  endfunction

  // Find the stamp of a leaving completion
  function automatic logic completion_stamp(output pnum_t stamp, output int found, output int need);
    found = -1;
    stamp = '0;
    need = 0;
    foreach (completion_q[index]) begin
      if (found < 0 && completion_q[index].requester_id == out_dw2[31:16] &&
          completion_q[index].tag == out_dw2[15:8] &&
          completion_q[index].lower_addr == out_dw2[6:0] &&
          completion_q[index].byte_count == out_dw1[11:0]) begin
        found = index;
        stamp = completion_q[index].stamp;
        need  = completion_q[index].local_need;
      end
    end
    return found >= 0;
  endfunction

  // Results of this cycle
  logic  read_known;
  logic  read_clear;
  logic  completion_known;
  logic  completion_clear;
  logic  posted_first;
  logic  irq_clear;
  int    read_index;
  int    completion_index;
  pnum_t read_stamp_value;
  pnum_t completion_stamp_value;
  int    read_need;
  int    completion_need;
  logic  read_local_clear;
  logic  completion_local_clear;
  logic  irq_local_clear;

  always_comb begin
    read_known = read_stamp(read_stamp_value, read_index, read_need);
    read_clear = !read_known || stamp_clear(read_stamp_value);
    read_local_clear = !read_known || local_clear(read_need);
    completion_known = completion_stamp(completion_stamp_value, completion_index, completion_need);
    completion_clear = !completion_known || stamp_clear(completion_stamp_value);
    completion_local_clear = !completion_known || local_clear(completion_need);
    irq_clear = stamp_clear(irq_stamp_q);
    irq_local_clear = local_clear(irq_local_q);
  end

  // Find the posted TLP of a leaving header
  // A dead TLP can still leave when its header was issued before it died. A TLP flushed by a link
  // drop can do so only as the first header after the drop, because the flush empties everything
  // behind the output register.
  function automatic logic posted_covers(int index);
    return posted_q[index].page == out_address[ADDR_W-1:12] &&
        (LENGTH_W + 1)'(out_address[11:2]) >= posted_q[index].start &&
        (LENGTH_W + 1)'(out_address[11:2]) + out_length <= posted_q[index].finish;
  endfunction

  int posted_match;

  always_comb begin
    posted_first = 1'b0;
    posted_match = -1;
    begin : find_first
      foreach (posted_q[index]) begin
        if (posted_covers(index) && (!posted_q[index].flushed || flush_window_q)) begin
          posted_first = 1'b1;
          posted_match = index;
          disable find_first;
        end
        if (!posted_q[index].dead) begin
          disable find_first;
        end
      end
    end
  end

  // Follow taken TLPs, requests and completions
  // Queue elements are updated in place, so this block mixes assignments.
  /* verilator lint_off BLKSEQ */
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_q.delete();
      read_q.delete();
      completion_q.delete();
      local_entered_q = 0;
      cpb_need_q      <= 0;
      np_need_q       <= 0;
      local_before    = 0;
      irq_need_q      <= 0;
      irq_local_q     <= 0;
      cpb_seen_q      <= 1'b0;
      np_seen_q       <= 1'b0;
      irq_seen_q      <= 1'b0;
      arrived_next_q <= '0;
      link_q         <= 1'b0;
      in_open_q      <= 1'b0;
      final_open_q   <= 1'b0;
      flush_window_q <= 1'b0;
      rxp_held_q     <= 1'b0;
      svc_held_q     <= 1'b0;
      irq_stamp_q    <= '0;
      irq_shown_q    <= 1'b0;
      link_dropped_q <= 1'b0;
      record_wait_q  <= 1'b0;
      record_lost_q  <= 1'b0;
    end else begin
      link_q <= ctl_txo_status.link_up;
      local_before = local_entered_q;
      if (link_q && !ctl_txo_status.link_up) begin
        link_dropped_q <= 1'b1;
      end

      // Flush on link down
      if (!link_q) begin
        final_open_q <= 1'b0;
        foreach (posted_q[index]) begin
          posted_q[index].dead    = 1'b1;
          posted_q[index].flushed = 1'b1;
        end
      end
      if (link_q && !ctl_txo_status.link_up) begin
        flush_window_q <= 1'b1;
      end else if (out_header) begin
        flush_window_q <= 1'b0;
      end

      // Take posted TLPs and markers
      // Record what each request must wait for as it arrives, before this cycle's writes
      if (npt_txo_valid && txo_npt_ready && link_q) begin
        read_q.push_back('{
            tag: npt_txo_desc.hdr.tag,
            address: npt_txo_desc.hdr.address[31:2],
            stamp: npt_txo_desc.pnum,
            local_need: np_seen_q ? np_need_q : local_before
        });
      end
      if (!np_seen_q) np_need_q <= local_before;
      np_seen_q <= npt_txo_valid && !txo_npt_ready;
      if (!cpb_seen_q) cpb_need_q <= local_before;
      cpb_seen_q <= cpb_txo_valid && cpb_txo_beat.sop && !txo_cpb_ready;
      if (!irq_seen_q) irq_need_q <= local_before;
      irq_seen_q <= svc_txo_irq_valid && !txo_svc_irq_ready;

      // On side H the TLP behind one that completes its record is lost with it, when the link was
      // down at any time from that TLP's sop to its own
      record_follower_lost = side_is_host && record_wait_q && (record_lost_q || !link_q);
      if (merge_valid && merge_ready && !in_open_q) begin
        record_wait_q <= side_is_host && !merge_desc.last && !merge_desc.marker;
        record_lost_q <= !link_q;
      end else if (!link_q) begin
        record_lost_q <= 1'b1;
      end

      if (merge_valid && merge_ready) begin
        if (!in_open_q) begin
          if (merge_desc.last) begin
            arrived_next_q <= merge_desc.pnum + 1'b1;
          end
          if (link_q && !record_follower_lost && !merge_desc.marker && !merge_beat.eop) begin
            posted_q.push_back('{
                pnum: merge_desc.pnum,
                page: merge_desc.hdr.address[ADDR_W-1:12],
                start: (LENGTH_W + 1)'(merge_desc.hdr.address[11:2]),
                finish: (LENGTH_W + 1)'(merge_desc.hdr.address[11:2]) +
                    field_length(merge_desc.hdr.length_dw),
                dead: 1'b0,
                flushed: 1'b0,
                local_write: merge_local,
                local_index: local_entered_q
            });
          end
          if (merge_local) begin
            local_entered_q = local_entered_q + 1;
          end
          in_open_q <= !merge_beat.eop;
        end else if (merge_beat.eop) begin
          in_open_q <= 1'b0;
          if (merge_beat.nullify && posted_q.size() != 0) begin
            posted_q[posted_q.size()-1].dead = 1'b1;
          end
        end
      end

      // Retire leaving posted TLPs
      // Entries ahead of the match are dead and never leave. The matched entry leaves with the
      // piece that reaches its end, and it is dropped once that piece has left.
      if (out_posted && posted_first) begin
        for (int index = 0; index < posted_match; index++) begin
          void'(posted_q.pop_front());
        end
        if ((LENGTH_W + 1)'(out_address[11:2]) + out_length == posted_q[0].finish) begin
          if (txo_ctl_beat.eop) begin
            void'(posted_q.pop_front());
          end else begin
            final_open_q <= 1'b1;
          end
        end
      end else if (final_open_q && txo_ctl_valid && ctl_txo_ready && txo_ctl_beat.eop) begin
        final_open_q <= 1'b0;
        if (posted_q.size() != 0) begin
          void'(posted_q.pop_front());
        end
      end

      // Take reads
      if (out_read && read_known) begin
        read_q.delete(read_index);
      end

      // Take completions as they are offered
      if (cpb_txo_valid && txo_cpb_ready && cpb_txo_beat.sop && link_q) begin
        completion_q.push_back('{
            requester_id: cpb_txo_desc.hdr.requester_id,
            tag: cpb_txo_desc.hdr.tag,
            lower_addr: cpb_txo_desc.hdr.lower_addr,
            byte_count: cpb_txo_desc.hdr.byte_count,
            stamp: cpb_txo_desc.stamp,
            local_need: cpb_seen_q ? cpb_need_q : local_before
        });
      end
      if (rxp_txo_cpl_valid && !rxp_held_q && link_q) begin
        completion_q.push_back('{
            requester_id: rxp_txo_cpl.hdr.requester_id,
            tag: rxp_txo_cpl.hdr.tag,
            lower_addr: rxp_txo_cpl.hdr.lower_addr,
            byte_count: rxp_txo_cpl.hdr.byte_count,
            stamp: rxp_txo_cpl.stamp,
            local_need: local_before
        });
      end
      if (svc_txo_cpl_valid && !svc_held_q && link_q) begin
        completion_q.push_back('{
            requester_id: svc_txo_cpl.hdr.requester_id,
            tag: svc_txo_cpl.hdr.tag,
            lower_addr: svc_txo_cpl.hdr.lower_addr,
            byte_count: svc_txo_cpl.hdr.byte_count,
            stamp: svc_txo_cpl.stamp,
            local_need: local_before
        });
      end
      rxp_held_q <= rxp_txo_cpl_valid && !txo_rxp_cpl_ready;
      svc_held_q <= svc_txo_cpl_valid && !txo_svc_cpl_ready;
      if (out_completion && completion_known) begin
        completion_q.delete(completion_index);
      end

      // Take interrupts
      if (svc_txo_irq_valid && txo_svc_irq_ready && link_q) begin
        irq_stamp_q <= svc_txo_irq.stamp;
        irq_local_q <= irq_seen_q ? irq_need_q : local_before;
        irq_shown_q <= 1'b0;
      end else if (txo_ctl_irq_valid) begin
        irq_shown_q <= 1'b1;
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  // Every leaving read and completion is found with its stamp, so that the order checks below
  // cannot pass for want of a stamp. After a link drop a request taken while the link was down can
  // leave unfollowed, so the search is required only until the first drop.
  read_found_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_read && !link_dropped_q |-> read_known)
  else $error("read leaves TX without a request taken from the read tracker");

  completion_found_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_completion && !link_dropped_q |-> completion_known)
  else $error("completion leaves TX without one offered to the orderer");

  // Reads, completions and interrupts wait for earlier posted TLPs
  read_after_posted_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_read |-> read_clear)
  else $error("read leaves TX ahead of an earlier posted TLP");

  completion_after_posted_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_completion |-> completion_clear)
  else $error("completion leaves TX ahead of an earlier posted TLP");

  irq_after_posted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (txo_ctl_irq_valid && !irq_shown_q) |-> irq_clear)
  else $error("interrupt raised ahead of an earlier posted TLP");

  // Reads, completions and interrupts wait for engine writes that entered before them
  read_after_local_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_read |-> read_local_clear)
  else $error("read leaves TX ahead of an earlier engine write");

  completion_after_local_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_completion |-> completion_local_clear)
  else $error("completion leaves TX ahead of an earlier engine write");

  irq_after_local_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (txo_ctl_irq_valid && !irq_shown_q) |-> irq_local_clear)
  else $error("interrupt raised ahead of an earlier engine write");

  // Posted TLPs leave in number order
  posted_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_posted |-> posted_first)
  else $error("posted TLP leaves TX out of number order");

endmodule

bind gva_tx_order gva_tx_order_order_sva u_gva_tx_order_order_sva (
    .*,
    .side_is_host(SIDE_IS_HOST),
    .merge_valid(u_posted.in_valid),
    .merge_beat (u_posted.in_beat),
    .merge_desc (u_posted.in_desc),
    .merge_ready(u_posted.in_ready),
    .merge_local(u_posted.in_local)
);
