// Release-after-tag proof harness

module gva_seal_inbound_release_formal
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_seal_inbound_pkg::*;
  import gva_aes_pkg::*;
  import gva_ghash_pkg::*;
#(
    localparam int unsigned FormalContexts = 2,
    localparam int unsigned FormalBuffers = 2,
    localparam int unsigned FormalRecordBytes = 64
) (
    input logic              rxp_seal_valid,
    input gva_beat_t         rxp_seal_beat,
    input gva_desc_t         rxp_seal_desc,
    input logic              txo_seal_ready,
    input logic              host_link_up,
    input logic              tick_us,
    input logic       [15:0] ctx_hold_timeout_us,
    input logic              keys_inb_lookup_ready,
    input logic              keys_inb_result_pick,
    input gva_key_result_t   keys_inb_result,
    input logic [FormalContexts-1:0] keys_seal_zeroize,
    input logic [FormalContexts-1:0] ctx_quarantined,
    input logic              ctx_inb_mark_valid,
    input context_t          ctx_inb_mark_context,
    input record_counter_t   ctx_inb_mark,
    input context_t          ctx_inb_read_context,
    input logic              aes_in_req_ready,
    input logic [AES_BLOCK_W-1:0] aes_in_rsp_block,
    input logic              aes_in_rsp_slot_valid,
    input logic              ghash_inb_blk_ready,
    input gva_ghash_result_t ghash_inb_result
);

  // Clock and reset
  logic clk;
  logic rst_n;
  logic sample;

  gva_formal_clock u_clock (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign sample = rst_n && !clk;

  // Unit under proof
  // Engine and key responses carry free data. The AES engine answers every
  // request 16 cycles later with its tag, GHASH gives one result two cycles
  // after each last block, and the key store answers each lookup once, after
  // any delay.
  localparam int unsigned AES_LATENCY = 16;
  localparam int unsigned BUFFER_W = $clog2(FormalBuffers);

  typedef logic [BUFFER_W-1:0] buffer_t;
  typedef logic [FormalBuffers-1:0] buffer_mask_t;

  typedef struct packed {
    logic    release_record;
    buffer_t buffer;
    pnum_t   pnum;
    logic    last;
  } ticket_t;

  typedef struct packed {
    buffer_t       buffer;
    context_t      context_id;
    logic          slot;
    logic          hold;
    logic          release_record;
    scrub_reason_e reason;
  } decided_record_t;
  localparam int unsigned GHASH_LATENCY = 2;

  logic              seal_txo_valid;
  gva_beat_t         seal_txo_beat;
  gva_desc_t         seal_txo_desc;
  logic              in_aes_req_valid;
  aes_req_t          in_aes_req;
  aes_rsp_t          aes_in_rsp;
  logic              aes_in_rsp_valid;
  logic              inb_keys_lookup_valid;
  logic              keys_inb_result_valid;
  logic              inb_ghash_blk_valid;
  gva_ghash_blk_t    inb_ghash_blk;
  logic              ghash_inb_result_valid;

  gva_seal_inbound #(
      .NUM_CONTEXTS    (FormalContexts),
      .NUM_HOLD_BUFFERS(FormalBuffers),
      .RECORD_BYTES    (FormalRecordBytes)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rxp_seal_valid        (rxp_seal_valid),
      .rxp_seal_beat         (rxp_seal_beat),
      .rxp_seal_desc         (rxp_seal_desc),
      .seal_rxp_ready        (),
      .seal_txo_valid        (seal_txo_valid),
      .seal_txo_beat         (seal_txo_beat),
      .seal_txo_desc         (seal_txo_desc),
      .txo_seal_ready        (txo_seal_ready),
      .host_link_up          (host_link_up),
      .tick_us               (tick_us),
      .ctx_hold_timeout_us   (ctx_hold_timeout_us),
      .inb_keys_lookup_valid (inb_keys_lookup_valid),
      .keys_inb_lookup_ready (keys_inb_lookup_ready),
      .inb_keys_lookup       (),
      .keys_inb_result_valid (keys_inb_result_valid),
      .keys_inb_result       (keys_inb_result),
      .inb_keys_release_valid(),
      .inb_keys_release      (),
      .keys_seal_zeroize     (keys_seal_zeroize),
      .ctx_quarantined       (ctx_quarantined),
      .ctx_inb_mark_valid    (ctx_inb_mark_valid),
      .ctx_inb_mark_context  (ctx_inb_mark_context),
      .ctx_inb_mark          (ctx_inb_mark),
      .ctx_inb_read_context  (ctx_inb_read_context),
      .inb_ctx_read_mark     (),
      .inb_ctx_read_seen     (),
      .in_aes_req_valid      (in_aes_req_valid),
      .aes_in_req_ready      (aes_in_req_ready),
      .in_aes_req            (in_aes_req),
      .aes_in_rsp_valid      (aes_in_rsp_valid),
      .aes_in_rsp            (aes_in_rsp),
      .inb_ghash_blk_valid   (inb_ghash_blk_valid),
      .inb_ghash_blk         (inb_ghash_blk),
      .ghash_inb_blk_ready   (ghash_inb_blk_ready),
      .inb_ghash_key         (),
      .inb_ghash_ekj0        (),
      .inb_ghash_expected_tag(),
      .ghash_inb_result_valid(ghash_inb_result_valid),
      .ghash_inb_result      (ghash_inb_result),
      .inb_ctx_event         (),
      .inb_ctx_free_buffers  (),
      .seal_svc_events       (),
      .seal_svc_error        ()
  );

  // AES responses, 16 cycles after each request
  logic [AES_LATENCY-1:0] aes_valid_q;
  logic [AES_TAG_W-1:0] aes_tag_q[AES_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aes_valid_q <= '0;
    end else begin
      aes_valid_q <= {aes_valid_q[AES_LATENCY-2:0], in_aes_req_valid && aes_in_req_ready};
    end
  end

  always_ff @(posedge clk) begin
    aes_tag_q[0] <= in_aes_req.tag;
    for (int stage = 1; stage < AES_LATENCY; stage++) begin
      aes_tag_q[stage] <= aes_tag_q[stage-1];
    end
  end

  assign aes_in_rsp_valid = aes_valid_q[AES_LATENCY-1];
  assign aes_in_rsp = '{
          block: aes_in_rsp_block,
          slot_valid: aes_in_rsp_slot_valid,
          tag: aes_tag_q[AES_LATENCY-1]
      };

  // GHASH results, two cycles after each last block, with the buffer hashed
  logic last_block;
  logic [GHASH_LATENCY-1:0] ghash_valid_q;
  buffer_t ghash_buffer_q[GHASH_LATENCY];

  assign last_block = inb_ghash_blk_valid && ghash_inb_blk_ready && inb_ghash_blk.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghash_valid_q <= '0;
    end else begin
      ghash_valid_q <= {ghash_valid_q[GHASH_LATENCY-2:0], last_block};
    end
  end

  always_ff @(posedge clk) begin
    ghash_buffer_q[0] <= u_dut.u_verify.hash_buffer_q;
    ghash_buffer_q[1] <= ghash_buffer_q[0];
  end

  assign ghash_inb_result_valid = ghash_valid_q[GHASH_LATENCY-1];

  // Count the J0 responses still in the AES pipeline
  logic [4:0] aes_j0_count;

  always_comb begin
    aes_j0_count = '0;
    for (int stage = 0; stage < AES_LATENCY; stage++) begin
      aes_j0_count += 5'(aes_valid_q[stage] && !aes_tag_q[stage][AES_TAG_KEYSTREAM]);
    end
  end

  // Key results, one for each lookup
  logic lookup_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_open_q <= 1'b0;
    end else if (inb_keys_lookup_valid && keys_inb_lookup_ready) begin
      lookup_open_q <= 1'b1;
    end else if (keys_inb_result_valid) begin
      lookup_open_q <= 1'b0;
    end
  end

  assign keys_inb_result_valid = lookup_open_q && keys_inb_result_pick;

  // Buffers whose latest GHASH result matched since allocation
  buffer_mask_t passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      if (ghash_inb_result_valid) begin
        passed_q[ghash_buffer_q[GHASH_LATENCY-1]] <= ghash_inb_result.match;
      end
      if (u_dut.alloc_valid) begin
        passed_q[u_dut.alloc_buffer] <= 1'b0;
      end
    end
  end

  // Follow the output register
  // Plain TLPs and markers also leave through this register, so each beat is
  // marked as it is loaded, together with whether its record had passed. A
  // release passes when the bit of its buffer was set as its header was
  // loaded and is still set as each later beat is loaded, which also shows
  // that the buffer was not reallocated in between. The bit travels with the
  // beat because the buffer can be scrubbed and reused while the last beat
  // still waits for ready.
  logic load_release;
  buffer_t load_buffer;
  logic header_passed_q;
  logic release_out_q;
  logic release_passed_q;

  assign load_release = u_dut.u_release.load_header || u_dut.u_release.load_payload;
  assign load_buffer = u_dut.u_release.ticket.buffer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_passed_q <= 1'b0;
      release_out_q <= 1'b0;
      release_passed_q <= 1'b0;
    end else if (u_dut.u_release.out_load) begin
      release_out_q <= load_release;
      if (u_dut.u_release.load_header) begin
        header_passed_q <= passed_q[load_buffer];
        release_passed_q <= passed_q[load_buffer];
      end else begin
        release_passed_q <= header_passed_q && passed_q[load_buffer];
      end
    end
  end

  // Every release beat belongs to a record whose tag matched before its header
  always_comb begin
    if (sample) begin
      release_passed_a : assert (!(seal_txo_valid && release_out_q) || release_passed_q);
    end
  end

