// Final completion proof harness of the read path

module gva_read_dir_formal
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    localparam int unsigned FormalTags = 4,
    localparam int unsigned FormalTagW = $clog2(FormalTags),
    localparam int unsigned FormalRecordBytes = 64,
    // Lower the timeout floor, so that with the tick in every cycle a sub-request times out a few
    // cycles after its issue and the bounded search reaches timeouts
    localparam logic [15:0] FormalTimeoutUs = 16'd2,
    // Cycles from the offer of a read to its final completion in a fair run
    localparam int unsigned LiveBound = 1000
) (
    input logic                                 rxp_npt_valid,
    input gva_desc_t                            rxp_npt_desc,
    input logic                                 txo_npt_ready,
    input logic                                 rxp_cpl_valid,
    input gva_beat_t                            rxp_cpl_beat,
    input gva_cpl_desc_t                        rxp_cpl_desc,
    input logic                                 txo_cpb_ready,
    input gva_link_status_t                     requester_status,
    input gva_link_status_t                     completer_status,
    input pnum_t                                completer_pnum_next,
    input logic                                 svc_npt_tick_us,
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

  localparam int unsigned ReadMaxDw = 8;
  localparam int unsigned BusyLimit = 6;

  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_OFFERED,
    WATCH_TAKEN
  } watch_e;

  // Clock and reset
  // The design gates clocks, so the proof runs on the solver step: the clock
  // toggles every step and every check is made in the low half, where the
  // values are those that the next rising edge samples.
  logic clk;
  logic rst_n;
  logic sample;

  gva_formal_clock u_clock (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign sample = rst_n && !clk;

  // Unit under proof
  logic                                  npt_rxp_ready;
  logic                                  npt_txo_valid;
  gva_desc_t                             npt_txo_desc;
  logic                                  cpl_rxp_ready;
  logic                                  cpb_txo_valid;
  gva_beat_t                             cpb_txo_beat;
  gva_cpl_desc_t                         cpb_txo_desc;
  gva_events_t                           npt_requester_events;
  gva_events_t                           npt_completer_events;
  gva_error_log_t                        npt_completer_error;
  logic                                  npt_rd_record_valid;
  gva_rd_record_t                        npt_rd_record;
  logic                                  npt_rd_line_valid;
  gva_rd_line_t                          npt_rd_line;
  logic                                  npt_rd_result_ready;
  logic                                  npt_rd_release_valid;
  tag_index_t                            npt_rd_release_tag;
  logic                                  cpb_rd_keystream_read;
  logic           [KEYSTREAM_ADDR_W-1:0] cpb_rd_keystream_addr;
  logic                                  txo_npt_sent_valid;
  logic           [                 7:0] txo_npt_sent_tag;

  gva_read_dir #(
      .NUM_TAGS      (FormalTags),
      .RECORD_BYTES  (FormalRecordBytes),
      .SEALED_READS  (1'b1),
      .TIMEOUT_MIN_US(FormalTimeoutUs)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rxp_npt_valid         (rxp_npt_valid),
      .rxp_npt_desc          (rxp_npt_desc),
      .npt_rxp_ready         (npt_rxp_ready),
      .copy_npt_valid        (1'b0),
      .copy_npt_desc         ('0),
      .npt_copy_ready        (),
      .npt_txo_valid         (npt_txo_valid),
      .npt_txo_desc          (npt_txo_desc),
      .txo_npt_ready         (txo_npt_ready),
      .txo_npt_sent_valid    (txo_npt_sent_valid),
      .txo_npt_sent_tag      (txo_npt_sent_tag),
      .txo_npt_held_valid    (1'b0),
      .txo_npt_held_tag      ('0),
      .rxp_cpl_valid         (rxp_cpl_valid),
      .rxp_cpl_beat          (rxp_cpl_beat),
      .rxp_cpl_desc          (rxp_cpl_desc),
      .cpl_rxp_ready         (cpl_rxp_ready),
      .cpb_txo_valid         (cpb_txo_valid),
      .cpb_txo_beat          (cpb_txo_beat),
      .cpb_txo_desc          (cpb_txo_desc),
      .txo_cpb_ready         (txo_cpb_ready),
      .cpb_copy_valid        (),
      .cpb_copy_beat         (),
      .cpb_copy_desc         (),
      .copy_cpb_ready        (1'b0),
      .requester_status      (requester_status),
      .completer_status      (completer_status),
      .completer_pnum_next   (completer_pnum_next),
      .svc_npt_tick_us       (svc_npt_tick_us),
      .svc_npt_timeout_us    (FormalTimeoutUs),
      .npt_requester_events  (npt_requester_events),
      .npt_completer_events  (npt_completer_events),
      .npt_completer_error   (npt_completer_error),
      .metadata_base         (metadata_base),
      .metadata_size_log2    (metadata_size_log2),
      .npt_rd_record_valid   (npt_rd_record_valid),
      .npt_rd_record         (npt_rd_record),
      .rd_npt_record_ready   (rd_npt_record_ready),
      .sea_npt_verify_waiting(sea_npt_verify_waiting),
      .npt_rd_line_valid     (npt_rd_line_valid),
      .npt_rd_line           (npt_rd_line),
      .rd_npt_line_ready     (rd_npt_line_ready),
      .rd_npt_result_valid   (rd_npt_result_valid),
      .rd_npt_result         (rd_npt_result),
      .npt_rd_result_ready   (npt_rd_result_ready),
      .npt_rd_release_valid  (npt_rd_release_valid),
      .npt_rd_release_tag    (npt_rd_release_tag),
      .rd_npt_busy           (rd_npt_busy),
      .cpb_rd_keystream_read (cpb_rd_keystream_read),
      .cpb_rd_keystream_addr (cpb_rd_keystream_addr),
      .rd_cpb_keystream_data (rd_cpb_keystream_data)
  );

  // Watched request
  // One request, picked freely as it is offered, carries tag bit 7 and no
  // other request does. Because the pick is free, the checks cover every
  // request.
  watch_e watch_state_q;
  logic watch_final_q;
  logic watch_excused_q;
  logic watch_sealed_q;
  logic request_held_q;
  gva_desc_t request_desc_q;
  gva_link_status_t requester_q;
  gva_link_status_t completer_q;
  logic cpl_open_q;
  logic [2:0] cpl_beats_q;
  logic [2:0] cpl_expected_q;
  logic [ADDR_W-1:0] metadata_base_q;
  logic [WINDOW_LOG2_W-1:0] metadata_size_log2_q;

  // Completion to the requester
  logic out_fire;
  logic out_watched;
  logic out_final;
  logic [LENGTH_W+2:0] out_room;
  logic [LENGTH_W+2:0] out_bytes;

  assign out_fire = cpb_txo_valid && txo_cpb_ready && cpb_txo_beat.sop;
  assign out_watched = out_fire && cpb_txo_desc.hdr.tag[7];
  // Byte count zero stands for 4096 bytes
  assign out_bytes = (cpb_txo_desc.hdr.byte_count == '0) ? (LENGTH_W + 3)'(4096) :
      (LENGTH_W + 3)'(cpb_txo_desc.hdr.byte_count);
  assign out_room = (LENGTH_W + 3)'({cpb_txo_desc.hdr.length_dw, 2'b00}) -
      (LENGTH_W + 3)'(cpb_txo_desc.hdr.lower_addr[1:0]);
  assign out_final = (cpb_txo_desc.hdr.status != CPL_SC) || (out_bytes <= out_room);

  // Request shape and completion framing
  logic [LENGTH_W:0] request_length;
  logic [LENGTH_W:0] cpl_length;
  logic [2:0] cpl_beats;

  assign request_length = (LENGTH_W + 1)'(rxp_npt_desc.hdr.length_dw);
  assign cpl_length = (LENGTH_W + 1)'(rxp_cpl_desc.hdr.length_dw);
  assign cpl_beats = 3'((4'(rxp_cpl_desc.hdr.lower_addr[3:2]) + 4'(cpl_length) + 4'd3) >> 2);

  // Environment
  always_comb begin
    if (!rst_n) begin
      assume (!rxp_npt_valid);
      assume (!rxp_cpl_valid);
    end
    if (sample) begin
      // Small plain reads, which still split at 256-byte and 64-byte lines
      if (rxp_npt_valid) begin
        assume (rxp_npt_desc.hdr.kind == KIND_MRD);
        assume (!rxp_npt_desc.internal);
        assume (request_length != '0 && request_length <= (LENGTH_W + 1)'(ReadMaxDw));
        assume ((LENGTH_W + 2)'(rxp_npt_desc.hdr.address[11:2]) + (LENGTH_W + 2)'(request_length) <=
            (LENGTH_W + 2)'(1024));
        assume (rxp_npt_desc.hdr.first_be != '0);
        assume ((request_length == (LENGTH_W + 1)'(1)) ? (rxp_npt_desc.hdr.last_be == '0) :
            (rxp_npt_desc.hdr.last_be != '0));
        assume (!rxp_npt_desc.hdr.tag[7] || (watch_state_q == WATCH_IDLE) ||
            ((watch_state_q == WATCH_OFFERED) && request_held_q));
      end

      // A request stays offered until it is taken
      if (request_held_q) begin
        assume (rxp_npt_valid);
        assume (rxp_npt_desc == request_desc_q);
      end

      // Completions from the completer are well framed
      if (rxp_cpl_valid) begin
        assume (rxp_cpl_beat.sop == !cpl_open_q);
      end
      if (rxp_cpl_valid && !cpl_open_q) begin
        assume (rxp_cpl_beat.eop == !rxp_cpl_desc.hdr.with_data);
        assume (!rxp_cpl_desc.hdr.with_data || (cpl_length != '0 &&
            cpl_length <= (LENGTH_W + 1)'(ReadMaxDw)));
      end
      if (rxp_cpl_valid && cpl_open_q) begin
        assume (rxp_cpl_beat.eop == (cpl_beats_q + 1'b1 == cpl_expected_q));
      end

      // Settings stay fixed, links go up and down freely
      assume (requester_status.max_payload == requester_q.max_payload);
      assume (requester_status.max_read_request == requester_q.max_read_request);
      assume (requester_status.bdf == requester_q.bdf);
      assume (completer_status.max_payload == completer_q.max_payload);
      assume (completer_status.max_read_request == completer_q.max_read_request);
      assume (completer_status.bdf == completer_q.bdf);
      assume (requester_status.max_payload <= SIZE_4096);
      assume (completer_status.max_read_request <= SIZE_4096);
      assume (metadata_base == metadata_base_q);
      assume (metadata_size_log2 == metadata_size_log2_q);
      assume (metadata_size_log2 >= WINDOW_LOG2_W'(8));
    end
  end

  // Follow the watched request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_state_q   <= WATCH_IDLE;
      watch_final_q   <= 1'b0;
      watch_excused_q <= 1'b0;
      watch_sealed_q  <= 1'b0;
      request_held_q  <= 1'b0;
      request_desc_q  <= '0;
      cpl_open_q      <= 1'b0;
      cpl_beats_q     <= '0;
      cpl_expected_q  <= '0;
    end else begin
      request_held_q <= rxp_npt_valid && !npt_rxp_ready;
      request_desc_q <= rxp_npt_desc;
      if (rxp_npt_valid && rxp_npt_desc.hdr.tag[7]) begin
        watch_state_q  <= npt_rxp_ready ? WATCH_TAKEN : WATCH_OFFERED;
        watch_sealed_q <= rxp_npt_desc.sealed && (rxp_npt_desc.verdict == VERDICT_SEALED);
      end
      if (out_watched && out_final) begin
        watch_final_q <= 1'b1;
      end

      // A read whose requester link goes down may get nothing
      if (watch_state_q != WATCH_IDLE && !requester_status.link_up) begin
        watch_excused_q <= 1'b1;
      end

      // Frame the completion stream
      if (rxp_cpl_valid && cpl_rxp_ready) begin
        if (!cpl_open_q) begin
          cpl_open_q     <= !rxp_cpl_beat.eop;
          cpl_beats_q    <= '0;
          cpl_expected_q <= cpl_beats;
        end else begin
          cpl_beats_q <= cpl_beats_q + 1'b1;
          if (rxp_cpl_beat.eop) begin
            cpl_open_q <= 1'b0;
          end
        end
      end
    end
  end

  // Settings seen after reset
  logic settings_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_seen_q <= 1'b0;
    end else begin
      settings_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!settings_seen_q) begin
      requester_q <= requester_status;
      completer_q <= completer_status;
      metadata_base_q <= metadata_base;
      metadata_size_log2_q <= metadata_size_log2;
    end
  end

  // Fair runs
  // A free constant picks fair runs, in which the microsecond tick comes in
  // every cycle, TX takes an offer within two cycles, the completer finishes
  // a completion it has started, and the verifier answers without stalling.
  // The liveness check applies to fair runs, and the safety checks to every
  // run.
  logic fair_q;
  logic npt_stalled_q;
  logic cpb_stalled_q;
  logic cpl_gap_q;
  logic record_stalled_q;
  logic line_stalled_q;

  // Hold the free choice
  always_ff @(posedge clk) begin
    fair_q <= fair_q;
  end

  // Completer side TX
  // A sub-request leaves when it is taken with the completer link up, and
  // is reported in the next cycle, as the TX orderer reports it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txo_npt_sent_valid <= 1'b0;
      txo_npt_sent_tag   <= '0;
    end else begin
      txo_npt_sent_valid <= npt_txo_valid && txo_npt_ready && completer_status.link_up;
      txo_npt_sent_tag   <= npt_txo_desc.hdr.tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      npt_stalled_q    <= 1'b0;
      cpb_stalled_q    <= 1'b0;
      cpl_gap_q        <= 1'b0;
      record_stalled_q <= 1'b0;
      line_stalled_q   <= 1'b0;
    end else begin
      npt_stalled_q    <= npt_txo_valid && !txo_npt_ready;
      cpb_stalled_q    <= cpb_txo_valid && !txo_cpb_ready;
      cpl_gap_q        <= cpl_open_q && !rxp_cpl_valid;
      record_stalled_q <= npt_rd_record_valid && !rd_npt_record_ready;
      line_stalled_q   <= npt_rd_line_valid && !rd_npt_line_ready;
    end
  end

  always_comb begin
    if (sample && fair_q) begin
      assume (svc_npt_tick_us);
      assume (!npt_stalled_q || txo_npt_ready);
      assume (!cpb_stalled_q || txo_cpb_ready);
      assume (!cpl_gap_q || rxp_cpl_valid);
      assume (!record_stalled_q || rd_npt_record_ready);
      assume (!line_stalled_q || rd_npt_line_ready);
    end
  end

  // Sealed-read verifier
  // The verifier side is free under the handshake rules of the read tracker.
  // A record may get a pass or a fail at any time after its start, at most
  // once, and the result is held until it is taken or the tag is released.
  // Busy is free but never stays high for more than BusyLimit cycles. Line
  // ready, record ready and the keystream are free.
  logic [FormalTags-1:0] record_open_q;
  logic [FormalTags-1:0] record_lines_q;
  logic record_due;
  logic line_last;
  logic result_held_q;
  gva_rd_result_t result_q;
  logic [2:0] busy_cycles_q[FormalTags];
  logic result_fire;
  logic result_dropped;

  assign result_fire = rd_npt_result_valid && npt_rd_result_ready;
  assign result_dropped = npt_rd_release_valid && (npt_rd_release_tag == rd_npt_result.tag);
  assign line_last = npt_rd_line_valid && rd_npt_line_ready && (npt_rd_line.kind == READ_DATA) &&
      (npt_rd_line.line == '1);
  assign record_due = (record_open_q & record_lines_q) != '0;

  always_comb begin
    if (!rst_n) begin
      assume (!rd_npt_result_valid);
    end
    if (sample) begin
      if (rd_npt_result_valid) begin
        assume (rd_npt_result.tag < tag_index_t'(FormalTags));
        assume (record_open_q[rd_npt_result.tag[FormalTagW-1:0]]);
      end
      if (result_held_q) begin
        assume (rd_npt_result_valid);
        assume (rd_npt_result == result_q);
      end
      for (int tag = 0; tag < FormalTags; tag++) begin
        assume (!rd_npt_busy[tag] || (busy_cycles_q[tag] < 3'(BusyLimit)));
      end

      // In a fair run a record whose last data line is in gets its result
      if (fair_q && record_due) begin
        assume (rd_npt_result_valid);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_open_q  <= '0;
      record_lines_q <= '0;
      result_held_q  <= 1'b0;
      result_q       <= '0;
      for (int tag = 0; tag < FormalTags; tag++) begin
        busy_cycles_q[tag] <= '0;
      end
    end else begin
      result_held_q <= rd_npt_result_valid && !npt_rd_result_ready && !result_dropped;
      result_q      <= rd_npt_result;
      for (int tag = 0; tag < FormalTags; tag++) begin
        if (npt_rd_record_valid && rd_npt_record_ready && (npt_rd_record.tag == tag_index_t'(tag))) begin
          record_open_q[tag]  <= 1'b1;
          record_lines_q[tag] <= 1'b0;
        end else if ((result_fire && (rd_npt_result.tag == tag_index_t'(tag))) ||
                     (npt_rd_release_valid && (npt_rd_release_tag == tag_index_t'(tag)))) begin
          record_open_q[tag]  <= 1'b0;
          record_lines_q[tag] <= 1'b0;
        end else if (line_last && (npt_rd_line.tag == tag_index_t'(tag))) begin
          record_lines_q[tag] <= 1'b1;
        end
        busy_cycles_q[tag] <= rd_npt_busy[tag] ? busy_cycles_q[tag] + 1'b1 : '0;
      end
    end
  end

  // At most one final completion, and none before the request or after the end
  // Once the requester link has gone down, the TX orderer of the requester
  // side drops what the read path sends, so the read is no longer checked.
  always_comb begin
    if (sample) begin
      completion_needs_request_a : assert (!(out_watched && (watch_state_q == WATCH_IDLE)));
      nothing_after_final_a :
      assert (!(out_watched && watch_final_q && !watch_excused_q && requester_status.link_up));
    end
  end

  // Count the cycles of the watched read until its final completion
  localparam int unsigned AgeW = $clog2(LiveBound + 1);

  logic [AgeW-1:0] watch_age_q;
  logic watch_open;

  assign watch_open = (watch_state_q != WATCH_IDLE) && !watch_final_q && !watch_excused_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_age_q <= '0;
    end else if (watch_open && (watch_age_q != AgeW'(LiveBound))) begin
      watch_age_q <= watch_age_q + 1'b1;
    end
  end

  // At least one final completion within the bound in a fair run
  always_comb begin
    if (sample) begin
      final_within_bound_a : assert (!(fair_q && watch_open && (watch_age_q == AgeW'(LiveBound))));
    end
  end

  // Metadata groups never hold every tag
  // A metadata tag that lost its group to a link down still waits for its
  // timeout, so only the tags that still serve a group are counted.
  logic [FormalTagW:0] meta_tags;

  always_comb begin
    meta_tags = '0;
    for (int tag = 0; tag < FormalTags; tag++) begin
      if (u_dut.u_np_track.u_tags.gen_sealed.meta_q[tag] &&
          (u_dut.u_np_track.u_tags.tag_state_q[tag] == 2'd1) &&
          !u_dut.u_np_track.u_tags.tag_detached_q[tag] &&
          !u_dut.u_np_track.u_tags.tag_expired_q[tag]) begin
        meta_tags = meta_tags + 1'b1;
      end
    end
  end

  always_comb begin
    if (sample) begin
      meta_leaves_tag_a : assert (meta_tags < (FormalTagW + 1)'(FormalTags));
    end
  end

  // Events that the bounded search must reach
  logic completer_was_down_q;
  logic watch_entry_q;
  logic [FormalTagW-1:0] watch_request_q;
  logic watch_timed_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completer_was_down_q <= 1'b0;
    end else if (watch_state_q == WATCH_IDLE) begin
      completer_was_down_q <= 1'b0;
    end else if (!completer_status.link_up) begin
      completer_was_down_q <= 1'b1;
    end
  end

  // Note the request entry of the watched read, and a timeout that ends it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_entry_q     <= 1'b0;
      watch_request_q   <= '0;
      watch_timed_out_q <= 1'b0;
    end else begin
      if (u_dut.u_np_track.take_keep && rxp_npt_desc.hdr.tag[7]) begin
        watch_entry_q   <= 1'b1;
        watch_request_q <= u_dut.u_np_track.free_request;
      end
      if (watch_entry_q && u_dut.u_np_track.sweep_fire &&
          (u_dut.u_np_track.sweep_request == watch_request_q)) begin
        watch_timed_out_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (sample) begin
      record_start_c : cover (npt_rd_record_valid && rd_npt_record_ready);
      result_pass_c : cover (result_fire && rd_npt_result.pass);
      sealed_final_c : cover (out_watched && out_final && watch_sealed_q);
      decrypted_final_c :
      cover (out_watched && out_final && watch_sealed_q && (cpb_txo_desc.hdr.status == CPL_SC));
      link_down_final_c :
      cover (out_watched && out_final && completer_was_down_q && (cpb_txo_desc.hdr.status != CPL_SC));
      timeout_c : cover (u_dut.u_np_track.sweep_fire);
      timeout_final_c :
      cover (out_watched && out_final && watch_timed_out_q && (cpb_txo_desc.hdr.status != CPL_SC));
      fair_final_c : cover (fair_q && out_watched && out_final && !watch_excused_q);
    end
  end

endmodule
