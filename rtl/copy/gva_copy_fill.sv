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
    // Enclave addresses are record aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [ADDR_W-1:0] ram_data,
    /* verilator lint_on UNUSEDSIGNAL */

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
    FILL_READ,
    FILL_LOOKUP,
    FILL_WRITE,
    FILL_PASS,
    FILL_DROP,
    FILL_STATUS,
    FILL_STATUS_DATA
  } fill_state_e;

  localparam int unsigned STATUS_LANE = COPY_STATUS_DW % (DATA_W / 32);

  fill_state_e                                  state_q;
  copy_tag_fields_t                             tag_q;
  logic              [            LENGTH_W-1:0] length_q;
  logic              [     RECORD_OFFSET_W-1:2] offset_q;
  logic              [              ADDR_W-1:2] address_q;
  logic                                         ends_record_q;
  logic                                         final_q;
  logic                                         status_turn_q;
  copy_status_word_t                            status_word_q;
  copy_tag_fields_t                             tag;
  logic                                         failed;
  logic                                         header;
  logic                                         head_ready;
  logic                                         take_fill;
  logic                                         load_status;
  logic                                         write_taken;
  logic              [          COPY_INDEX_W:0] read;
  copy_records_t                                read_end;
  logic              [          BYTE_COUNT_W:0] byte_count;
  logic              [          BYTE_COUNT_W:0] length_bytes;
  logic              [          BYTE_COUNT_W:0] left_after;
  logic              [                     4:0] records_left;
  logic              [     RECORD_OFFSET_W-1:2] offset;
  logic                                         carry;
  logic              [     RECORD_OFFSET_W-1:2] low_sum;
  logic              [ADDR_W-1:RECORD_OFFSET_W] high_sum;
  logic                                         ends_record;
  logic                                         final_completion;
  gva_desc_t                                    write_desc;

  // Decode the completion header and place its bytes within the read
  assign tag = copy_tag_fields_t'(cpb_copy_fill_desc.hdr.tag);
  assign failed = (cpb_copy_fill_desc.hdr.status != CPL_SC) || cpb_copy_fill_desc.hdr.poisoned;
  assign header = (state_q == FILL_HEAD) && cpb_copy_fill_valid && cpb_copy_fill_beat.sop &&
      head_ready;
  assign read = fill_read(slot_view[tag.slot].page_start, slot_view[tag.slot].issued, tag.low);
  assign read_end = fill_end(slot_view[tag.slot].page_start, slot_view[tag.slot].length, read);
  assign byte_count = (cpb_copy_fill_desc.hdr.byte_count == '0) ?
      (BYTE_COUNT_W + 1)'(MAX_READ_BYTES) : (BYTE_COUNT_W + 1)'(cpb_copy_fill_desc.hdr.byte_count);
  assign length_bytes = (BYTE_COUNT_W + 1)'({cpb_copy_fill_desc.hdr.length_dw, 2'b00});
  assign left_after = byte_count - length_bytes;
  assign records_left = 5'(byte_count[BYTE_COUNT_W:8]) + 5'(byte_count[7:0] != '0);
  assign ends_record = (left_after[7:0] == '0);
  assign final_completion = (left_after == '0);
  assign offset = {read_end, (RECORD_SHIFT - 2)'(0)} - (RECORD_OFFSET_W - 2)'(byte_count[BYTE_COUNT_W:2]);
  assign take_fill = header && (tag.kind == COPY_TAG_FILL) && !failed && enclave_link_up;

  // Take turns between fill writes and status writes at TLP boundaries
  // Ready never depends on the completion buffer's valid, because the read path offers an
  // engine completion only while the engine can take its header.
  assign head_ready = !(status_valid && status_turn_q);
  assign load_status = (state_q == FILL_HEAD) && status_valid &&
      (status_turn_q || !(cpb_copy_fill_valid && cpb_copy_fill_beat.sop));
  assign status_ready = load_status;

  // Look up the enclave address unless the spill path holds the RAM
  assign ram_read = ((state_q == FILL_READ) || take_fill) && !ram_claimed;
  assign ram_slot = (state_q == FILL_HEAD) ? tag.slot : tag_q.slot;

  // Add the offset within the descriptor, carrying into the upper bits by an increment
  assign {carry, low_sum} = {1'b0, ram_data[RECORD_OFFSET_W-1:2]} +
      (RECORD_OFFSET_W - 1)'(offset_q);
  assign high_sum = ram_data[ADDR_W-1:RECORD_OFFSET_W] + (ADDR_W - RECORD_OFFSET_W)'(carry);

  // Ready toward the completion buffer
  always_comb begin
    case (state_q)
      FILL_HEAD: copy_cpb_fill_ready = head_ready;
      FILL_PASS: copy_cpb_fill_ready = txo_copy_ready;
      FILL_DROP: copy_cpb_fill_ready = 1'b1;
      default:   copy_cpb_fill_ready = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= FILL_HEAD;
      tag_q         <= '0;
      length_q      <= '0;
      offset_q      <= '0;
      address_q     <= '0;
      ends_record_q <= 1'b0;
      final_q       <= 1'b0;
      status_turn_q <= 1'b0;
      status_word_q <= '0;
    end else begin
      case (state_q)
        FILL_HEAD: begin
          if (take_fill) begin
            state_q <= ram_read ? FILL_LOOKUP : FILL_READ;
          end else if (load_status) begin
            state_q <= FILL_STATUS;
          end else if (header && !cpb_copy_fill_beat.eop) begin
            state_q <= FILL_DROP;
          end
        end
        FILL_READ: begin
          if (ram_read) begin
            state_q <= FILL_LOOKUP;
          end
        end
        FILL_LOOKUP: begin
          state_q <= FILL_WRITE;
        end
        FILL_WRITE: begin
          if (txo_copy_ready) begin
            state_q <= FILL_PASS;
          end
        end
        FILL_PASS: begin
          if (cpb_copy_fill_valid && txo_copy_ready && cpb_copy_fill_beat.eop) begin
            state_q <= FILL_HEAD;
          end
        end
        FILL_DROP: begin
          if (cpb_copy_fill_valid && cpb_copy_fill_beat.eop) begin
            state_q <= FILL_HEAD;
          end
        end
        FILL_STATUS: begin
          if (txo_copy_ready) begin
            state_q <= FILL_STATUS_DATA;
          end
        end
        default: begin
          if (txo_copy_ready) begin
            state_q <= FILL_HEAD;
          end
        end
      endcase

      // Keep the fields of the completion taken
      if (take_fill) begin
        tag_q         <= tag;
        length_q      <= cpb_copy_fill_desc.hdr.length_dw;
        offset_q      <= offset;
        ends_record_q <= ends_record;
        final_q       <= final_completion;
        status_turn_q <= 1'b1;
      end

      // Form the write address from the lookup, or take the status address
      if (state_q == FILL_LOOKUP) begin
        address_q <= {high_sum, low_sum};
      end else if (load_status) begin
        address_q     <= status_address;
        length_q      <= LENGTH_W'(1);
        tag_q         <= '0;
        status_word_q <= status_data;
        status_turn_q <= 1'b0;
      end
    end
  end

  // Write descriptor toward tx_order(E), the same for every beat of a write
  always_comb begin
    write_desc = '0;
    write_desc.hdr.kind = KIND_MWR;
    write_desc.hdr.length_dw = length_q;
    write_desc.hdr.tag = tag_q;
    write_desc.hdr.first_be = 4'hF;
    write_desc.hdr.last_be = (length_q == LENGTH_W'(1)) ? 4'h0 : 4'hF;
    write_desc.hdr.address = address_q;
    write_desc.window = WIN_NONE;
    write_desc.verdict = VERDICT_FORWARD;
    write_desc.last = 1'b1;
    write_desc.internal = 1'b1;
  end

  // Header from the registered fields, fill data straight from the completion buffer
  always_comb begin
    copy_txo_valid = 1'b0;
    copy_txo_beat = '{
        data: copy_header(1'b1, address_q, length_q, tag_q),
        sop: 1'b1,
        eop: 1'b0,
        nullify: 1'b0
    };
    case (state_q)
      FILL_WRITE, FILL_STATUS: copy_txo_valid = 1'b1;
      FILL_PASS: begin
        copy_txo_valid = cpb_copy_fill_valid;
        copy_txo_beat  = cpb_copy_fill_beat;
      end
      FILL_STATUS_DATA: begin
        copy_txo_valid = 1'b1;
        copy_txo_beat = '{
            data: DATA_W'(status_word_q) << (32 * STATUS_LANE),
            sop: 1'b0,
            eop: 1'b1,
            nullify: 1'b0
        };
      end
      default: ;
    endcase
  end
  assign copy_txo_desc = write_desc;

  // Writes enter tx_order(E) P on their first beat
  assign write_taken   = (state_q == FILL_WRITE) && txo_copy_ready;
  always_comb begin
    fill_write_account = '0;
    fill_write_account.slot = tag_q.slot;
    fill_write_account.low = tag_q.low;
    fill_write_account.release_tag = final_q;
    fill_write_account.count = 5'(ends_record_q);
    fill_write_account.valid = write_taken && ends_record_q;
  end
  assign record_filled = fill_write_account.valid;
  assign status_done   = (state_q == FILL_STATUS) && txo_copy_ready;

  // Completer Aborts end the rest of their read, and data during an enclave link down is dropped
  always_comb begin
    fill_abort_account = '0;
    fill_abort_account.slot = tag.slot;
    fill_abort_account.low = tag.low;
    fill_abort_account.fail = 1'b1;
    fill_abort_account.record = read_end - copy_records_t'(records_left);
    if (failed) begin
      fill_abort_account.valid = header && (tag.kind == COPY_TAG_FILL);
      fill_abort_account.release_tag = 1'b1;
      fill_abort_account.count = records_left;
      fill_abort_account.cause = COPY_CAUSE_ABORTED;
    end else begin
      fill_abort_account.valid = header && (tag.kind == COPY_TAG_FILL) && !enclave_link_up;
      fill_abort_account.release_tag = final_completion;
      fill_abort_account.count = 5'(ends_record);
      fill_abort_account.cause = COPY_CAUSE_LINK_DOWN;
    end
  end

endmodule
