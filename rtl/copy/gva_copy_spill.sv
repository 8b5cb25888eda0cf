// Copy engine spill: enclave read completions and the internal input of rx_parse(E)
module gva_copy_spill
  import gva_pkg::*;
  import gva_copy_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enclave_link_up,

    // Enclave read completions
    input  logic          cpb_copy_valid,
    input  gva_beat_t     cpb_copy_beat,
    // The stamp orders host-bound completions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  gva_cpl_desc_t cpb_copy_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          copy_cpb_ready,

    // Descriptor beats toward the ring
    output logic                     fetch_start_valid,
    output copy_slot_t               fetch_start_slot,
    output logic                     fetch_beat_valid,
    output logic        [DATA_W-1:0] fetch_beat_data,
    output logic                     fetch_beat_eop,
    output logic                     fetch_error_valid,
    output copy_cause_e              fetch_error_cause,
    output copy_slot_t               fetch_error_slot,

    // Window offset of each slot
    output logic                    ram_read,
    output logic                    ram_claim,
    output copy_slot_t              ram_slot,
    input  logic       [ADDR_W-1:0] ram_data,

    // Records of each slot and the failed spill reads
    input copy_slot_view_t slot_view[COPY_SLOTS],
    output copy_account_t spill_account,

    // Fill reads to merge
    input  logic              fill_read_valid,
    input  logic [DATA_W-1:0] fill_read_header,
    output logic              fill_read_ready,

    // Internal input of rx_parse(E)
    output logic      copy_rxp_valid,
    output gva_beat_t copy_rxp_beat,
    input  logic      rxp_copy_ready
);

  typedef enum logic [2:0] {
    SPILL_HEAD,
    SPILL_LOOKUP,
    SPILL_PASS,
    SPILL_FETCH,
    SPILL_DROP
  } spill_state_e;

  spill_state_e                                      state_q;
  copy_tag_t                                         tag_q;
  copy_records_t                                     record_q;
  logic                                              fill_turn_q;
  logic                                              show_fill_q;
  logic                                              show_spill_q;
  copy_tag_fields_t                                  tag;
  logic                                              failed;
  logic                                              header;
  logic                                              show_spill;
  logic                                              show_fill;
  copy_records_t                                     record;
  logic                                              carry;
  logic             [RECORD_OFFSET_W-1:RECORD_SHIFT] low_sum;
  logic             [      ADDR_W-1:RECORD_OFFSET_W] high_sum;
  // Window offsets are record aligned
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [                    ADDR_W-1:0] address;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [                    DATA_W-1:0] spill_header;

  // Decode the completion header, which is always taken in the head state
  assign tag = copy_tag_fields_t'(cpb_copy_desc.hdr.tag);
  assign failed = (cpb_copy_desc.hdr.status != CPL_SC) || cpb_copy_desc.hdr.poisoned;
  assign header = (state_q == SPILL_HEAD) && cpb_copy_valid && cpb_copy_beat.sop;
  assign record = spill_record(slot_view[tag.slot].issued, tag.low);

  // Look up the window offset of a good spill record
  assign ram_read = header && (tag.kind == COPY_TAG_SPILL) && !failed;
  assign ram_slot = tag.slot;
  assign ram_claim = ram_read || (state_q == SPILL_LOOKUP);

  // Add the record offset, carrying into the upper bits by an increment
  assign {carry, low_sum} = {1'b0, ram_data[RECORD_OFFSET_W-1:RECORD_SHIFT]} +
      (RECORD_OFFSET_W - RECORD_SHIFT + 1)'(record_q);
  assign high_sum = ram_data[ADDR_W-1:RECORD_OFFSET_W] + (ADDR_W - RECORD_OFFSET_W)'(carry);
  assign address = {high_sum, low_sum, ram_data[RECORD_SHIFT-1:0]};
  assign spill_header = copy_header(1'b1, address[ADDR_W-1:2], LENGTH_W'(RECORD_BYTES / 4), tag_q);

  // Merge spill writes and fill reads at TLP boundaries, taking turns
  // A beat once shown is kept until taken, so the choice is held in a flag.
  assign show_spill = (state_q == SPILL_LOOKUP) && !show_fill_q &&
      (show_spill_q || !fill_read_valid || !fill_turn_q);
  assign show_fill = fill_read_valid && !show_spill && (state_q != SPILL_PASS);
  assign fill_read_ready = show_fill && rxp_copy_ready;

  always_comb begin
    copy_rxp_valid = show_spill || show_fill;
    copy_rxp_beat  = '{data: fill_read_header, sop: 1'b1, eop: 1'b1, nullify: 1'b0};
    if (state_q == SPILL_PASS) begin
      copy_rxp_valid = cpb_copy_valid;
      copy_rxp_beat  = cpb_copy_beat;
    end else if (show_spill) begin
      copy_rxp_beat = '{data: spill_header, sop: 1'b1, eop: 1'b0, nullify: 1'b0};
    end
  end

  // Ready toward the completion buffer, which holds the beat it shows
  always_comb begin
    case (state_q)
      SPILL_LOOKUP: copy_cpb_ready = 1'b0;
      SPILL_PASS:   copy_cpb_ready = rxp_copy_ready;
      default:      copy_cpb_ready = 1'b1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= SPILL_HEAD;
      tag_q        <= '0;
      record_q     <= '0;
      fill_turn_q  <= 1'b0;
      show_fill_q  <= 1'b0;
      show_spill_q <= 1'b0;
    end else begin
      case (state_q)
        SPILL_HEAD: begin
          if (header) begin
            if ((tag.kind == COPY_TAG_SPILL) && !failed) begin
              state_q <= SPILL_LOOKUP;
            end else if (!cpb_copy_beat.eop) begin
              state_q <= ((tag.kind == COPY_TAG_FETCH) && !failed) ? SPILL_FETCH : SPILL_DROP;
            end
          end
        end
        SPILL_LOOKUP: begin
          if (show_spill && rxp_copy_ready) begin
            state_q <= SPILL_PASS;
          end
        end
        SPILL_PASS: begin
          if (cpb_copy_valid && rxp_copy_ready && cpb_copy_beat.eop) begin
            state_q <= SPILL_HEAD;
          end
        end
        default: begin
          if (cpb_copy_valid && cpb_copy_beat.eop) begin
            state_q <= SPILL_HEAD;
          end
        end
      endcase

      // Keep the record of the header taken
      if (ram_read) begin
        tag_q    <= cpb_copy_desc.hdr.tag;
        record_q <= record;
      end

      // Hold the shown choice and alternate after each TLP
      show_fill_q  <= show_fill && !rxp_copy_ready;
      show_spill_q <= show_spill && !rxp_copy_ready;
      if (show_spill && rxp_copy_ready) begin
        fill_turn_q <= 1'b1;
      end else if (fill_read_ready) begin
        fill_turn_q <= 1'b0;
      end
    end
  end

  // Descriptor beats and failed fetches
  assign fetch_beat_valid = (state_q == SPILL_FETCH) && cpb_copy_valid;
  assign fetch_beat_data = cpb_copy_beat.data;
  assign fetch_beat_eop = cpb_copy_beat.eop;
  assign fetch_start_valid = header && (tag.kind == COPY_TAG_FETCH) && !failed;
  assign fetch_start_slot = tag.slot;
  assign fetch_error_valid = header && (tag.kind == COPY_TAG_FETCH) && failed;
  assign fetch_error_slot = tag.slot;
  assign fetch_error_cause = read_cause(
      cpb_copy_desc.hdr.status, cpb_copy_desc.hdr.bcm, enclave_link_up
  );

  // Failed spill reads end their record here
  always_comb begin
    spill_account = '0;
    spill_account.valid = header && (tag.kind == COPY_TAG_SPILL) && failed;
    spill_account.slot = tag.slot;
    spill_account.low = tag.low;
    spill_account.release_tag = 1'b1;
    spill_account.count = 5'd1;
    spill_account.fail = 1'b1;
    spill_account.cause = fetch_error_cause;
    spill_account.record = record;
  end

endmodule
