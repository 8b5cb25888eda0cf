// Outbound sealing stage
module gva_seal_outbound
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_aes_pkg::aes_rsp_t;
  import gva_ghash_pkg::*;
  import gva_seal_outbound_pkg::*;
  import gva_copy_pkg::copy_outcome_e;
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

    // Posted stream from rx_parse(E)
    input  logic      rxp_seal_valid,
    input  gva_beat_t rxp_seal_beat,
    input  gva_desc_t rxp_seal_desc,
    output logic      seal_rxp_ready,

    // Posted stream to tx_order(H)
    output logic      seal_txo_valid,
    output gva_beat_t seal_txo_beat,
    output gva_desc_t seal_txo_desc,
    input  logic      txo_seal_ready,

    // Metadata region on the host
    input logic [       ADDR_W-1:0] metadata_base,
    input logic [WINDOW_LOG2_W-1:0] metadata_size_log2,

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
    input  context_mask_t   keys_seal_zeroize,
    input  context_mask_t   ctx_quarantined,

    // AES engine, outbound direction
    output logic     out_aes_req_valid,
    input  logic     aes_out_req_ready,
    output aes_req_t out_aes_req,
    input  logic     aes_out_rsp_valid,
    input  aes_rsp_t aes_out_rsp,

    // GHASH engine, outbound client
    output logic               out_ghash_blk_valid,
    output gva_ghash_out_blk_t out_ghash_blk,
    input  logic               ghash_out_blk_ready,
    output gva_ghash_key_t     out_ghash_key,
    output gva_ghash_word_t    out_ghash_ekj0,
    output gva_ghash_word_t    out_ghash_restore_state,
    input  logic               ghash_out_tag_valid,
    input  gva_ghash_word_t    ghash_out_tag,
    input  logic               ghash_out_save_valid,
    input  gva_ghash_word_t    ghash_out_save_state,

    // Events
    output gva_ctx_event_t  out_ctx_event,
    output gva_events_t     seal_svc_events,
    output gva_error_log_t  seal_svc_error,
    output gva_sec_events_t out_svc_sec_events,

    // Outcome of each engine spill record
    output logic          seal_copy_outcome_valid,
    output logic [   7:0] seal_copy_outcome_tag,
    output copy_outcome_e seal_copy_outcome
);

  // Refuse record sizes that the chunk bits cannot take
  if ((RECORD_BYTES < 64) || (RECORD_BYTES > 256) || ((RECORD_BYTES & (RECORD_BYTES - 1)) != 0))
  begin : gen_bad_record
    $error("gva_seal_outbound: records of %0d bytes are not built", RECORD_BYTES);
  end

  localparam logic [OUT_CHUNK_W-1:0] RECORD_CHUNKS = OUT_CHUNK_W'(RECORD_BYTES / 64);

  // Clear the record numbers after reset, then accept
  logic                 sweep_active_q;
  logic [CONTEXT_W-1:0] sweep_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_index_q  <= '0;
    end else if (sweep_active_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == CONTEXT_W'(NUM_CONTEXTS - 1)) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  logic                                            beat_room;
  out_entry_ptr_t                                  write_ptr_q;
  out_entry_ptr_t                                  decide_ptr;
  out_entry_ptr_t                                  free_ptr;
  logic                                            entry_room;
  logic                                            input_fire;
  logic                                            entry_open;
  out_entry_t                                      write_entry;
  logic           [OUT_ENTRIES-1:0]                entry_candidate_q;
  logic           [OUT_ENTRIES-1:0]                entry_kill_q;
  logic           [OUT_ENTRIES-1:0]                entry_chain_q;
  logic           [OUT_ENTRIES-1:0]                entry_internal_q;
  logic           [  CONTEXT_W-1:0]                entry_context_q    [OUT_ENTRIES];
  logic           [OUT_ENTRIES-1:0][CONTEXT_W-1:0] entry_context;
  logic                                            chain_set;
  out_entry_t                                      chain_entry;
  logic                                            entry_free;
  out_entry_t                                      entry_free_entry;
  logic                                            verdict_write;
  out_entry_t                                      verdict_entry;
  out_verdict_t                                    verdict_data;
  logic                                            emit_abandon;
  out_entry_t                                      emit_abandon_entry;
  logic           [  CONTEXT_W-1:0]                emit_abandon_context;
  logic           [  CONTEXT_W-1:0]                emit_context;
  logic                                            keystream_room;
  logic                                            hash_key_write;
  out_entry_t                                      hash_key_entry;
  gva_ghash_key_t                                  hash_key;

  // Take beats while the buffers have room
  assign entry_room = (write_ptr_q - free_ptr) < (OUT_ENTRY_W + 1)'(OUT_ENTRIES);
  assign seal_rxp_ready = !sweep_active_q && beat_room && entry_room;
  assign input_fire = rxp_seal_valid && seal_rxp_ready;
  assign entry_open = input_fire && rxp_seal_beat.sop;
  assign write_entry = write_ptr_q[OUT_ENTRY_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
    end else if (entry_open) begin
      write_ptr_q <= write_ptr_q + 1'b1;
    end
  end

  // Classify and check a TLP on arrival
  logic                         candidate;
  logic       [OUT_CHUNK_W-1:0] chunks;
  logic       [OUT_CHUNK_W-1:0] first_chunk;
  logic       [OUT_CHUNK_W-1:0] end_chunk;
  logic                         shape_ok;
  logic                         sealed_hit;
  logic                         internal;
  logic                         internal_ok;
  out_check_t                   check;

  // Take every engine TLP as a candidate, so that one that is not a whole sealed record is
  // dropped here and reported rather than sent in plaintext
  assign sealed_hit = rxp_seal_desc.sealed && (rxp_seal_desc.verdict == VERDICT_SEALED) &&
      (rxp_seal_desc.window == WIN_LUT);
  assign internal = rxp_seal_desc.internal && !rxp_seal_desc.marker;
  assign candidate = (sealed_hit && !rxp_seal_desc.marker) || internal;
  assign internal_ok = sealed_hit && (first_chunk == '0) && (end_chunk == RECORD_CHUNKS);
  assign chunks = rxp_seal_desc.hdr.length_dw[6:4];
  // Chunk bits of the address above a smaller record belong to the record index
  assign first_chunk = {1'b0, rxp_seal_desc.hdr.address[7:6]} & (RECORD_CHUNKS - 1'b1);
  assign end_chunk = first_chunk + chunks;
  assign shape_ok = (rxp_seal_desc.hdr.address[5:2] == '0) && (rxp_seal_desc.hdr.length_dw[3:0] == '0) &&
      (rxp_seal_desc.hdr.length_dw[LENGTH_W-1:7] == '0) && (chunks != '0) &&
      (end_chunk <= RECORD_CHUNKS) &&
      (rxp_seal_desc.hdr.first_be == 4'hF) && (rxp_seal_desc.hdr.last_be == 4'hF);

  always_comb begin
    check.record_index = rxp_seal_desc.record_index;
    check.rule_break   = !shape_ok || (internal && !internal_ok);
    check.poisoned     = rxp_seal_desc.hdr.poisoned;
    check.first_chunk  = first_chunk;
    check.end_chunk    = end_chunk;
  end

  // Number the record starts of each context. The context's last number is read as a sealed
  // entry opens, and the entry takes its number in the next cycle. A record start whose number is
  // written in the cycle of the next read of its context is forwarded, because that read still
  // returns the older number.
  logic                                  record_start;
  logic                                  number_read;
  out_record_number_t                    number_read_data;
  logic                                  pending_q;
  logic                                  pending_start_q;
  logic               [   CONTEXT_W-1:0] pending_context_q;
  out_entry_t                            pending_entry_q;
  logic                                  forward_q;
  out_record_number_t                    forward_number_q;
  out_record_number_t                    arrival_number;
  logic                                  number_write;
  out_record_number_t                    entry_number_q  [OUT_ENTRIES];
  out_record_number_t [ OUT_ENTRIES-1:0] entry_number;

  // An engine record leaves the context's record numbers alone
  assign record_start = candidate && !internal && shape_ok && (first_chunk == '0);
  assign number_read = entry_open && candidate;
  assign arrival_number = (forward_q ? forward_number_q : number_read_data) +
      out_record_number_t'(pending_start_q);
  assign number_write = pending_q && pending_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      forward_q <= 1'b0;
    end else begin
      pending_q <= number_read;
      forward_q <= number_read && number_write &&
          (rxp_seal_desc.context_id[CONTEXT_W-1:0] == pending_context_q);
    end
  end

  always_ff @(posedge clk) begin
    if (number_read) begin
      pending_start_q   <= record_start;
      pending_context_q <= rxp_seal_desc.context_id[CONTEXT_W-1:0];
      pending_entry_q   <= write_entry;
    end
    if (number_write) begin
      forward_number_q <= arrival_number;
    end
  end

  gva_ram_1r1w #(
      .WIDTH($bits(out_record_number_t)),
      .DEPTH(NUM_CONTEXTS),
      .MACRO("fakeregfile_32x46")
  ) u_number_ram (
      .clk         (clk),
      .write_enable(sweep_active_q || number_write),
      .write_addr  (sweep_active_q ? sweep_index_q : pending_context_q),
      .write_data  (sweep_active_q ? '0 : arrival_number),
      .read_enable (number_read),
      .read_addr   (rxp_seal_desc.context_id[CONTEXT_W-1:0]),
      .read_data   (number_read_data)
  );

  // Gate the clock of each entry's context, which loads only when the entry opens. The number
  // loads in the cycle after, and only for a sealed entry.
  for (genvar index = 0; index < OUT_ENTRIES; index++) begin : gen_entry
    logic entry_clk;

    gva_clock_gate u_entry_gate (
        .clk        (clk),
        .enable     (entry_open && (write_entry == out_entry_t'(index))),
        .test_enable(1'b0),
        .clk_gated  (entry_clk)
    );

    logic               [CONTEXT_W-1:0] context_r;
    out_record_number_t                 number_q;

    always_ff @(posedge entry_clk or negedge rst_n) begin
      if (!rst_n) begin
        context_r <= '0;
      end else begin
        context_r <= rxp_seal_desc.context_id[CONTEXT_W-1:0];
      end
    end

    always_ff @(posedge clk) begin
      if (pending_q && (pending_entry_q == out_entry_t'(index))) begin
        number_q <= arrival_number;
      end
    end

    assign entry_context_q[index] = context_r;
    assign entry_number_q[index]  = number_q;
  end

  // Pack the entry fields for the decision and the output stage
  always_comb begin
    for (int unsigned index = 0; index < OUT_ENTRIES; index++) begin
      entry_context[index] = entry_context_q[index];
      entry_number[index]  = entry_number_q[index];
    end
  end

  // Find the record whose piece failed on output
  logic               failed;
  logic [CONTEXT_W-1:0] failed_context;
  out_record_number_t failed_number;

  assign failed = emit_abandon;
  assign failed_context = emit_abandon_context;
  assign failed_number = entry_number_q[emit_abandon_entry];

  // Mark each entry. A zeroize kills every sealed entry of its context, and a failed piece kills
  // only the rest of its own record, so that later records of the context are still sealed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_candidate_q <= '0;
      entry_kill_q      <= '0;
      entry_chain_q     <= '0;
      entry_internal_q  <= '0;
    end else begin
      for (int unsigned index = 0; index < OUT_ENTRIES; index++) begin
        if (entry_candidate_q[index] && (keys_seal_zeroize[entry_context_q[index]] ||
            (failed && !entry_internal_q[index] && (entry_context_q[index] == failed_context) &&
             ((pending_q && (pending_entry_q == out_entry_t'(index))) ?
              (arrival_number == failed_number) : (entry_number_q[index] == failed_number))))) begin
          entry_kill_q[index] <= 1'b1;
        end
      end
      if (chain_set) begin
        entry_chain_q[chain_entry] <= 1'b1;
      end
      if (entry_free) begin
        entry_chain_q[entry_free_entry] <= 1'b0;
      end
      if (entry_open) begin
        entry_candidate_q[write_entry] <= candidate;
        entry_internal_q[write_entry]  <= internal;
        entry_kill_q[write_entry]      <= 1'b0;
        entry_chain_q[write_entry]     <= 1'b0;
      end
    end
  end

  // Decide records and request keystream
  gva_seal_outbound_decide #(
      .NUM_CONTEXTS(NUM_CONTEXTS),
      .RECORD_BYTES(RECORD_BYTES)
  ) u_decide (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .check_write            (entry_open),
      .check_write_entry      (write_entry),
      .check_write_data       (check),
      .write_ptr              (write_ptr_q),
      .entry_candidate        (entry_candidate_q),
      .entry_kill             (entry_kill_q),
      .entry_internal         (entry_internal_q),
      .entry_context          (entry_context),
      .entry_number           (entry_number),
      .decide_ptr             (decide_ptr),
      .chain_set              (chain_set),
      .chain_entry            (chain_entry),
      .verdict_write          (verdict_write),
      .verdict_entry          (verdict_entry),
      .verdict_data           (verdict_data),
      .zeroize                (keys_seal_zeroize),
      .failed                 (emit_abandon),
      .failed_context         (emit_abandon_context),
      .failed_number          (failed_number),
      .emit_context           (emit_context),
      .ctx_quarantined        (ctx_quarantined),
      .out_keys_lookup_valid  (out_keys_lookup_valid),
      .keys_out_lookup_ready  (keys_out_lookup_ready),
      .out_keys_lookup        (out_keys_lookup),
      .keys_out_result_valid  (keys_out_result_valid),
      .keys_out_result        (keys_out_result),
      .out_keys_record_done   (out_keys_record_done),
      .out_keys_record_context(out_keys_record_context),
      .out_keys_issue_busy    (out_keys_issue_busy),
      .out_keys_issue_context (out_keys_issue_context),
      .keystream_room         (keystream_room),
      .out_aes_req_valid      (out_aes_req_valid),
      .aes_out_req_ready      (aes_out_req_ready),
      .out_aes_req            (out_aes_req),
      .hash_key_write         (hash_key_write),
      .hash_key_entry         (hash_key_entry),
      .hash_key               (hash_key)
  );

  // Encrypt, hash and send
  gva_seal_outbound_emit #(
      .NUM_CONTEXTS(NUM_CONTEXTS),
      .RECORD_BYTES(RECORD_BYTES)
  ) u_emit (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .beat_push              (input_fire),
      .beat_push_data         (rxp_seal_beat),
      .beat_room              (beat_room),
      .desc_write             (entry_open),
      .desc_write_entry       (write_entry),
      .desc_write_data        (rxp_seal_desc),
      .write_ptr              (write_ptr_q),
      .decide_ptr             (decide_ptr),
      .entry_candidate        (entry_candidate_q),
      .entry_kill             (entry_kill_q),
      .entry_chain            (entry_chain_q),
      .entry_context          (entry_context),
      .verdict_write          (verdict_write),
      .verdict_entry          (verdict_entry),
      .verdict_data           (verdict_data),
      .free_ptr               (free_ptr),
      .entry_free             (entry_free),
      .entry_free_entry       (entry_free_entry),
      .abandon                (emit_abandon),
      .abandon_entry          (emit_abandon_entry),
      .abandon_context        (emit_abandon_context),
      .current_context        (emit_context),
      .keystream_reserve      (out_aes_req_valid && aes_out_req_ready),
      .keystream_room         (keystream_room),
      .aes_out_rsp_valid      (aes_out_rsp_valid),
      .aes_out_rsp            (aes_out_rsp),
      .hash_key_write         (hash_key_write),
      .hash_key_entry         (hash_key_entry),
      .hash_key_data          (hash_key),
      .seal_txo_valid         (seal_txo_valid),
      .seal_txo_beat          (seal_txo_beat),
      .seal_txo_desc          (seal_txo_desc),
      .txo_seal_ready         (txo_seal_ready),
      .metadata_base          (metadata_base),
      .metadata_size_log2     (metadata_size_log2),
      .out_ghash_blk_valid    (out_ghash_blk_valid),
      .out_ghash_blk          (out_ghash_blk),
      .ghash_out_blk_ready    (ghash_out_blk_ready),
      .out_ghash_key          (out_ghash_key),
      .out_ghash_ekj0         (out_ghash_ekj0),
      .out_ghash_restore_state(out_ghash_restore_state),
      .ghash_out_tag_valid    (ghash_out_tag_valid),
      .ghash_out_tag          (ghash_out_tag),
      .ghash_out_save_valid   (ghash_out_save_valid),
      .ghash_out_save_state   (ghash_out_save_state),
      .out_ctx_event          (out_ctx_event),
      .seal_svc_events        (seal_svc_events),
      .seal_svc_error         (seal_svc_error),
      .out_svc_sec_events     (out_svc_sec_events),
      .seal_copy_outcome_valid(seal_copy_outcome_valid),
      .seal_copy_outcome_tag  (seal_copy_outcome_tag),
      .seal_copy_outcome      (seal_copy_outcome)
  );

endmodule
