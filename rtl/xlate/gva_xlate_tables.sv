// LUT and requester-ID tables

module gva_xlate_tables
  import gva_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Table port
    input  logic                  svc_xlt_table_valid,
    input  gva_table_req_t        svc_xlt_table_req,
    output logic                  xlt_svc_table_ready,
    output logic                  xlt_svc_table_rsp_valid,
    output logic           [31:0] xlt_svc_table_rdata,

    // View port
    input  logic                  svc_xlt_view_valid,
    input  gva_table_req_t        svc_xlt_view_req,
    output logic                  xlt_svc_view_ready,
    output logic                  xlt_svc_view_rsp_valid,
    output logic           [31:0] xlt_svc_view_rdata,

    // Lookup of the segment base
    output logic                              tbl_pipe_base_busy,
    input  logic                              pipe_tbl_base_read,
    input  logic              [SEGMENT_W-1:0] pipe_tbl_base_index,
    output gva_segment_base_t                 tbl_pipe_base,

    // Segment control and requester entries
    output gva_segment_ctl_t tbl_pipe_segment_ctl[  NUM_SEGMENTS],
    output gva_requester_t   tbl_pipe_requester  [NUM_REQUESTERS]
);

  // Table state
  gva_segment_ctl_t                 segment_ctl_q     [  NUM_SEGMENTS];
  gva_requester_t                   requester_q       [NUM_REQUESTERS];
  logic             [        31:12] base_low_stage_q;

  // Access decode
  logic                             table_fire;
  logic                             view_fire;
  logic                             table_base_read;
  logic                             view_base_read;
  logic                             base_write;
  logic             [  ADDR_W-1:12] base_write_data;
  logic                             ram_read_enable;
  logic             [SEGMENT_W-1:0] ram_read_index;

  // Responses
  logic                             table_rsp_q;
  logic                             view_rsp_q;
  logic                             table_rsp_ram_q;
  logic                             view_rsp_ram_q;
  logic                             table_rsp_high_q;
  logic                             view_rsp_high_q;
  logic             [         31:0] table_flop_data_q;
  logic             [         31:0] view_flop_data_q;

  // Each function reads only the request fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_base_read(gva_table_req_t request);
    return !request.write && ((request.table_id == TABLE_SEGMENT_BASE_LO)
        || (request.table_id == TABLE_SEGMENT_BASE_HI));
  endfunction

  // Read a table word that sits in flops
  function automatic logic [31:0] flop_word(gva_table_req_t request,
                                            gva_segment_ctl_t segment_ctl[NUM_SEGMENTS],
                                            gva_requester_t requester[NUM_REQUESTERS]);
    logic [31:0] word;
    gva_segment_ctl_t control;
    gva_requester_t entry;
    word = '0;
    control = segment_ctl[request.index];
    entry = requester[request.index[REQUESTER_INDEX_W-1:0]];
    if (request.table_id == TABLE_SEGMENT_CTL) begin
      word[0] = control.valid;
      word[1] = control.sealed;
      word[2] = control.read_enable;
      word[3] = control.write_enable;
      word[8+:CONTEXT_W] = control.context_id;
    end else if ((request.table_id == TABLE_REQUESTER) && (request.index < 6'(NUM_REQUESTERS))) begin
      word[15:0] = entry.requester_id;
      word[16]   = entry.valid;
      word[17]   = entry.read_enable;
      word[18]   = entry.write_enable;
    end
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Give table reads of the base priority over lookups and the view port
  assign table_base_read = svc_xlt_table_valid && is_base_read(svc_xlt_table_req);
  assign xlt_svc_table_ready = 1'b1;
  assign xlt_svc_view_ready = !(table_base_read && is_base_read(svc_xlt_view_req));
  assign table_fire = svc_xlt_table_valid;
  assign view_fire = svc_xlt_view_valid && xlt_svc_view_ready;
  assign view_base_read = view_fire && is_base_read(svc_xlt_view_req);
  assign tbl_pipe_base_busy = table_base_read || (svc_xlt_view_valid && is_base_read(
      svc_xlt_view_req
  ));

  // Share the RAM read port
  always_comb begin
    ram_read_enable = 1'b0;
    ram_read_index  = pipe_tbl_base_index;
    if (table_base_read) begin
      ram_read_enable = 1'b1;
      ram_read_index  = svc_xlt_table_req.index;
    end else if (view_base_read) begin
      ram_read_enable = 1'b1;
      ram_read_index  = svc_xlt_view_req.index;
    end else if (pipe_tbl_base_read) begin
      ram_read_enable = 1'b1;
    end
  end

  // Write the segment control and requester entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_SEGMENTS; index++) begin
        segment_ctl_q[index] <= '0;
      end
      for (int index = 0; index < NUM_REQUESTERS; index++) begin
        requester_q[index] <= '0;
      end
    end else if (table_fire && svc_xlt_table_req.write) begin
      if (svc_xlt_table_req.table_id == TABLE_SEGMENT_CTL) begin
        segment_ctl_q[svc_xlt_table_req.index] <= '{
            valid: svc_xlt_table_req.data[0],
            sealed: svc_xlt_table_req.data[1],
            read_enable: svc_xlt_table_req.data[2],
            write_enable: svc_xlt_table_req.data[3],
            context_id: svc_xlt_table_req.data[8+:CONTEXT_W]
        };
      end
      if ((svc_xlt_table_req.table_id == TABLE_REQUESTER)
          && (svc_xlt_table_req.index < 6'(NUM_REQUESTERS))) begin
        requester_q[svc_xlt_table_req.index[REQUESTER_INDEX_W-1:0]] <= '{
            valid: svc_xlt_table_req.data[16],
            read_enable: svc_xlt_table_req.data[17],
            write_enable: svc_xlt_table_req.data[18],
            requester_id: svc_xlt_table_req.data[15:0]
        };
      end
    end
  end

  // Stage the low half of a base
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_low_stage_q <= '0;
    end else if (table_fire && svc_xlt_table_req.write
                 && (svc_xlt_table_req.table_id == TABLE_SEGMENT_BASE_LO)) begin
      base_low_stage_q <= svc_xlt_table_req.data[31:12];
    end
  end

  assign base_write = table_fire && svc_xlt_table_req.write
      && (svc_xlt_table_req.table_id == TABLE_SEGMENT_BASE_HI);
  assign base_write_data = {svc_xlt_table_req.data, base_low_stage_q};

  // Segment bases
  gva_ram_1r1w #(
      .WIDTH($bits(gva_segment_base_t)),
      .DEPTH(NUM_SEGMENTS),
      .MACRO("fakeregfile_64x64")
  ) u_base_ram (
      .clk         (clk),
      .write_enable(base_write),
      .write_addr  (svc_xlt_table_req.index),
      .write_data  (base_write_data),
      .read_enable (ram_read_enable),
      .read_addr   (ram_read_index),
      .read_data   (tbl_pipe_base)
  );

  // Answer reads one cycle after they are taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_rsp_q      <= 1'b0;
      view_rsp_q       <= 1'b0;
      table_rsp_ram_q  <= 1'b0;
      view_rsp_ram_q   <= 1'b0;
      table_rsp_high_q <= 1'b0;
      view_rsp_high_q  <= 1'b0;
    end else begin
      table_rsp_q      <= table_fire && !svc_xlt_table_req.write;
      view_rsp_q       <= view_fire && !svc_xlt_view_req.write;
      table_rsp_ram_q  <= table_base_read;
      view_rsp_ram_q   <= view_base_read;
      table_rsp_high_q <= (svc_xlt_table_req.table_id == TABLE_SEGMENT_BASE_HI);
      view_rsp_high_q  <= (svc_xlt_view_req.table_id == TABLE_SEGMENT_BASE_HI);
    end
  end

  always_ff @(posedge clk) begin
    if (table_fire) begin
      table_flop_data_q <= flop_word(svc_xlt_table_req, segment_ctl_q, requester_q);
    end
    if (view_fire) begin
      view_flop_data_q <= flop_word(svc_xlt_view_req, segment_ctl_q, requester_q);
    end
  end

  always_comb begin
    xlt_svc_table_rsp_valid = table_rsp_q;
    xlt_svc_table_rdata = table_flop_data_q;
    if (table_rsp_ram_q) begin
      xlt_svc_table_rdata = table_rsp_high_q ? tbl_pipe_base[ADDR_W-1:32]
                                             : {tbl_pipe_base[31:12], 12'h000};
    end
    xlt_svc_view_rsp_valid = view_rsp_q;
    xlt_svc_view_rdata = view_flop_data_q;
    if (view_rsp_ram_q) begin
      xlt_svc_view_rdata = view_rsp_high_q ? tbl_pipe_base[ADDR_W-1:32]
                                           : {tbl_pipe_base[31:12], 12'h000};
    end
  end

  assign tbl_pipe_segment_ctl = segment_ctl_q;
  assign tbl_pipe_requester   = requester_q;

endmodule
