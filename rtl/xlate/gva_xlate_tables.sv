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

    // Lookup of the segment base and control
    output logic                              tbl_pipe_ram_busy,
    input  logic                              pipe_tbl_lookup,
    input  logic              [SEGMENT_W-1:0] pipe_tbl_base_index,
    input  logic              [SEGMENT_W-1:0] pipe_tbl_control_index,
    output gva_segment_base_t                 tbl_pipe_base,
    output gva_segment_ctl_t                  tbl_pipe_control,

    // Requester entries
    output gva_requester_t tbl_pipe_requester[NUM_REQUESTERS]
);

  // Word file: segment control words in the lower half, requester words above them
  localparam int unsigned WORD_W = 19;
  localparam int unsigned WORD_DEPTH = 2 * NUM_SEGMENTS;
  localparam int unsigned WORD_ADDR_W = $clog2(WORD_DEPTH);
  localparam logic [WORD_W-1:0] CONTROL_BITS = WORD_W'(32'h0000_0F0F);

  // Table state
  gva_requester_t                      requester_q          [NUM_REQUESTERS];
  logic           [             31:12] base_low_stage_q;
  logic           [  NUM_SEGMENTS-1:0] control_written_q;
  logic           [NUM_REQUESTERS-1:0] requester_written_q;

  // Access decode
  logic                                table_fire;
  logic                                view_fire;
  logic                                table_read;
  logic                                view_read;
  logic                                base_write;
  logic           [       ADDR_W-1:12] base_write_data;
  logic                                control_write;
  logic                                requester_write_any;
  logic                                ram_read_enable;
  logic           [     SEGMENT_W-1:0] ram_read_index;

  // Word file ports
  logic                                word_write;
  logic           [   WORD_ADDR_W-1:0] word_write_addr;
  logic           [        WORD_W-1:0] word_write_data;
  logic           [   WORD_ADDR_W-1:0] word_read_addr;
  logic           [        WORD_W-1:0] word_read_data;
  logic                                word_written;
  logic                                word_written_read_q;
  logic           [        WORD_W-1:0] word;

  // Entry writes
  logic           [NUM_REQUESTERS-1:0] requester_write;
  logic           [NUM_REQUESTERS-1:0] requester_clk;
  gva_requester_t                      requester_write_data;

  // Responses
  logic                                read_fire;
  gva_table_req_t                      read_req;
  logic                                table_rsp_q;
  logic                                view_rsp_q;
  logic                                rsp_base_q;
  logic                                rsp_high_q;
  logic           [              31:0] rsp_data;

  // Each function reads only the request fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_base_read(gva_table_req_t request);
    return !request.write && ((request.table_id == TABLE_SEGMENT_BASE_LO)
        || (request.table_id == TABLE_SEGMENT_BASE_HI));
  endfunction

  // Word file address of a control or requester entry, where a requester index past the table
  // lands on a word that is never written
  function automatic logic [WORD_ADDR_W-1:0] word_addr(gva_table_req_t request);
    return {request.table_id == TABLE_REQUESTER, request.index};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Give table reads priority over lookups and the view port
  assign table_read = svc_xlt_table_valid && !svc_xlt_table_req.write;
  assign xlt_svc_table_ready = 1'b1;
  assign xlt_svc_view_ready = !table_read;
  assign table_fire = svc_xlt_table_valid;
  assign view_fire = svc_xlt_view_valid && xlt_svc_view_ready;
  assign view_read = view_fire && !svc_xlt_view_req.write;
  assign tbl_pipe_ram_busy = table_read || (svc_xlt_view_valid && !svc_xlt_view_req.write);

  // Both ports share one read mux, since the view port waits for a table read
  assign read_fire = table_read || view_read;
  assign read_req = table_read ? svc_xlt_table_req : svc_xlt_view_req;

  // Share the read ports of both RAMs
  always_comb begin
    ram_read_enable = read_fire || pipe_tbl_lookup;
    ram_read_index  = read_fire ? read_req.index : pipe_tbl_base_index;
    word_read_addr  = read_fire ? word_addr(read_req) : {1'b0, pipe_tbl_control_index};
  end

  // Decode the entry writes, with the valid bit folded into both enables so that the lookup
  // compares one bit less
  assign requester_write_data = '{
          valid: svc_xlt_table_req.data[16],
          read_enable: svc_xlt_table_req.data[17] && svc_xlt_table_req.data[16],
          write_enable: svc_xlt_table_req.data[18] && svc_xlt_table_req.data[16],
          requester_id: svc_xlt_table_req.data[15:0]
      };

  assign control_write = table_fire && svc_xlt_table_req.write
      && (svc_xlt_table_req.table_id == TABLE_SEGMENT_CTL);
  assign requester_write_any = table_fire && svc_xlt_table_req.write
      && (svc_xlt_table_req.table_id == TABLE_REQUESTER)
      && (svc_xlt_table_req.index < 6'(NUM_REQUESTERS));

  always_comb begin
    requester_write = '0;
    if (requester_write_any) begin
      requester_write[svc_xlt_table_req.index[REQUESTER_INDEX_W-1:0]] = 1'b1;
    end
  end

  // Table words for read back and lookup, with a reset flag per entry since the RAM has no reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_written_q   <= '0;
      requester_written_q <= '0;
    end else begin
      if (control_write) begin
        control_written_q[svc_xlt_table_req.index] <= 1'b1;
      end
      if (requester_write_any) begin
        requester_written_q[svc_xlt_table_req.index[REQUESTER_INDEX_W-1:0]] <= 1'b1;
      end
    end
  end

  assign word_write = control_write || requester_write_any;
  assign word_write_addr = word_addr(svc_xlt_table_req);
  assign word_write_data = control_write ? (svc_xlt_table_req.data[WORD_W-1:0] & CONTROL_BITS) :
      svc_xlt_table_req.data[WORD_W-1:0];

  gva_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(WORD_DEPTH),
      .MACRO("fakeregfile_128x64")
  ) u_word_ram (
      .clk         (clk),
      .write_enable(word_write),
      .write_addr  (word_write_addr),
      .write_data  (word_write_data),
      .read_enable (ram_read_enable),
      .read_addr   (word_read_addr),
      .read_data   (word_read_data)
  );

  // Read the flag with the RAM, so a never-written entry reads as zero
  always_comb begin
    if (word_read_addr[WORD_ADDR_W-1]) begin
      word_written = !word_read_addr[WORD_ADDR_W-2] &&
          requester_written_q[word_read_addr[REQUESTER_INDEX_W-1:0]];
    end else begin
      word_written = control_written_q[word_read_addr[SEGMENT_W-1:0]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_written_read_q <= 1'b0;
    end else if (ram_read_enable) begin
      word_written_read_q <= word_written;
    end
  end

  assign word = word_written_read_q ? word_read_data : '0;
  assign tbl_pipe_control = '{
          valid: word[0],
          sealed: word[1],
          read_enable: word[2],
          write_enable: word[3],
          context_id: word[8+:CONTEXT_W]
      };

  // Clock each requester entry only when it is written
  for (genvar entry = 0; entry < NUM_REQUESTERS; entry++) begin : gen_requester
    gva_clock_gate u_gate (
        .clk        (clk),
        .enable     (requester_write[entry]),
        .test_enable(1'b0),
        .clk_gated  (requester_clk[entry])
    );

    gva_requester_t entry_q;

    always_ff @(posedge requester_clk[entry] or negedge rst_n) begin
      if (!rst_n) begin
        entry_q <= '0;
      end else begin
        entry_q <= requester_write_data;
      end
    end

    assign requester_q[entry] = entry_q;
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
      table_rsp_q <= 1'b0;
      view_rsp_q  <= 1'b0;
      rsp_base_q  <= 1'b0;
      rsp_high_q  <= 1'b0;
    end else begin
      table_rsp_q <= table_read;
      view_rsp_q  <= view_read;
      rsp_base_q  <= is_base_read(read_req);
      rsp_high_q  <= (read_req.table_id == TABLE_SEGMENT_BASE_HI);
    end
  end

  always_comb begin
    if (rsp_base_q) begin
      rsp_data = rsp_high_q ? tbl_pipe_base[ADDR_W-1:32] : {tbl_pipe_base[31:12], 12'h000};
    end else begin
      rsp_data = 32'(word);
    end
  end

  assign xlt_svc_table_rsp_valid = table_rsp_q;
  assign xlt_svc_table_rdata     = rsp_data;
  assign xlt_svc_view_rsp_valid  = view_rsp_q;
  assign xlt_svc_view_rdata      = rsp_data;

  assign tbl_pipe_requester      = requester_q;

endmodule
