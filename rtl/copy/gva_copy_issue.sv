// Copy engine request issue: descriptor fetches, spill reads and fill reads
module gva_copy_issue
  import gva_pkg::*;
  import gva_copy_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Descriptor to issue from
    input  logic                            issue_go,
    input  copy_slot_t                      issue_slot,
    input  copy_tag_kind_e                  issue_kind,
    input  copy_slot_view_t                 slot_view      [COPY_SLOTS],
    input  logic            [COPY_SPAN-1:0] slot_tags      [COPY_SLOTS],
    output logic                            issue_busy,
    output logic                            issue_fire,
    output copy_slot_t                      issue_fire_slot,
    output copy_low_t                       issue_low,
    output logic            [          4:0] issue_count,

    // Request address of each slot, enclave address for spill and window offset for fill
    output logic                    ram_read,
    output copy_slot_t              ram_slot,
    // Request addresses are record aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [ADDR_W-1:0] ram_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Descriptor fetch of the ring
    input  logic                      fetch_valid,
    input  logic                      fetch_wanted,
    input  logic       [  ADDR_W-1:2] fetch_address,
    input  logic       [LENGTH_W-1:0] fetch_length_dw,
    input  copy_slot_t                fetch_slot,
    output logic                      fetch_ready,

    // Inbound flow posted number for the request stamp
    input pnum_t inbound_pnum,

    // Enclave reads toward the inbound read path
    output logic      copy_npt_valid,
    output gva_desc_t copy_npt_desc,
    input  logic      npt_copy_ready,

    // Fill reads toward the internal input of rx_parse(E)
    output logic              fill_read_valid,
    output logic [DATA_W-1:0] fill_read_header,
    input  logic              fill_read_ready
);

  typedef enum logic [0:0] {
    ISSUE_IDLE,
    ISSUE_BUILD
  } issue_state_e;

  issue_state_e                               state_q;
  copy_slot_t                                 slot_q;
  copy_tag_kind_e                             kind_q;
  logic                                       spill_valid_q;
  logic                                       fill_valid_q;
  logic            [              ADDR_W-1:2] address_q;
  logic            [            LENGTH_W-1:0] length_q;
  copy_tag_t                                  tag_q;
  pnum_t                                      pnum_q;
  pnum_t                                      fetch_pnum_q;
  logic                                       show_fetch;
  copy_slot_view_t                            view;
  copy_low_t                                  next_low;
  copy_low_t                                  low;
  logic            [ COPY_PAGE_RECORDS_W-1:0] page_offset;
  copy_records_t                              remaining;
  logic            [                     4:0] count;
  logic            [              ADDR_W-1:2] address;
  logic                                       carry;
  logic            [     RECORD_OFFSET_W-1:2] low_sum;
  logic            [ADDR_W-1:RECORD_OFFSET_W] high_sum;
  logic            [            LENGTH_W-1:0] length_dw;
  copy_tag_t                                  tag;
  logic                                       start;
  logic                                       load_spill;
  logic                                       load_fill;

  // Tag of the next request of the ring's slot
  assign next_low = (issue_kind == COPY_TAG_FILL) ? copy_low_t'(fill_page(
      slot_view[issue_slot].page_start, slot_view[issue_slot].issued
  )) : copy_low_t'(slot_view[issue_slot].issued);
  assign start = (state_q == ISSUE_IDLE) && issue_go && !slot_tags[issue_slot][next_low];
  assign ram_read = start;
  assign ram_slot = issue_slot;

  // Size and address of the request in the build cycle
  assign view = slot_view[slot_q];
  assign low = (kind_q == COPY_TAG_FILL) ? copy_low_t'(fill_page(
      view.page_start, view.issued
  )) : copy_low_t'(view.issued);
  assign page_offset = COPY_PAGE_RECORDS_W'(view.page_start) + COPY_PAGE_RECORDS_W'(view.issued);
  assign remaining = view.length - view.issued;
  always_comb begin
    count = 5'd1;
    if (kind_q == COPY_TAG_FILL) begin
      count = 5'(COPY_SPAN) - 5'(page_offset);
      if (remaining < copy_records_t'(count)) begin
        count = 5'(remaining);
      end
    end
  end
  assign {carry, low_sum} = {1'b0, ram_data[RECORD_OFFSET_W-1:2]} +
      (RECORD_OFFSET_W - 1)'({view.issued, (RECORD_SHIFT - 2)'(0)});
  assign high_sum = ram_data[ADDR_W-1:RECORD_OFFSET_W] + (ADDR_W - RECORD_OFFSET_W)'(carry);
  assign address = {high_sum, low_sum};
  assign length_dw = LENGTH_W'({count, 6'd0});
  assign tag = {kind_q, slot_q, low};

  // Load the request register, which holds one spill read or one fill read
  // A spill read also waits while the ring could fetch, because a read parked in the register
  // would take the next free tag ahead of the fetch. Spill and fill reads never wait together,
  // because a change of operation waits for every earlier request to end.
  assign load_spill = (state_q == ISSUE_BUILD) && (kind_q == COPY_TAG_SPILL) && !spill_valid_q &&
      !fill_valid_q && !fetch_valid && !fetch_wanted && issue_go;
  assign load_fill = (state_q == ISSUE_BUILD) && (kind_q == COPY_TAG_FILL) && !spill_valid_q &&
      !fill_valid_q && issue_go;

  // Show a waiting fetch straight from the ring, unless a spill read is already shown
  assign show_fetch = fetch_valid && !spill_valid_q;
  assign fetch_ready = show_fetch && npt_copy_ready;

  always_comb begin
    copy_npt_desc = '0;
    copy_npt_desc.hdr.kind = KIND_MRD;
    copy_npt_desc.hdr.first_be = 4'hF;
    copy_npt_desc.hdr.last_be = 4'hF;
    copy_npt_desc.window = WIN_NONE;
    copy_npt_desc.verdict = VERDICT_FORWARD;
    copy_npt_desc.internal = 1'b1;
    if (show_fetch) begin
      copy_npt_desc.hdr.address = fetch_address;
      copy_npt_desc.hdr.length_dw = fetch_length_dw;
      copy_npt_desc.hdr.tag = {COPY_TAG_FETCH, fetch_slot, copy_low_t'(0)};
      copy_npt_desc.pnum = fetch_pnum_q;
    end else begin
      copy_npt_desc.hdr.address = address_q;
      copy_npt_desc.hdr.length_dw = LENGTH_W'(RECORD_BYTES / 4);
      copy_npt_desc.hdr.tag = tag_q;
      copy_npt_desc.pnum = pnum_q;
    end
  end
  assign copy_npt_valid   = spill_valid_q || fetch_valid;

  // Fill read header from the same register
  assign fill_read_valid  = fill_valid_q;
  assign fill_read_header = copy_header(1'b0, address_q, length_q, tag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ISSUE_IDLE;
      slot_q        <= '0;
      kind_q        <= COPY_TAG_SPILL;
      spill_valid_q <= 1'b0;
      fill_valid_q  <= 1'b0;
      address_q     <= '0;
      length_q      <= '0;
      tag_q         <= '0;
      pnum_q        <= '0;
      fetch_pnum_q  <= '0;
    end else begin
      case (state_q)
        ISSUE_IDLE: begin
          if (start) begin
            state_q <= ISSUE_BUILD;
            slot_q  <= issue_slot;
            kind_q  <= issue_kind;
          end
        end
        default: begin
          if (load_spill || load_fill || !issue_go) begin
            state_q <= ISSUE_IDLE;
          end
        end
      endcase

      // Stamp a fetch with the posted number of the cycle before it is shown
      if (!show_fetch) begin
        fetch_pnum_q <= inbound_pnum;
      end

      if (load_spill || load_fill) begin
        address_q <= address;
        length_q  <= length_dw;
        tag_q     <= tag;
        pnum_q    <= inbound_pnum;
      end
      if (load_spill) begin
        spill_valid_q <= 1'b1;
      end else if (npt_copy_ready && !show_fetch) begin
        spill_valid_q <= 1'b0;
      end
      if (load_fill) begin
        fill_valid_q <= 1'b1;
      end else if (fill_read_ready) begin
        fill_valid_q <= 1'b0;
      end
    end
  end

  // Count the request once it sits in the request register
  assign issue_busy = (state_q == ISSUE_BUILD);
  assign issue_fire = load_spill || load_fill;
  assign issue_fire_slot = slot_q;
  assign issue_low = low;
  assign issue_count = count;

endmodule
