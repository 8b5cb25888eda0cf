// Completion intake rules proof harness, as the tag table assumes them

module gva_np_tags_intake_formal
  import gva_pkg::*;
  import gva_read_pkg::*;
#(
    localparam int unsigned FormalTags = 4,
    localparam int unsigned TagW = $clog2(FormalTags),
    localparam type tag_t = logic [TagW-1:0]
) (
    input logic                              ready,
    input bdf_t                              own_bdf,
    input logic                              rxp_cpl_valid,
    input gva_beat_t                         rxp_cpl_beat,
    input gva_cpl_desc_t                     rxp_cpl_desc,
    input logic                              cpb_npt_write_stall,
    input logic                              issue,
    input tag_t                              issue_tag,
    input logic          [SLOT_OFFSET_W-1:0] issue_start,
    input logic          [  SLOT_OFFSET_W:0] issue_stop,
    input logic                              intake_open,
    input logic                              cpl_live,
    input tag_gen_t                          cpl_gen,
    input logic                              cpl_started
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

  // Unit under proof, with the tag table's lookups free
  logic                         cpl_rxp_ready;
  logic                         npt_cpb_write_valid;
  gva_line_write_t              npt_cpb_write;
  logic                         intake_read;
  tag_t                         intake_tag;
  tag_t                         cpl_tag;
  logic                         cpl_accept_data;
  logic                         cpl_accept_error;
  logic                         cpl_unexpected;
  logic                         cpl_abort;
  pnum_t                        cpl_stamp;
  logic            [       1:0] cpl_poison;
  logic            [       1:0] cpl_poison_all;
  logic            [DATA_W-1:0] check_header;
  logic                         write_commit;
  tag_t                         write_slot;
  tag_gen_t                     write_gen;
  logic                         write_half;
  logic                         write_final;

  gva_np_intake #(
      .NUM_TAGS(FormalTags)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ready              (ready),
      .own_bdf            (own_bdf),
      .rxp_cpl_valid      (rxp_cpl_valid),
      .rxp_cpl_beat       (rxp_cpl_beat),
      .rxp_cpl_desc       (rxp_cpl_desc),
      .cpl_rxp_ready      (cpl_rxp_ready),
      .npt_cpb_write_valid(npt_cpb_write_valid),
      .npt_cpb_write      (npt_cpb_write),
      .cpb_npt_write_stall(cpb_npt_write_stall),
      .issue              (issue),
      .issue_tag          (issue_tag),
      .issue_start        (issue_start),
      .issue_stop         (issue_stop),
      .intake_read        (intake_read),
      .intake_tag         (intake_tag),
      .intake_open        (intake_open),
      .cpl_tag            (cpl_tag),
      .cpl_live           (cpl_live),
      .cpl_gen            (cpl_gen),
      .cpl_started        (cpl_started),
      .cpl_accept_data    (cpl_accept_data),
      .cpl_accept_error   (cpl_accept_error),
      .cpl_unexpected     (cpl_unexpected),
      .cpl_abort          (cpl_abort),
      .cpl_stamp          (cpl_stamp),
      .cpl_poison         (cpl_poison),
      .cpl_poison_all     (cpl_poison_all),
      .check_header       (check_header),
      .write_commit       (write_commit),
      .write_slot         (write_slot),
      .write_gen          (write_gen),
      .write_half         (write_half),
      .write_final        (write_final)
  );

  // Completion framing
  logic cpl_open_q;
  logic cpl_fire;

  assign cpl_fire = rxp_cpl_valid && cpl_rxp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_open_q <= 1'b0;
    end else if (cpl_fire) begin
      cpl_open_q <= !rxp_cpl_beat.eop;
    end
  end

  // Environment
  // Completions from the completer are well framed: a header starts each one,
  // it ends alone exactly when it carries no data, and data beats follow until
  // the last. Every other input, the tag table's lookups included, is free.
  always_comb begin
    if (!rst_n) begin
      assume (!rxp_cpl_valid);
    end
    if (sample && rxp_cpl_valid) begin
      assume (rxp_cpl_beat.sop == !cpl_open_q);
      if (!cpl_open_q) begin
        assume (rxp_cpl_beat.eop == !rxp_cpl_desc.hdr.with_data);
      end
    end
  end

  // Header lookup, as the tag table sees it
  logic header_q;
  logic header_open_q;
  tag_t header_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_q      <= 1'b0;
      header_open_q <= 1'b0;
      header_tag_q  <= '0;
    end else begin
      header_q      <= intake_read;
      header_open_q <= intake_open;
      header_tag_q  <= intake_tag;
    end
  end

  // Line commit owed by the last accepted data completion
  logic write_owed_q;
  tag_t owed_slot_q;
  tag_gen_t owed_gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_owed_q <= 1'b0;
      owed_slot_q  <= '0;
      owed_gen_q   <= '0;
    end else if (cpl_accept_data) begin
      write_owed_q <= 1'b1;
      owed_slot_q  <= cpl_tag;
      owed_gen_q   <= cpl_gen;
    end else if (write_commit) begin
      write_owed_q <= 1'b0;
    end
  end

  // Rules that the tag table's proof assumes
  always_comb begin
    if (sample) begin
      if (cpl_accept_data || cpl_accept_error) begin
        accept_alone_a : assert (!(cpl_accept_data && cpl_accept_error));
        accept_checked_a :
        assert (header_q && header_open_q && (header_tag_q == cpl_tag) && cpl_live);
        accept_after_commit_a : assert (!write_commit && !write_owed_q);
        accept_generation_a : assert (u_dut.check_desc_q.hdr.tag[7:TagW] == (8 - TagW)'(cpl_gen));
      end
      if (write_commit) begin
        commit_owed_a :
        assert (write_owed_q && (write_slot == owed_slot_q) && (write_gen == owed_gen_q));
      end
    end
  end

  // Induction invariants
  // A line commit is owed exactly while the accepted completion still sends
  // data beats or its last line waits in the line stage, and the context and
  // the line stage carry the tag and generation of that completion.
  logic context_write;
  logic line_pending;

  assign context_write = u_dut.context_write_q;
  assign line_pending  = u_dut.write_valid_q && u_dut.write_commit_q;

  always_comb begin
    if (sample) begin
      header_tracked_a : assert (u_dut.check_valid_q == header_q);
      if (header_q) begin
        header_desc_a : assert (u_dut.check_desc_q.hdr.tag[TagW-1:0] == header_tag_q);
        header_in_cpl_a : assert (cpl_open_q == !u_dut.check_eop_q);
      end
      commit_in_line_a : assert (!u_dut.write_commit_q || u_dut.write_valid_q);
      owed_a : assert (write_owed_q == (context_write || line_pending));
      if (context_write) begin
        context_open_a : assert (cpl_open_q && !line_pending);
        context_slot_a :
        assert ((u_dut.context_slot_q == owed_slot_q) && (u_dut.context_gen_q == owed_gen_q));
      end
      if (line_pending) begin
        line_slot_a :
        assert ((u_dut.write_q.slot[TagW-1:0] == owed_slot_q) && (u_dut.write_gen_q == owed_gen_q));
        line_after_cpl_a : assert (!cpl_open_q && !header_q);
      end
      if (header_q) begin
        header_alone_a : assert (!context_write && !line_pending);
      end
    end
  end

  // Events that the bounded search must reach
  logic stalled_q;
  logic committed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q   <= 1'b0;
      committed_q <= 1'b0;
    end else begin
      stalled_q   <= u_dut.write_hold;
      committed_q <= write_commit;
    end
  end

  always_comb begin
    if (sample) begin
      data_accept_c : cover (cpl_accept_data);
      commit_c : cover (write_commit);
      commit_after_stall_c : cover (write_commit && stalled_q);
      accept_after_commit_c : cover (cpl_accept_data && committed_q);
    end
  end

endmodule
