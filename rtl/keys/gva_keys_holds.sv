// Slot hold counts
module gva_keys_holds
  import gva_pkg::*;
  import gva_seal_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    localparam int unsigned CONTEXT_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned NUM_SOURCES = 3,
    localparam int unsigned WORD_W = 2 * HOLD_COUNT_W
) (
    input logic clk,
    input logic rst_n,

    // Take of a verifier lookup, read in stage 1 and counted in stage 2
    input logic     stage1_valid,
    input logic [CONTEXT_W-1:0] stage1_context,
    input logic     take_valid,
    input logic [CONTEXT_W-1:0] take_context,
    input logic     take_slot,

    // Releases of the verifiers
    input logic          inb_release_valid,
    input gva_slot_ref_t inb_release,
    input logic          rd_release_valid,
    input gva_slot_ref_t rd_release,

    // Zero the tables on the reset sweep
    input logic     table_init_write,
    input logic [CONTEXT_W-1:0] table_init_context,

    // Counts of both slots of a context, one cycle after its query
    input  logic [CONTEXT_W-1:0] query_context,
    output logic     [HOLD_COUNT_W-1:0] query_counts [2]
);

  typedef enum int unsigned {
    SOURCE_TAKE    = 0,
    SOURCE_INBOUND = 1,
    SOURCE_READ    = 2
  } source_e;

  // Update of one source in its count stage
  logic                             update_valid      [NUM_SOURCES];
  logic [CONTEXT_W-1:0] update_context    [NUM_SOURCES];
  logic                             update_slot       [NUM_SOURCES];
  logic          [      WORD_W-1:0] update_read       [NUM_SOURCES];
  logic          [      WORD_W-1:0] update_word       [NUM_SOURCES];

  // Last count written by each source
  logic                             written_valid_q   [NUM_SOURCES];
  logic [CONTEXT_W-1:0] written_context_q [NUM_SOURCES];
  logic                             written_slot_q    [NUM_SOURCES];
  logic          [HOLD_COUNT_W-1:0] written_count_q   [NUM_SOURCES];

  // Releases in their count stage
  logic                             inb_valid_q;
  gva_slot_ref_t                    inb_release_q;
  logic                             rd_valid_q;
  gva_slot_ref_t                    rd_release_q;

  logic          [      WORD_W-1:0] count_read        [NUM_SOURCES];
  logic          [      WORD_W-1:0] query_read        [NUM_SOURCES];
  logic          [      WORD_W-1:0] query_word        [NUM_SOURCES];
  logic [CONTEXT_W-1:0] query_context_q;
  logic [CONTEXT_W-1:0] take_read_context;

  // Replace the half of a word written in the last cycle, which a read in that cycle missed
  function automatic logic [WORD_W-1:0] patch(input logic [WORD_W-1:0] word, input logic valid,
                                              input logic slot,
                                              input logic [HOLD_COUNT_W-1:0] count);
    logic [WORD_W-1:0] result;
    result = word;
    if (valid) begin
      result[slot*HOLD_COUNT_W+:HOLD_COUNT_W] = count;
    end
    return result;
  endfunction

  // Register the releases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inb_valid_q <= 1'b0;
      rd_valid_q  <= 1'b0;
    end else begin
      inb_valid_q <= inb_release_valid;
      rd_valid_q  <= rd_release_valid;
    end
  end

  always_ff @(posedge clk) begin
    inb_release_q <= inb_release;
    rd_release_q  <= rd_release;
  end

  // Collect the updates of the count stage
  assign update_valid[SOURCE_TAKE] = take_valid;
  assign update_context[SOURCE_TAKE] = take_context;
  assign update_slot[SOURCE_TAKE] = take_slot;
  assign update_valid[SOURCE_INBOUND] = inb_valid_q;
  assign update_context[SOURCE_INBOUND] = inb_release_q.context_id[CONTEXT_W-1:0];
  assign update_slot[SOURCE_INBOUND] = inb_release_q.slot;
  assign update_valid[SOURCE_READ] = rd_valid_q;
  assign update_context[SOURCE_READ] = rd_release_q.context_id[CONTEXT_W-1:0];
  assign update_slot[SOURCE_READ] = rd_release_q.slot;

  // The take table is read by stage 1, and by queries while stage 1 is empty
  assign take_read_context = stage1_valid ? stage1_context : query_context;

  for (genvar source = 0; source < NUM_SOURCES; source++) begin : gen_source
    // Count one event on its slot
    assign update_read[source] = patch(
        count_read[source],
        written_valid_q[source] && (written_context_q[source] == update_context[source]),
        written_slot_q[source],
        written_count_q[source]
    );

    always_comb begin
      update_word[source] = update_read[source];
      update_word[source][update_slot[source]*HOLD_COUNT_W+:HOLD_COUNT_W] =
          update_read[source][update_slot[source]*HOLD_COUNT_W+:HOLD_COUNT_W] + 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written_valid_q[source] <= 1'b0;
      end else begin
        written_valid_q[source] <= update_valid[source];
      end
    end

    always_ff @(posedge clk) begin
      written_context_q[source] <= update_context[source];
      written_slot_q[source] <= update_slot[source];
      written_count_q[source] <=
          update_word[source][update_slot[source]*HOLD_COUNT_W+:HOLD_COUNT_W];
    end

    // Count table of the source
    gva_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(NUM_CONTEXTS),
        .MACRO("fakeregfile_32x46")
    ) u_count_table (
        .clk(clk),
        .write_enable(update_valid[source] || table_init_write),
        .write_addr(table_init_write ? table_init_context : update_context[source]),
        .write_data(update_word[source] & {WORD_W{!table_init_write}}),
        .read_enable(1'b1),
        .read_addr   ((source == SOURCE_TAKE) ? take_read_context :
                      (source == SOURCE_INBOUND) ? inb_release.context_id[CONTEXT_W-1:0] :
                      rd_release.context_id[CONTEXT_W-1:0]),
        .read_data(count_read[source])
    );

    // Release counts have a copy for queries, since releases use the read port at any time
    if (source == SOURCE_TAKE) begin : gen_shared_port
      assign query_read[source] = count_read[source];
    end else begin : gen_query_copy
      gva_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(NUM_CONTEXTS),
          .MACRO("fakeregfile_32x46")
      ) u_query_table (
          .clk         (clk),
          .write_enable(update_valid[source] || table_init_write),
          .write_addr  (table_init_write ? table_init_context : update_context[source]),
          .write_data  (update_word[source] & {WORD_W{!table_init_write}}),
          .read_enable (1'b1),
          .read_addr   (query_context),
          .read_data   (query_read[source])
      );
    end

    // Bring the queried word up to date with the last write and the update in progress
    always_comb begin
      query_word[source] = patch(
        query_read[source],
        written_valid_q[source] && (written_context_q[source] == query_context_q),
        written_slot_q[source],
        written_count_q[source]
      );
      if (update_valid[source] && update_context[source] == query_context_q) begin
        query_word[source] = update_word[source];
      end
    end
  end

  always_ff @(posedge clk) begin
    query_context_q <= query_context;
  end

  // Holds are takes less releases
  for (genvar slot = 0; slot < 2; slot++) begin : gen_slot
    assign query_counts[slot] =
        query_word[SOURCE_TAKE][slot*HOLD_COUNT_W+:HOLD_COUNT_W] -
        query_word[SOURCE_INBOUND][slot*HOLD_COUNT_W+:HOLD_COUNT_W] -
        query_word[SOURCE_READ][slot*HOLD_COUNT_W+:HOLD_COUNT_W];
  end

endmodule
