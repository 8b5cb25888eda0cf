// Per-context event counts of one stage
module gva_seal_ctx_counts
  import gva_pkg::*;
  import gva_seal_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    localparam int unsigned CONTEXT_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1,
    /* verilator lint_on VARHIDDEN */
    parameter bit RECORD_FIELDS = 1'b1,
    localparam int unsigned NUM_FIELDS = RECORD_FIELDS ? 4 : 1,
    localparam int unsigned WIDTH = RECORD_FIELDS ? 56 : 16
) (
    input logic clk,
    input logic rst_n,

    // Events of the stage
    input gva_ctx_event_t stage_event,

    // Clears by register writes, one bit per field and context
    input logic [NUM_FIELDS-1:0][NUM_CONTEXTS-1:0] clear,

    // Register read of one context
    input  logic                 view_start,
    input  logic [CONTEXT_W-1:0] view_context,
    output logic                 view_ready,
    output logic     [WIDTH-1:0] view_value,

    // Tag failures as they are counted, for the quarantine
    output logic           count_write_failure,
    output logic [CONTEXT_W-1:0] count_write_context,
    output logic     [7:0] count_write_fails
);

  // Word layout: drop, tag fail, replay and quarantine fails from bit 0 up
  localparam int unsigned FIELD_DROP = 0;
  localparam int unsigned FIELD_TAG_FAIL = 1;
  localparam int unsigned FIELD_REPLAY = 2;
  localparam int unsigned FIELD_FAILS = 3;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned FAILS_W = 8;
  localparam string MACRO = RECORD_FIELDS ? "fakeregfile_64x64" : "fakeregfile_32x46";

  function automatic int unsigned field_width(int unsigned field);
    return (field == FIELD_FAILS) ? FAILS_W : COUNT_W;
  endfunction

  function automatic ctx_event_e field_kind(int unsigned field);
    ctx_event_e kind;
    case (field)
      FIELD_DROP: kind = CTX_EVENT_DROP;
      FIELD_TAG_FAIL: kind = CTX_EVENT_TAG_FAIL;
      FIELD_REPLAY: kind = CTX_EVENT_REPLAY;
      default: kind = CTX_EVENT_TAG_FAIL;
    endcase
    return kind;
  endfunction

  // Update stage: the event whose word arrives from the register file
  logic                                          update_valid_q;
  logic [CONTEXT_W-1:0] update_context_q;
  ctx_event_e                                    update_kind_q;
  logic                                          absorb;
  logic       [       WIDTH-1:0]                 count_read_data;
  logic       [       WIDTH-1:0]                 count_next;
  logic       [  NUM_FIELDS-1:0]                 field_stale;
  logic       [  NUM_FIELDS-1:0]                 field_clear;
  logic       [NUM_CONTEXTS-1:0][NUM_FIELDS-1:0] stale_q;

  // Fold an event of the context being written into that write, so that
  // one context is never written in two consecutive cycles
  assign absorb = stage_event.valid && update_valid_q &&
      (stage_event.context_id[CONTEXT_W-1:0] == update_context_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
      update_context_q <= '0;
      update_kind_q <= CTX_EVENT_DROP;
    end else begin
      update_valid_q <= stage_event.valid && !absorb;
      if (stage_event.valid && !absorb) begin
        update_context_q <= stage_event.context_id[CONTEXT_W-1:0];
        update_kind_q <= stage_event.kind;
      end
    end
  end

  // Add the events to each field. A clear in this cycle comes after the
  // older event and before the absorbed one.
  for (genvar field = 0; field < NUM_FIELDS; field++) begin : gen_field
    localparam int unsigned FIELD_W = field_width(field);
    localparam int unsigned LSB = COUNT_W * field;

    logic [        1:0] older_increment;
    logic [        1:0] newer_increment;
    logic [FIELD_W-1:0] old_value;
    logic [  FIELD_W:0] sum;

    assign field_stale[field] = stale_q[update_context_q][field];
    assign field_clear[field] = clear[field][update_context_q];
    assign older_increment = 2'(update_kind_q == field_kind(field));
    assign newer_increment = 2'(absorb && (stage_event.kind == field_kind(field)));
    assign old_value = field_stale[field] ? '0 : count_read_data[LSB+:FIELD_W];
    assign sum = field_clear[field] ? (FIELD_W + 1)'(newer_increment) :
        {1'b0, old_value} + (FIELD_W + 1)'(older_increment) + (FIELD_W + 1)'(newer_increment);
    assign count_next[LSB+:FIELD_W] = sum[FIELD_W] ? '1 : sum[FIELD_W-1:0];
  end

  // A field whose word was never written since reset or a clear reads zero
  for (genvar context_index = 0; context_index < NUM_CONTEXTS; context_index++) begin : gen_stale
    logic written;

    assign written = update_valid_q && (update_context_q == CONTEXT_W'(context_index));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stale_q[context_index] <= '1;
      end else begin
        for (int field = 0; field < NUM_FIELDS; field++) begin
          stale_q[context_index][field] <= !written &&
              (stale_q[context_index][field] || clear[field][context_index]);
        end
      end
    end
  end

  assign count_write_context = update_context_q;

  if (RECORD_FIELDS) begin : gen_failure
    assign count_write_failure = update_valid_q && ((update_kind_q == CTX_EVENT_TAG_FAIL) ||
                                                    (absorb && (stage_event.kind == CTX_EVENT_TAG_FAIL)));
    assign count_write_fails = count_next[COUNT_W*FIELD_FAILS+:FAILS_W];
  end else begin : gen_no_failure
    assign count_write_failure = 1'b0;
    assign count_write_fails   = '0;
  end

  // Store the count words
  gva_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(NUM_CONTEXTS),
      .MACRO(MACRO)
  ) u_counts (
      .clk(clk),
      .write_enable(update_valid_q),
      .write_addr(update_context_q),
      .write_data(count_next),
      .read_enable(stage_event.valid && !absorb),
      .read_addr(stage_event.context_id[CONTEXT_W-1:0]),
      .read_data(count_read_data)
  );

  // A copy that takes the same writes gives the registers a read port of
  // their own, so that a register read never waits behind events
  logic                  view_pending_q;
  logic                  view_fresh_q;
  logic                  view_ready_q;
  logic                  view_issue;
  logic                  view_conflict;
  logic [NUM_FIELDS-1:0] view_stale_q;
  logic [     WIDTH-1:0] view_read_data;

  assign view_issue = view_start || view_pending_q;

  // A write of the context in the read cycle is missed by the read, so
  // read again; the next cycle cannot write that context
  assign view_conflict = update_valid_q && (update_context_q == view_context);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_pending_q <= 1'b0;
      view_fresh_q   <= 1'b0;
      view_ready_q   <= 1'b0;
      view_stale_q   <= '0;
    end else begin
      view_pending_q <= view_issue && view_conflict;
      view_fresh_q   <= view_issue && !view_conflict;
      if (view_start) begin
        view_ready_q <= 1'b0;
      end else if (view_fresh_q) begin
        view_ready_q <= 1'b1;
      end
      if (view_fresh_q) begin
        view_stale_q <= stale_q[view_context];
      end
    end
  end

  gva_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(NUM_CONTEXTS),
      .MACRO(MACRO)
  ) u_view (
      .clk(clk),
      .write_enable(update_valid_q),
      .write_addr(update_context_q),
      .write_data(count_next),
      .read_enable(view_issue && !view_conflict),
      .read_addr(view_context),
      .read_data(view_read_data)
  );

  // Mask stale fields of the read word
  for (genvar field = 0; field < NUM_FIELDS; field++) begin : gen_view_field
    localparam int unsigned FIELD_W = field_width(field);
    localparam int unsigned LSB = COUNT_W * field;

    assign view_value[LSB+:FIELD_W] = view_stale_q[field] ? '0 : view_read_data[LSB+:FIELD_W];
  end

  assign view_ready = view_ready_q;

endmodule
