// Key store, epochs and counters
module gva_keys
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_aes_pkg::aes_rsp_t;
  import gva_keys_pkg::target_e;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    parameter int unsigned NUM_HOLD_BUFFERS = gva_pkg::NUM_HOLD_BUFFERS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES,
    localparam int unsigned CONTEXT_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1,
    localparam type context_mask_t = logic [NUM_CONTEXTS-1:0]
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    // Key port
    input  logic           kmgr_keys_valid,
    output logic           keys_kmgr_ready,
    input  gva_key_write_t kmgr_keys_write,

    // Enclave link, zeroizes every context when it goes down
    input logic enclave_link_up,

    // Microsecond tick of the time base
    input logic tick_us,

    // Key-store read of the AES engine
    input  logic                 aes_keys_rd_valid,
    input  context_t             aes_keys_rd_context,
    input  logic                 aes_keys_rd_slot,
    output logic     [KEY_W-1:0] keys_aes_rd_key,
    output logic                 keys_aes_rd_slot_valid,

    // Key-load client of the AES engine (H = E(K, 0))
    output logic     keys_aes_req_valid,
    input  logic     aes_keys_req_ready,
    output aes_req_t keys_aes_req,
    input  logic     aes_keys_rsp_valid,
    input  aes_rsp_t aes_keys_rsp,

    // Holds both directions off the AES engine while the key store is written
    output logic keys_aes_hold,

    // Lookup of the outbound stage
    input  logic            out_keys_lookup_valid,
    output logic            keys_out_lookup_ready,
    input  gva_key_lookup_t out_keys_lookup,
    output logic            keys_out_result_valid,

    // Lookup of the inbound verifier
    input  logic            inb_keys_lookup_valid,
    output logic            keys_inb_lookup_ready,
    input  gva_key_lookup_t inb_keys_lookup,
    output logic            keys_inb_result_valid,

    // Lookup of the sealed-read verifier
    input  logic            rd_keys_lookup_valid,
    output logic            keys_rd_lookup_ready,
    input  gva_key_lookup_t rd_keys_lookup,
    output logic            keys_rd_result_valid,

    // Lookup result, shared by the three clients
    output gva_key_result_t keys_seal_result,

    // Outbound record closed or abandoned, and the context whose keystream requests are in issue
    input logic     out_keys_record_done,
    input context_t out_keys_record_context,
    input logic     out_keys_issue_busy,
    input context_t out_keys_issue_context,

    // Slot holds released by the verifiers
    input logic          inb_keys_release_valid,
    input gva_slot_ref_t inb_keys_release,
    input logic          rd_keys_release_valid,
    input gva_slot_ref_t rd_keys_release,

    // Contexts zeroized in this cycle
    output context_mask_t keys_seal_zeroize,

    // Sealed-path registers
    input  logic                   svc_sec_valid,
    input  gva_sec_req_t           svc_sec_req,
    output logic                   keys_svc_rsp_valid,
    output logic            [31:0] keys_svc_rdata,
    output gva_sec_events_t        keys_svc_sec_events
);

  localparam int unsigned NUM_SLOTS = 2 * NUM_CONTEXTS;
  localparam int unsigned SLOT_INDEX_W = $clog2(NUM_SLOTS);
  localparam int unsigned H_DEPTH = NUM_SLOTS + 1;
  localparam int unsigned H_ADDR_W = $clog2(H_DEPTH);
  localparam int unsigned GRACE_W = 16;
  localparam int unsigned WORD_W = 32;

  // Context state in flops
  logic            [   NUM_SLOTS-1:0] slot_valid_q;
  logic            [NUM_CONTEXTS-1:0] active_q;
  logic            [NUM_CONTEXTS-1:0] pending_q;
  logic            [NUM_CONTEXTS-1:0] record_open_q;
  logic            [NUM_CONTEXTS-1:0] grace_running;
  logic            [   NUM_SLOTS-1:0] slot_valid_now;
  logic            [NUM_CONTEXTS-1:0] rollover_ready;
  logic            [NUM_CONTEXTS-1:0] context_enabled;

  // Loader connections
  logic                               block_lookups;
  logic            [   NUM_SLOTS-1:0] slot_clear;
  logic                               link_down;
  context_mask_t                      context_zeroize;
  logic                               slot_set;
  logic            [SLOT_INDEX_W-1:0] slot_set_index;
  logic                               h_write;
  logic            [    H_ADDR_W-1:0] h_write_addr;
  logic            [   2*BLOCK_W-1:0] h_write_data;
  logic                               table_init_write;
  logic            [   CONTEXT_W-1:0] table_init_context;
  logic                               refusal_valid;
  logic            [   CONTEXT_W-1:0] refusal_context;
  logic                               refusal_slot;
  logic            [             1:0] refusal_reason;
  logic                               key_refused_event;

  // Holds
  logic            [   CONTEXT_W-1:0] hold_query_context;
  logic            [HOLD_COUNT_W-1:0] hold_counts        [2];
  logic                               write_held;

  // Register request and global registers
  logic                               request_pending;
  gva_sec_req_t                       request;
  target_e                            request_target;
  logic            [   CONTEXT_W-1:0] request_context;
  logic            [      WORD_W-1:0] global_read_data;
  logic            [     GRACE_W-1:0] grace_us;
  record_counter_t                    limit;

  // Lookup pipeline
  logic                               take_register;
  logic                               stage1_valid;
  logic                               stage2_valid;
  logic            [   CONTEXT_W-1:0] stage1_context;
  logic            [   CONTEXT_W-1:0] take_context;
  logic            [   CONTEXT_W-1:0] update_context;
  logic                               update_rolls;
  logic                               update_opens;
  logic                               update_set_pending;
  logic                               update_take_hold;
  logic                               update_slot;
  logic                               register_write;
  target_e                            register_target;
  logic            [      WORD_W-1:0] register_data;

  // Loader
  gva_keys_loader #(
      .NUM_CONTEXTS    (NUM_CONTEXTS),
      .NUM_HOLD_BUFFERS(NUM_HOLD_BUFFERS),
      .RECORD_BYTES    (RECORD_BYTES)
  ) u_loader (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .kmgr_keys_valid       (kmgr_keys_valid),
      .keys_kmgr_ready       (keys_kmgr_ready),
      .kmgr_keys_write       (kmgr_keys_write),
      .enclave_link_up       (enclave_link_up),
      .aes_keys_rd_valid     (aes_keys_rd_valid),
      .aes_keys_rd_context   (aes_keys_rd_context),
      .aes_keys_rd_slot      (aes_keys_rd_slot),
      .keys_aes_rd_key       (keys_aes_rd_key),
      .keys_aes_rd_slot_valid(keys_aes_rd_slot_valid),
      .keys_aes_req_valid    (keys_aes_req_valid),
      .aes_keys_req_ready    (aes_keys_req_ready),
      .keys_aes_req          (keys_aes_req),
      .aes_keys_rsp_valid    (aes_keys_rsp_valid),
      .aes_keys_rsp          (aes_keys_rsp),
      .keys_aes_hold         (keys_aes_hold),
      .context_active        (active_q),
      .slot_valid            (slot_valid_q),
      .grace_running         (grace_running),
      .write_held            (write_held),
      .stage1_busy           (stage1_valid),
      .stage2_busy           (stage2_valid),
      .block_lookups         (block_lookups),
      .slot_clear            (slot_clear),
      .link_down             (link_down),
      .context_zeroize       (context_zeroize),
      .keys_seal_zeroize     (keys_seal_zeroize),
      .slot_set              (slot_set),
      .slot_set_index        (slot_set_index),
      .h_write               (h_write),
      .h_write_addr          (h_write_addr),
      .h_write_data          (h_write_data),
      .table_init_write      (table_init_write),
      .table_init_context    (table_init_context),
      .refusal_valid         (refusal_valid),
      .refusal_context       (refusal_context),
      .refusal_slot          (refusal_slot),
      .refusal_reason        (refusal_reason),
      .key_refused_event     (key_refused_event)
  );

  // Register request, SEAL_GRACE, SEAL_LIMIT and KEY_REFUSAL
  gva_keys_registers #(
      .NUM_CONTEXTS(NUM_CONTEXTS)
  ) u_registers (
      .clk             (clk),
      .rst_n           (rst_n),
      .svc_sec_valid   (svc_sec_valid),
      .svc_sec_req     (svc_sec_req),
      .request_pending (request_pending),
      .request         (request),
      .request_target  (request_target),
      .request_context (request_context),
      .request_taken   (take_register),
      .context_enabled (context_enabled),
      .global_read_data(global_read_data),
      .register_write  (register_write),
      .register_target (register_target),
      .register_data   (register_data),
      .refusal_valid   (refusal_valid),
      .refusal_context (refusal_context),
      .refusal_slot    (refusal_slot),
      .refusal_reason  (refusal_reason),
      .grace_us        (grace_us),
      .limit           (limit)
  );

  // Lookups, rollovers and register accesses
  gva_keys_lookup #(
      .NUM_CONTEXTS(NUM_CONTEXTS)
  ) u_lookup (
      .clk                  (clk),
      .rst_n                (rst_n),
      .out_keys_lookup_valid(out_keys_lookup_valid),
      .keys_out_lookup_ready(keys_out_lookup_ready),
      .out_keys_lookup      (out_keys_lookup),
      .keys_out_result_valid(keys_out_result_valid),
      .inb_keys_lookup_valid(inb_keys_lookup_valid),
      .keys_inb_lookup_ready(keys_inb_lookup_ready),
      .inb_keys_lookup      (inb_keys_lookup),
      .keys_inb_result_valid(keys_inb_result_valid),
      .rd_keys_lookup_valid (rd_keys_lookup_valid),
      .keys_rd_lookup_ready (keys_rd_lookup_ready),
      .rd_keys_lookup       (rd_keys_lookup),
      .keys_rd_result_valid (keys_rd_result_valid),
      .keys_seal_result     (keys_seal_result),
      .block_lookups        (block_lookups),
      .h_write              (h_write),
      .h_write_addr         (h_write_addr),
      .h_write_data         (h_write_data),
      .table_init_write     (table_init_write),
      .table_init_context   (table_init_context),
      .slot_valid           (slot_valid_q),
      .link_down            (link_down),
      .context_active       (active_q),
      .pending              (pending_q),
      .record_open          (record_open_q),
      .grace_running        (grace_running),
      .rollover_ready       (rollover_ready),
      .issue_busy           (out_keys_issue_busy),
      .issue_context        (out_keys_issue_context[CONTEXT_W-1:0]),
      .hold_counts          (hold_counts),
      .request_pending      (request_pending),
      .request              (request),
      .request_target       (request_target),
      .request_context      (request_context),
      .global_read_data     (global_read_data),
      .limit                (limit),
      .take_register        (take_register),
      .stage1_valid         (stage1_valid),
      .stage2_valid         (stage2_valid),
      .stage1_context       (stage1_context),
      .take_context         (take_context),
      .update_context       (update_context),
      .update_rolls         (update_rolls),
      .update_opens         (update_opens),
      .update_set_pending   (update_set_pending),
      .update_take_hold     (update_take_hold),
      .update_slot          (update_slot),
      .register_write       (register_write),
      .register_target      (register_target),
      .register_data        (register_data),
      .keys_svc_rsp_valid   (keys_svc_rsp_valid),
      .keys_svc_rdata       (keys_svc_rdata)
  );

  // Grace periods
  gva_keys_grace #(
      .NUM_CONTEXTS(NUM_CONTEXTS)
  ) u_grace (
      .clk             (clk),
      .rst_n           (rst_n),
      .tick_us         (tick_us),
      .grace_us        (grace_us),
      .rollover_valid  (update_rolls),
      .rollover_context(update_context),
      .context_zeroize (context_zeroize),
      .grace_running   (grace_running)
  );

  assign keys_svc_sec_events = '{
          quarantine_entered: 1'b0,
          quarantined_drop: 1'b0,
          exhausted_drop: 1'b0,
          no_key_drop: 1'b0,
          key_refused: key_refused_event
      };

  // Derived context state
  always_comb begin
    for (int unsigned context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
      context_enabled[context_id] = slot_valid_q[{context_id[CONTEXT_W-1:0], active_q[context_id]}];
    end
  end

  assign slot_valid_now = slot_valid_q & ~{NUM_SLOTS{link_down}};

  // A pending rollover waits for the record boundary and the other slot
  always_comb begin
    for (int unsigned context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
      rollover_ready[context_id] = pending_q[context_id] && !record_open_q[context_id] &&
          slot_valid_now[{context_id[CONTEXT_W-1:0], !active_q[context_id]}];
    end
  end

  // Per-context flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      active_q <= '0;
      pending_q <= '0;
      record_open_q <= '0;
    end else begin
      slot_valid_q <= (slot_valid_q & ~slot_clear) | (NUM_SLOTS'(slot_set) << slot_set_index);
      for (int unsigned context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
        logic updated;
        logic rolls;
        logic standby_cleared;
        updated = update_context == context_id[CONTEXT_W-1:0];
        rolls = update_rolls && updated;
        standby_cleared = slot_clear[{context_id[CONTEXT_W-1:0], !active_q[context_id]}];

        // Flip on rollover
        if (rolls) begin
          active_q[context_id] <= !active_q[context_id];
        end

        // Pending rollover
        if (context_zeroize[context_id] || standby_cleared || rolls) begin
          pending_q[context_id] <= 1'b0;
        end else if (update_set_pending && updated) begin
          pending_q[context_id] <= 1'b1;
        end

        // Open outbound record. A link-down zeroize can meet an allocation, whose record it
        // then discards.
        if (context_zeroize[context_id]) begin
          record_open_q[context_id] <= 1'b0;
        end else if (update_opens && updated) begin
          record_open_q[context_id] <= 1'b1;
        end else if (out_keys_record_done &&
                     out_keys_record_context[CONTEXT_W-1:0] == context_id[CONTEXT_W-1:0]) begin
          record_open_q[context_id] <= 1'b0;
        end
      end
    end
  end

  // Slot hold counts, queried for a register read or for the key port's refusal check
  assign hold_query_context = take_register ? take_context :
      kmgr_keys_write.context_id[CONTEXT_W-1:0];

  gva_keys_holds #(
      .NUM_CONTEXTS(NUM_CONTEXTS)
  ) u_holds (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage1_valid      (stage1_valid),
      .stage1_context    (stage1_context),
      .take_valid        (update_take_hold),
      .take_context      (update_context),
      .take_slot         (update_slot),
      .inb_release_valid (inb_keys_release_valid),
      .inb_release       (inb_keys_release),
      .rd_release_valid  (rd_keys_release_valid),
      .rd_release        (rd_keys_release),
      .table_init_write  (table_init_write),
      .table_init_context(table_init_context),
      .query_context     (hold_query_context),
      .query_counts      (hold_counts)
  );

  assign write_held = hold_counts[kmgr_keys_write.slot] != '0;

  // Context fields above the index are zero at reduced sizes
  logic unused_context_bits;
  assign unused_context_bits = ^{out_keys_record_context, out_keys_issue_context};

endmodule
