// Key store, epochs and counters
module gva_keys
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_aes_pkg::aes_rsp_t;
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
    output gva_key_result_t keys_out_result,

    // Lookup of the inbound verifier
    input  logic            inb_keys_lookup_valid,
    output logic            keys_inb_lookup_ready,
    input  gva_key_lookup_t inb_keys_lookup,
    output logic            keys_inb_result_valid,
    output gva_key_result_t keys_inb_result,

    // Lookup of the sealed-read verifier
    input  logic            rd_keys_lookup_valid,
    output logic            keys_rd_lookup_ready,
    input  gva_key_lookup_t rd_keys_lookup,
    output logic            keys_rd_result_valid,
    output gva_key_result_t keys_rd_result,

    // Outbound record closed or abandoned
    input logic     out_keys_record_done,
    input context_t out_keys_record_context,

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
  // The extra H word is scrubbed after reset and never written, so a failed lookup reads zeros
  localparam logic [H_ADDR_W-1:0] H_ZERO_WORD = H_ADDR_W'(NUM_SLOTS);
  localparam int unsigned NUM_CLIENTS = 3;
  localparam int unsigned GRACE_COUNT_W = 5;
  localparam int unsigned GRACE_W = 16;
  localparam int unsigned GRACE_SHIFT_W = 4;
  localparam int unsigned MICROSECOND_W = 12;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned BYTES_PER_WORD = WORD_W / 8;
  localparam int unsigned NUM_GLOBALS = 3;

  typedef enum logic [1:0] {
    CLIENT_OUT = 2'd0,
    CLIENT_INB = 2'd1,
    CLIENT_RD  = 2'd2
  } client_e;

  typedef enum logic [1:0] {
    STEP_LOOKUP   = 2'd0,
    STEP_ROLLOVER = 2'd1,
    STEP_REGISTER = 2'd2
  } step_e;

  typedef enum logic [3:0] {
    TARGET_NONE           = 4'd0,
    TARGET_GRACE          = 4'd1,
    TARGET_LIMIT_LOW      = 4'd2,
    TARGET_LIMIT_HIGH     = 4'd3,
    TARGET_KEY_REFUSAL    = 4'd4,
    TARGET_KEY_STATUS     = 4'd5,
    TARGET_SALT_SEND      = 4'd6,
    TARGET_SALT_RECEIVE   = 4'd7,
    TARGET_EPOCH          = 4'd8,
    TARGET_CONTEXT_STATUS = 4'd9,
    TARGET_COUNTER_LOW    = 4'd10,
    TARGET_COUNTER_HIGH   = 4'd11,
    TARGET_CONTROL        = 4'd12,
    TARGET_HOLDS          = 4'd13
  } target_e;

  // Context table fields read in stage 1
  typedef struct packed {
    logic [WORD_W-1:0] counter_low_held;
    salt_t             salt_receive;
    salt_t             salt_send;
    record_counter_t   counter;
  } context_word_t;

  typedef struct packed {
    logic                 valid;
    logic [CONTEXT_W-1:0] context_id;
    logic                 slot;
    logic [1:0]           reason;
  } refusal_t;

  // Carry mask of an increment: bit i is set when every bit below it is one
  function automatic logic [WORD_W-1:0] increment_mask(input logic [WORD_W-1:0] value);
    logic [WORD_W-1:0] mask;
    mask[0] = 1'b1;
    for (int unsigned index = 1; index < WORD_W; index++) begin
      mask[index] = mask[index-1] && value[index-1];
    end
    return mask;
  endfunction

  // Merge a register write under its byte enables
  function automatic logic [WORD_W-1:0] merge_bytes(input logic [WORD_W-1:0] old_value,
                                                    input logic [WORD_W-1:0] new_value,
                                                    input logic [BYTES_PER_WORD-1:0] enables);
    logic [WORD_W-1:0] result;
    for (int unsigned index = 0; index < BYTES_PER_WORD; index++) begin
      result[8*index+:8] = enables[index] ? new_value[8*index+:8] : old_value[8*index+:8];
    end
    return result;
  endfunction

  // Context state in flops
  logic            [    NUM_SLOTS-1:0] slot_valid_q;
  logic            [ NUM_CONTEXTS-1:0] active_q;
  logic            [ NUM_CONTEXTS-1:0] pending_q;
  logic            [ NUM_CONTEXTS-1:0] record_open_q;
  logic            [ NUM_CONTEXTS-1:0] salts_equal_q;
  logic            [GRACE_COUNT_W-1:0] grace_count_q         [NUM_CONTEXTS];
  logic            [ NUM_CONTEXTS-1:0] grace_running;
  logic [CONTEXT_W-1:0] hold_query_context;
  logic            [ HOLD_COUNT_W-1:0] hold_counts           [           2];
  logic                                write_held;
  logic            [    NUM_SLOTS-1:0] slot_valid_now;
  logic            [ NUM_CONTEXTS-1:0] rollover_ready;
  logic            [ NUM_CONTEXTS-1:0] context_enabled;

  // Global registers
  logic            [      GRACE_W-1:0] grace_us_q;
  logic            [  NUM_GLOBALS-1:0] global_write;
  logic            [  NUM_GLOBALS-1:0] global_clk;
  record_counter_t                     limit_q;
  logic            [       WORD_W-1:0] limit_low_q;
  logic            [       WORD_W-1:0] limit_high_q;
  refusal_t                            refusal_q;

  // Grace timing
  logic            [MICROSECOND_W-1:0] microseconds_q;
  logic            [MICROSECOND_W-1:0] grace_mask_q;
  logic            [GRACE_COUNT_W-1:0] grace_load_q;
  logic            [GRACE_SHIFT_W-1:0] grace_shift;
  logic            [        GRACE_W:0] grace_rounded;
  logic                                grace_tick;

  // Loader connections
  logic                                block_lookups;
  logic            [    NUM_SLOTS-1:0] slot_clear;
  logic            [    NUM_SLOTS-1:0] link_clear;
  context_mask_t                       context_zeroize;
  logic                                slot_set;
  logic            [ SLOT_INDEX_W-1:0] slot_set_index;
  logic                                h_write;
  logic            [     H_ADDR_W-1:0] h_write_addr;
  logic            [    2*BLOCK_W-1:0] h_write_data;
  logic            [    2*BLOCK_W-1:0] h_read_data;
  logic                                table_init_write;
  logic [CONTEXT_W-1:0] table_init_context;
  logic                                refusal_valid;
  logic [CONTEXT_W-1:0] refusal_context;
  logic                                refusal_slot;
  logic            [              1:0] refusal_reason;
  logic                                key_refused_event;

  // Register request waiting for the pipeline
  logic                                request_pending_q;
  gva_sec_req_t                        request_q;
  logic            [   REG_ADDR_W-1:0] request_offset;
  logic                                request_in_range;
  logic                                request_capture;
  logic                                request_clk;

  // Stage 0: arbitration
  logic                                lookup_valid          [ NUM_CLIENTS];
  gva_key_lookup_t                     lookup_request        [ NUM_CLIENTS];
  logic            [  NUM_CLIENTS-1:0] lookup_eligible;
  logic            [  NUM_CLIENTS-1:0] lookup_grant;
  client_e                             last_grant_q;
  logic            [ NUM_CONTEXTS-1:0] busy_contexts;
  logic                                register_in_flight;
  logic                                take_register;
  logic                                take_rollover;
  logic                                take_lookup;
  logic                                take_any;
  logic            [ NUM_CONTEXTS-1:0] rollover_candidates;
  logic [CONTEXT_W-1:0] rollover_context;
  client_e                             grant_client;
  gva_key_lookup_t                     granted_lookup;
  logic [CONTEXT_W-1:0] take_context;

  // Stage 1: context word read
  logic                                stage1_valid_q;
  step_e                               stage1_step_q;
  lookup_op_e                          stage1_op_q;
  client_e                             stage1_client_q;
  logic [CONTEXT_W-1:0] stage1_context_q;
  logic                                stage1_slot_q;
  logic            [       WORD_W-1:0] stage1_operand_q;
  epoch_t                              stage1_epoch;
  logic                                stage1_writes;
  logic                                stage1_active;
  logic                                stage1_roll;
  logic                                stage1_salts_equal;
  logic                                stage1_epoch_current;
  logic                                stage1_epoch_previous;
  logic                                stage1_slot;
  lookup_status_e                      stage1_status;
  logic                                stage1_key_ok;
  target_e                             stage1_target;
  logic            [       WORD_W-1:0] stage1_read_data;
  logic            [       WORD_W-1:0] stage1_merged;
  epoch_t                              stage1_epoch_new;
  logic            [       WORD_W-1:0] stage1_operand_next;
  logic            [ SLOT_INDEX_W-1:0] stage1_index;

  // Stage 2: decision, write-back and result
  logic                                stage2_valid_q;
  step_e                               stage2_step_q;
  lookup_op_e                          stage2_op_q;
  client_e                             stage2_client_q;
  logic [CONTEXT_W-1:0] stage2_context_q;
  logic                                stage2_slot_q;
  lookup_status_e                      stage2_status_q;
  logic                                stage2_roll_q;
  logic                                stage2_take_hold_q;
  logic                                stage2_set_pending_q;
  target_e                             stage2_target_q;
  context_word_t                       stage2_word;
  logic            [       WORD_W-1:0] stage2_operand_q;
  logic                                stage2_table_target;
  logic            [       WORD_W-1:0] stage2_table_value;
  logic            [       WORD_W-1:0] stage2_merged;
  logic                                stage2_restore;
  record_counter_t                     stage2_restore_value;
  record_counter_t                     compare_right;
  logic                                stage2_pick_receive;
  salt_t                               stage2_salt;
  logic            [       WORD_W-1:0] table_write_word;
  logic                                stage2_writes;
  logic                                stage2_at_least;
  lookup_status_e                      stage2_status;
  logic                                stage2_allocated;
  logic                                stage2_rolls;
  record_counter_t                     stage2_counter_next;
  logic                                counter_write;
  record_counter_t                     counter_write_value;
  logic                                epoch_write;
  logic                                salt_send_write;
  logic                                salt_receive_write;
  logic                                counter_low_write;
  logic                                stage2_register_write;
  gva_key_result_t                     result;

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
      .stage1_busy           (stage1_valid_q),
      .stage2_busy           (stage2_valid_q),
      .block_lookups         (block_lookups),
      .slot_clear            (slot_clear),
      .link_clear            (link_clear),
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

  // Derived context state
  always_comb begin
    for (int unsigned context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
      grace_running[context_id] = grace_count_q[context_id] != '0;
      context_enabled[context_id] = slot_valid_q[{context_id[CONTEXT_W-1:0], active_q[context_id]}];
    end
  end

  assign slot_valid_now = slot_valid_q & ~link_clear;

  // A pending rollover waits for the record boundary and the other slot
  always_comb begin
    for (int unsigned context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
      rollover_ready[context_id] = pending_q[context_id] && !record_open_q[context_id] &&
          slot_valid_now[{context_id[CONTEXT_W-1:0], !active_q[context_id]}];
    end
  end

  // Capture a register request in our ranges
  assign request_offset = {svc_sec_req.dw_addr, 2'b00};
  assign request_in_range = ((request_offset >= SEC_KEYS_GLOBAL_BASE) &&
      (request_offset <= SEC_KEYS_GLOBAL_LAST)) ||
      (request_offset[REG_ADDR_W-1:REG_ADDR_W-3] == SEC_KEYS_CONTEXT_BASE[REG_ADDR_W-1:REG_ADDR_W-3]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_pending_q <= 1'b0;
    end else begin
      if (request_capture) begin
        request_pending_q <= 1'b1;
      end else if (take_register) begin
        request_pending_q <= 1'b0;
      end
    end
  end

  // Gate the request clock instead of a hold mux on every bit
  assign request_capture = svc_sec_valid && request_in_range;

  gva_clock_gate u_request_gate (
      .clk        (clk),
      .enable     (request_capture),
      .test_enable(1'b0),
      .clk_gated  (request_clk)
  );

  always_ff @(posedge request_clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
    end else begin
      request_q <= svc_sec_req;
    end
  end

  // Collect the clients
  assign lookup_valid[CLIENT_OUT] = out_keys_lookup_valid;
  assign lookup_valid[CLIENT_INB] = inb_keys_lookup_valid;
  assign lookup_valid[CLIENT_RD] = rd_keys_lookup_valid;
  assign lookup_request[CLIENT_OUT] = out_keys_lookup;
  assign lookup_request[CLIENT_INB] = inb_keys_lookup;
  assign lookup_request[CLIENT_RD] = rd_keys_lookup;

  // Contexts whose table word is being updated in stages 1 and 2
  assign stage1_writes = stage1_valid_q && ((stage1_step_q == STEP_ROLLOVER) ||
      ((stage1_step_q == STEP_LOOKUP) && (stage1_op_q == LOOKUP_ALLOCATE)));
  assign stage2_writes = stage2_valid_q && ((stage2_step_q == STEP_ROLLOVER) ||
      ((stage2_step_q == STEP_LOOKUP) && (stage2_op_q == LOOKUP_ALLOCATE)));
  assign register_in_flight = (stage1_valid_q && (stage1_step_q == STEP_REGISTER)) ||
      (stage2_valid_q && (stage2_step_q == STEP_REGISTER));

  always_comb begin
    busy_contexts = '0;
    if (stage1_writes) begin
      busy_contexts[stage1_context_q] = 1'b1;
    end
    if (stage2_writes) begin
      busy_contexts[stage2_context_q] = 1'b1;
    end
  end

  // Pick the step: register, then rollover, then lookups in turn
  assign take_register = request_pending_q && !block_lookups && !stage1_valid_q && !stage2_valid_q;
  assign rollover_candidates = rollover_ready & ~busy_contexts;
  assign take_rollover = !block_lookups && !register_in_flight && !take_register &&
      (rollover_candidates != '0);

  always_comb begin
    rollover_context = '0;
    for (int index = NUM_CONTEXTS - 1; index >= 0; index--) begin
      if (rollover_candidates[index]) begin
        rollover_context = CONTEXT_W'(index);
      end
    end
  end

  always_comb begin
    for (int unsigned client = 0; client < NUM_CLIENTS; client++) begin
      lookup_eligible[client] = lookup_valid[client] && !block_lookups && !register_in_flight &&
          !take_register && !take_rollover &&
          !busy_contexts[lookup_request[client].context_id[CONTEXT_W-1:0]];
    end
  end

  always_comb begin
    lookup_grant = '0;
    grant_client = CLIENT_OUT;
    for (int step = NUM_CLIENTS; step >= 1; step--) begin
      logic [1:0] client;
      client = 2'((int'(last_grant_q) + step) % NUM_CLIENTS);
      if (lookup_eligible[client]) begin
        lookup_grant = '0;
        lookup_grant[client] = 1'b1;
        grant_client = client_e'(client);
      end
    end
  end

  assign take_lookup = lookup_grant != '0;
  assign take_any = take_register || take_rollover || take_lookup;

  always_comb begin
    unique case (grant_client)
      CLIENT_INB: granted_lookup = inb_keys_lookup;
      CLIENT_RD: granted_lookup = rd_keys_lookup;
      default: granted_lookup = out_keys_lookup;
    endcase
  end

  assign keys_out_lookup_ready = lookup_grant[CLIENT_OUT];
  assign keys_inb_lookup_ready = lookup_grant[CLIENT_INB];
  assign keys_rd_lookup_ready  = lookup_grant[CLIENT_RD];

  always_comb begin
    if (take_register) begin
      take_context = request_q.dw_addr[CONTEXT_W+5:6];
    end else if (take_rollover) begin
      take_context = rollover_context;
    end else begin
      take_context = granted_lookup.context_id[CONTEXT_W-1:0];
    end
  end

  // Advance stage 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
      last_grant_q   <= CLIENT_RD;
    end else begin
      stage1_valid_q <= take_any;
      if (take_lookup) begin
        last_grant_q <= grant_client;
      end
    end
  end

  always_ff @(posedge clk) begin
    stage1_step_q <= take_register ? STEP_REGISTER : take_rollover ? STEP_ROLLOVER : STEP_LOOKUP;
    stage1_op_q <= granted_lookup.op;
    stage1_client_q <= grant_client;
    stage1_context_q <= take_context;
    stage1_slot_q <= granted_lookup.slot;
    stage1_operand_q <= granted_lookup.epoch;
  end

  // Context tables, one per field so that each write touches only its own field. Only the
  // epoch is read at acceptance, the others are read in stage 1 and feed stage 2 directly.
  gva_ram_1r1w #(
      .WIDTH(RECORD_COUNTER_W),
      .DEPTH(NUM_CONTEXTS),
      .MACRO("fakeregfile_32x46")
  ) u_counter_table (
      .clk         (clk),
      .write_enable(counter_write || table_init_write),
      .write_addr  (table_init_write ? table_init_context : stage2_context_q),
      .write_data  (counter_write_value & {RECORD_COUNTER_W{!table_init_write}}),
      .read_enable (stage1_valid_q),
      .read_addr   (stage1_context_q),
      .read_data   (stage2_word.counter)
  );

  gva_ram_1r1w #(
      .WIDTH(EPOCH_W),
      .DEPTH(NUM_CONTEXTS),
      .MACRO("fakeregfile_32x46")
  ) u_epoch_table (
      .clk         (clk),
      .write_enable(epoch_write || table_init_write),
      .write_addr  (table_init_write ? table_init_context : stage2_context_q),
      .write_data  (table_write_word),
      .read_enable (take_any),
      .read_addr   (take_context),
      .read_data   (stage1_epoch)
  );

  gva_ram_1r1w #(
      .WIDTH(SALT_W),
      .DEPTH(NUM_CONTEXTS),
      .MACRO("fakeregfile_32x46")
  ) u_salt_send_table (
      .clk         (clk),
      .write_enable(salt_send_write || table_init_write),
      .write_addr  (table_init_write ? table_init_context : stage2_context_q),
      .write_data  (table_write_word),
      .read_enable (stage1_valid_q),
      .read_addr   (stage1_context_q),
      .read_data   (stage2_word.salt_send)
  );

  gva_ram_1r1w #(
      .WIDTH(SALT_W),
      .DEPTH(NUM_CONTEXTS),
      .MACRO("fakeregfile_32x46")
  ) u_salt_receive_table (
      .clk         (clk),
      .write_enable(salt_receive_write || table_init_write),
      .write_addr  (table_init_write ? table_init_context : stage2_context_q),
      .write_data  (table_write_word),
      .read_enable (stage1_valid_q),
      .read_addr   (stage1_context_q),
      .read_data   (stage2_word.salt_receive)
  );

  gva_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(NUM_CONTEXTS),
      .MACRO("fakeregfile_32x46")
  ) u_counter_low_table (
      .clk         (clk),
      .write_enable(counter_low_write || table_init_write),
      .write_addr  (table_init_write ? table_init_context : stage2_context_q),
      .write_data  (table_write_word),
      .read_enable (stage1_valid_q),
      .read_addr   (stage1_context_q),
      .read_data   (stage2_word.counter_low_held)
  );

  // Choose the slot of a lookup
  assign stage1_active = active_q[stage1_context_q];
  assign stage1_roll = rollover_ready[stage1_context_q] && ((stage1_step_q == STEP_ROLLOVER) ||
      ((stage1_step_q == STEP_LOOKUP) && (stage1_op_q == LOOKUP_ALLOCATE)));
  assign stage1_salts_equal = salts_equal_q[stage1_context_q];
  assign stage1_epoch_current = stage1_operand_q == stage1_epoch;
  assign stage1_epoch_previous = ((stage1_operand_q ^ stage1_epoch) == increment_mask(
      stage1_operand_q
  )) && grace_running[stage1_context_q];

  always_comb begin
    unique case (stage1_op_q)
      LOOKUP_ALLOCATE: stage1_slot = stage1_active ^ stage1_roll;
      LOOKUP_SLOT: stage1_slot = stage1_slot_q;
      default: stage1_slot = stage1_epoch_current ? stage1_active : !stage1_active;
    endcase
  end

  assign stage1_index = {stage1_context_q, stage1_slot};

  always_comb begin
    stage1_status = LOOKUP_OK;
    if ((stage1_op_q == LOOKUP_RECEIVE || stage1_op_q == LOOKUP_READ) &&
        !stage1_epoch_current && !stage1_epoch_previous) begin
      stage1_status = LOOKUP_BAD_EPOCH;
    end else if (!slot_valid_now[stage1_index] ||
                 (stage1_op_q != LOOKUP_SLOT && stage1_salts_equal)) begin
      stage1_status = LOOKUP_NO_KEY;
    end
  end

  assign stage1_key_ok = stage1_valid_q && (stage1_step_q == STEP_LOOKUP) &&
      (stage1_status == LOOKUP_OK);

  // Decode a register offset
  always_comb begin
    logic [REG_ADDR_W-1:0] offset;
    offset = {request_q.dw_addr, 2'b00};
    stage1_target = TARGET_NONE;
    if (offset[REG_ADDR_W-1:REG_ADDR_W-3] == SEC_KEYS_CONTEXT_BASE[REG_ADDR_W-1:REG_ADDR_W-3]) begin
      if (offset[REG_ADDR_W-4:CONTEXT_W+6] == '0) begin
        unique case (offset[5:0])
          CTX_SALT_SEND: stage1_target = TARGET_SALT_SEND;
          CTX_SALT_RECEIVE: stage1_target = TARGET_SALT_RECEIVE;
          CTX_EPOCH: stage1_target = TARGET_EPOCH;
          CTX_KEY_STATUS: stage1_target = TARGET_CONTEXT_STATUS;
          CTX_COUNTER_LO: stage1_target = TARGET_COUNTER_LOW;
          CTX_COUNTER_HI: stage1_target = TARGET_COUNTER_HIGH;
          CTX_CONTROL: stage1_target = TARGET_CONTROL;
          CTX_HOLDS: stage1_target = TARGET_HOLDS;
          default: stage1_target = TARGET_NONE;
        endcase
      end
    end else begin
      unique case (offset)
        OFFSET_SEAL_GRACE: stage1_target = TARGET_GRACE;
        OFFSET_SEAL_LIMIT_LO: stage1_target = TARGET_LIMIT_LOW;
        OFFSET_SEAL_LIMIT_HI: stage1_target = TARGET_LIMIT_HIGH;
        OFFSET_KEY_REFUSAL: stage1_target = TARGET_KEY_REFUSAL;
        OFFSET_KEY_STATUS: stage1_target = TARGET_KEY_STATUS;
        default: stage1_target = TARGET_NONE;
      endcase
    end
  end

  // Read the register
  always_comb begin
    stage1_read_data = '0;
    unique case (stage1_target)
      TARGET_GRACE: stage1_read_data = WORD_W'(grace_us_q);
      TARGET_LIMIT_LOW: stage1_read_data = limit_q[WORD_W-1:0];
      TARGET_LIMIT_HIGH: stage1_read_data = limit_q[2*WORD_W-1:WORD_W];
      TARGET_KEY_REFUSAL: begin
        stage1_read_data[31] = refusal_q.valid;
        stage1_read_data[16+:CONTEXT_W] = refusal_q.context_id;
        stage1_read_data[8] = refusal_q.slot;
        stage1_read_data[1:0] = refusal_q.reason;
      end
      TARGET_KEY_STATUS: stage1_read_data = WORD_W'(context_enabled);
      TARGET_EPOCH: stage1_read_data = stage1_epoch;
      TARGET_CONTEXT_STATUS: begin
        stage1_read_data[0] = slot_valid_q[{stage1_context_q, 1'b0}];
        stage1_read_data[1] = slot_valid_q[{stage1_context_q, 1'b1}];
        stage1_read_data[2] = stage1_active;
        stage1_read_data[3] = pending_q[stage1_context_q];
        stage1_read_data[4] = grace_running[stage1_context_q];
        stage1_read_data[6] = record_open_q[stage1_context_q];
      end
      TARGET_HOLDS: begin
        stage1_read_data[HOLD_COUNT_W-1:0] = hold_counts[0];
        stage1_read_data[8+:HOLD_COUNT_W]  = hold_counts[1];
      end
      default: stage1_read_data = '0;
    endcase
  end

  // Merge a register write with its old value
  assign stage1_merged = merge_bytes(stage1_read_data, request_q.data, request_q.byte_enable);
  assign stage1_epoch_new = stage1_roll ? stage1_epoch + 1'b1 : stage1_epoch;

  // Operand of stage 2: result epoch, read data or new register value
  always_comb begin
    if (stage1_step_q == STEP_REGISTER) begin
      if (!request_q.write) begin
        stage1_operand_next = stage1_read_data;
      end else if (stage1_target == TARGET_KEY_REFUSAL) begin
        stage1_operand_next = merge_bytes('0, request_q.data, request_q.byte_enable);
      end else begin
        stage1_operand_next = stage1_merged;
      end
    end else if (stage1_step_q == STEP_ROLLOVER || stage1_op_q == LOOKUP_ALLOCATE) begin
      stage1_operand_next = stage1_epoch_new;
    end else begin
      stage1_operand_next = stage1_operand_q;
    end
  end

  // Advance stage 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid_q <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    stage2_step_q <= stage1_step_q;
    stage2_op_q <= stage1_op_q;
    stage2_client_q <= stage1_client_q;
    stage2_context_q <= stage1_context_q;
    stage2_slot_q <= stage1_slot;
    stage2_status_q <= stage1_status;
    stage2_roll_q <= stage1_roll;
    stage2_take_hold_q <= stage1_key_ok &&
        (stage1_op_q == LOOKUP_RECEIVE || stage1_op_q == LOOKUP_READ);
    stage2_set_pending_q <= (stage1_step_q == STEP_REGISTER) && request_q.write &&
        (stage1_target == TARGET_CONTROL) &&
        request_q.byte_enable[0] && request_q.data[0] &&
        slot_valid_now[{stage1_context_q, !stage1_active}];
    stage2_target_q <= stage1_target;
    stage2_operand_q <= stage1_operand_next;
  end

  // H store, read in stage 1
  gva_ram_sp #(
      .WIDTH(2 * BLOCK_W),
      .DEPTH(H_DEPTH),
      .MACRO("fakeram7_64x256")
  ) u_h_store (
      .clk       (clk),
      .enable    (h_write || (stage1_valid_q && stage1_step_q == STEP_LOOKUP)),
      .write     (h_write),
      .addr      (h_write ? h_write_addr : (stage1_key_ok ? H_ADDR_W'(stage1_index) : H_ZERO_WORD)),
      .write_data(h_write_data),
      .read_data (h_read_data)
  );

  // Pick the table field of a register access
  assign stage2_table_target = (stage2_step_q == STEP_REGISTER) &&
      ((stage2_target_q == TARGET_SALT_SEND) || (stage2_target_q == TARGET_SALT_RECEIVE) ||
       (stage2_target_q == TARGET_COUNTER_LOW) || (stage2_target_q == TARGET_COUNTER_HIGH));

  always_comb begin
    unique case (stage2_target_q)
      TARGET_SALT_SEND: stage2_table_value = stage2_word.salt_send;
      TARGET_SALT_RECEIVE: stage2_table_value = stage2_word.salt_receive;
      TARGET_COUNTER_LOW:
      stage2_table_value =
          request_q.write ? stage2_word.counter_low_held : stage2_word.counter[WORD_W-1:0];
      default: stage2_table_value = stage2_word.counter[2*WORD_W-1:WORD_W];
    endcase
  end

  // Merge a register write into its field; a rollover passes its new epoch through
  assign stage2_merged = merge_bytes(
      stage2_table_target ? stage2_table_value : stage2_operand_q,
      request_q.data,
      request_q.byte_enable & {BYTES_PER_WORD{stage2_table_target}}
  );
  assign table_write_word = stage2_merged & {WORD_W{!table_init_write}};

  // Compare the counter with the limit, or with a restore
  assign stage2_restore_value = {stage2_merged, stage2_word.counter_low_held};
  assign stage2_restore = (stage2_step_q == STEP_REGISTER) && request_q.write &&
      (stage2_target_q == TARGET_COUNTER_HIGH);
  assign compare_right = stage2_restore ? stage2_restore_value : limit_q;
  assign stage2_at_least = stage2_word.counter >= compare_right;
  assign stage2_counter_next = stage2_word.counter + 1'b1;

  // Pick a salt: the receive salt for receive lookups, the other salt for a salt write
  assign stage2_pick_receive = (stage2_step_q == STEP_REGISTER) ?
      (stage2_target_q == TARGET_SALT_SEND) : (stage2_op_q == LOOKUP_RECEIVE);
  assign stage2_salt = stage2_pick_receive ? stage2_word.salt_receive : stage2_word.salt_send;

  always_comb begin
    stage2_status = stage2_status_q;
    if (stage2_op_q == LOOKUP_ALLOCATE && stage2_status_q == LOOKUP_OK && stage2_at_least) begin
      stage2_status = LOOKUP_EXHAUSTED;
    end
  end

  assign stage2_allocated = stage2_valid_q && (stage2_step_q == STEP_LOOKUP) &&
      (stage2_op_q == LOOKUP_ALLOCATE) && (stage2_status == LOOKUP_OK);
  assign stage2_rolls = stage2_valid_q && stage2_roll_q;

  // Write the context fields back
  assign stage2_register_write = stage2_valid_q && (stage2_step_q == STEP_REGISTER) &&
      request_q.write;
  assign salt_send_write = stage2_register_write && (stage2_target_q == TARGET_SALT_SEND);
  assign salt_receive_write = stage2_register_write && (stage2_target_q == TARGET_SALT_RECEIVE);
  assign counter_low_write = stage2_register_write && (stage2_target_q == TARGET_COUNTER_LOW);
  assign epoch_write = stage2_rolls;

  // A restore raises only: the compare was the old counter against the written value
  assign counter_write = stage2_allocated ||
      (stage2_register_write && (stage2_target_q == TARGET_COUNTER_HIGH) && !stage2_at_least);
  assign counter_write_value = stage2_allocated ? stage2_counter_next : stage2_restore_value;

  // Lookup results
  assign result = '{
          status: stage2_status,
          slot: stage2_slot_q,
          epoch: stage2_operand_q,
          counter: stage2_word.counter,
          salt: stage2_salt,
          h_squared: h_read_data[2*BLOCK_W-1:BLOCK_W],
          h: h_read_data[BLOCK_W-1:0]
      };

  assign keys_out_result = result;
  assign keys_inb_result = result;
  assign keys_rd_result = result;
  assign keys_out_result_valid = stage2_valid_q && (stage2_step_q == STEP_LOOKUP) &&
      (stage2_client_q == CLIENT_OUT);
  assign keys_inb_result_valid = stage2_valid_q && (stage2_step_q == STEP_LOOKUP) &&
      (stage2_client_q == CLIENT_INB);
  assign keys_rd_result_valid = stage2_valid_q && (stage2_step_q == STEP_LOOKUP) &&
      (stage2_client_q == CLIENT_RD);

  // Register response
  assign keys_svc_rsp_valid = stage2_valid_q && (stage2_step_q == STEP_REGISTER);
  always_comb begin
    keys_svc_rdata = request_q.write ? '0 :
        (stage2_table_target ? stage2_table_value : stage2_operand_q);
    if (!request_q.write && stage2_target_q == TARGET_CONTEXT_STATUS) begin
      keys_svc_rdata[5] = stage2_at_least;
    end
  end

  assign keys_svc_sec_events = '{
          quarantine_entered: 1'b0,
          quarantined_drop: 1'b0,
          exhausted_drop: 1'b0,
          no_key_drop: 1'b0,
          key_refused: key_refused_event
      };

  // Gate the clocks of the grace and limit registers
  assign global_write[0] = stage2_register_write && (stage2_target_q == TARGET_GRACE);
  assign global_write[1] = stage2_register_write && (stage2_target_q == TARGET_LIMIT_LOW);
  assign global_write[2] = stage2_register_write && (stage2_target_q == TARGET_LIMIT_HIGH);

  for (genvar index = 0; index < NUM_GLOBALS; index++) begin : gen_global_gate
    gva_clock_gate u_global_gate (
        .clk        (clk),
        .enable     (global_write[index]),
        .test_enable(1'b0),
        .clk_gated  (global_clk[index])
    );
  end

  always_ff @(posedge global_clk[0] or negedge rst_n) begin
    if (!rst_n) begin
      grace_us_q <= SEAL_GRACE_RESET;
    end else begin
      grace_us_q <= stage2_operand_q[GRACE_W-1:0];
    end
  end

  always_ff @(posedge global_clk[1] or negedge rst_n) begin
    if (!rst_n) begin
      limit_low_q <= '1;
    end else begin
      limit_low_q <= stage2_operand_q;
    end
  end

  always_ff @(posedge global_clk[2] or negedge rst_n) begin
    if (!rst_n) begin
      limit_high_q <= '1;
    end else begin
      limit_high_q <= stage2_operand_q;
    end
  end

  assign limit_q = {limit_high_q, limit_low_q};

  // Latest refused key write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refusal_q <= '0;
    end else begin
      if (refusal_valid) begin
        refusal_q <= '{
            valid: 1'b1,
            context_id: refusal_context,
            slot: refusal_slot,
            reason: refusal_reason
        };
      end else if (stage2_register_write && stage2_target_q == TARGET_KEY_REFUSAL &&
                   stage2_operand_q[31]) begin
        refusal_q <= '0;
      end
    end
  end

  // Grace granularity: 8 to 16 steps of a power-of-two number of microseconds
  always_comb begin
    grace_shift = '0;
    for (int unsigned bit_index = 3; bit_index < GRACE_W; bit_index++) begin
      if (grace_us_q[bit_index]) begin
        grace_shift = GRACE_SHIFT_W'(bit_index - 3);
      end
    end
  end

  assign grace_rounded = (GRACE_W + 1)'(grace_us_q) + (((GRACE_W + 1)'(1) << grace_shift) - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      microseconds_q <= '0;
      grace_mask_q   <= '0;
      grace_load_q   <= '0;
    end else begin
      if (tick_us) begin
        microseconds_q <= microseconds_q + 1'b1;
      end
      grace_mask_q <= MICROSECOND_W'((GRACE_W'(1) << grace_shift) - 1'b1);
      grace_load_q <= GRACE_COUNT_W'((grace_rounded >> grace_shift) + 1'b1);
    end
  end

  assign grace_tick = tick_us && ((microseconds_q & grace_mask_q) == grace_mask_q);

  // Per-context flags and grace timers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      salts_equal_q <= '1;
      active_q <= '0;
      pending_q <= '0;
      record_open_q <= '0;
      for (int unsigned context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
        grace_count_q[context_id] <= '0;
      end
    end else begin
      slot_valid_q <= (slot_valid_q & ~slot_clear) | (NUM_SLOTS'(slot_set) << slot_set_index);
      for (int unsigned context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
        logic rolls;
        logic standby_cleared;
        rolls = stage2_rolls && (stage2_context_q == context_id[CONTEXT_W-1:0]);
        standby_cleared = slot_clear[{context_id[CONTEXT_W-1:0], !active_q[context_id]}];

        // Compare a written salt with the other one
        if ((salt_send_write || salt_receive_write) &&
            stage2_context_q == context_id[CONTEXT_W-1:0]) begin
          salts_equal_q[context_id] <= stage2_merged == stage2_salt;
        end

        // Flip on rollover
        if (rolls) begin
          active_q[context_id] <= !active_q[context_id];
        end

        // Pending rollover
        if (context_zeroize[context_id] || standby_cleared || rolls) begin
          pending_q[context_id] <= 1'b0;
        end else if (stage2_valid_q && stage2_set_pending_q &&
                     stage2_context_q == context_id[CONTEXT_W-1:0]) begin
          pending_q[context_id] <= 1'b1;
        end

        // Open outbound record
        if (stage2_allocated && stage2_context_q == context_id[CONTEXT_W-1:0]) begin
          record_open_q[context_id] <= 1'b1;
        end else if (context_zeroize[context_id] ||
                     (out_keys_record_done &&
                      out_keys_record_context[CONTEXT_W-1:0] == context_id[CONTEXT_W-1:0])) begin
          record_open_q[context_id] <= 1'b0;
        end

        // Grace timer
        if (context_zeroize[context_id]) begin
          grace_count_q[context_id] <= '0;
        end else if (rolls) begin
          grace_count_q[context_id] <= grace_load_q;
        end else if (grace_tick && grace_running[context_id]) begin
          grace_count_q[context_id] <= grace_count_q[context_id] - 1'b1;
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
      .stage1_valid      (stage1_valid_q),
      .stage1_context    (stage1_context_q),
      .take_valid        (stage2_valid_q && stage2_take_hold_q),
      .take_context      (stage2_context_q),
      .take_slot         (stage2_slot_q),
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
  assign unused_context_bits = ^out_keys_record_context;

endmodule
