// Completion buffer of one direction

module gva_cpl_buf
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Same name as the package size, so that the formal build can shrink it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    /* verilator lint_on VARHIDDEN */
    parameter bit SEALED_READS = 1'b0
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
    output logic                                    cpb_npt_write_stall,
    output logic                                    cpb_npt_read_valid,
    output tag_index_t                              cpb_npt_read_slot,
    // Completions to the requester
    output logic                                    cpb_txo_valid,
    output gva_beat_t                               cpb_txo_beat,
    output gva_cpl_desc_t                           cpb_txo_desc,
    input  logic                                    txo_cpb_ready,
    // Keystream of sealed slots, read with the line
    output logic                                    cpb_rd_keystream_read,
    output logic             [KEYSTREAM_ADDR_W-1:0] cpb_rd_keystream_addr,
    input  logic             [          DATA_W-1:0] rd_cpb_keystream_data
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = NUM_TAGS * (SLOT_BYTES / DATA_BYTES) / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned SLOT_W = $clog2(NUM_TAGS);
  localparam string BANK_MACRO = (NUM_TAGS == 32) ? "fakeram_256x128" : "flops";
  localparam int unsigned LANES = DATA_BYTES / 4;

  // Issue stage
  logic                                active_q;
  logic                                header_q;
  gva_read_job_t                       job_q;
  gva_read_origin_t                    origin_q;
  logic             [LINE_INDEX_W-1:0] line_q;
  logic             [LINE_INDEX_W-1:0] last_line;
  logic                                out_free;
  logic                                issue_header;
  logic                                issue_line;
  logic                                finish;
  logic                                take_job;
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

  // Output stage
  logic                                out_valid_q;
  logic                                out_header_q;
  logic                                out_first_q;
  logic                                out_last_q;
  logic                                out_bank_q;
  logic             [             1:0] out_first_lane_q;
  logic             [             1:0] out_last_lane_q;
  gva_cpl_desc_t                       out_desc_q;
  logic             [      DATA_W-1:0] bank_read_data   [BANKS];
  logic             [      DATA_W-1:0] out_line;
  logic                                out_sealed_q;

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
    assign bank_read = issue_line && (read_bank == 1'(bank));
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
  assign out_free = !out_valid_q || txo_cpb_ready;
  assign last_byte = job_q.stop - 1'b1;
  assign last_line = last_byte[SLOT_OFFSET_W-1:4];
  assign issue_header = active_q && header_q && out_free;
  assign issue_line = active_q && !header_q && out_free && !conflict;
  assign finish = (issue_header && job_q.status_only) || (issue_line && (line_q == last_line));
  assign take_job = npt_cpb_job_valid && (!active_q || finish);
  assign cpb_npt_job_ready = take_job;

  // Slot being read, which a sealed read must not take
  assign cpb_npt_read_valid = active_q && !job_q.status_only;
  assign cpb_npt_read_slot = job_q.slot;

  // Read the keystream of a sealed line in the cycle of its bank read
  assign cpb_rd_keystream_read = SEALED_READS && issue_line && job_q.sealed;
  assign cpb_rd_keystream_addr = {job_q.slot, line_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      header_q <= 1'b0;
      line_q   <= '0;
    end else begin
      if (issue_header) begin
        header_q <= 1'b0;
      end
      if (issue_line) begin
        line_q <= line_q + 1'b1;
      end
      if (finish) begin
        active_q <= 1'b0;
      end
      if (take_job) begin
        active_q <= 1'b1;
        header_q <= 1'b1;
        line_q   <= npt_cpb_job.start[SLOT_OFFSET_W-1:4];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_job) begin
      job_q    <= npt_cpb_job;
      origin_q <= npt_cpb_origin;
    end
  end

  // Completion header for the requester
  assign remaining   = origin_q.byte_end - {1'b0, job_q.start};
  assign stop_dw_end = job_q.stop[PAGE_W:2] + PAGE_W'(job_q.stop[1:0] != 2'b00);

  always_comb begin
    header_desc                  = '0;
    header_desc.hdr.status       = job_q.status;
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
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= issue_header || issue_line;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_header) begin
      out_header_q <= 1'b1;
      out_last_q   <= job_q.status_only;
      out_desc_q   <= header_desc;
    end else if (issue_line) begin
      out_header_q     <= 1'b0;
      out_bank_q       <= read_bank;
      out_sealed_q     <= SEALED_READS && job_q.sealed;
      out_first_q      <= (line_q == job_q.start[SLOT_OFFSET_W-1:4]);
      out_last_q       <= (line_q == last_line);
      out_first_lane_q <= job_q.start[3:2];
      out_last_lane_q  <= last_byte[3:2];
    end
  end

  // Decrypt a sealed line, then clear the lanes outside the completion
  always_comb begin
    out_line = bank_read_data[out_bank_q];
    if (SEALED_READS && out_sealed_q) begin
      out_line = out_line ^ rd_cpb_keystream_data;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if ((out_first_q && (2'(lane) < out_first_lane_q)) ||
          (out_last_q && (2'(lane) > out_last_lane_q))) begin
        out_line[32*lane+:32] = '0;
      end
    end
  end

  // Completion to the requester, completer ID filled in downstream
  assign cpb_txo_valid = out_valid_q;
  assign cpb_txo_desc  = out_desc_q;

  always_comb begin
    header_data        = '0;
    header_data[31:24] = cpb_txo_desc.hdr.with_data ? FMT_TYPE_CPLD : FMT_TYPE_CPL;
    header_data[22:20] = cpb_txo_desc.hdr.tc;
    header_data[18]    = cpb_txo_desc.hdr.attr[2];
    header_data[14]    = cpb_txo_desc.hdr.poisoned;
    header_data[13:12] = cpb_txo_desc.hdr.attr[1:0];
    header_data[9:0]   = cpb_txo_desc.hdr.length_dw;
    header_data[47:45] = cpb_txo_desc.hdr.status;
    header_data[43:32] = cpb_txo_desc.hdr.byte_count;
    header_data[95:80] = cpb_txo_desc.hdr.requester_id;
    header_data[79:72] = cpb_txo_desc.hdr.tag;
    header_data[70:64] = cpb_txo_desc.hdr.lower_addr;
  end

  always_comb begin
    cpb_txo_beat      = '0;
    cpb_txo_beat.sop  = out_header_q;
    cpb_txo_beat.eop  = out_last_q;
    cpb_txo_beat.data = out_header_q ? header_data : out_line;
  end

endmodule