`ifdef GUIDE_COVER
  // Narrow the inputs for the cover task only, which keeps its search short. A trace found under
  // these assumptions is still a trace of the unit.
  always_comb begin
    if (sample) begin
      assume (host_link_up && !tick_us);
      assume ((keys_seal_zeroize == '0) && (ctx_quarantined == '0) && !ctx_inb_mark_valid);
      assume (txo_seal_ready && aes_in_req_ready && ghash_inb_blk_ready);
      assume (keys_inb_lookup_ready && keys_inb_result_pick);
      assume (ghash_inb_result.match);
    end
  end
`endif

  // A release is reached
  always_comb begin
    if (sample) begin
      release_c : cover (seal_txo_valid && txo_seal_ready && release_out_q);
    end
  end

  // Induction invariants
  // Records are numbered in close order (mod 64). The harness keeps the
  // buffer of each number, the number of each buffer and the number of each
  // ticket, and ties the ticket
  // queue, the verify queue and stages and the decided FIFO to that order,
  // so the head release ticket and the head decided record are one record.
  localparam int unsigned SEQ_W = 3;
  localparam int unsigned TICKETS = 2 * FormalBuffers;
  localparam int unsigned TICKET_INDEX_W = $clog2(TICKETS);
  localparam int unsigned TICKET_COUNT_W = $clog2(TICKETS + 1);
  localparam int unsigned DECIDED = 4;

  typedef logic [SEQ_W-1:0] seq_t;

  seq_t closes_q;
  seq_t popped_q;
  buffer_t seq_buffer_q[2**SEQ_W];
  seq_t buffer_seq_q[FormalBuffers];
  seq_t ticket_head_seq_q;
  seq_t ticket_seq_q[TICKETS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closes_q <= '0;
      popped_q <= '0;
    end else begin
      if (u_dut.verify_push_valid) begin
        closes_q <= closes_q + 1'b1;
      end
      if (u_dut.u_release.decided_pop) begin
        popped_q <= popped_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (u_dut.verify_push_valid) begin
      seq_buffer_q[closes_q] <= u_dut.verify_push_buffer;
      buffer_seq_q[u_dut.verify_push_buffer] <= closes_q;
    end
    if (u_dut.u_release.ticket_write) begin
      ticket_seq_q[u_dut.u_release.ticket_write_q] <= closes_q;
    end
    if (u_dut.u_release.ticket_bypass) begin
      ticket_head_seq_q <= closes_q;
    end else if (u_dut.u_release.ticket_read) begin
      ticket_head_seq_q <= ticket_seq_q[u_dut.u_release.ticket_read_q];
    end
  end

  // Records in order: decided FIFO, result, hash, prepare, verify queue
  logic [2:0] decided_count;
  logic [BUFFER_W+1:0] queue_count;
  logic result_held;
  logic hash_held;
  logic prep_held;
  seq_t result_seq;
  seq_t hash_seq;
  seq_t prep_seq;
  seq_t queue_seq;
  logic [TICKET_COUNT_W-1:0] ticket_count;
  logic [BUFFER_W+1:0] closed_count;

  assign decided_count = 3'(u_dut.u_release.u_decided.count);
  assign queue_count = (BUFFER_W + 2)'(u_dut.u_verify.queue_stored_q) +
      (BUFFER_W + 2)'(u_dut.u_verify.queue_valid_q);
  assign ticket_count = u_dut.u_release.ticket_count_q;
  assign result_held = u_dut.u_verify.result_valid_q;
  assign hash_held = u_dut.u_verify.hash_valid_q;
  assign prep_held = (u_dut.u_verify.prep_state_q != 3'd0);
  assign result_seq = popped_q + seq_t'(decided_count);
  assign hash_seq = result_seq + seq_t'(result_held);
  assign prep_seq = hash_seq + seq_t'(hash_held);
  assign queue_seq = prep_seq + seq_t'(prep_held);

  always_comb begin
    closed_count = '0;
    for (int buffer = 0; buffer < FormalBuffers; buffer++) begin
      closed_count += (BUFFER_W + 2)'(u_dut.u_table.state_q[buffer] == BUFFER_CLOSED);
    end
  end

  always_comb begin
    if (sample) begin
      // Scrub engine and post-reset scrub
      scrub_state_a : assert (!u_dut.u_table.scrub_active_q ||
          (u_dut.u_table.state_q[u_dut.u_table.scrub_buffer_q] == BUFFER_SCRUB));
      init_quiet_a : assert (!u_dut.u_table.init_q || (!u_dut.u_intake.in_valid_q &&
          (closes_q == popped_q) && (ticket_count == '0) && (closed_count == '0)));

      // A metadata unit that reaches its second beat has its buffer
      meta_unit_open_a : assert (!((u_dut.u_intake.mode_q == 3'd3) && u_dut.u_intake.beat_q[0]) ||
          u_dut.u_intake.unit_open_q);

      // Counts and pointers
      closed_count_a : assert (seq_t'(closes_q - popped_q) == seq_t'(closed_count));
      queue_end_a : assert (queue_seq + seq_t'(queue_count) == closes_q);
      tickets_ptr_a : assert (u_dut.u_release.ticket_write_q ==
          TICKET_INDEX_W'(u_dut.u_release.ticket_read_q + u_dut.u_release.ticket_stored_q));
      tickets_stored_a : assert (((TICKET_COUNT_W + 1)'(ticket_count) ==
          (TICKET_COUNT_W + 1)'(u_dut.u_release.ticket_stored_q) +
          (TICKET_COUNT_W + 1)'(u_dut.u_release.ticket_valid_q)) &&
          (u_dut.u_release.ticket_stored_q <= TICKET_COUNT_W'(TICKETS)));
      tickets_head_a : assert ((u_dut.u_release.ticket_stored_q == '0) ||
          u_dut.u_release.ticket_valid_q);
      decided_ptr_a : assert (u_dut.u_release.u_decided.write_index ==
          2'(u_dut.u_release.u_decided.read_index + decided_count));
      queue_ptr_a : assert (u_dut.u_verify.queue_write_q ==
          buffer_t'(u_dut.u_verify.queue_read_q + u_dut.u_verify.queue_stored_q));
      queue_head_a : assert ((u_dut.u_verify.queue_stored_q == '0) || u_dut.u_verify.queue_valid_q);
      queue_stored_a : assert (u_dut.u_verify.queue_stored_q <= (BUFFER_W + 1)'(FormalBuffers));
      tickets_count_a : assert (ticket_count <= TICKET_COUNT_W'(TICKETS));
      decided_count_a : assert (decided_count <= 3'(DECIDED));
      ekj0_count_a : assert (u_dut.u_verify.ekj0_stored_q <= 2'd2);
      ekj0_records_a : assert (aes_j0_count + 5'(u_dut.u_verify.ekj0_stored_q) +
          5'(u_dut.u_verify.ekj0_valid_q) ==
          5'(u_dut.u_verify.prep_state_q == 3'd5) + 5'(u_dut.u_verify.hash_valid_q));
      ekj0_ptr_a : assert (u_dut.u_verify.ekj0_write_q ==
          (u_dut.u_verify.ekj0_read_q ^ u_dut.u_verify.ekj0_stored_q[0]));

      // Stages hold the buffer of their number, and that buffer is closed
      result_buffer_a : assert (!result_held || ((seq_buffer_q[result_seq] ==
          u_dut.u_verify.result_q.buffer) && (buffer_seq_q[u_dut.u_verify.result_q.buffer] == result_seq) &&
          (u_dut.u_table.state_q[u_dut.u_verify.result_q.buffer] == BUFFER_CLOSED)));
      hash_buffer_a : assert (!hash_held || ((seq_buffer_q[hash_seq] ==
          u_dut.u_verify.hash_buffer_q) && (buffer_seq_q[u_dut.u_verify.hash_buffer_q] == hash_seq) &&
          (u_dut.u_table.state_q[u_dut.u_verify.hash_buffer_q] == BUFFER_CLOSED)));
      prep_buffer_a : assert (!prep_held || ((seq_buffer_q[prep_seq] ==
          u_dut.u_verify.prep_buffer_q) && (buffer_seq_q[u_dut.u_verify.prep_buffer_q] == prep_seq) &&
          (u_dut.u_table.state_q[u_dut.u_verify.prep_buffer_q] == BUFFER_CLOSED)));

      // Tag result in flight and its outcome
      ghash_first_a : assert (!ghash_valid_q[0] || (result_held &&
          (u_dut.u_verify.result_state_q == 2'd0) && !ghash_valid_q[1] &&
          (ghash_buffer_q[0] == u_dut.u_verify.result_q.buffer)));
      ghash_second_a : assert (!ghash_valid_q[1] || (result_held &&
          (u_dut.u_verify.result_state_q == 2'd0) &&
          (ghash_buffer_q[1] == u_dut.u_verify.result_q.buffer)));
      result_passed_a : assert (!(result_held && ((u_dut.u_verify.result_state_q == 2'd1) ||
          (u_dut.u_verify.result_state_q == 2'd2) ||
          (u_dut.u_verify.result_q.verdict == RECORD_ACCEPT))) ||
          passed_q[u_dut.u_verify.result_q.buffer]);
      result_verdict_a : assert (!(result_held && (u_dut.u_verify.result_state_q != 2'd3)) ||
          (u_dut.u_verify.result_q.verdict == RECORD_TAG_FAIL));

      // Release in progress
      release_head_a : assert ((u_dut.u_release.out_state_q == 2'd0) ||
          (u_dut.u_release.ticket_valid && u_dut.u_release.ticket.release_record &&
          u_dut.u_release.decided_valid && u_dut.u_release.decided.release_record));
      release_header_a : assert (!(u_dut.u_release.out_state_q == 2'd2) || header_passed_q);
      release_state_a : assert (u_dut.u_release.out_state_q != 2'd3);
    end
  end

  // Verify queue entries
  for (genvar entry = 0; entry < FormalBuffers; entry++) begin : gen_queue
    buffer_t queue_buffer;
    logic queue_live;
    if (entry == 0) begin : gen_head
      assign queue_buffer = u_dut.u_verify.queue_buffer;
    end else begin : gen_stored
      assign queue_buffer =
          u_dut.u_verify.u_queue.gen_exact.memory[buffer_t'(u_dut.u_verify.queue_read_q + entry - 1)];
    end
    assign queue_live = (BUFFER_W + 2)'(entry) < queue_count;
    always_comb begin
      if (sample) begin
        queue_entry_a : assert (!queue_live || ((seq_buffer_q[queue_seq + seq_t'(entry)] == queue_buffer) &&
            (buffer_seq_q[queue_buffer] == queue_seq + seq_t'(entry)) &&
            (u_dut.u_table.state_q[queue_buffer] == BUFFER_CLOSED)));
      end
    end
  end

  // Decided FIFO entries
  for (genvar entry = 0; entry < DECIDED; entry++) begin : gen_decided
    decided_record_t decided;
    logic decided_live;
    assign decided = u_dut.u_release.u_decided.entries[2'(u_dut.u_release.u_decided.read_index + entry)];
    assign decided_live = 3'(entry) < decided_count;
    always_comb begin
      if (sample) begin
        decided_entry_a : assert (!decided_live || ((seq_buffer_q[popped_q + seq_t'(entry)] == decided.buffer) &&
            (buffer_seq_q[decided.buffer] == popped_q + seq_t'(entry)) &&
            (u_dut.u_table.state_q[decided.buffer] == BUFFER_CLOSED) &&
            (!decided.release_record || passed_q[decided.buffer])));
      end
    end
  end

  // Ticket queue entries: numbers run on by one after each release ticket
  // Entry 0 is the head register and the others sit in the register file.
  for (genvar entry = 0; entry < TICKETS; entry++) begin : gen_ticket
    ticket_t ticket;
    seq_t ticket_seq;
    seq_t next_seq;
    logic ticket_live;
    logic next_live;
    logic [TICKET_INDEX_W-1:0] index;
    assign index = TICKET_INDEX_W'(u_dut.u_release.ticket_read_q + entry - 1);
    if (entry == 0) begin : gen_head
      assign ticket = u_dut.u_release.ticket;
      assign ticket_seq = ticket_head_seq_q;
    end else begin : gen_stored
      assign ticket = u_dut.u_release.u_tickets.gen_exact.memory[index];
      assign ticket_seq = ticket_seq_q[index];
    end
    assign next_seq = ticket_seq_q[TICKET_INDEX_W'(index + 1)];
    assign ticket_live = TICKET_COUNT_W'(entry) < ticket_count;
    assign next_live = TICKET_COUNT_W'(entry + 1) < ticket_count;
    always_comb begin
      if (sample) begin
        ticket_entry_a : assert (!ticket_live || ((!ticket.release_record ||
            ((seq_buffer_q[ticket_seq] == ticket.buffer) &&
            (buffer_seq_q[ticket.buffer] == ticket_seq))) &&
            (!next_live || (next_seq == ticket_seq + seq_t'(ticket.release_record))) &&
            (next_live || (closes_q == ticket_seq + seq_t'(ticket.release_record)))));
        if (entry == 0) begin
          ticket_head_a : assert (ticket_live ? (ticket_seq == popped_q) : (closes_q == popped_q));
        end
      end
    end
  end
endmodule
