// Key store lookup pipeline
module gva_keys_lookup
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_keys_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    localparam int unsigned CONTEXT_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned NUM_SLOTS = 2 * NUM_CONTEXTS,
    localparam int unsigned H_DEPTH = NUM_SLOTS + 1,
    localparam int unsigned H_ADDR_W = $clog2(H_DEPTH),
    localparam int unsigned WORD_W = 32
) (
    input logic clk,
    input logic rst_n,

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

    // Lookup block, H store write and table scrub of the loader
    input logic                 block_lookups,
    input logic                 h_write,
    input logic [ H_ADDR_W-1:0] h_write_addr,
    input logic [2*BLOCK_W-1:0] h_write_data,
    input logic                 table_init_write,
    input logic [CONTEXT_W-1:0] table_init_context,

    // Context flags
    input logic [   NUM_SLOTS-1:0] slot_valid,
    input logic                    link_down,
    input logic [NUM_CONTEXTS-1:0] context_active,
    input logic [NUM_CONTEXTS-1:0] pending,
    input logic [NUM_CONTEXTS-1:0] record_open,
    input logic [NUM_CONTEXTS-1:0] grace_running,
    input logic [NUM_CONTEXTS-1:0] rollover_ready,

    // Context whose outbound requests are in issue
    input logic                 issue_busy,
    input logic [CONTEXT_W-1:0] issue_context,

    // Hold counts of the stage-1 context
    input logic [HOLD_COUNT_W-1:0] hold_counts[2],

    // Register request and the global registers
    input  logic                            request_pending,
    input  gva_sec_req_t                    request,
    input  target_e                         request_target,
    input  logic            [CONTEXT_W-1:0] request_context,
    input  logic            [   WORD_W-1:0] global_read_data,
    input  record_counter_t                 limit,
    output logic                            take_register,

    // Pipeline occupancy and the context taken in this cycle
    output logic                 stage1_valid,
    output logic                 stage2_valid,
    output logic [CONTEXT_W-1:0] stage1_context,
    output logic [CONTEXT_W-1:0] take_context,

    // Effects of stage 2 on the context flags and the holds
    output logic [CONTEXT_W-1:0] update_context,
    output logic                 update_rolls,
    output logic                 update_opens,
    output logic                 update_set_pending,
    output logic                 update_take_hold,
    output logic                 update_slot,

    // Register write of stage 2, and the response
    output logic                 register_write,
    output target_e              register_target,
    output logic    [WORD_W-1:0] register_data,
    output logic                 keys_svc_rsp_valid,
    output logic    [      31:0] keys_svc_rdata
);

  localparam int unsigned SLOT_INDEX_W = $clog2(NUM_SLOTS);
  // The extra H word is scrubbed after reset and never written, so a failed lookup reads zeros
  localparam logic [H_ADDR_W-1:0] H_ZERO_WORD = H_ADDR_W'(NUM_SLOTS);
  localparam int unsigned NUM_CLIENTS = 3;
  localparam int unsigned BYTES_PER_WORD = WORD_W / 8;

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

  // Context table fields read in stage 1
  typedef struct packed {
    logic [WORD_W-1:0] counter_low_held;
    salt_t             salt_receive;
    salt_t             salt_send;
    record_counter_t   counter;
  } context_word_t;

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

  // Stage 0: arbitration
  logic                               lookup_valid          [NUM_CLIENTS];
  gva_key_lookup_t                    lookup_request        [NUM_CLIENTS];
  logic            [ NUM_CLIENTS-1:0] lookup_eligible;
  logic            [ NUM_CLIENTS-1:0] lookup_grant;
  client_e                            last_grant_q;
  logic            [NUM_CONTEXTS-1:0] busy_contexts;
  logic                               register_in_flight;
  logic                               take_rollover;
  logic                               take_lookup;
  logic                               rollover_issuing;
  logic                               out_held;
  logic                               take_any;
  logic            [NUM_CONTEXTS-1:0] rollover_candidates;
  logic            [   CONTEXT_W-1:0] rollover_context;
  client_e                            grant_client;
  gva_key_lookup_t                    granted_lookup;

  // Stage 1: context word read
  logic                               stage1_valid_q;
  step_e                              stage1_step_q;
  lookup_op_e                         stage1_op_q;
  client_e                            stage1_client_q;
  logic            [   CONTEXT_W-1:0] stage1_context_q;
  logic                               stage1_slot_q;
  logic                               stage1_engine_q;
  logic            [      WORD_W-1:0] stage1_operand_q;
  epoch_t                             stage1_epoch;
  logic                               stage1_writes;
  logic                               stage1_active;
  logic                               stage1_roll;
  logic                               stage1_salts_equal;
  logic                               stage1_epoch_current;
  logic                               stage1_epoch_previous;
  logic                               stage1_slot;
  lookup_status_e                     stage1_status;
  logic                               stage1_key_ok;
  logic                               stage1_valid_slot0;
  logic                               stage1_valid_slot1;
  logic                               stage1_slot_valid;
  logic            [      WORD_W-1:0] stage1_read_data;
  epoch_t                             stage1_epoch_new;
  logic            [      WORD_W-1:0] stage1_operand_next;
  logic            [SLOT_INDEX_W-1:0] stage1_index;
  logic                               h_read;
  logic            [   2*BLOCK_W-1:0] h_read_data;

  // Stage 2: decision, write-back and result
  logic                               stage2_valid_q;
  step_e                              stage2_step_q;
  lookup_op_e                         stage2_op_q;
  client_e                            stage2_client_q;
  logic            [   CONTEXT_W-1:0] stage2_context_q;
  logic                               stage2_slot_q;
  logic                               stage2_engine_q;
  lookup_status_e                     stage2_status_q;
  logic                               stage2_roll_q;
  logic                               stage2_take_hold_q;
  logic                               stage2_set_pending_q;
  target_e                            stage2_target_q;
  context_word_t                      stage2_word;
  logic            [      WORD_W-1:0] stage2_operand_q;
  logic                               stage2_table_target;
  logic            [      WORD_W-1:0] stage2_table_value;
  logic            [      WORD_W-1:0] stage2_old_value;
  logic            [      WORD_W-1:0] stage2_merged;
  logic                               stage2_restore;
  record_counter_t                    stage2_restore_value;
  record_counter_t                    compare_right;
  logic                               stage2_pick_receive;
  salt_t                              stage2_salt;
  logic            [      WORD_W-1:0] table_write_word;
  logic                               stage2_writes;
  logic                               stage2_at_least;
  lookup_status_e                     stage2_status;
  logic                               stage2_allocated;
  logic                               stage2_rolls;
  record_counter_t                    stage2_counter_next;
  logic                               counter_write;
  record_counter_t                    counter_write_value;
  logic                               epoch_write;
  logic                               salt_send_write;
  logic                               salt_receive_write;
  logic                               salts_equal_write;
  logic                               counter_low_write;
  logic                               stage2_register_write;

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
  assign take_register = request_pending && !block_lookups && !stage1_valid_q && !stage2_valid_q;
  assign rollover_candidates = rollover_ready & ~busy_contexts;
  assign take_rollover = !block_lookups && !register_in_flight && !take_register &&
      (rollover_candidates != '0) && !rollover_issuing;

  always_comb begin
    rollover_context = '0;
    for (int index = NUM_CONTEXTS - 1; index >= 0; index--) begin
      if (rollover_candidates[index]) begin
        rollover_context = CONTEXT_W'(index);
      end
    end
  end

  // A rollover waits until the outbound stage has made its last request under the old slot. An
  // allocation of that context waits with it, because it would otherwise take the old slot. A
  // waiting rollover holds back those of other contexts, for the few cycles of one piece.
  assign rollover_issuing = issue_busy && (issue_context == rollover_context);
  assign out_held = (out_keys_lookup.op == LOOKUP_ALLOCATE) && issue_busy &&
      (issue_context == out_keys_lookup.context_id[CONTEXT_W-1:0]) &&
      pending[out_keys_lookup.context_id[CONTEXT_W-1:0]];

  always_comb begin
    for (int unsigned client = 0; client < NUM_CLIENTS; client++) begin
      lookup_eligible[client] = lookup_valid[client] && !block_lookups && !register_in_flight &&
          !take_register && !take_rollover && !((client == int'(CLIENT_OUT)) && out_held) &&
          !(stage1_writes && (lookup_request[client].context_id[CONTEXT_W-1:0] == stage1_context_q)) &&
          !(stage2_writes && (lookup_request[client].context_id[CONTEXT_W-1:0] == stage2_context_q));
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
      take_context = request_context;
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
    stage1_engine_q <= granted_lookup.engine;
    stage1_operand_q <= granted_lookup.epoch;
  end

  // Context tables, one per field so that each write touches only its own field. The epoch and
  // the equal-salts flag are read at acceptance, the others in stage 1 for stage 2.
  gva_ram_1r1w #(
      .WIDTH(RECORD_COUNTER_W),
      .DEPTH(NUM_CONTEXTS),
      .MACRO("fakeregfile_32x46")
  ) u_counter_table (
      .clk         (clk),
      .write_enable(counter_write || table_init_write),
      .write_addr  (table_init_write ? table_init_context : stage2_context_q),
      .write_data  (counter_write_value),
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

  // Salt writes are register steps, which run alone in the pipeline, so no read of this table
  // meets its write and no forwarding is needed. Both salts are zero after reset.
  gva_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(NUM_CONTEXTS),
      .MACRO("fakeregfile_32x46")
  ) u_salts_equal_table (
      .clk         (clk),
      .write_enable(salts_equal_write || table_init_write),
      .write_addr  (table_init_write ? table_init_context : stage2_context_q),
      .write_data  (table_init_write || (stage2_merged == stage2_salt)),
      .read_enable (take_any),
      .read_addr   (take_context),
      .read_data   (stage1_salts_equal)
  );

  // Choose the slot of a lookup
  assign stage1_active = context_active[stage1_context_q];
  assign stage1_roll = rollover_ready[stage1_context_q] &&
      !(issue_busy && (issue_context == stage1_context_q)) && ((stage1_step_q == STEP_ROLLOVER) ||
      ((stage1_step_q == STEP_LOOKUP) && (stage1_op_q == LOOKUP_ALLOCATE)));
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

  // Valid bits of the context, cleared in the cycle of a link-down
  assign stage1_valid_slot0 = slot_valid[{stage1_context_q, 1'b0}];
  assign stage1_valid_slot1 = slot_valid[{stage1_context_q, 1'b1}];
  assign stage1_slot_valid = (stage1_slot ? stage1_valid_slot1 : stage1_valid_slot0) && !link_down;

  always_comb begin
    stage1_status = LOOKUP_OK;
    if ((stage1_op_q == LOOKUP_RECEIVE || stage1_op_q == LOOKUP_READ) &&
        !stage1_epoch_current && !stage1_epoch_previous) begin
      stage1_status = LOOKUP_BAD_EPOCH;
    end else if (!stage1_slot_valid || (stage1_op_q != LOOKUP_SLOT && stage1_salts_equal)) begin
      stage1_status = LOOKUP_NO_KEY;
    end
  end

  assign stage1_key_ok = stage1_valid_q && (stage1_step_q == STEP_LOOKUP) &&
      (stage1_status == LOOKUP_OK);

  // Read the register
  always_comb begin
    stage1_read_data = global_read_data;
    unique case (request_target)
      TARGET_EPOCH: stage1_read_data = stage1_epoch;
      TARGET_CONTEXT_STATUS: begin
        stage1_read_data[0] = slot_valid[{stage1_context_q, 1'b0}];
        stage1_read_data[1] = slot_valid[{stage1_context_q, 1'b1}];
        stage1_read_data[2] = stage1_active;
        stage1_read_data[3] = pending[stage1_context_q];
        stage1_read_data[4] = grace_running[stage1_context_q];
        stage1_read_data[6] = record_open[stage1_context_q];
      end
      TARGET_HOLDS: begin
        stage1_read_data[HOLD_COUNT_W-1:0] = hold_counts[0];
        stage1_read_data[8+:HOLD_COUNT_W]  = hold_counts[1];
      end
      default: stage1_read_data = global_read_data;
    endcase
  end

  assign stage1_epoch_new = stage1_roll ? stage1_epoch + 1'b1 : stage1_epoch;

  // Operand of stage 2: result epoch or register read data
  always_comb begin
    if (stage1_step_q == STEP_REGISTER) begin
      stage1_operand_next = stage1_read_data;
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
    stage2_engine_q <= stage1_engine_q;
    stage2_status_q <= stage1_status;
    stage2_roll_q <= stage1_roll;
    stage2_take_hold_q <= stage1_key_ok &&
        (stage1_op_q == LOOKUP_RECEIVE || stage1_op_q == LOOKUP_READ);
    stage2_set_pending_q <= (stage1_step_q == STEP_REGISTER) && request.write &&
        (request_target == TARGET_CONTROL) &&
        request.byte_enable[0] && request.data[0] &&
        (stage1_active ? stage1_valid_slot0 : stage1_valid_slot1) && !link_down;
    stage2_target_q <= request_target;
    stage2_operand_q <= stage1_operand_next;
  end

  // H store, read in stage 1
  assign h_read = stage1_valid_q && (stage1_step_q == STEP_LOOKUP);

  gva_ram_sp #(
      .WIDTH(2 * BLOCK_W),
      .DEPTH(H_DEPTH),
      .MACRO("fakeram7_64x256")
  ) u_h_store (
      .clk       (clk),
      .enable    (h_write || h_read),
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
          request.write ? stage2_word.counter_low_held : stage2_word.counter[WORD_W-1:0];
      default: stage2_table_value = stage2_word.counter[2*WORD_W-1:WORD_W];
    endcase
  end

  // Merge a register write with its old value; a rollover passes its new epoch through
  assign stage2_old_value = stage2_table_target ? stage2_table_value : stage2_operand_q;
  assign stage2_merged = merge_bytes(
      stage2_old_value,
      request.data,
      request.byte_enable & {BYTES_PER_WORD{stage2_step_q == STEP_REGISTER}}
  );
  assign table_write_word = stage2_merged & {WORD_W{!table_init_write}};

  // Compare the counter with the limit, or with a restore
  assign stage2_restore_value = {stage2_merged, stage2_word.counter_low_held};
  assign stage2_restore = (stage2_step_q == STEP_REGISTER) && request.write &&
      (stage2_target_q == TARGET_COUNTER_HIGH);
  assign compare_right = stage2_restore ? stage2_restore_value : limit;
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
      request.write;
  assign salt_send_write = stage2_register_write && (stage2_target_q == TARGET_SALT_SEND);
  assign salt_receive_write = stage2_register_write && (stage2_target_q == TARGET_SALT_RECEIVE);
  assign salts_equal_write = salt_send_write || salt_receive_write;
  assign counter_low_write = stage2_register_write && (stage2_target_q == TARGET_COUNTER_LOW);
  assign epoch_write = stage2_rolls;

  // A restore raises only: the compare was the old counter against the written value
  assign counter_write = stage2_allocated ||
      (stage2_register_write && (stage2_target_q == TARGET_COUNTER_HIGH) && !stage2_at_least);
  // The scrub writes zeros, and it runs with the pipeline empty
  assign counter_write_value = ({RECORD_COUNTER_W{stage2_allocated}} & stage2_counter_next) |
      ({RECORD_COUNTER_W{!stage2_allocated && !table_init_write}} & stage2_restore_value);

  // Lookup result, one bus for every client
  assign keys_seal_result = '{
          status: stage2_status,
          slot: stage2_slot_q,
          epoch: stage2_operand_q,
          counter: stage2_word.counter,
          salt: stage2_salt,
          h_squared: h_read_data[2*BLOCK_W-1:BLOCK_W],
          h: h_read_data[BLOCK_W-1:0]
      };

  assign keys_out_result_valid = stage2_valid_q && (stage2_step_q == STEP_LOOKUP) &&
      (stage2_client_q == CLIENT_OUT);
  assign keys_inb_result_valid = stage2_valid_q && (stage2_step_q == STEP_LOOKUP) &&
      (stage2_client_q == CLIENT_INB);
  assign keys_rd_result_valid = stage2_valid_q && (stage2_step_q == STEP_LOOKUP) &&
      (stage2_client_q == CLIENT_RD);

  // Register response
  assign keys_svc_rsp_valid = stage2_valid_q && (stage2_step_q == STEP_REGISTER);
  always_comb begin
    keys_svc_rdata = request.write ? '0 : stage2_old_value;
    if (!request.write && stage2_target_q == TARGET_CONTEXT_STATUS) begin
      keys_svc_rdata[5] = stage2_at_least;
    end
  end

  // Pipeline state and stage-2 effects
  assign stage1_valid = stage1_valid_q;
  assign stage2_valid = stage2_valid_q;
  assign stage1_context = stage1_context_q;
  assign update_context = stage2_context_q;
  assign update_rolls = stage2_rolls;
  assign update_opens = stage2_allocated && !stage2_engine_q;
  assign update_set_pending = stage2_valid_q && stage2_set_pending_q;
  assign update_take_hold = stage2_valid_q && stage2_take_hold_q;
  assign update_slot = stage2_slot_q;
  assign register_write = stage2_register_write;
  assign register_target = stage2_target_q;
  assign register_data = stage2_merged;

  // The register decode has used the address
  logic unused_request_bits;
  assign unused_request_bits = ^request.dw_addr;

endmodule
