// Completion buffer of one direction

module gva_cpl_buf
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Same name as the package size, so that the formal build can shrink it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    /* verilator lint_on VARHIDDEN */
    parameter bit SEALED_READS = 1'b0,
    localparam int unsigned SLOT_W = $clog2(NUM_TAGS)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Line stream from the tracker
    input  logic                                    npt_cpb_write_valid,
    input  gva_line_write_t                         npt_cpb_write,
    // Completions to build
    input  logic                                    npt_cpb_job_valid,
    input  gva_read_job_t                           npt_cpb_job,
    input  gva_read_origin_t                        npt_cpb_origin,
    output logic                                    cpb_npt_job_ready,
    input  logic                                    npt_cpb_release,
    input  logic                                    npt_cpb_discard,
    output logic                                    cpb_npt_write_stall,
    output logic                                    cpb_npt_read_valid,
    output logic             [          SLOT_W-1:0] cpb_npt_read_slot,
    // Completions to the requester
    output logic                                    cpb_txo_valid,
    output gva_beat_t                               cpb_txo_beat,
    output gva_cpl_desc_t                           cpb_txo_desc,
    input  logic                                    txo_cpb_ready,
    // Completions of engine reads to the copy engine
    output logic                                    cpb_copy_valid,
    output gva_beat_t                               cpb_copy_beat,
    output gva_cpl_desc_t                           cpb_copy_desc,
    input  logic                                    copy_cpb_ready,
    // Keystream of sealed slots, read with the line
    output logic                                    cpb_rd_keystream_read,
    output logic             [KEYSTREAM_ADDR_W-1:0] cpb_rd_keystream_addr,
    input  logic             [          DATA_W-1:0] rd_cpb_keystream_data
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = NUM_TAGS * (SLOT_BYTES / DATA_BYTES) / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam string BANK_MACRO = (NUM_TAGS == 32) ? "fakeram_256x128" : "flops";
  localparam int unsigned LANES = DATA_BYTES / 4;

  // Issue stage
  logic                                active_q;
  logic                                header_q;
  // The hold of a job is kept in its own flag from the take on
  /* verilator lint_off UNUSEDSIGNAL */
  gva_read_job_t                       job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  gva_read_origin_t                    origin_q;
  logic             [LINE_INDEX_W-1:0] line_q;
  logic             [LINE_INDEX_W-1:0] last_line;
  logic                                out_free;
  logic                                issue_header;
  logic                                issue_line;
  logic                                finish;
  logic                                take_job;
  logic                                hold_q;
  logic                                out_held_q;
  logic                                prep_line_q;
  logic                                prep_read;
  logic                                prep_show;
  logic                                prep_last;
  logic                                drop;
  logic                                out_take;
  logic             [LINE_INDEX_W-1:0] first_line;
  logic                                read_bank;
  logic                                write_bank;
  logic                                conflict;
  logic                                write_go;
  logic                                hazard_active;
  logic                                hazard_queued;
  logic             [LINE_INDEX_W-1:0] queued_first;
  // Only the line and lane fields of these byte addresses are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [        PAGE_W:0] queued_last_byte;
  logic             [        PAGE_W:0] last_byte;
  /* verilator lint_on UNUSEDSIGNAL */

  // Header fields
  gva_cpl_desc_t                       header_desc;
  logic             [      DATA_W-1:0] header_data;
  // A byte count of 4,096 is sent as zero, so the top bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [        PAGE_W:0] remaining;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [      PAGE_W-1:0] stop_dw_end;

  // Output stage: a header, or a line read into the bank read register. The line fields are
  // kept apart from the header, so a prepared line can wait behind its header.
  logic                                out_valid_q;
  logic                                out_header_q;
  logic                                out_internal_q;
  logic                                line_first_q;
  logic                                line_last_q;
  logic                                line_bank_q;
  logic             [             1:0] line_first_lane_q;
  logic             [             1:0] line_last_lane_q;
  gva_cpl_desc_t                       out_desc_q;
  logic             [      DATA_W-1:0] bank_read_data    [BANKS];
  logic             [      DATA_W-1:0] out_line;
  logic                                line_sealed_q;

  // Hold a write to a line that an earlier occupant of the slot still has to read
  assign queued_first = npt_cpb_job.start[SLOT_OFFSET_W-1:4];
  assign queued_last_byte = npt_cpb_job.stop - 1'b1;
  assign hazard_active = active_q && !job_q.status_only && (npt_cpb_write.slot == job_q.slot) &&
      (npt_cpb_write.line >= line_q) && (npt_cpb_write.line <= last_line);
  assign hazard_queued = npt_cpb_job_valid && !npt_cpb_job.status_only &&
      (npt_cpb_write.slot == npt_cpb_job.slot) && (npt_cpb_write.line >= queued_first) &&
      (npt_cpb_write.line <= queued_last_byte[SLOT_OFFSET_W-1:4]);
  assign cpb_npt_write_stall = npt_cpb_write_valid && (hazard_active || hazard_queued);
  assign write_go = npt_cpb_write_valid && !cpb_npt_write_stall;

  // Banks: even lines in bank 0, odd lines in bank 1
  assign write_bank = npt_cpb_write.line[0];
  assign read_bank = line_q[0];
  assign conflict = write_go && (write_bank == read_bank);

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    logic                   bank_write;
    logic                   bank_read;
    logic [BANK_ADDR_W-1:0] bank_addr;

    assign bank_write = write_go && (write_bank == 1'(bank));
    assign bank_read = (issue_line || prep_read) && (read_bank == 1'(bank));
    assign bank_addr = bank_write ?
        {npt_cpb_write.slot[SLOT_W-1:0], npt_cpb_write.line[LINE_INDEX_W-1:1]} :
        {job_q.slot[SLOT_W-1:0], line_q[LINE_INDEX_W-1:1]};

    gva_ram_sp #(
        .WIDTH(DATA_W),
        .DEPTH(BANK_DEPTH),
        .MACRO(BANK_MACRO)
    ) u_bank (
        .clk       (clk),
        .enable    (bank_write || bank_read),
        .write     (bank_write),
        .addr      (bank_addr),
        .write_data(npt_cpb_write.data),
        .read_data (bank_read_data[bank])
    );
  end

  // Issue: one header token, then one line per cycle, whenever the output is free in the next cycle
  // The bank read register is the output register of a data beat. It holds while the output
  // stalls, because no line is read then and a write leaves it unchanged.
  assign out_take = (cpb_txo_valid && txo_cpb_ready) || (cpb_copy_valid && copy_cpb_ready);
  assign out_free = !out_valid_q || out_take;
  assign last_byte = job_q.stop - 1'b1;
  assign last_line = last_byte[SLOT_OFFSET_W-1:4];
  assign first_line = job_q.start[SLOT_OFFSET_W-1:4];
  assign issue_header = active_q && header_q && out_free && !drop;
  assign issue_line = active_q && !header_q && out_free && !conflict && !prep_line_q && !drop;

  // A job held for its verdict reads its first line behind its waiting header. The line becomes
  // the output beat when the released header leaves, and its keystream is read then, because
  // the keystream of a record is complete only by its verdict.
  assign prep_read = active_q && !header_q && hold_q && out_held_q && !prep_line_q &&
      (line_q == first_line) && !conflict && !drop;
  assign prep_show = out_take && out_header_q && prep_line_q;
  assign prep_last = (first_line == last_line);
  assign drop = npt_cpb_discard && hold_q;

  assign finish = (issue_header && job_q.status_only) || (issue_line && (line_q == last_line)) ||
      (prep_show && prep_last);
  assign take_job = npt_cpb_job_valid && (!active_q || finish);
  assign cpb_npt_job_ready = take_job;

  // Slot being read, which a sealed read must not take
  assign cpb_npt_read_valid = active_q && !job_q.status_only;
  assign cpb_npt_read_slot = job_q.slot[SLOT_W-1:0];

  // Read the keystream of a sealed line in the cycle of its bank read, or of a prepared line as
  // it is shown
  assign cpb_rd_keystream_read = SEALED_READS && (issue_line || prep_show) && job_q.sealed;
  assign cpb_rd_keystream_addr = {job_q.slot, prep_show ? first_line : line_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      header_q    <= 1'b0;
      line_q      <= '0;
      hold_q      <= 1'b0;
      out_held_q  <= 1'b0;
      prep_line_q <= 1'b0;
    end else begin
      if (issue_header) begin
        out_held_q <= hold_q && !npt_cpb_release;
      end else if (npt_cpb_release || drop) begin
        out_held_q <= 1'b0;
      end
      if (issue_header) begin
        header_q <= 1'b0;
      end
      if (issue_line || prep_read) begin
        line_q <= line_q + 1'b1;
      end
      if (prep_read) begin
        prep_line_q <= 1'b1;
      end else if (prep_show) begin
        prep_line_q <= 1'b0;
      end
      if (npt_cpb_release) begin
        hold_q <= 1'b0;
      end
      if (finish) begin
        active_q <= 1'b0;
      end

      // Drop a held job whose read has ended
      if (drop) begin
        active_q    <= 1'b0;
        hold_q      <= 1'b0;
        prep_line_q <= 1'b0;
      end
      if (take_job) begin
        active_q <= 1'b1;
        header_q <= 1'b1;
        line_q   <= npt_cpb_job.start[SLOT_OFFSET_W-1:4];
        hold_q   <= npt_cpb_job.held && !npt_cpb_release;
      end
    end
  end

  // Wide registers load on gated clocks, so they need no hold multiplexer
  logic job_clk;
  logic desc_clk;
  logic line_clk;

  gva_clock_gate u_job_gate (
      .clk        (clk),
      .enable     (take_job),
      .test_enable(1'b0),
      .clk_gated  (job_clk)
  );

  gva_clock_gate u_desc_gate (
      .clk        (clk),
      .enable     (issue_header),
      .test_enable(1'b0),
      .clk_gated  (desc_clk)
  );

  gva_clock_gate u_line_gate (
      .clk        (clk),
      .enable     (issue_line || prep_read),
      .test_enable(1'b0),
      .clk_gated  (line_clk)
  );

  always_ff @(posedge job_clk) begin
    job_q    <= npt_cpb_job;
    origin_q <= npt_cpb_origin;
  end

  // Completion header for the requester
  assign remaining   = origin_q.byte_end - {1'b0, job_q.start};
  assign stop_dw_end = job_q.stop[PAGE_W:2] + PAGE_W'(job_q.stop[1:0] != 2'b00);

  always_comb begin
    header_desc                  = '0;
    header_desc.hdr.status       = job_q.status;
    header_desc.hdr.bcm          = job_q.bcm && job_q.status_only && origin_q.internal;
    header_desc.hdr.byte_count   = remaining[BYTE_COUNT_W-1:0];
    header_desc.hdr.requester_id = origin_q.requester_id;
    header_desc.hdr.tag          = origin_q.tag;
    header_desc.hdr.lower_addr   = job_q.start[LOWER_ADDR_W-1:0];
    header_desc.hdr.tc           = origin_q.tc;
    header_desc.hdr.attr         = origin_q.attr;
    header_desc.hdr.poisoned     = job_q.poisoned && !job_q.status_only;
    header_desc.hdr.with_data    = !job_q.status_only;
    if (!job_q.status_only) begin
      header_desc.hdr.length_dw = LENGTH_W'(stop_dw_end - {2'b00, job_q.start[PAGE_W-1:2]});
    end
    header_desc.stamp = job_q.stamp;
  end

  // Output stage: header or the line read in the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q    <= 1'b0;
      out_header_q   <= 1'b0;
      out_internal_q <= 1'b0;
    end else if (drop && out_held_q) begin
      out_valid_q  <= 1'b0;
      out_header_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q    <= issue_header || issue_line || prep_show;
      out_header_q   <= issue_header;
      out_internal_q <= origin_q.internal;
    end
  end

  always_ff @(posedge desc_clk) begin
    out_desc_q <= header_desc;
  end

  always_ff @(posedge line_clk) begin
    line_bank_q       <= read_bank;
    line_sealed_q     <= SEALED_READS && job_q.sealed;
    line_first_q      <= (line_q == first_line);
    line_last_q       <= (line_q == last_line);
    line_first_lane_q <= job_q.start[3:2];
    line_last_lane_q  <= last_byte[3:2];
  end

  // Decrypt a sealed line, then clear the lanes outside the completion
  always_comb begin
    out_line = bank_read_data[line_bank_q];
    if (SEALED_READS && line_sealed_q) begin
      out_line = out_line ^ rd_cpb_keystream_data;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if ((line_first_q && (2'(lane) < line_first_lane_q)) ||
          (line_last_q && (2'(lane) > line_last_lane_q))) begin
        out_line[32*lane+:32] = '0;
      end
    end
  end

  // Completion to the requester, completer ID filled in downstream; a held header waits. An
  // engine read's completion goes to the copy engine instead.
  assign cpb_txo_valid  = out_valid_q && !out_held_q && !out_internal_q;
  assign cpb_txo_desc   = out_desc_q;
  assign cpb_copy_valid = out_valid_q && !out_held_q && out_internal_q;
  assign cpb_copy_desc  = out_desc_q;
  assign cpb_copy_beat  = cpb_txo_beat;

  always_comb begin
    header_data        = '0;
    header_data[31:24] = cpb_txo_desc.hdr.with_data ? FMT_TYPE_CPLD : FMT_TYPE_CPL;
    header_data[22:20] = cpb_txo_desc.hdr.tc;
    header_data[18]    = cpb_txo_desc.hdr.attr[2];
    header_data[14]    = cpb_txo_desc.hdr.poisoned;
    header_data[13:12] = cpb_txo_desc.hdr.attr[1:0];
    header_data[9:0]   = cpb_txo_desc.hdr.length_dw;
    header_data[47:45] = cpb_txo_desc.hdr.status;
    header_data[44]    = cpb_txo_desc.hdr.bcm;
    header_data[43:32] = cpb_txo_desc.hdr.byte_count;
    header_data[95:80] = cpb_txo_desc.hdr.requester_id;
    header_data[79:72] = cpb_txo_desc.hdr.tag;
    header_data[70:64] = cpb_txo_desc.hdr.lower_addr;
  end

  always_comb begin
    cpb_txo_beat      = '0;
    cpb_txo_beat.sop  = out_header_q;
    cpb_txo_beat.eop  = out_header_q ? !out_desc_q.hdr.with_data : line_last_q;
    cpb_txo_beat.data = out_header_q ? header_data : out_line;
  end

endmodule
