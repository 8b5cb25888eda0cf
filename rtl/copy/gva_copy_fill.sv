// Copy engine fill: plaintext completions and status writes toward tx_order(E) P
module gva_copy_fill
  import gva_pkg::*;
  import gva_copy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enclave_link_up,

    // Fill completions of the outbound read path
    input  logic          cpb_copy_fill_valid,
    input  gva_beat_t     cpb_copy_fill_beat,
    // The stamp orders host-bound completions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_cpl_desc_t cpb_copy_fill_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          copy_cpb_fill_ready,

    // Enclave address of each slot, shared with the spill path, which goes first
    output logic                    ram_read,
    output copy_slot_t              ram_slot,
    input  logic                    ram_claimed,
    input  logic       [ADDR_W-1:0] ram_data,

    // Records of each slot
    input  copy_slot_view_t slot_view         [COPY_SLOTS],
    output copy_account_t   fill_write_account,
    output copy_account_t   fill_abort_account,
    output logic            record_filled,

    // Status writes of the ring
    input  logic                           status_valid,
    input  logic              [ADDR_W-1:2] status_address,
    input  copy_status_word_t              status_data,
    output logic                           status_ready,
    output logic                           status_done,

    // Internal posted input of tx_order(E)
    output logic      copy_txo_valid,
    output gva_beat_t copy_txo_beat,
    output gva_desc_t copy_txo_desc,
    input  logic      txo_copy_ready
);

  typedef enum logic [2:0] {
    FILL_HEAD,
    FILL_LOOKUP,
    FILL_PASS,
    FILL_DROP,
    FILL_STATUS
  } fill_state_e;

  fill_state_e                       state_q;
  logic                              out_valid_q;
  gva_beat_t                         out_beat_q;
  gva_desc_t                         out_desc_q;
  logic                              out_fill_q;
  logic                              out_status_q;
  copy_account_t                     out_account_q;
  logic                              status_turn_q;
  logic             [    DATA_W-1:0] status_beat_q;
  copy_tag_fields_t                  tag;
  logic                              failed;
  logic                              header;
  logic                              out_open;
  logic                              out_sop_taken;
  logic                              load_header;
  logic                              load_pass;
  logic                              load_status;
  logic                              load_status_data;
  logic             [COPY_INDEX_W:0] read;
  copy_records_t                     read_end;
  logic             [BYTE_COUNT_W:0] byte_count;
  logic             [BYTE_COUNT_W:0] length_bytes;
  logic             [BYTE_COUNT_W:0] left_after;
  logic             [           4:0] records_left;
  // Requests are DW aligned
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [    ADDR_W-1:0] address;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              ends_record;
  logic                              final_completion;
  gva_desc_t                         fill_desc;
  gva_desc_t                         status_desc;
  copy_account_t                     write_account;

  // Decode the completion header and place its bytes within the read
  assign tag = copy_tag_fields_t'(cpb_copy_fill_desc.hdr.tag);
  assign failed = (cpb_copy_fill_desc.hdr.status != CPL_SC) || cpb_copy_fill_desc.hdr.poisoned;
  assign header = (state_q == FILL_HEAD) && cpb_copy_fill_valid && cpb_copy_fill_beat.sop;
  assign read = fill_read(slot_view[tag.slot].page_start, slot_view[tag.slot].issued, tag.low);
  assign read_end = fill_end(slot_view[tag.slot].page_start, slot_view[tag.slot].length, read);
  assign byte_count = (cpb_copy_fill_desc.hdr.byte_count == '0) ?
      (BYTE_COUNT_W + 1)'(MAX_READ_BYTES) : (BYTE_COUNT_W + 1)'(cpb_copy_fill_desc.hdr.byte_count);
  assign length_bytes = (BYTE_COUNT_W + 1)'({cpb_copy_fill_desc.hdr.length_dw, 2'b00});
  assign left_after = byte_count - length_bytes;
  assign records_left = 5'(byte_count[BYTE_COUNT_W:8]) + 5'(byte_count[7:0] != '0);
  assign ends_record = (left_after[7:0] == '0);
  assign final_completion = (left_after == '0);

  // Look up the enclave address unless the spill path holds the RAM
  assign ram_read = header && (tag.kind == COPY_TAG_FILL) && !failed && enclave_link_up &&
      !ram_claimed;
  assign ram_slot = tag.slot;
  assign address = ram_data + ADDR_W'({read_end, 8'h00}) - ADDR_W'(byte_count);

  // Write descriptors toward tx_order(E)
  always_comb begin
    fill_desc = '0;
    fill_desc.hdr.kind = KIND_MWR;
    fill_desc.hdr.length_dw = cpb_copy_fill_desc.hdr.length_dw;
    fill_desc.hdr.tag = cpb_copy_fill_desc.hdr.tag;
    fill_desc.hdr.first_be = 4'hF;
    fill_desc.hdr.last_be = (cpb_copy_fill_desc.hdr.length_dw == LENGTH_W'(1)) ? 4'h0 : 4'hF;
    fill_desc.hdr.address = address[ADDR_W-1:2];
    fill_desc.window = WIN_NONE;
    fill_desc.verdict = VERDICT_FORWARD;
    fill_desc.last = 1'b1;
    fill_desc.internal = 1'b1;
    status_desc = fill_desc;
    status_desc.hdr.length_dw = LENGTH_W'(1);
    status_desc.hdr.tag = '0;
    status_desc.hdr.last_be = 4'h0;
    status_desc.hdr.address = status_address;
  end

  // Take turns between fill writes and status writes at TLP boundaries
  assign out_open = !out_valid_q || txo_copy_ready;
  assign load_header = (state_q == FILL_LOOKUP) && out_open && !(status_valid && status_turn_q);
  assign load_pass = (state_q == FILL_PASS) && out_open && cpb_copy_fill_valid;
  assign load_status = status_valid && out_open &&
      (((state_q == FILL_HEAD) && !header) || ((state_q == FILL_LOOKUP) && !load_header));
  assign load_status_data = (state_q == FILL_STATUS) && out_open;
  assign status_ready = load_status;

  // Ready toward the completion buffer
  always_comb begin
    case (state_q)
      FILL_HEAD:
      copy_cpb_fill_ready = !ram_read && !(tag.kind == COPY_TAG_FILL && !failed && enclave_link_up);
      FILL_LOOKUP: copy_cpb_fill_ready = load_header;
      FILL_PASS: copy_cpb_fill_ready = load_pass;
      FILL_DROP: copy_cpb_fill_ready = 1'b1;
      default: copy_cpb_fill_ready = 1'b0;
    endcase
  end

  // Record ended by a write, counted when the write enters tx_order(E) P
  always_comb begin
    write_account = '0;
    write_account.slot = tag.slot;
    write_account.low = tag.low;
    write_account.release_tag = final_completion;
    write_account.count = 5'(ends_record);
    write_account.valid = ends_record;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= FILL_HEAD;
      out_valid_q   <= 1'b0;
      out_beat_q    <= '0;
      out_desc_q    <= '0;
      out_fill_q    <= 1'b0;
      out_status_q  <= 1'b0;
      out_account_q <= '0;
      status_turn_q <= 1'b0;
      status_beat_q <= '0;
    end else begin
      case (state_q)
        FILL_HEAD: begin
          if (ram_read) begin
            state_q <= FILL_LOOKUP;
          end else if (load_status) begin
            state_q <= FILL_STATUS;
          end else if (header && copy_cpb_fill_ready && !cpb_copy_fill_beat.eop) begin
            state_q <= FILL_DROP;
          end
        end
        FILL_LOOKUP: begin
          if (load_header) begin
            state_q <= FILL_PASS;
          end else if (load_status) begin
            state_q <= FILL_STATUS;
          end else if (ram_claimed) begin
            state_q <= FILL_HEAD;
          end
        end
        FILL_PASS: begin
          if (load_pass && cpb_copy_fill_beat.eop) begin
            state_q <= FILL_HEAD;
          end
        end
        FILL_DROP: begin
          if (cpb_copy_fill_valid && cpb_copy_fill_beat.eop) begin
            state_q <= FILL_HEAD;
          end
        end
        default: begin
          if (load_status_data) begin
            state_q <= FILL_HEAD;
          end
        end
      endcase

      // Output register toward tx_order(E)
      if (load_header) begin
        out_valid_q <= 1'b1;
        out_beat_q <= '{
            data:
            copy_header
            (
                1'b1,
                address[ADDR_W-1:2],
                cpb_copy_fill_desc.hdr.length_dw,
                cpb_copy_fill_desc.hdr.tag
            ),
            sop: 1'b1,
            eop: 1'b0,
            nullify: 1'b0
        };
        out_desc_q <= fill_desc;
        out_fill_q <= 1'b1;
        out_status_q <= 1'b0;
        out_account_q <= write_account;
        status_turn_q <= 1'b1;
      end else if (load_pass) begin
        out_valid_q <= 1'b1;
        out_beat_q  <= cpb_copy_fill_beat;
        out_fill_q  <= 1'b0;
      end else if (load_status) begin
        out_valid_q <= 1'b1;
        out_beat_q <= '{
            data: copy_header(1'b1, status_address, LENGTH_W'(1), '0),
            sop: 1'b1,
            eop: 1'b0,
            nullify: 1'b0
        };
        out_desc_q <= status_desc;
        out_fill_q <= 1'b0;
        out_status_q <= 1'b1;
        status_turn_q <= 1'b0;
        status_beat_q <= DATA_W'(status_data) << (32 * status_address[3:2]);
      end else if (load_status_data) begin
        out_valid_q  <= 1'b1;
        out_beat_q   <= '{data: status_beat_q, sop: 1'b0, eop: 1'b1, nullify: 1'b0};
        out_status_q <= 1'b0;
      end else if (txo_copy_ready) begin
        out_valid_q  <= 1'b0;
        out_fill_q   <= 1'b0;
        out_status_q <= 1'b0;
      end
    end
  end

  assign copy_txo_valid = out_valid_q;
  assign copy_txo_beat  = out_beat_q;
  assign copy_txo_desc  = out_desc_q;

  // Writes enter tx_order(E) P on their first beat
  assign out_sop_taken  = out_valid_q && txo_copy_ready && out_beat_q.sop;
  always_comb begin
    fill_write_account = out_account_q;
    fill_write_account.valid = out_sop_taken && out_fill_q && out_account_q.valid;
  end
  assign record_filled = fill_write_account.valid;
  assign status_done   = out_sop_taken && out_status_q;

  // Completer Aborts end the rest of their read, and data during an enclave link down is dropped
  always_comb begin
    fill_abort_account = '0;
    fill_abort_account.slot = tag.slot;
    fill_abort_account.low = tag.low;
    fill_abort_account.fail = 1'b1;
    if (failed) begin
      fill_abort_account.valid = header && (tag.kind == COPY_TAG_FILL);
      fill_abort_account.release_tag = 1'b1;
      fill_abort_account.count = records_left;
      fill_abort_account.cause = COPY_CAUSE_ABORTED;
      fill_abort_account.record = read_end - copy_records_t'(records_left);
    end else begin
      fill_abort_account.valid = header && (tag.kind == COPY_TAG_FILL) && !enclave_link_up;
      fill_abort_account.release_tag = final_completion;
      fill_abort_account.count = 5'(ends_record);
      fill_abort_account.cause = COPY_CAUSE_LINK_DOWN;
      fill_abort_account.record = read_end - copy_records_t'(records_left);
    end
  end

endmodule
