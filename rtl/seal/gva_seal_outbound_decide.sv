// Outbound record decisions and keystream requests
module gva_seal_outbound_decide
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_seal_outbound_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_ghash_pkg::gva_ghash_key_t;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES,
    localparam int unsigned CONTEXT_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1,
    localparam type context_mask_t = logic [NUM_CONTEXTS-1:0]
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    // Entries written on arrival
    input  logic                                            check_write,
    input  out_entry_t                                      check_write_entry,
    input  out_check_t                                      check_write_data,
    input  out_entry_ptr_t                                  write_ptr,
    input  logic           [OUT_ENTRIES-1:0]                entry_candidate,
    input  logic           [OUT_ENTRIES-1:0]                entry_kill,
    input  logic           [OUT_ENTRIES-1:0]                entry_internal,
    input  logic           [OUT_ENTRIES-1:0][CONTEXT_W-1:0] entry_context,
    output out_entry_ptr_t                                  decide_ptr,
    output logic                                            chain_set,
    output out_entry_t                                      chain_entry,

    // Record number of each entry
    input out_record_number_t [OUT_ENTRIES-1:0] entry_number,

    // Decisions toward the emit stage
    output logic         verdict_write,
    output out_entry_t   verdict_entry,
    output out_verdict_t verdict_data,

    // Contexts whose open record ends now, by zeroize or by a piece that failed on output
    input context_mask_t      zeroize,
    input logic               failed,
    input logic [CONTEXT_W-1:0] failed_context,
    input out_record_number_t failed_number,
    input logic [CONTEXT_W-1:0] emit_context,
    input context_mask_t      ctx_quarantined,

    // Keys
    output logic            out_keys_lookup_valid,
    input  logic            keys_out_lookup_ready,
    output gva_key_lookup_t out_keys_lookup,
    input  logic            keys_out_result_valid,
    input  gva_key_result_t keys_out_result,
    output logic            out_keys_record_done,
    output context_t        out_keys_record_context,
    output logic            out_keys_issue_busy,
    output context_t        out_keys_issue_context,

    // Keystream requests
    input  logic     keystream_room,
    output logic     out_aes_req_valid,
    input  logic     aes_out_req_ready,
    output aes_req_t out_aes_req,

    // Hash key of each sealed entry
    output logic           hash_key_write,
    output out_entry_t     hash_key_entry,
    output gva_ghash_key_t hash_key
);

  typedef enum logic [2:0] {
    DECIDE_IDLE,
    DECIDE_CHECK,
    DECIDE_LOOKUP,
    DECIDE_WAIT,
    DECIDE_REREAD,
    DECIDE_HAND
  } decide_state_e;

  localparam logic [OUT_CHUNK_W-1:0] RECORD_CHUNKS = OUT_CHUNK_W'(RECORD_BYTES / 64);
  // Row of the record table and keystream field file that holds the engine record
  localparam int unsigned RECORD_ROWS = NUM_CONTEXTS + 1;
  localparam int unsigned RECORD_ROW_W = $clog2(RECORD_ROWS);
  localparam logic [RECORD_ROW_W-1:0] ENGINE_ROW = RECORD_ROW_W'(NUM_CONTEXTS);

  decide_state_e                                      state_q;
  out_entry_ptr_t                                     decide_ptr_q;
  logic                                               new_record_q;
  logic                                               chain_open_q;
  logic [CONTEXT_W-1:0] chain_context_q;

  out_entry_t                                         entry;
  logic                                               entry_present;
  logic                                               entry_is_candidate;
  logic                                               entry_killed;
  logic                                               internal;
  logic [CONTEXT_W-1:0] context_id;
  out_check_t                                         check;
  out_record_t                                        record;
  logic                                               check_read;
  logic                                               record_read;
  logic                                               record_write;
  logic [RECORD_ROW_W-1:0] record_row;
  out_record_t                                        record_write_data;

  // Per-context record state
  context_mask_t                                      open_q;
  logic           [ OUT_CHUNK_W-1:0]                next_chunk;

  // Current entry
  assign entry = decide_ptr_q[OUT_ENTRY_W-1:0];
  assign entry_present = (decide_ptr_q != write_ptr);
  assign entry_is_candidate = entry_candidate[entry];
  assign entry_killed = entry_kill[entry];
  assign internal = entry_internal[entry];
  assign context_id = entry_context[entry];
  assign record_row = internal ? ENGINE_ROW : RECORD_ROW_W'(context_id);
  assign decide_ptr = decide_ptr_q;

  // Request issue state
  logic                  issue_active_q;
  logic                  issue_j0_q;
  logic                  issue_final_q;
  logic                  issue_engine_q;
  logic [CONTEXT_W-1:0] issue_context_q;
  logic            [3:0] issue_block_q;
  logic            [3:0] issue_last_block_q;
  logic                  issue_fire;
  logic                  issue_finish;
  logic                  issue_free;

  // Decide step
  logic                  continues;
  logic                  needs_abandon;
  logic                  abandon_now;
  logic                  advance;
  logic                  abandon_take;
  logic                  hand;
  logic                  final_piece;
  out_outcome_e          outcome;
  out_sec_cause_e        sec_cause;
  logic                  decided;
  lookup_status_e        status;

  assign continues = open_q[context_id] && (check.record_index == record.record_index) &&
      (check.first_chunk == next_chunk);
  assign final_piece = (check.end_chunk == RECORD_CHUNKS);
  assign status = keys_out_result.status;

  always_comb begin
    needs_abandon = 1'b0;
    decided = 1'b0;
    outcome = OUTCOME_SEALED_DROP;
    sec_cause = SEC_NONE;
    hand = 1'b0;
    unique case (state_q)
      DECIDE_CHECK: begin
        if (entry_killed) begin
          decided = 1'b1;
          outcome = OUTCOME_DISCARD;
        end else if (check.poisoned) begin
          decided = 1'b1;
          outcome = OUTCOME_POISON_DROP;
          needs_abandon = !internal;
        end else if (check.rule_break) begin
          decided = 1'b1;
        end else if (ctx_quarantined[context_id]) begin
          decided = 1'b1;
          sec_cause = SEC_QUARANTINED;
          needs_abandon = !internal;
        end else if (check.first_chunk == '0) begin
          needs_abandon = !internal;
        end else if (!continues) begin
          decided = 1'b1;
        end
      end
      DECIDE_WAIT: begin
        if (keys_out_result_valid) begin
          if (entry_killed) begin
            decided = 1'b1;
            outcome = OUTCOME_DISCARD;
          end else if (status == LOOKUP_EXHAUSTED) begin
            decided   = 1'b1;
            sec_cause = SEC_EXHAUSTED;
          end else if (status != LOOKUP_OK) begin
            decided   = 1'b1;
            sec_cause = SEC_NO_KEY;
          end
        end
      end
      DECIDE_HAND: begin
        if (entry_killed) begin
          decided = 1'b1;
          outcome = OUTCOME_DISCARD;
        end else if (issue_free) begin
          decided = 1'b1;
          hand = 1'b1;
          outcome = OUTCOME_SEAL;
        end
      end
      default: ;
    endcase
  end

  // An engine record is handed over without touching its context's open record
  logic open_hand;

  assign open_hand = hand && !internal;

  // Take a failure only for the record that is still open, since a later record may have started.
  // The number of the open record is read every cycle for the emit stage's context, so that it is
  // ready in the cycle a failure of that context arrives. A piece handed over for the same context
  // in the read cycle is forwarded, because the read still returns the older number.
  out_record_number_t                    open_number;
  out_record_number_t                    number_read_data;
  logic                                  forward_valid_q;
  out_record_number_t                    forward_number_q;
  context_mask_t                         failed_open;
  context_mask_t                         abandon;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid_q <= 1'b0;
    end else begin
      forward_valid_q <= open_hand && (context_id == emit_context);
    end
  end

  always_ff @(posedge clk) begin
    if (open_hand) begin
      forward_number_q <= entry_number[entry];
    end
  end

  assign open_number = forward_valid_q ? forward_number_q : number_read_data;

  assign failed_open = (failed && open_q[failed_context] && (open_number == failed_number)) ?
      (context_mask_t'(1) << failed_context) : '0;

  assign abandon = zeroize | failed_open;

  assign abandon_now = needs_abandon && open_q[context_id] && !abandon[context_id];
  assign abandon_take = (state_q == DECIDE_CHECK) && needs_abandon;
  assign advance = (state_q == DECIDE_IDLE && entry_present && !entry_is_candidate) || decided;

  // Step the decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= DECIDE_IDLE;
      decide_ptr_q <= '0;
      new_record_q <= 1'b0;
    end else begin
      unique case (state_q)
        DECIDE_IDLE: begin
          if (entry_present && entry_is_candidate) begin
            state_q <= DECIDE_CHECK;
          end
          new_record_q <= 1'b0;
        end
        DECIDE_CHECK: begin
          if (decided) begin
            state_q <= DECIDE_IDLE;
          end else if (check.first_chunk == '0) begin
            state_q <= DECIDE_LOOKUP;
          end else begin
            state_q <= DECIDE_HAND;
          end
        end
        DECIDE_LOOKUP: begin
          if (out_keys_lookup_valid && keys_out_lookup_ready) begin
            state_q <= DECIDE_WAIT;
          end
        end
        DECIDE_WAIT: begin
          if (keys_out_result_valid) begin
            state_q <= decided ? DECIDE_IDLE : DECIDE_REREAD;
            new_record_q <= 1'b1;
          end
        end
        DECIDE_REREAD: state_q <= DECIDE_HAND;
        DECIDE_HAND: begin
          if (decided) begin
            state_q <= DECIDE_IDLE;
          end
        end
        default: state_q <= DECIDE_IDLE;
      endcase
      if (advance) begin
        decide_ptr_q <= decide_ptr_q + 1'b1;
      end
    end
  end

  // Update the open records
  context_mask_t context_bit;
  context_mask_t open_next;

  assign context_bit = NUM_CONTEXTS'(1) << context_id;

  always_comb begin
    open_next = open_q;
    if (abandon_take) begin
      open_next = open_next & ~context_bit;
    end
    if (open_hand) begin
      open_next = final_piece ? (open_next & ~context_bit) : (open_next | context_bit);
    end
    open_next = open_next & ~abandon;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_next;
    end
  end

  // Store each context's piece position as a piece is handed over. The position is read with the
  // check of the next entry, which the decision steps never start in a hand cycle, so a read always
  // follows the last write of its context by a cycle or more.
  gva_ram_1r1w #(
      .WIDTH(OUT_CHUNK_W),
      .DEPTH(NUM_CONTEXTS),
      .MACRO("fakeregfile_32x46")
  ) u_piece_ram (
      .clk         (clk),
      .write_enable(open_hand),
      .write_addr  (context_id),
      .write_data  (check.end_chunk),
      .read_enable (check_read),
      .read_addr   (context_id),
      .read_data   (next_chunk)
  );

  // Copy of the open record numbers with a read port for failures
  gva_ram_1r1w #(
      .WIDTH($bits(out_record_number_t)),
      .DEPTH(NUM_CONTEXTS),
      .MACRO("fakeregfile_32x46")
  ) u_number_ram (
      .clk         (clk),
      .write_enable(open_hand),
      .write_addr  (context_id),
      .write_data  (entry_number[entry]),
      .read_enable (1'b1),
      .read_addr   (emit_context),
      .read_data   (number_read_data)
  );

  // Track whether the next piece follows its record directly
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_open_q    <= 1'b0;
      chain_context_q <= '0;
    end else if (advance) begin
      chain_open_q    <= hand && !final_piece;
      chain_context_q <= context_id;
    end
  end

  assign chain_set = hand && !new_record_q && chain_open_q && (chain_context_q == context_id);
  assign chain_entry = entry;

  // Write the decision
  assign verdict_write = decided && advance;
  assign verdict_entry = entry;

  always_comb begin
    verdict_data             = '0;
    verdict_data.outcome     = outcome;
    verdict_data.sec_cause   = sec_cause;
    verdict_data.new_record  = new_record_q;
    verdict_data.final_piece = final_piece;
    verdict_data.epoch       = record.epoch;
    verdict_data.counter     = record.counter;
  end

  // Allocate a record. The lookup of an engine record waits until the previous engine record has
  // sent its last request.
  logic engine_busy;

  assign engine_busy = issue_active_q && issue_engine_q && !issue_finish;
  assign out_keys_lookup_valid = (state_q == DECIDE_LOOKUP) && !(internal && engine_busy);

  always_comb begin
    out_keys_lookup            = '0;
    out_keys_lookup.op         = LOOKUP_ALLOCATE;
    out_keys_lookup.context_id = context_t'(context_id);
    out_keys_lookup.engine     = internal;
  end

  // Report closed and abandoned records as the decision ends them, so that the report reaches
  // the key store ahead of the next allocation of the context. The requests still to be sent
  // under the old slot are shown apart, and a pending rollover waits for them.
  logic     record_done_q;
  logic [CONTEXT_W-1:0] record_context_q;
  logic     record_ends;

  // A record whose piece failed on output is reported at once, or in the next cycle when the
  // decision ends a record in the same cycle
  logic     fail_pending_q;
  logic [CONTEXT_W-1:0] fail_context_q;
  logic     fail_send;
  logic     fail_now;

  assign record_ends = (open_hand && final_piece) || (abandon_now && abandon_take);
  assign fail_send = fail_pending_q && !record_ends;
  assign fail_now = (failed_open != '0) && !record_ends && !fail_send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_done_q    <= 1'b0;
      record_context_q <= '0;
      fail_pending_q   <= 1'b0;
      fail_context_q   <= '0;
    end else begin
      record_done_q <= record_ends || fail_send || fail_now;
      if (record_ends) begin
        record_context_q <= context_id;
      end else if (fail_send) begin
        record_context_q <= fail_context_q;
      end else if (fail_now) begin
        record_context_q <= failed_context;
      end
      if ((failed_open != '0) && !fail_now) begin
        fail_pending_q <= 1'b1;
        fail_context_q <= failed_context;
      end else if (fail_send) begin
        fail_pending_q <= 1'b0;
      end
    end
  end

  assign out_keys_record_done = record_done_q;
  assign out_keys_record_context = context_t'(record_context_q);
  assign out_keys_issue_busy = issue_active_q;
  assign out_keys_issue_context = context_t'(issue_context_q);

  // Rule checks of each entry
  assign check_read = (state_q == DECIDE_IDLE) && entry_present && entry_is_candidate;

  gva_ram_1r1w #(
      .WIDTH($bits(out_check_t)),
      .DEPTH(OUT_ENTRIES),
      .MACRO("fakeregfile_32x46")
  ) u_check_ram (
      .clk         (clk),
      .write_enable(check_write),
      .write_addr  (check_write_entry),
      .write_data  (check_write_data),
      .read_enable (check_read),
      .read_addr   (entry),
      .read_data   (check)
  );

  // Record table, with the engine record in a row of its own so that it leaves the context's open
  // record alone
  assign record_read  = check_read || (state_q == DECIDE_REREAD);
  assign record_write = (state_q == DECIDE_WAIT) && keys_out_result_valid && !decided;

  always_comb begin
    record_write_data.record_index = check.record_index;
    record_write_data.epoch        = keys_out_result.epoch;
    record_write_data.counter      = keys_out_result.counter;
    record_write_data.hash_key     = '{h_squared: keys_out_result.h_squared, h: keys_out_result.h};
  end

  gva_ram_1r1w #(
      .WIDTH($bits(out_record_t)),
      .DEPTH(RECORD_ROWS),
      .MACRO("fakeregfile_64x64")
  ) u_record_ram (
      .clk         (clk),
      .write_enable(record_write),
      .write_addr  (record_row),
      .write_data  (record_write_data),
      .read_enable (record_read),
      .read_addr   (record_row),
      .read_data   (record)
  );

  // Keystream fields, read as a piece is handed over and held by the register file until the next
  // piece, whose hand waits for the last request of this one
  out_issue_t issue_write_data;
  out_issue_t issue;

  assign issue_write_data = '{
          slot: keys_out_result.slot,
          counter: keys_out_result.counter,
          salt: keys_out_result.salt
      };

  gva_ram_1r1w #(
      .WIDTH($bits(out_issue_t)),
      .DEPTH(RECORD_ROWS),
      .MACRO("fakeregfile_64x64")
  ) u_issue_ram (
      .clk         (clk),
      .write_enable(record_write),
      .write_addr  (record_row),
      .write_data  (issue_write_data),
      .read_enable (hand),
      .read_addr   (record_row),
      .read_data   (issue)
  );

  // Pass the record's hash key to the entry
  assign hash_key_write = hand;
  assign hash_key_entry = entry;
  assign hash_key = record.hash_key;

  // Issue keystream blocks, then J0 for a record's last piece
  assign out_aes_req_valid = issue_active_q && keystream_room;
  assign issue_fire = out_aes_req_valid && aes_out_req_ready;
  assign issue_finish = issue_fire && (issue_j0_q ||
      ((issue_block_q == issue_last_block_q) && !issue_final_q));
  assign issue_free = !issue_active_q || issue_finish;

  always_comb begin
    out_aes_req = '0;
    out_aes_req.context_id = context_t'(issue_context_q);
    out_aes_req.slot = issue.slot;
    out_aes_req.block = counter_block(issue.salt, issue.counter,
                                      issue_j0_q ? 32'd1 : 32'(issue_block_q) + 32'd2);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      issue_j0_q     <= 1'b0;
    end else if (hand) begin
      issue_active_q <= 1'b1;
      issue_j0_q     <= 1'b0;
    end else if (issue_finish) begin
      issue_active_q <= 1'b0;
      issue_j0_q     <= 1'b0;
    end else if (issue_fire && (issue_block_q == issue_last_block_q)) begin
      issue_j0_q <= 1'b1;
    end
  end

  // Gate the clock of the piece registers, which change only when a piece is handed over
  logic issue_clk;

  gva_clock_gate u_issue_gate (
      .clk        (clk),
      .enable     (hand),
      .test_enable(1'b0),
      .clk_gated  (issue_clk)
  );

  always_ff @(posedge issue_clk) begin
    issue_engine_q     <= internal;
    issue_final_q      <= final_piece;
    issue_context_q    <= context_id;
    issue_last_block_q <= {check.end_chunk[1:0] - 2'd1, 2'b11};
  end

  always_ff @(posedge clk) begin
    if (hand) begin
      issue_block_q <= {check.first_chunk[1:0], 2'b00};
    end else if (issue_fire && !issue_j0_q) begin
      issue_block_q <= issue_block_q + 1'b1;
    end
  end

endmodule
