// Original-request table

module gva_np_request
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
    input  logic                            clk,
    input  logic                            rst_n,
    // New read
    input  logic                            take,
    input  tag_t                            take_index,
    // Only the header fields kept for the completions are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_desc_t                       take_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [  PAGE_W-1:0] take_byte_start,
    input  logic             [    PAGE_W:0] take_byte_end,
    // Completion accepted for a read
    input  logic                            data_valid,
    input  tag_t                            data_index,
    input  pnum_t                           data_stamp,
    // Read ended with a status
    input  logic                            end_valid,
    input  tag_t                            end_index,
    input  cpl_status_e                     end_status,
    input  logic                            end_bridge,
    // Completion chosen for output, and committed (at once, or by the pass of a prepared one)
    input  logic                            select_data,
    input  logic                            commit,
    input  tag_t                            select_data_index,
    input  logic                            select_done,
    // Byte range sent, in the cycle after the data is chosen
    input  logic                            sent_valid,
    input  tag_t                            sent_index,
    input  logic             [  PAGE_W-1:0] sent_stop,
    input  logic                            select_end,
    input  tag_t                            select_end_index,
    // Link events
    input  logic                            completer_down,
    input  logic                            requester_down,
    // State
    output logic             [NUM_TAGS-1:0] request_active_q,
    output logic             [NUM_TAGS-1:0] request_ended_q,
    output logic             [NUM_TAGS-1:0] request_end_pending_q,
    output logic             [NUM_TAGS-1:0] request_internal_q,
    output cpl_status_e                     end_job_status,
    output logic                            end_job_bcm,
    output logic             [  PAGE_W-1:0] end_job_start,
    output pnum_t                           data_job_stamp,
    output gva_read_origin_t                origin
);

  localparam string ORIGIN_MACRO = (NUM_TAGS == 32) ? "fakeregfile_32x46" : "flops";

  // A read ends with UR or CA, so one bit keeps its end status
  logic [NUM_TAGS-1:0] end_ur_q;
  // A Completer Abort made by the bridge (timeout or link down) is marked for the copy engine
  logic [NUM_TAGS-1:0] end_bcm_q;
  typedef struct packed {
    gva_read_origin_t  origin;
    logic [PAGE_W-1:0] byte_start;
  } origin_entry_t;

  logic          [NUM_TAGS-1:0] sent_any_q;
  logic                         from_origin_q;
  logic          [  PAGE_W-1:0] sent_read_data;
  logic                         sent_forward_q;
  logic          [  PAGE_W-1:0] sent_forward_stop_q;
  origin_entry_t                origin_write_data;
  origin_entry_t                origin_read_data;
  tag_t                         origin_read_index;
  logic                         end_open;
  logic          [NUM_TAGS-1:0] finishing;

  // Fields of the chosen entry
  assign end_job_status = end_ur_q[select_end_index] ? CPL_UR : CPL_CA;
  assign end_job_bcm = end_bcm_q[select_end_index];

  // Reads whose last piece is chosen in this cycle
  // Their final completion is already decided, so a link down or an end in the same cycle must
  // not queue a status completion behind the data.
  always_comb begin
    for (int r = 0; r < NUM_TAGS; r++) begin
      finishing[r] = select_done && (select_data_index == tag_t'(r));
    end
  end

  assign end_open = end_valid && request_active_q[end_index] && !request_ended_q[end_index] &&
      !finishing[end_index];

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_active_q      <= '0;
      request_ended_q       <= '0;
      request_end_pending_q <= '0;
      sent_any_q            <= '0;
      from_origin_q         <= 1'b0;
      end_ur_q              <= '0;
      end_bcm_q             <= '0;
      request_internal_q    <= '0;
    end else begin
      // End with a status completion
      if (end_open) begin
        request_ended_q[end_index]       <= 1'b1;
        request_end_pending_q[end_index] <= 1'b1;
        end_ur_q[end_index]              <= (end_status == CPL_UR);
        end_bcm_q[end_index]             <= end_bridge;
      end

      // Data sent
      if (commit) begin
        sent_any_q[select_data_index] <= 1'b1;
        if (select_done) begin
          request_active_q[select_data_index] <= 1'b0;
        end
      end

      // Status completion sent
      if (select_end) begin
        from_origin_q                           <= !sent_any_q[select_end_index];
        request_end_pending_q[select_end_index] <= 1'b0;
        request_active_q[select_end_index]      <= 1'b0;
      end

      // Completer link down ends every open read with a Completer Abort
      if (completer_down) begin
        for (int r = 0; r < NUM_TAGS; r++) begin
          if (request_active_q[r] && !request_ended_q[r] && !finishing[r]) begin
            request_ended_q[r]       <= 1'b1;
            request_end_pending_q[r] <= 1'b1;
            end_ur_q[r]              <= 1'b0;
            end_bcm_q[r]             <= 1'b1;
          end
        end
      end

      // Requester link down ends every read without a completion, except the copy engine's,
      // which has no link of its own
      if (requester_down) begin
        for (int r = 0; r < NUM_TAGS; r++) begin
          if (!request_internal_q[r]) begin
            request_active_q[r]      <= 1'b0;
            request_end_pending_q[r] <= 1'b0;
          end
        end
      end

      // New read
      if (take) begin
        request_active_q[take_index]      <= 1'b1;
        request_ended_q[take_index]       <= 1'b0;
        request_end_pending_q[take_index] <= 1'b0;
        sent_any_q[take_index]            <= 1'b0;
        request_internal_q[take_index]    <= take_desc.internal;
      end
    end
  end

  // Stamp of the latest completion accepted for each read, read when its data is sent
  gva_ram_1r1w #(
      .WIDTH($bits(pnum_t)),
      .DEPTH(NUM_TAGS),
      .MACRO(ORIGIN_MACRO)
  ) u_stamp (
      .clk         (clk),
      .write_enable(data_valid),
      .write_addr  (data_index[INDEX_W-1:0]),
      .write_data  (data_stamp),
      .read_enable (select_data),
      .read_addr   (select_data_index[INDEX_W-1:0]),
      .read_data   (data_job_stamp)
  );

  // Next unsent byte of each read, written in the cycle after its data is sent
  gva_ram_1r1w #(
      .WIDTH(PAGE_W),
      .DEPTH(NUM_TAGS),
      .MACRO(ORIGIN_MACRO)
  ) u_sent (
      .clk         (clk),
      .write_enable(sent_valid),
      .write_addr  (sent_index[INDEX_W-1:0]),
      .write_data  (sent_stop),
      .read_enable (select_end),
      .read_addr   (select_end_index[INDEX_W-1:0]),
      .read_data   (sent_read_data)
  );

  // Fields read back for every completion
  assign origin_write_data = '{
          origin: '{
              requester_id: take_desc.hdr.requester_id,
              tag: take_desc.hdr.tag,
              tc: take_desc.hdr.tc,
              attr: take_desc.hdr.attr,
              byte_end: take_byte_end,
              internal: take_desc.internal
          },
          byte_start: take_byte_start
      };
  assign origin_read_index = select_end ? select_end_index : select_data_index;

  gva_ram_1r1w #(
      .WIDTH($bits(origin_entry_t)),
      .DEPTH(NUM_TAGS),
      .MACRO(ORIGIN_MACRO)
  ) u_origin (
      .clk         (clk),
      .write_enable(take),
      .write_addr  (take_index[INDEX_W-1:0]),
      .write_data  (origin_write_data),
      .read_enable (select_end || select_data),
      .read_addr   (origin_read_index[INDEX_W-1:0]),
      .read_data   (origin_read_data)
  );

  // Forward a sent byte range that is written in the cycle its request's status job is chosen
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_forward_q <= 1'b0;
    end else if (select_end) begin
      sent_forward_q <= sent_valid && (sent_index == select_end_index);
    end
  end

  always_ff @(posedge clk) begin
    if (select_end) begin
      sent_forward_stop_q <= sent_stop;
    end
  end

  // A status job starts at the next unsent byte, read in the cycle after selection
  assign origin = origin_read_data.origin;
  always_comb begin
    if (from_origin_q) begin
      end_job_start = origin_read_data.byte_start;
    end else if (sent_forward_q) begin
      end_job_start = sent_forward_stop_q;
    end else begin
      end_job_start = sent_read_data;
    end
  end

endmodule
