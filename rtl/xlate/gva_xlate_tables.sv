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

  // Table state
  gva_requester_t                        requester_q            [NUM_REQUESTERS];
  logic             [             31:12] base_low_stage_q;
  logic             [  NUM_SEGMENTS-1:0] control_written_q;

  // Access decode
  logic                                  table_fire;
  logic                                  view_fire;
  logic                                  table_ram_read;
  logic                                  view_ram_read;
  logic                                  base_write;
  logic             [       ADDR_W-1:12] base_write_data;
  logic                                  control_write;
  logic                                  ram_read_enable;
  logic             [     SEGMENT_W-1:0] ram_read_index;
  logic             [     SEGMENT_W-1:0] control_read_index;
  logic                                  control_written_read_q;
  gva_segment_ctl_t                      control_read_data;

  // Entry writes
  logic             [NUM_REQUESTERS-1:0] requester_write;
  logic             [NUM_REQUESTERS-1:0] requester_clk;
  gva_segment_ctl_t                      segment_write_data;
  gva_requester_t                        requester_write_data;

  // Responses
  logic                                  table_read;
  logic                                  read_fire;
  gva_table_req_t                        read_req;
  logic                                  read_clk;
  logic                                  table_rsp_q;
  logic                                  view_rsp_q;
  logic                                  rsp_ram_q;
  logic                                  rsp_control_q;
  logic                                  rsp_high_q;
  logic             [              31:0] flop_data_q;
  logic             [              31:0] rsp_data;

  // Each function reads only the request fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_base_read(gva_table_req_t request);
    return !request.write && ((request.table_id == TABLE_SEGMENT_BASE_LO)
        || (request.table_id == TABLE_SEGMENT_BASE_HI));
  endfunction

  function automatic logic is_ram_read(gva_table_req_t request);
    return is_base_read(request) || (!request.write && (request.table_id == TABLE_SEGMENT_CTL));
  endfunction

  // Read a requester word, which sits in flops
  function automatic logic [31:0] flop_word(gva_table_req_t request,
                                            gva_requester_t requester[NUM_REQUESTERS]);
    logic [31:0] word;
    gva_requester_t entry;
    word  = '0;
    entry = requester[request.index[REQUESTER_INDEX_W-1:0]];
    if ((request.table_id == TABLE_REQUESTER) && (request.index < 6'(NUM_REQUESTERS))) begin
      word[15:0] = entry.requester_id;
      word[16]   = entry.valid;
      word[17]   = entry.read_enable;
      word[18]   = entry.write_enable;
    end
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Give table reads priority over lookups and the view port
  assign table_ram_read = svc_xlt_table_valid && is_ram_read(svc_xlt_table_req);
  assign table_read = svc_xlt_table_valid && !svc_xlt_table_req.write;
  assign xlt_svc_table_ready = 1'b1;
  assign xlt_svc_view_ready = !table_read;
  assign table_fire = svc_xlt_table_valid;
  assign view_fire = svc_xlt_view_valid && xlt_svc_view_ready;
  assign view_ram_read = view_fire && is_ram_read(svc_xlt_view_req);
  assign tbl_pipe_ram_busy = table_ram_read || (svc_xlt_view_valid && is_ram_read(
      svc_xlt_view_req
  ));

  // Share the read ports of both RAMs
  always_comb begin
    ram_read_enable    = 1'b0;
    ram_read_index     = pipe_tbl_base_index;
    control_read_index = pipe_tbl_control_index;
    if (table_ram_read) begin
      ram_read_enable    = 1'b1;
      ram_read_index     = svc_xlt_table_req.index;
      control_read_index = svc_xlt_table_req.index;
    end else if (view_ram_read) begin
      ram_read_enable    = 1'b1;
      ram_read_index     = svc_xlt_view_req.index;
      control_read_index = svc_xlt_view_req.index;
    end else if (pipe_tbl_lookup) begin
      ram_read_enable = 1'b1;
    end
  end

  // Decode the entry writes
  assign segment_write_data = '{
          valid: svc_xlt_table_req.data[0],
          sealed: svc_xlt_table_req.data[1],
          read_enable: svc_xlt_table_req.data[2],
          write_enable: svc_xlt_table_req.data[3],
          context_id: svc_xlt_table_req.data[8+:CONTEXT_W]
      };
  assign requester_write_data = '{
          valid: svc_xlt_table_req.data[16],
          read_enable: svc_xlt_table_req.data[17],
          write_enable: svc_xlt_table_req.data[18],
          requester_id: svc_xlt_table_req.data[15:0]
      };

  assign control_write = table_fire && svc_xlt_table_req.write
      && (svc_xlt_table_req.table_id == TABLE_SEGMENT_CTL);

  always_comb begin
    requester_write = '0;
    if (table_fire && svc_xlt_table_req.write) begin
      if ((svc_xlt_table_req.table_id == TABLE_REQUESTER)
          && (svc_xlt_table_req.index < 6'(NUM_REQUESTERS))) begin
        requester_write[svc_xlt_table_req.index[REQUESTER_INDEX_W-1:0]] = 1'b1;
      end
    end
  end

  // Segment control, with a reset flag per entry since the RAM has no reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_written_q <= '0;
    end else if (control_write) begin
      control_written_q[svc_xlt_table_req.index] <= 1'b1;
    end
  end

  gva_ram_1r1w #(
      .WIDTH($bits(gva_segment_ctl_t)),
      .DEPTH(NUM_SEGMENTS),
      .MACRO("fakeregfile_64x64")
  ) u_control_ram (
      .clk         (clk),
      .write_enable(control_write),
      .write_addr  (svc_xlt_table_req.index),
      .write_data  (segment_write_data),
      .read_enable (ram_read_enable),
      .read_addr   (control_read_index),
      .read_data   (control_read_data)
  );

  // Read the flag with the RAM, so a never-written entry reads as zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_written_read_q <= 1'b0;
    end else if (ram_read_enable) begin
      control_written_read_q <= control_written_q[control_read_index];
    end
  end

  assign tbl_pipe_control = control_written_read_q ? control_read_data : '0;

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

  // Both ports share one read mux, since the view port waits for a table read
  assign read_fire = table_read || (view_fire && !svc_xlt_view_req.write);
  assign read_req  = table_read ? svc_xlt_table_req : svc_xlt_view_req;

  // Answer reads one cycle after they are taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_rsp_q   <= 1'b0;
      view_rsp_q    <= 1'b0;
      rsp_ram_q     <= 1'b0;
      rsp_control_q <= 1'b0;
      rsp_high_q    <= 1'b0;
    end else begin
      table_rsp_q   <= table_read;
      view_rsp_q    <= view_fire && !svc_xlt_view_req.write;
      rsp_ram_q     <= table_ram_read || view_ram_read;
      rsp_control_q <= (read_req.table_id == TABLE_SEGMENT_CTL);
      rsp_high_q    <= (read_req.table_id == TABLE_SEGMENT_BASE_HI);
    end
  end

  gva_clock_gate u_read_gate (
      .clk        (clk),
      .enable     (read_fire && !is_ram_read(read_req)),
      .test_enable(1'b0),
      .clk_gated  (read_clk)
  );

  always_ff @(posedge read_clk) begin
    flop_data_q <= flop_word(read_req, requester_q);
  end

  always_comb begin
    rsp_data = flop_data_q;
    if (rsp_ram_q && rsp_control_q) begin
      rsp_data = '0;
      rsp_data[0] = tbl_pipe_control.valid;
      rsp_data[1] = tbl_pipe_control.sealed;
      rsp_data[2] = tbl_pipe_control.read_enable;
      rsp_data[3] = tbl_pipe_control.write_enable;
      rsp_data[8+:CONTEXT_W] = tbl_pipe_control.context_id;
    end else if (rsp_ram_q) begin
      rsp_data = rsp_high_q ? tbl_pipe_base[ADDR_W-1:32] : {tbl_pipe_base[31:12], 12'h000};
    end
  end

  assign xlt_svc_table_rsp_valid = table_rsp_q;
  assign xlt_svc_table_rdata     = rsp_data;
  assign xlt_svc_view_rsp_valid  = view_rsp_q;
  assign xlt_svc_view_rdata      = rsp_data;

  assign tbl_pipe_requester      = requester_q;

endmodule
