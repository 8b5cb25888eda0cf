// TX orderer types and header build

package gva_tx_order_pkg;
  import gva_pkg::*;

  // Fields of a request header to send
  typedef struct packed {
    logic [ADDR_W-1:2]   address;
    logic [LENGTH_W-1:0] length_dw;
    logic [3:0]          first_be;
    logic [3:0]          last_be;
    logic [2:0]          tc;
    logic [2:0]          attr;
    logic                poisoned;
    logic [7:0]          tag;
  } gva_txo_req_t;

  // Posted queue entry
  typedef struct packed {
    gva_txo_req_t             req;
    pnum_t                    pnum;
    logic                     last;
    logic                     retire_only;
    logic                     split;
    logic                     local_write;
    logic                     report;
    logic [DATA_CREDIT_W-1:0] data_credits;
  } gva_txo_posted_entry_t;

  // Count of engine writes on side E, wide enough for the posted queue
  localparam int unsigned LOCAL_STAMP_W = 3;
  typedef logic [LOCAL_STAMP_W-1:0] local_stamp_t;

  // Requests held at the input behind engine writes
  localparam int unsigned WAIT_SOURCES = 5;
  localparam int unsigned WAIT_CPB = 0;
  localparam int unsigned WAIT_RXP = 1;
  localparam int unsigned WAIT_SVC = 2;
  localparam int unsigned WAIT_IRQ = 3;
  localparam int unsigned WAIT_NP = 4;

  // Beat in the issue stage
  typedef struct packed {
    logic              from_ram;
    logic              sop;
    logic              eop;
    logic              nullify;
    logic              retire;
    logic              report;
    logic              local_end;
    logic [DATA_W-1:0] data;
  } gva_txo_stage_t;

  // Beat in the output queue
  typedef struct packed {
    logic              sop;
    logic              eop;
    logic              nullify;
    logic              retire;
    logic              report;
    logic [DATA_W-1:0] data;
  } gva_txo_out_t;

  // Largest payload in DWs that leaves as one TLP
  function automatic logic [LENGTH_W:0] payload_limit_dw(size_code_e code);
    case (code)
      SIZE_128: return (LENGTH_W + 1)'(32);
      SIZE_256: return (LENGTH_W + 1)'(64);
      SIZE_512: return (LENGTH_W + 1)'(128);
      default:  return (LENGTH_W + 1)'(1024);
    endcase
  endfunction

  // Length field with zero meaning 1024 DWs
  function automatic logic [LENGTH_W:0] full_length(logic [LENGTH_W-1:0] length_dw);
    return (length_dw == '0) ? (LENGTH_W + 1)'(1024) : (LENGTH_W + 1)'(length_dw);
  endfunction

  // Helpers read only the header fields they format
  /* verilator lint_off UNUSEDSIGNAL */

  // Data credits of a payload, in 4-DW units rounded up
  function automatic logic [DATA_CREDIT_W-1:0] data_credits(logic [LENGTH_W:0] length_dw);
    logic [LENGTH_W+1:0] rounded;
    rounded = (LENGTH_W + 2)'(length_dw) + (LENGTH_W + 2)'(3);
    return DATA_CREDIT_W'(rounded[LENGTH_W+1:2]);
  endfunction

  // Flow-control check of a header type
  function automatic logic header_credit_fits(
      gva_hdr_credit_t credit, logic [HDR_CREDIT_W-1:0] consumed, logic [HDR_CREDIT_W-1:0] need);
    logic [HDR_CREDIT_W-1:0] room;
    room = credit.limit - (consumed + credit.own_consumed + need);
    return credit.infinite || (room <= HDR_CREDIT_W'(1 << (HDR_CREDIT_W - 1)));
  endfunction

  // Flow-control check of a data type
  function automatic logic data_credit_fits(
      gva_data_credit_t credit, logic [DATA_CREDIT_W-1:0] consumed, logic [DATA_CREDIT_W-1:0] need);
    logic [DATA_CREDIT_W-1:0] room;
    room = credit.limit - (consumed + credit.own_consumed + need);
    return credit.infinite || (room <= DATA_CREDIT_W'(1 << (DATA_CREDIT_W - 1)));
  endfunction

  // Memory request header
  function automatic logic [DATA_W-1:0] request_header(gva_txo_req_t req, logic write,
                                                       bdf_t requester_id);
    logic        wide;
    logic [31:0] dw0;
    logic [31:0] dw1;
    logic [31:0] dw2;
    logic [31:0] dw3;
    wide       = (req.address[ADDR_W-1:32] != '0);
    dw0        = '0;
    dw0[31:29] = {1'b0, write, wide};
    dw0[22:20] = req.tc;
    dw0[18]    = req.attr[2];
    dw0[14]    = req.poisoned;
    dw0[13:12] = req.attr[1:0];
    dw0[9:0]   = req.length_dw;
    dw1        = {requester_id, req.tag, req.last_be, req.first_be};
    if (wide) begin
      dw2 = req.address[ADDR_W-1:32];
      dw3 = {req.address[31:2], 2'b00};
    end else begin
      dw2 = {req.address[31:2], 2'b00};
      dw3 = '0;
    end
    return {dw3, dw2, dw1, dw0};
  endfunction

  // Completion header
  function automatic logic [DATA_W-1:0] completion_header(gva_cpl_hdr_t hdr, bdf_t completer_id);
    logic [31:0] dw0;
    logic [31:0] dw1;
    logic [31:0] dw2;
    dw0        = '0;
    dw0[31:24] = hdr.with_data ? FMT_TYPE_CPLD : FMT_TYPE_CPL;
    dw0[22:20] = hdr.tc;
    dw0[18]    = hdr.attr[2];
    dw0[14]    = hdr.poisoned;
    dw0[13:12] = hdr.attr[1:0];
    dw0[9:0]   = hdr.length_dw;
    dw1        = {completer_id, hdr.status, hdr.bcm, hdr.byte_count};
    dw2        = {hdr.requester_id, hdr.tag, 1'b0, hdr.lower_addr};
    return {32'h0, dw2, dw1, dw0};
  endfunction

  // Beats of payload that a local completion needs
  function automatic logic [1:0] local_beats(gva_cpl_hdr_t hdr);
    logic [2:0] end_lane;
    end_lane = 3'(hdr.lower_addr[3:2]) + 3'(hdr.length_dw[1:0]);
    if (!hdr.with_data) begin
      return 2'd0;
    end
    return (end_lane > 3'd4) ? 2'd2 : 2'd1;
  endfunction

  // Place local completion data on its lanes
  function automatic logic [2*DATA_W-1:0] local_payload(gva_local_cpl_t cpl);
    logic [63:0] data;
    data = cpl.data;
    if (cpl.hdr.length_dw[1:0] == 2'd1) begin
      data[63:32] = '0;
    end
    return (2 * DATA_W)'(data) << (32 * cpl.hdr.lower_addr[3:2]);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
