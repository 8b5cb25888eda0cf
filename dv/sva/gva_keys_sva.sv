// Key store checker

module gva_keys_sva
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_aes_pkg::aes_req_t;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_CONTEXTS = gva_pkg::NUM_CONTEXTS,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned NUM_SLOTS = 2 * NUM_CONTEXTS,
    localparam int unsigned NUM_CLIENTS = 3
) (
    input logic clk,
    input logic rst_n,

    // Key port and engine
    input logic           kmgr_keys_valid,
    input logic           keys_kmgr_ready,
    input gva_key_write_t kmgr_keys_write,
    input logic           keys_aes_req_valid,
    input logic           aes_keys_req_ready,
    input aes_req_t       keys_aes_req,
    input logic           keys_aes_hold,
    input logic           aes_keys_rd_valid,
    input logic           key_ram_write,
    input logic           h_write,
    input logic           h_read,

    // Lookups, in client order out, inb, rd
    input logic            [NUM_CLIENTS-1:0] lookup_valid,
    input logic            [NUM_CLIENTS-1:0] lookup_ready,
    input gva_key_lookup_t [NUM_CLIENTS-1:0] lookup,
    input logic            [NUM_CLIENTS-1:0] result_valid,
    input gva_key_result_t                   result,

    // Holds, and the hold seen by the key port's refusal check
    input logic          write_held,
    input logic          inb_keys_release_valid,
    input gva_slot_ref_t inb_keys_release,
    input logic          rd_keys_release_valid,
    input gva_slot_ref_t rd_keys_release,

    // Counter write-back
    input logic            counter_write,
    input context_t        counter_write_context,
    input record_counter_t counter_write_value,

    // Registers
    input logic         svc_sec_valid,
    input gva_sec_req_t svc_sec_req,
    input logic         keys_svc_rsp_valid,

    // Grace: tick, SEAL_GRACE, rollovers, zeroizes and the running flags
    input logic                        tick_us,
    input logic     [            15:0] grace_us,
    input logic                        rollover_valid,
    input context_t                    rollover_context,
    input logic     [NUM_CONTEXTS-1:0] context_zeroize,
    input logic     [NUM_CONTEXTS-1:0] grace_running,

    // Rollover decided in stage 1, and the context whose outbound requests are in issue
    input logic                        roll_decided,
    input context_t                    roll_context,
    input logic                        issue_busy,
    input context_t                    issue_context,

    // Context tables: the step taken, the contexts being updated, the equal-salts write
    input logic                        table_take,
    input context_t                    table_take_context,
    input logic                        table_take_register,
    input logic     [NUM_CONTEXTS-1:0] table_busy,
    input logic                        salts_equal_write
);

  // Latest result of a lookup after its acceptance, in cycles
  localparam int unsigned RESULT_BOUND = 8;
  // Every lookup is answered this many cycles after its acceptance
  localparam int unsigned RESULT_LATENCY = 2;
  // Latest end of grace after its deadline tick: one sweep pass, its read and its check
  localparam int unsigned GRACE_LATE_BOUND = NUM_CONTEXTS + 1;

  logic            [ NUM_CLIENTS-1:0] outstanding_q;
  logic                               register_outstanding_q;
  logic                               register_in_range;
  logic            [  REG_ADDR_W-1:0] register_offset;
  logic            [NUM_CONTEXTS-1:0] allocated_q;
  record_counter_t                    last_counter_q         [NUM_CONTEXTS];
  record_counter_t                    stored_counter_q       [NUM_CONTEXTS];
  logic            [HOLD_COUNT_W-1:0] hold_count_q           [   NUM_SLOTS];
  logic            [   NUM_SLOTS-1:0] slot_held;

  // Request of each outstanding lookup
  gva_key_lookup_t                    accepted_q             [ NUM_CLIENTS];
  context_t                           accepted_context_q     [ NUM_CLIENTS];

  always_ff @(posedge clk) begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (lookup_valid[client] && lookup_ready[client]) begin
        accepted_q[client] <= lookup[client];
        accepted_context_q[client] <= lookup[client].context_id;
      end
    end
  end

  // Track outstanding lookups and register requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      register_outstanding_q <= 1'b0;
    end else begin
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        if (lookup_valid[client] && lookup_ready[client]) begin
          outstanding_q[client] <= 1'b1;
        end else if (result_valid[client]) begin
          outstanding_q[client] <= 1'b0;
        end
      end
      if (svc_sec_valid && register_in_range) begin
        register_outstanding_q <= 1'b1;
      end else if (keys_svc_rsp_valid) begin
        register_outstanding_q <= 1'b0;
      end
    end
  end

  assign register_offset = {svc_sec_req.dw_addr, 2'b00};
  assign register_in_range = (register_offset >= 14'h0640 && register_offset <= 14'h069F) ||
      (register_offset >= 14'h2000 && register_offset <= 14'h27FF);

  // Model SEAL_LIMIT from the register writes, which take effect with their response
  gva_sec_req_t    request_q;
  record_counter_t limit;

  always_ff @(posedge clk) begin
    if (svc_sec_valid && register_in_range) begin
      request_q <= svc_sec_req;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit <= '1;
    end else if (keys_svc_rsp_valid && request_q.write) begin
      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        if (request_q.byte_enable[byte_index]) begin
          if ({request_q.dw_addr, 2'b00} == OFFSET_SEAL_LIMIT_LO) begin
            limit[8*byte_index+:8] <= request_q.data[8*byte_index+:8];
          end
          if ({request_q.dw_addr, 2'b00} == OFFSET_SEAL_LIMIT_HI) begin
            limit[32+8*byte_index+:8] <= request_q.data[8*byte_index+:8];
          end
        end
      end
    end
  end

  // Remember the last counter that each context allocated
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
        last_counter_q[context_id] <= '0;
      end
    end else begin
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        if (result_valid[client] && result.status == LOOKUP_OK &&
            accepted_q[client].op == LOOKUP_ALLOCATE) begin
          allocated_q[accepted_context_q[client]] <= 1'b1;
          last_counter_q[accepted_context_q[client]] <= result.counter;
        end
      end
    end
  end

  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : gen_client
    // Request held until accepted
    a_lookup_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid[client] && !lookup_ready[client] |=>
        lookup_valid[client] && $stable(
        lookup[client]
    ));

    // One lookup at a time, one result for each
    a_lookup_single :
    assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid[client] && lookup_ready[client] |-> !outstanding_q[client]);
    a_result_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
      result_valid[client] |-> outstanding_q[client]);
    a_result_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid[client] && lookup_ready[client] |-> ##[1:RESULT_BOUND] result_valid[client]);

    // Every allocation is below the limit and above the last one
    a_allocate_below_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
      result_valid[client] && result.status == LOOKUP_OK &&
        accepted_q[client].op == LOOKUP_ALLOCATE |-> result.counter < limit);
    a_allocate_increasing :
    assert property (@(posedge clk) disable iff (!rst_n)
      result_valid[client] && result.status == LOOKUP_OK &&
        accepted_q[client].op == LOOKUP_ALLOCATE && allocated_q[accepted_context_q[client]] |->
        result.counter > last_counter_q[accepted_context_q[client]]);

    // Results carry known values
    a_result_known :
    assert property (@(posedge clk) disable iff (!rst_n) result_valid[client] |-> !$isunknown(
        result
    ));
  end

  // Key port request held until accepted, and not ready in reset
  a_key_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    kmgr_keys_valid && !keys_kmgr_ready |=> kmgr_keys_valid && $stable(
      kmgr_keys_write
  ));
  a_key_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !keys_kmgr_ready);

  // Engine key load held until accepted, never under hold
  a_load_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    keys_aes_req_valid && !aes_keys_req_ready |=> keys_aes_req_valid && $stable(
      keys_aes_req
  ));
  a_load_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) !(keys_aes_hold && keys_aes_req_valid));

  // Single-port stores see one access per cycle
  a_key_store_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(key_ram_write && aes_keys_rd_valid));
  a_key_store_held :
  assert property (@(posedge clk) disable iff (!rst_n) key_ram_write |-> keys_aes_hold);
  a_h_store_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(h_write && h_read));

  // Counter never decreases: compare each write with the last one of its context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
        stored_counter_q[context_id] <= '0;
      end
    end else if (counter_write) begin
      stored_counter_q[counter_write_context] <= counter_write_value;
    end
  end

  a_counter_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
    counter_write |-> counter_write_value > stored_counter_q[counter_write_context]);

  // Count holds from the verifier results and the releases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        hold_count_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        logic [HOLD_COUNT_W-1:0] count;
        count = hold_count_q[slot];
        for (int client = 0; client < NUM_CLIENTS; client++) begin
          if (result_valid[client] && result.status == LOOKUP_OK &&
              (accepted_q[client].op == LOOKUP_RECEIVE || accepted_q[client].op == LOOKUP_READ) &&
              {accepted_context_q[client], result.slot} == slot) begin
            count++;
          end
        end
        if (inb_keys_release_valid && {inb_keys_release.context_id, inb_keys_release.slot} == slot) begin
          count--;
        end
        if (rd_keys_release_valid && {rd_keys_release.context_id, rd_keys_release.slot} == slot) begin
          count--;
        end
        hold_count_q[slot] <= count;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_held[slot] = hold_count_q[slot] != '0;
    end
  end

  // The refusal check sees the hold count of the written slot
  a_hold_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
    kmgr_keys_valid && keys_kmgr_ready && !kmgr_keys_write.zeroize |->
      write_held == slot_held[{kmgr_keys_write.context_id, kmgr_keys_write.slot}]);

  // Holds released only when taken
  a_release_inbound :
  assert property (@(posedge clk) disable iff (!rst_n) inb_keys_release_valid |-> slot_held[{
    inb_keys_release.context_id, inb_keys_release.slot
  }]);
  a_release_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_keys_release_valid |-> slot_held[{
    rd_keys_release.context_id, rd_keys_release.slot
  }]);

  // One register response for each request in range
  a_register_single :
  assert property (@(posedge clk) disable iff (!rst_n) svc_sec_valid |-> !register_outstanding_q);
  a_register_response :
  assert property (@(posedge clk) disable iff (!rst_n)
    keys_svc_rsp_valid |-> register_outstanding_q);

  // One result on the shared bus at a time, at the fixed latency
  a_result_one_client :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(result_valid));

  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : gen_latency
    a_result_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid[client] && lookup_ready[client] |-> ##RESULT_LATENCY result_valid[client]);
  end

  // A step never reads a context whose counter or epoch is being written, and no step is
  // taken in the cycle that the equal-salts table is written
  a_table_interlock :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_take && !table_take_register |-> !table_busy[table_take_context]);
  a_salts_equal_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(salts_equal_write && table_take));

  // Model the grace deadlines on a microsecond count of our own
  longint unsigned                    model_time_q;
  longint unsigned                    model_deadline_q[NUM_CONTEXTS];
  int unsigned                        model_late_q    [NUM_CONTEXTS];
  logic            [NUM_CONTEXTS-1:0] model_rolled;
  logic            [NUM_CONTEXTS-1:0] model_expired;

  always_comb begin
    for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
      model_rolled[context_id]  = rollover_valid && (rollover_context == context_id);
      model_expired[context_id] = model_time_q >= model_deadline_q[context_id];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_time_q <= 0;
      for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
        model_deadline_q[context_id] <= 0;
        model_late_q[context_id] <= 0;
      end
    end else begin
      if (tick_us) begin
        model_time_q <= model_time_q + 1;
      end
      for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
        if (model_rolled[context_id]) begin
          model_deadline_q[context_id] <= model_time_q + longint'(grace_us) + 1;
        end
        if (grace_running[context_id] && model_expired[context_id] &&
            !model_rolled[context_id]) begin
          model_late_q[context_id] <= model_late_q[context_id] + 1;
        end else begin
          model_late_q[context_id] <= 0;
        end
      end
    end
  end

  // A context never rolls over while the outbound stage still makes requests under its old slot
  a_roll_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
                   roll_decided |-> !(issue_busy && (issue_context == roll_context)));

  for (genvar context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin : gen_grace
    // Grace starts only with a rollover, and ends only by a zeroize or after its deadline
    a_grace_start :
    assert property (@(posedge clk) disable iff (!rst_n)
      !grace_running[context_id] ##1 grace_running[context_id] |->
        $past(
        model_rolled[context_id]
    ));
    a_grace_not_early :
    assert property (@(posedge clk) disable iff (!rst_n)
      grace_running[context_id] && !context_zeroize[context_id] && !model_rolled[context_id] ##1
        !grace_running[context_id] |-> $past(
        model_expired[context_id]
    ));
    a_grace_zeroize :
    assert property (@(posedge clk) disable iff (!rst_n)
      context_zeroize[context_id] |=> !grace_running[context_id]);

    // Grace ends within one sweep pass of its deadline
    a_grace_not_late :
    assert property (@(posedge clk) disable iff (!rst_n)
      model_late_q[context_id] <= GRACE_LATE_BOUND);
  end

endmodule

bind gva_keys gva_keys_sva #(
    .NUM_CONTEXTS(NUM_CONTEXTS)
) u_gva_keys_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .kmgr_keys_valid       (kmgr_keys_valid),
    .keys_kmgr_ready       (keys_kmgr_ready),
    .kmgr_keys_write       (kmgr_keys_write),
    .keys_aes_req_valid    (keys_aes_req_valid),
    .aes_keys_req_ready    (aes_keys_req_ready),
    .keys_aes_req          (keys_aes_req),
    .keys_aes_hold         (keys_aes_hold),
    .aes_keys_rd_valid     (aes_keys_rd_valid),
    .key_ram_write         (u_loader.key_ram_write),
    .h_write               (h_write),
    .h_read                (u_lookup.h_read),
    .lookup_valid          ({rd_keys_lookup_valid, inb_keys_lookup_valid, out_keys_lookup_valid}),
    .lookup_ready          ({keys_rd_lookup_ready, keys_inb_lookup_ready, keys_out_lookup_ready}),
    .lookup                ({rd_keys_lookup, inb_keys_lookup, out_keys_lookup}),
    .result_valid          ({keys_rd_result_valid, keys_inb_result_valid, keys_out_result_valid}),
    .result                (keys_seal_result),
    .write_held            (write_held),
    .inb_keys_release_valid(inb_keys_release_valid),
    .inb_keys_release      (inb_keys_release),
    .rd_keys_release_valid (rd_keys_release_valid),
    .rd_keys_release       (rd_keys_release),
    .counter_write         (u_lookup.counter_write),
    .counter_write_context (context_t'(u_lookup.stage2_context_q)),
    .counter_write_value   (u_lookup.counter_write_value),
    .svc_sec_valid         (svc_sec_valid),
    .svc_sec_req           (svc_sec_req),
    .keys_svc_rsp_valid    (keys_svc_rsp_valid),
    .tick_us               (tick_us),
    .grace_us              (u_registers.grace_us),
    .rollover_valid        (update_rolls),
    .rollover_context      (context_t'(update_context)),
    .context_zeroize       (context_zeroize),
    .grace_running         (grace_running),
    .roll_decided          (u_lookup.stage1_valid_q && u_lookup.stage1_roll),
    .roll_context          (context_t'(u_lookup.stage1_context_q)),
    .issue_busy            (out_keys_issue_busy),
    .issue_context         (out_keys_issue_context),
    .table_take            (u_lookup.take_any),
    .table_take_context    (context_t'(u_lookup.take_context)),
    .table_take_register   (u_lookup.take_register),
    .table_busy            (u_lookup.busy_contexts),
    .salts_equal_write     (u_lookup.salts_equal_write)
);
