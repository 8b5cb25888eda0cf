// Completion intake and header check

module gva_np_intake
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    // Same name as the package size, so that the formal build can shrink it
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1,
    localparam type tag_t = logic [INDEX_W-1:0]
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                ready,
    input  bdf_t                                own_bdf,
    // Completions from the completer side
    input  logic                                rxp_cpl_valid,
    // Nullify is not used on receive streams
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_beat_t                           rxp_cpl_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gva_cpl_desc_t                       rxp_cpl_desc,
    output logic                                cpl_rxp_ready,
    // Line stream into the completion store
    output logic                                npt_cpb_write_valid,
    output gva_line_write_t                     npt_cpb_write,
    input  logic                                cpb_npt_write_stall,
    // Byte range of a new sub-request
    input  logic                                issue,
    input  tag_t                                issue_tag,
    input  logic            [SLOT_OFFSET_W-1:0] issue_start,
    input  logic            [  SLOT_OFFSET_W:0] issue_stop,
    // Tag lookups, at the header and at the check
    output logic                                intake_read,
    output tag_t                                intake_tag,
    input  logic                                intake_open,
    output tag_t                                cpl_tag,
    input  logic                                cpl_live,
    input  tag_gen_t                            cpl_gen,
    input  logic                                cpl_started,
    // Check result
    output logic                                cpl_accept_data,
    output logic                                cpl_accept_error,
    output logic                                cpl_unexpected,
    output logic                                cpl_abort,
    output pnum_t                               cpl_stamp,
    output logic            [              1:0] cpl_poison,
    output logic            [              1:0] cpl_poison_all,
    output logic            [       DATA_W-1:0] check_header,
    // Data written
    output logic                                write_commit,
    output tag_t                                write_slot,
    output tag_gen_t                            write_gen,
    output logic                                write_half,
    output logic                                write_final
);

  localparam logic [SLOT_OFFSET_W:0] HALF = (SLOT_OFFSET_W + 1)'(SLOT_BYTES / 2);
  localparam string RANGE_MACRO = (NUM_TAGS == 32) ? "fakeregfile_32x46" : "flops";

  // Byte range of a sub-request, read back when its completion header arrives
  typedef struct packed {
    logic [SLOT_OFFSET_W-1:0] start;
    logic [SLOT_OFFSET_W:0]   stop;
  } range_entry_t;

  // Next expected byte and the halves poisoned so far, written by each accepted completion
  typedef struct packed {
    logic [1:0]             poison;
    logic [SLOT_OFFSET_W:0] next;
  } next_entry_t;

  logic                               cpl_fire;
  logic                               intake_header;
  logic                               data_beat;
  logic                               check_valid_q;
  logic                               cpl_header;
  logic                               check_open_q;
  logic                               check_eop_q;
  gva_cpl_desc_t                      check_desc_q;
  logic            [      DATA_W-1:0] check_header_q;
  range_entry_t                       range_write_data;
  range_entry_t                       range_read_data;
  next_entry_t                        next_read_data;
  next_entry_t                        next_write_data;
  logic                               next_forward_q;
  next_entry_t                        next_forward_value_q;
  logic            [ SLOT_OFFSET_W:0] check_next;
  logic            [             1:0] check_poison;
  logic                               match_data;
  logic                               match_error;
  logic            [ SLOT_OFFSET_W:0] match_next_after;
  logic                               context_write_q;
  tag_t                               context_slot_q;
  tag_gen_t                           context_gen_q;
  logic            [LINE_INDEX_W-1:0] context_line_q;
  logic            [ SLOT_OFFSET_W:0] context_next_q;
  logic                               context_final_q;
  logic                               context_write;
  tag_t                               context_slot;
  tag_gen_t                           context_gen;
  logic            [LINE_INDEX_W-1:0] context_line;
  logic            [ SLOT_OFFSET_W:0] context_next;
  logic                               context_final;
  logic                               write_valid_q;
  logic                               write_hold;
  logic                               write_clk;
  gva_line_write_t                    write_q;
  logic                               write_commit_q;
  tag_gen_t                           write_gen_q;
  logic            [ SLOT_OFFSET_W:0] write_next_q;
  logic                               write_final_q;

  // Read the range and pointer of the tag with the header
  assign cpl_fire = rxp_cpl_valid && cpl_rxp_ready;
  assign intake_header = cpl_fire && rxp_cpl_beat.sop;
  assign intake_read = intake_header;
  assign intake_tag = rxp_cpl_desc.hdr.tag[INDEX_W-1:0];
  assign data_beat = cpl_fire && !rxp_cpl_beat.sop;

  assign range_write_data = '{start: issue_start, stop: issue_stop};

  gva_ram_1r1w #(
      .WIDTH($bits(range_entry_t)),
      .DEPTH(NUM_TAGS),
      .MACRO(RANGE_MACRO)
  ) u_range (
      .clk         (clk),
      .write_enable(issue),
      .write_addr  (issue_tag[INDEX_W-1:0]),
      .write_data  (range_write_data),
      .read_enable (intake_header),
      .read_addr   (intake_tag[INDEX_W-1:0]),
      .read_data   (range_read_data)
  );

  assign next_write_data = '{poison: cpl_poison_all, next: match_next_after};

  gva_ram_1r1w #(
      .WIDTH($bits(next_entry_t)),
      .DEPTH(NUM_TAGS),
      .MACRO(RANGE_MACRO)
  ) u_next (
      .clk         (clk),
      .write_enable(cpl_accept_data),
      .write_addr  (cpl_tag[INDEX_W-1:0]),
      .write_data  (next_write_data),
      .read_enable (intake_header),
      .read_addr   (intake_tag[INDEX_W-1:0]),
      .read_data   (next_read_data)
  );

  // Header stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q  <= 1'b0;
      check_open_q   <= 1'b0;
      next_forward_q <= 1'b0;
    end else begin
      check_valid_q  <= intake_header;
      check_open_q   <= intake_open;
      next_forward_q <= intake_header && cpl_accept_data && (intake_tag == cpl_tag);
    end
  end

  always_ff @(posedge clk) begin
    check_eop_q          <= rxp_cpl_beat.eop;
    check_desc_q         <= rxp_cpl_desc;
    check_header_q       <= rxp_cpl_beat.data;
    next_forward_value_q <= next_write_data;
  end

  // Completion header check, in the cycle after the header
  // A tag must be open in both cycles, so a tag issued again under the header is never matched.
  assign cpl_header = check_valid_q;
  assign cpl_tag = check_desc_q.hdr.tag[INDEX_W-1:0];

  // Take the pointer being written by the previous header, or the start before any data
  always_comb begin
    if (!cpl_started) begin
      check_next   = {1'b0, range_read_data.start};
      check_poison = 2'b00;
    end else if (next_forward_q) begin
      check_next   = next_forward_value_q.next;
      check_poison = next_forward_value_q.poison;
    end else begin
      check_next   = next_read_data.next;
      check_poison = next_read_data.poison;
    end
  end

  gva_np_match #(
      .NUM_TAGS(NUM_TAGS)
  ) u_match (
      .header     (check_desc_q.hdr),
      .own_bdf    (own_bdf),
      .tag_open   (check_open_q && cpl_live),
      .tag_gen    (cpl_gen),
      .tag_next   (check_next),
      .tag_stop   (range_read_data.stop),
      .match_data (match_data),
      .match_error(match_error),
      .next_after (match_next_after)
  );

  assign cpl_accept_data = cpl_header && match_data;
  assign cpl_accept_error = cpl_header && match_error;
  assign cpl_unexpected = cpl_header && !match_data && !match_error;
  assign cpl_abort = (check_desc_q.hdr.status == CPL_CA);
  assign cpl_stamp = check_desc_q.stamp;
  assign cpl_poison = check_desc_q.hdr.poisoned ?
      {match_next_after > HALF, check_next < HALF} : 2'b00;
  assign cpl_poison_all = check_poison | cpl_poison;
  assign check_header = check_header_q;
  assign write_hold = write_valid_q && cpb_npt_write_stall;
  assign cpl_rxp_ready = ready && !write_hold;

  // Track the completion being received
  // The first data beat can be taken in the cycle of the check, so the check result is used as it is.
  always_comb begin
    if (cpl_header) begin
      context_write = cpl_accept_data && !check_eop_q;
      context_slot  = cpl_tag;
      context_gen   = cpl_gen;
      context_line  = check_next[SLOT_OFFSET_W-1:4];
      context_next  = match_next_after;
      context_final = (match_next_after == range_read_data.stop);
    end else begin
      context_write = context_write_q;
      context_slot  = context_slot_q;
      context_gen   = context_gen_q;
      context_line  = context_line_q;
      context_next  = context_next_q;
      context_final = context_final_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_write_q <= 1'b0;
      context_slot_q  <= '0;
      context_gen_q   <= '0;
      context_line_q  <= '0;
      context_next_q  <= '0;
      context_final_q <= 1'b0;
    end else if (cpl_header || data_beat) begin
      context_write_q <= context_write && !(data_beat && rxp_cpl_beat.eop);
      context_slot_q  <= context_slot;
      context_gen_q   <= context_gen;
      context_line_q  <= context_line + LINE_INDEX_W'(data_beat);
      context_next_q  <= context_next;
      context_final_q <= context_final;
    end
  end

  // Line write stage, held while the buffer stalls it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q  <= 1'b0;
      write_commit_q <= 1'b0;
    end else if (!write_hold) begin
      write_valid_q  <= data_beat && context_write;
      write_commit_q <= data_beat && context_write && rxp_cpl_beat.eop;
    end
  end

  // Gate the clock of the line register, loaded by every data beat
  gva_clock_gate u_write_gate (
      .clk        (clk),
      .enable     (data_beat),
      .test_enable(1'b0),
      .clk_gated  (write_clk)
  );

  // No beat is taken while the stage is held, so every data beat may load it
  always_ff @(posedge write_clk) begin
    write_q.slot  <= tag_index_t'(context_slot);
    write_q.line  <= context_line;
    write_q.data  <= rxp_cpl_beat.data;
    write_gen_q   <= context_gen;
    write_next_q  <= context_next;
    write_final_q <= context_final;
  end

  assign npt_cpb_write_valid = write_valid_q;
  assign npt_cpb_write = write_q;
  assign write_commit = write_commit_q && !write_hold;
  assign write_slot = write_q.slot[INDEX_W-1:0];
  assign write_gen = write_gen_q;
  assign write_half = (write_next_q >= HALF) || write_final_q;
  assign write_final = write_final_q;

endmodule
