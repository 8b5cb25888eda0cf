// Non-posted request queue

module gva_tx_order_np
  import gva_pkg::*;
  import gva_tx_order_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               active,
    input  logic                               link_down,
    input  logic                               npt_txo_valid,
    // Routing fields of the descriptor are not needed on TX
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_desc_t                          npt_txo_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                               txo_npt_ready,
    input  logic                               local_hold,
    output logic                               np_head_valid,
    output gva_txo_req_t                       np_head_req,
    output pnum_t                              np_head_stamp,
    input  logic                               sched_np_take,
    output logic         [$clog2(DEPTH+1)-1:0] np_count
);

  localparam int unsigned IndexW = $clog2(DEPTH);

  typedef struct packed {
    gva_txo_req_t req;
    pnum_t        stamp;
  } np_entry_t;

  localparam int unsigned EntryW = $bits(np_entry_t);

  logic      [IndexW:0] write_q;
  logic      [IndexW:0] read_q;
  logic                 full;
  logic                 stored;
  logic                 push;
  logic                 fetch;
  logic                 fetch_q;
  logic                 head_valid_q;
  np_entry_t            push_entry;
  np_entry_t            read_entry;

  // Queue levels
  assign full = (write_q[IndexW-1:0] == read_q[IndexW-1:0]) && (write_q[IndexW] != read_q[IndexW]);
  assign stored = (write_q != read_q);
  assign np_count = ($clog2(
      DEPTH + 1
  ))'(write_q - read_q) + ($clog2(
      DEPTH + 1
  ))'(head_valid_q || fetch_q);

  // Take requests, dropping them while the link is down
  // A request waits here until the engine writes that entered before it have been issued.
  assign txo_npt_ready = active && (link_down || (!full && !local_hold));
  assign push = npt_txo_valid && txo_npt_ready && !link_down;

  // Keep the fields that the header needs
  always_comb begin
    push_entry.req.address   = npt_txo_desc.hdr.address;
    push_entry.req.length_dw = npt_txo_desc.hdr.length_dw;
    push_entry.req.first_be  = npt_txo_desc.hdr.first_be;
    push_entry.req.last_be   = npt_txo_desc.hdr.last_be;
    push_entry.req.tc        = npt_txo_desc.hdr.tc;
    push_entry.req.attr      = npt_txo_desc.hdr.attr;
    push_entry.req.poisoned  = npt_txo_desc.hdr.poisoned;
    push_entry.req.tag       = npt_txo_desc.hdr.tag;
    push_entry.stamp         = npt_txo_desc.pnum;
  end

  // Fetch the next head once the register is free
  assign fetch = stored && !head_valid_q && !fetch_q && !link_down;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q      <= '0;
      read_q       <= '0;
      fetch_q      <= 1'b0;
      head_valid_q <= 1'b0;
    end else if (link_down) begin
      write_q      <= '0;
      read_q       <= '0;
      fetch_q      <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (push) begin
        write_q <= write_q + 1'b1;
      end
      if (fetch) begin
        read_q <= read_q + 1'b1;
      end
      fetch_q <= fetch;
      if (fetch_q) begin
        head_valid_q <= 1'b1;
      end else if (sched_np_take) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  // Offer the head from the RAM read register
  // No read is started while a head waits, so the read register holds it.
  assign np_head_valid = head_valid_q;
  assign np_head_req   = read_entry.req;
  assign np_head_stamp = read_entry.stamp;

  // Request store
  gva_ram_1r1w #(
      .WIDTH(EntryW),
      .DEPTH(DEPTH),
      .MACRO("fakeregfile_32x46")
  ) u_request_ram (
      .clk         (clk),
      .write_enable(push),
      .write_addr  (write_q[IndexW-1:0]),
      .write_data  (push_entry),
      .read_enable (fetch),
      .read_addr   (read_q[IndexW-1:0]),
      .read_data   (read_entry)
  );

endmodule
