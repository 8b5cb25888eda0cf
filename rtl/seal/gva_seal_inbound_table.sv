// Hold buffer table and scrub
module gva_seal_inbound_table
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_seal_inbound_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    parameter int unsigned NUM_HOLD_BUFFERS = gva_pkg::NUM_HOLD_BUFFERS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES,
    localparam int unsigned CONTEXT_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1,
    localparam int unsigned BUFFER_W = $clog2(NUM_HOLD_BUFFERS),
    localparam int unsigned RECORD_WORDS = RECORD_BYTES / (WORD_W / 8),
    localparam int unsigned BANK_WORDS = RECORD_WORDS / NUM_BANKS,
    localparam int unsigned BANK_DEPTH = NUM_HOLD_BUFFERS * BANK_WORDS,
    localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH),
    localparam int unsigned RECORD_QUARTERS = RECORD_BYTES / QUARTER_BYTES,
    localparam type buffer_t = logic [BUFFER_W-1:0],
    localparam type buffer_mask_t = logic [NUM_HOLD_BUFFERS-1:0],
    localparam type bank_addr_t = logic [BANK_ADDR_W-1:0],
    localparam type quarter_mask_t = logic [RECORD_QUARTERS-1:0]
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    // Match and allocation query
    input  context_t                      query_context,
    input  logic     [RECORD_INDEX_W-1:0] query_index,
    output logic                          query_hit,
    output buffer_t                       query_buffer,
    output logic                          free_any,
    output buffer_t                       free_buffer,
    output logic                          busy_any,

    // Allocation, fill and abandon from intake
    input  logic                               alloc_valid,
    input  buffer_t                            alloc_buffer,
    input  context_t                           alloc_context,
    input  logic          [RECORD_INDEX_W-1:0] alloc_index,
    input  buffer_t                            fill_buffer,
    input  quarter_mask_t                      fill_set_quarters,
    input  quarter_mask_t                      fill_clear_quarters,
    input  logic                               fill_set_metadata,
    input  logic                               fill_valid,
    output logic                               fill_open,
    output logic                               fill_closes,
    input  logic                               abandon_valid,
    input  buffer_t                            abandon_buffer,

    // Records finished by the release stage
    input logic          done_valid,
    input buffer_t       done_buffer,
    input scrub_reason_e done_reason,

    // Drops from outside
    input logic [NUM_CONTEXTS-1:0] keys_seal_zeroize,
    input logic                    host_link_up,
    input logic                    tick_us,
    input logic [            15:0] hold_timeout_us,

    // Scrub writes, one per bank
    output logic       [NUM_BANKS-1:0] scrub_write,
    output bank_addr_t                 scrub_addr [NUM_BANKS],
    input  logic       [NUM_BANKS-1:0] scrub_grant,
    output logic                       running,

    // Scrub events
    input  logic          scrub_event_hold,
    output logic          scrub_event_valid,
    output scrub_reason_e scrub_event_reason,
    output context_t      scrub_event_context,

    // Buffer fields
    output buffer_state_e                      buffer_state  [NUM_HOLD_BUFFERS],
    output logic          [     CONTEXT_W-1:0] buffer_context[NUM_HOLD_BUFFERS],
    output logic          [RECORD_INDEX_W-1:0] buffer_index  [NUM_HOLD_BUFFERS],
    output buffer_mask_t                       buffer_doomed,
    output logic          [        BUFFER_W:0] free_count
);

  localparam int unsigned AGE_W = 2;
  localparam int unsigned AGE_LIMIT = 3;
  localparam int unsigned BANK_WORD_W = $clog2(BANK_WORDS);
  localparam int unsigned BANK_COUNT_W = (BANK_WORDS > 1) ? BANK_WORD_W : 1;

  buffer_state_e state_q[NUM_HOLD_BUFFERS];
  logic [CONTEXT_W-1:0] context_q[NUM_HOLD_BUFFERS];
  logic [RECORD_INDEX_W-1:0] index_q[NUM_HOLD_BUFFERS];
  quarter_mask_t quarters_q[NUM_HOLD_BUFFERS];
  buffer_mask_t metadata_q;
  buffer_mask_t doomed_q;
  scrub_reason_e reason_q[NUM_HOLD_BUFFERS];
  logic [AGE_W-1:0] age_q[NUM_HOLD_BUFFERS];

  buffer_mask_t match_mask;
  buffer_mask_t free_mask;
  buffer_mask_t busy_mask;
  buffer_mask_t scrub_mask;
  buffer_mask_t zeroize_mask;
  logic age_step;
  logic [AGE_W-1:0] age_limit;

  // Match open buffers
  always_comb begin
    for (int unsigned index = 0; index < NUM_HOLD_BUFFERS; index++) begin
      match_mask[index] = (state_q[index] == BUFFER_OPEN) &&
          (context_q[index] == query_context[CONTEXT_W-1:0]) &&
          (index_q[index] == query_index);
      free_mask[index] = (state_q[index] == BUFFER_FREE);
      busy_mask[index] = (state_q[index] == BUFFER_CLOSED) || (state_q[index] == BUFFER_SCRUB);
      scrub_mask[index] = (state_q[index] == BUFFER_SCRUB);
      zeroize_mask[index] = keys_seal_zeroize[context_q[index]];
    end
  end

  // Encode the hit and the lowest free buffer
  always_comb begin
    query_buffer = '0;
    free_buffer  = '0;
    for (int index = NUM_HOLD_BUFFERS - 1; index >= 0; index--) begin
      if (match_mask[index]) begin
        query_buffer = buffer_t'(index);
      end
      if (free_mask[index]) begin
        free_buffer = buffer_t'(index);
      end
    end
  end

  assign query_hit = |match_mask;
  assign free_any = |free_mask;
  assign busy_any = |busy_mask;

  // Decide whether a fill closes its record
  assign fill_open = (state_q[fill_buffer] == BUFFER_OPEN);
  assign fill_closes = fill_open &&
      (((quarters_q[fill_buffer] & ~fill_clear_quarters) | fill_set_quarters) == '1) &&
      (metadata_q[fill_buffer] || fill_set_metadata);

  // Hold timeout phase
  logic [15:0] phase_q;
  logic [15:0] phase_period;

  assign phase_period = (hold_timeout_us >> 1) + 16'(hold_timeout_us[0]);
  assign age_step = tick_us && (phase_q + 16'd1 >= phase_period);
  assign age_limit = (hold_timeout_us == '0) ? AGE_W'(1) : AGE_W'(AGE_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (tick_us) begin
      phase_q <= age_step ? '0 : phase_q + 16'd1;
    end
  end

  // Scrub engine
  logic scrub_active_q;
  buffer_t scrub_buffer_q;
  logic [BANK_COUNT_W-1:0] scrub_count_q[NUM_BANKS];
  logic [NUM_BANKS-1:0] scrub_bank_done_q;
  logic [NUM_BANKS-1:0] scrub_bank_last;
  logic scrub_finish;
  logic scrub_start;
  buffer_t scrub_pick;
  logic init_q;
  bank_addr_t init_addr_q;

  always_comb begin
    scrub_pick = '0;
    for (int index = NUM_HOLD_BUFFERS - 1; index >= 0; index--) begin
      if (scrub_mask[index]) begin
        scrub_pick = buffer_t'(index);
      end
    end
  end

  assign scrub_start = !init_q && !scrub_active_q && (|scrub_mask) && !scrub_event_hold;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_scrub_bank
    assign scrub_write[bank] = init_q || (scrub_active_q && !scrub_bank_done_q[bank]);
    assign scrub_addr[bank] = init_q ? init_addr_q :
        ((bank_addr_t'(scrub_buffer_q) << BANK_WORD_W) |
         (bank_addr_t'(scrub_count_q[bank]) & bank_addr_t'(BANK_WORDS - 1)));
    assign scrub_bank_last[bank] = scrub_bank_done_q[bank] ||
        (scrub_grant[bank] && (scrub_count_q[bank] == BANK_COUNT_W'(BANK_WORDS - 1)));
  end

  assign scrub_finish = scrub_active_q && (&scrub_bank_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q            <= 1'b1;
      init_addr_q       <= '0;
      scrub_active_q    <= 1'b0;
      scrub_buffer_q    <= '0;
      scrub_bank_done_q <= '0;
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        scrub_count_q[bank] <= '0;
      end
    end else begin
      if (init_q && (&scrub_grant)) begin
        init_addr_q <= init_addr_q + 1'b1;
        if (init_addr_q == bank_addr_t'(BANK_DEPTH - 1)) begin
          init_q <= 1'b0;
        end
      end
      if (scrub_start) begin
        scrub_active_q    <= 1'b1;
        scrub_buffer_q    <= scrub_pick;
        scrub_bank_done_q <= '0;
        for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
          scrub_count_q[bank] <= '0;
        end
      end else if (scrub_active_q) begin
        scrub_active_q <= !scrub_finish;
        for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
          if (scrub_grant[bank] && !scrub_bank_done_q[bank]) begin
            scrub_count_q[bank] <= scrub_count_q[bank] + 1'b1;
            scrub_bank_done_q[bank] <= scrub_bank_last[bank];
          end
        end
      end
    end
  end

  assign running = !init_q;

  // Count each scrubbed record once, when its scrub starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_event_valid   <= 1'b0;
      scrub_event_reason  <= SCRUB_QUIET;
      scrub_event_context <= '0;
    end else begin
      scrub_event_valid <= scrub_start && (reason_q[scrub_pick] != SCRUB_QUIET);
      if (scrub_start) begin
        scrub_event_reason  <= reason_q[scrub_pick];
        scrub_event_context <= context_t'(context_q[scrub_pick]);
      end
    end
  end

  // Context and record index change only at allocation, so each buffer's copy sits behind its
  // own clock gate
  for (genvar index = 0; index < NUM_HOLD_BUFFERS; index++) begin : gen_buffer_fields
    logic fields_clk;

    gva_clock_gate u_fields_gate (
        .clk        (clk),
        .enable     (alloc_valid && (alloc_buffer == buffer_t'(index))),
        .test_enable(1'b0),
        .clk_gated  (fields_clk)
    );

    logic [     CONTEXT_W-1:0] context_r;
    logic [RECORD_INDEX_W-1:0] index_r;

    always_ff @(posedge fields_clk or negedge rst_n) begin
      if (!rst_n) begin
        context_r <= '0;
        index_r   <= '0;
      end else begin
        context_r <= alloc_context[CONTEXT_W-1:0];
        index_r   <= alloc_index;
      end
    end

    assign context_q[index] = context_r;
    assign index_q[index]   = index_r;
  end

  // Buffer state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      metadata_q <= '0;
      doomed_q   <= '0;
      for (int unsigned index = 0; index < NUM_HOLD_BUFFERS; index++) begin
        state_q[index]    <= BUFFER_FREE;
        quarters_q[index] <= '0;
        reason_q[index]   <= SCRUB_QUIET;
        age_q[index]      <= '0;
      end
    end else begin
      for (int unsigned index = 0; index < NUM_HOLD_BUFFERS; index++) begin
        logic filling;
        logic closing;
        filling = fill_valid && (fill_buffer == buffer_t'(index)) && (state_q[index] == BUFFER_OPEN);
        closing = filling && fill_closes;

        // Allocate
        if (alloc_valid && (alloc_buffer == buffer_t'(index))) begin
          state_q[index]    <= BUFFER_OPEN;
          quarters_q[index] <= '0;
          metadata_q[index] <= 1'b0;
          doomed_q[index]   <= 1'b0;
          age_q[index]      <= '0;
          reason_q[index]   <= SCRUB_QUIET;
        end

        // Fill and close
        if (filling) begin
          quarters_q[index] <= (quarters_q[index] & ~fill_clear_quarters) | fill_set_quarters;
          metadata_q[index] <= metadata_q[index] || fill_set_metadata;
        end
        if (closing) begin
          state_q[index]  <= BUFFER_CLOSED;
          doomed_q[index] <= zeroize_mask[index];
        end

        // Age open buffers
        if ((state_q[index] == BUFFER_OPEN) && age_step && (age_q[index] != age_limit)) begin
          age_q[index] <= age_q[index] + 1'b1;
        end

        // Drop open buffers, a close in the same cycle wins
        if ((state_q[index] == BUFFER_OPEN) && !closing) begin
          if (zeroize_mask[index]) begin
            state_q[index]  <= BUFFER_SCRUB;
            reason_q[index] <= SCRUB_ZEROIZE;
          end else if (!host_link_up) begin
            state_q[index]  <= BUFFER_SCRUB;
            reason_q[index] <= SCRUB_LINK_DOWN;
          end else if (age_q[index] == age_limit) begin
            state_q[index]  <= BUFFER_SCRUB;
            reason_q[index] <= SCRUB_TIMEOUT;
          end else if (abandon_valid && (abandon_buffer == buffer_t'(index))) begin
            state_q[index]  <= BUFFER_SCRUB;
            reason_q[index] <= SCRUB_QUIET;
          end
        end

        // Doom closed records of a zeroized context
        if ((state_q[index] == BUFFER_CLOSED) && zeroize_mask[index]) begin
          doomed_q[index] <= 1'b1;
        end

        // Finish a record
        if (done_valid && (done_buffer == buffer_t'(index))) begin
          state_q[index]  <= BUFFER_SCRUB;
          reason_q[index] <= done_reason;
        end

        // Free a scrubbed buffer
        if (scrub_finish && (scrub_buffer_q == buffer_t'(index))) begin
          state_q[index] <= BUFFER_FREE;
        end
      end
    end
  end

  // Report free buffers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= '0;
    end else begin
      free_count <= (BUFFER_W + 1)'($countones(free_mask));
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < NUM_HOLD_BUFFERS; index++) begin
      buffer_state[index]   = state_q[index];
      buffer_context[index] = context_q[index];
      buffer_index[index]   = index_q[index];
    end
  end

  assign buffer_doomed = doomed_q;

  // Context fields above the index are zero at reduced sizes
  logic unused_context_bits;
  assign unused_context_bits = ^{query_context, alloc_context};

endmodule
