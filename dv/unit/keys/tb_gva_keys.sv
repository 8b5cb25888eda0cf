// Key store unit testbench

module tb_gva_keys;
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_aes_pkg::*;

  localparam int unsigned NUM_SLOTS = 2 * NUM_CONTEXTS;
  localparam int unsigned NUM_CLIENTS = 3;
  localparam int unsigned CLIENT_OUT = 0;
  localparam int unsigned CLIENT_INB = 1;
  localparam int unsigned CLIENT_RD = 2;
  localparam int unsigned NUM_VECTORS = 64;
  localparam int unsigned VECTOR_WORDS = 40;
  localparam int unsigned WORD_KEY_HIGH = 0;
  localparam int unsigned WORD_KEY_LOW = 1;
  localparam int unsigned WORD_H = 4;
  localparam longint unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned CYCLES_PER_US = 8;
  localparam int unsigned STARTUP_CYCLES = 96;
  localparam int unsigned LOAD_BOUND = 200;
  localparam int unsigned ZEROIZE_BOUND = 16;
  localparam int unsigned LINK_DOWN_BOUND = 80;
  localparam int unsigned RESULT_BOUND = 8;
  localparam int unsigned RESPONSE_TIMEOUT = 300;
  localparam int unsigned GRACE_POLL_CYCLES = 16;

  // Register offsets
  localparam logic [13:0] OFFSET_CONTEXT_BASE = 14'h2000;
  localparam logic [13:0] OFFSET_OUTSIDE = 14'h06A0;

  logic                          clk;
  logic                          rst_n;

  // Key port
  logic                          kmgr_keys_valid;
  logic                          keys_kmgr_ready;
  gva_key_write_t                kmgr_keys_write;
  logic                          enclave_link_up;
  logic                          tick_us;

  // Engine connections
  logic                          aes_keys_rd_valid;
  context_t                      aes_keys_rd_context;
  logic                          aes_keys_rd_slot;
  logic            [  KEY_W-1:0] keys_aes_rd_key;
  logic                          keys_aes_rd_slot_valid;
  logic                          keys_aes_req_valid;
  logic                          aes_keys_req_ready;
  aes_req_t                      keys_aes_req;
  logic                          aes_keys_rsp_valid;
  aes_rsp_t                      aes_keys_rsp;
  logic                          keys_aes_hold;
  logic                          traffic_valid          [                       2];
  aes_req_t                      traffic_req            [                       2];
  logic                          traffic_ready          [                       2];
  logic                          engine_ready           [                       2];
  logic                          traffic_rsp_valid      [                       2];
  aes_rsp_t                      traffic_rsp            [                       2];

  // Lookup clients
  logic                          lookup_valid           [             NUM_CLIENTS];
  logic                          lookup_ready           [             NUM_CLIENTS];
  gva_key_lookup_t               lookup_request         [             NUM_CLIENTS];
  logic                          result_valid           [             NUM_CLIENTS];
  gva_key_result_t               seal_result;
  logic                          record_done;
  context_t                      record_context;
  logic                          issue_busy;
  context_t                      issue_context;
  logic                          inb_release_valid;
  gva_slot_ref_t                 inb_release;
  logic                          rd_release_valid;
  gva_slot_ref_t                 rd_release;
  context_mask_t                 keys_seal_zeroize;

  // Registers
  logic                          svc_sec_valid;
  gva_sec_req_t                  svc_sec_req;
  logic                          keys_svc_rsp_valid;
  logic            [       31:0] keys_svc_rdata;
  gva_sec_events_t               keys_svc_sec_events;

  // Vectors and bookkeeping
  logic            [BLOCK_W-1:0] vector_words           [NUM_VECTORS*VECTOR_WORDS];
  longint unsigned               cycle;
  int unsigned                   tests_passed;
  int unsigned                   tests_failed;
  int unsigned                   zeroize_pulses         [            NUM_CONTEXTS];
  int unsigned                   refusal_events;
  int unsigned                   stray_events;
  gva_sec_events_t               other_events;
  int unsigned                   load_cycles_max;
  int unsigned                   zeroize_cycles_max;
  int unsigned                   link_down_cycles_max;
  bit                            traffic_on;
  bit                            accepted_last          [                       2];
  bit                            tick_enable;
  bit                            tick_request;

  // Sweep watch: the swept context's visits and the rollovers and zeroizes that hit it
  int unsigned                   watch_context;
  longint unsigned               watch_visit;
  longint unsigned               watch_event;
  bit                            watch_event_seen;

  // Lookups of the grace-end test, in acceptance order
  bit                            grace_end_on;
  bit                            grace_end_stop;
  longint unsigned               grace_end_accepted     [                       $];
  gva_key_result_t               grace_end_results      [                       $];
  int unsigned                   grace_end_clients      [                       $];
  longint unsigned               grace_end_pending      [             NUM_CLIENTS];

  gva_keys u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .kmgr_keys_valid        (kmgr_keys_valid),
      .keys_kmgr_ready        (keys_kmgr_ready),
      .kmgr_keys_write        (kmgr_keys_write),
      .enclave_link_up        (enclave_link_up),
      .tick_us                (tick_us),
      .aes_keys_rd_valid      (aes_keys_rd_valid),
      .aes_keys_rd_context    (aes_keys_rd_context),
      .aes_keys_rd_slot       (aes_keys_rd_slot),
      .keys_aes_rd_key        (keys_aes_rd_key),
      .keys_aes_rd_slot_valid (keys_aes_rd_slot_valid),
      .keys_aes_req_valid     (keys_aes_req_valid),
      .aes_keys_req_ready     (aes_keys_req_ready),
      .keys_aes_req           (keys_aes_req),
      .aes_keys_rsp_valid     (aes_keys_rsp_valid),
      .aes_keys_rsp           (aes_keys_rsp),
      .keys_aes_hold          (keys_aes_hold),
      .out_keys_lookup_valid  (lookup_valid[CLIENT_OUT]),
      .keys_out_lookup_ready  (lookup_ready[CLIENT_OUT]),
      .out_keys_lookup        (lookup_request[CLIENT_OUT]),
      .keys_out_result_valid  (result_valid[CLIENT_OUT]),
      .inb_keys_lookup_valid  (lookup_valid[CLIENT_INB]),
      .keys_inb_lookup_ready  (lookup_ready[CLIENT_INB]),
      .inb_keys_lookup        (lookup_request[CLIENT_INB]),
      .keys_inb_result_valid  (result_valid[CLIENT_INB]),
      .rd_keys_lookup_valid   (lookup_valid[CLIENT_RD]),
      .keys_rd_lookup_ready   (lookup_ready[CLIENT_RD]),
      .rd_keys_lookup         (lookup_request[CLIENT_RD]),
      .keys_rd_result_valid   (result_valid[CLIENT_RD]),
      .keys_seal_result       (seal_result),
      .out_keys_record_done   (record_done),
      .out_keys_record_context(record_context),
      .out_keys_issue_busy    (issue_busy),
      .out_keys_issue_context (issue_context),
      .inb_keys_release_valid (inb_release_valid),
      .inb_keys_release       (inb_release),
      .rd_keys_release_valid  (rd_release_valid),
      .rd_keys_release        (rd_release),
      .keys_seal_zeroize      (keys_seal_zeroize),
      .svc_sec_valid          (svc_sec_valid),
      .svc_sec_req            (svc_sec_req),
      .keys_svc_rsp_valid     (keys_svc_rsp_valid),
      .keys_svc_rdata         (keys_svc_rdata),
      .keys_svc_sec_events    (keys_svc_sec_events)
  );

  // The engine's direction ports are masked by hold, as in the bridge
  gva_aes_ctr #(
      .NUM_CONTEXTS(NUM_CONTEXTS),
      .TAG_W       (AES_TAG_W)
  ) u_aes (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .out_aes_req_valid     (traffic_valid[0] && !keys_aes_hold),
      .aes_out_req_ready     (engine_ready[0]),
      .out_aes_req           (traffic_req[0]),
      .aes_out_rsp_valid     (traffic_rsp_valid[0]),
      .aes_out_rsp           (traffic_rsp[0]),
      .in_aes_req_valid      (traffic_valid[1] && !keys_aes_hold),
      .aes_in_req_ready      (engine_ready[1]),
      .in_aes_req            (traffic_req[1]),
      .aes_in_rsp_valid      (traffic_rsp_valid[1]),
      .aes_in_rsp            (traffic_rsp[1]),
      .kld_aes_req_valid     (keys_aes_req_valid),
      .aes_kld_req_ready     (aes_keys_req_ready),
      .kld_aes_req           (keys_aes_req),
      .aes_kld_rsp_valid     (aes_keys_rsp_valid),
      .aes_kld_rsp           (aes_keys_rsp),
      .aes_keys_rd_valid     (aes_keys_rd_valid),
      .aes_keys_rd_context   (aes_keys_rd_context),
      .aes_keys_rd_slot      (aes_keys_rd_slot),
      .keys_aes_rd_key       (keys_aes_rd_key),
      .keys_aes_rd_slot_valid(keys_aes_rd_slot_valid)
  );

  assign traffic_ready[0] = engine_ready[0] && !keys_aes_hold;
  assign traffic_ready[1] = engine_ready[1] && !keys_aes_hold;

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_gva_keys: watchdog expired at cycle %0d", cycle);
    end
  end

  // Tick every microsecond
  always @(posedge clk) begin
    tick_us <= (tick_enable && (cycle % CYCLES_PER_US == CYCLES_PER_US - 1)) || tick_request;
  end

  // Note the sweep's reads of the watched context, and rollovers and zeroizes of it
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_grace.sweep_context_q == CONTEXT_W'(watch_context)) begin
        watch_visit <= cycle;
      end
      if ((u_dut.update_rolls && u_dut.update_context == CONTEXT_W'(watch_context)) ||
          u_dut.context_zeroize[watch_context]) begin
        watch_event <= cycle;
        watch_event_seen <= 1'b1;
      end
    end
  end

  // Log the lookups of the grace-end test with their acceptance cycle
  always @(posedge clk) begin
    if (rst_n && grace_end_on) begin
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        if (result_valid[client]) begin
          grace_end_accepted.push_back(grace_end_pending[client]);
          grace_end_results.push_back(seal_result);
          grace_end_clients.push_back(client);
        end
        if (lookup_valid[client] && lookup_ready[client]) begin
          grace_end_pending[client] = cycle;
        end
      end
    end
  end

  // Count zeroize pulses and refusal events
  always @(posedge clk) begin
    if (rst_n) begin
      for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
        if (keys_seal_zeroize[context_id]) begin
          zeroize_pulses[context_id]++;
        end
      end
      if (keys_svc_sec_events.key_refused) begin
        refusal_events++;
      end

      // Report only the key-refusal event, since the stages raise the others
      other_events = keys_svc_sec_events;
      other_events.key_refused = 1'b0;
      if (other_events != '0) begin
        stray_events++;
      end
    end
  end

  // Drive random engine traffic on both directions
  always @(negedge clk) begin
    for (int direction = 0; direction < 2; direction++) begin
      if (!rst_n) begin
        traffic_valid[direction] = 1'b0;
        traffic_req[direction]   = '0;
      end else if (!traffic_valid[direction] || accepted_last[direction]) begin
        traffic_valid[direction] = traffic_on && ($urandom_range(99) < 60);
        traffic_req[direction].context_id = AES_CONTEXT_W'($urandom_range(NUM_CONTEXTS - 1));
        traffic_req[direction].slot = 1'($urandom);
        traffic_req[direction].block = {$urandom, $urandom, $urandom, $urandom};
        traffic_req[direction].tag = 8'($urandom);
      end
    end
  end

  always @(posedge clk) begin
    for (int direction = 0; direction < 2; direction++) begin
      accepted_last[direction] = traffic_valid[direction] && traffic_ready[direction];
    end
  end

  // Record a check
  function automatic void check(input bit condition, input string what);
    if (condition) begin
      tests_passed++;
    end else begin
      tests_failed++;
      $error("tb_gva_keys: FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Multiply in GF(2^128), one bit per step, GCM bit order
  function automatic logic [BLOCK_W-1:0] gf128_multiply(input logic [BLOCK_W-1:0] x,
                                                        input logic [BLOCK_W-1:0] y);
    logic [BLOCK_W-1:0] z;
    logic [BLOCK_W-1:0] v;
    z = '0;
    v = y;
    for (int index = 0; index < BLOCK_W; index++) begin
      if (x[BLOCK_W-1-index]) begin
        z ^= v;
      end
      if (v[0]) begin
        v = (v >> 1) ^ {8'hE1, 120'h0};
      end else begin
        v = v >> 1;
      end
    end
    return z;
  endfunction

  function automatic logic [KEY_W-1:0] vector_key(input int unsigned vector);
    return {
      vector_words[vector*VECTOR_WORDS+WORD_KEY_HIGH],
      vector_words[vector*VECTOR_WORDS+WORD_KEY_LOW]
    };
  endfunction

  function automatic logic [BLOCK_W-1:0] vector_h(input int unsigned vector);
    return vector_words[vector*VECTOR_WORDS+WORD_H];
  endfunction

  function automatic logic [13:0] context_offset(input int unsigned context_id,
                                                 input logic [5:0] register);
    return OFFSET_CONTEXT_BASE + 14'(context_id * SEC_CONTEXT_STRIDE) + 14'(register);
  endfunction

  // Register access through the sealed-path bus
  task automatic register_access(input bit write, input logic [13:0] offset,
                                 input logic [31:0] data, input logic [3:0] enables,
                                 output logic [31:0] read_data, output bit answered);
    int unsigned waited;
    @(negedge clk);
    svc_sec_valid = 1'b1;
    svc_sec_req   = '{write: write, dw_addr: offset[13:2], byte_enable: enables, data: data};
    @(negedge clk);
    svc_sec_valid = 1'b0;
    svc_sec_req = '{
        write: 1'b0,
        dw_addr: 12'($urandom),
        byte_enable: 4'($urandom),
        data: $urandom
    };
    answered = 1'b0;
    read_data = '0;
    for (waited = 0; waited < RESPONSE_TIMEOUT; waited++) begin
      @(posedge clk);
      if (keys_svc_rsp_valid) begin
        answered  = 1'b1;
        read_data = keys_svc_rdata;
        break;
      end
    end
  endtask

  task automatic register_write(input logic [13:0] offset, input logic [31:0] data,
                                input logic [3:0] enables = 4'hF);
    logic [31:0] unused;
    bit answered;
    register_access(1'b1, offset, data, enables, unused, answered);
    check(answered, $sformatf("write of 0x%04x answered", offset));
  endtask

  task automatic register_read(input logic [13:0] offset, output logic [31:0] data);
    bit answered;
    register_access(1'b0, offset, '0, 4'hF, data, answered);
    check(answered, $sformatf("read of 0x%04x answered", offset));
  endtask

  task automatic expect_register(input logic [13:0] offset, input logic [31:0] expected,
                                 input string what);
    logic [31:0] data;
    register_read(offset, data);
    check(data === expected, $sformatf(
          "%s: 0x%04x reads 0x%08x, expected 0x%08x", what, offset, data, expected));
  endtask

  task automatic read_counter(input int unsigned context_id, output record_counter_t counter);
    logic [31:0] low;
    logic [31:0] high;
    register_read(context_offset(context_id, CTX_COUNTER_LO), low);
    register_read(context_offset(context_id, CTX_COUNTER_HI), high);
    counter = {high, low};
  endtask

  task automatic restore_counter(input int unsigned context_id, input record_counter_t counter);
    register_write(context_offset(context_id, CTX_COUNTER_LO), counter[31:0]);
    register_write(context_offset(context_id, CTX_COUNTER_HI), counter[63:32]);
  endtask

  task automatic set_salts(input int unsigned context_id, input salt_t send, input salt_t receive);
    register_write(context_offset(context_id, CTX_SALT_SEND), send);
    register_write(context_offset(context_id, CTX_SALT_RECEIVE), receive);
  endtask

  // One lookup; returns the result and its latency from acceptance
  task automatic lookup(input int unsigned client, input lookup_op_e op,
                        input int unsigned context_id, input logic slot, input epoch_t epoch,
                        output gva_key_result_t found, output int unsigned latency,
                        input bit engine = 1'b0);
    longint unsigned accepted;
    int unsigned waited;
    @(negedge clk);
    lookup_valid[client] = 1'b1;
    lookup_request[client] = '{
        op: op,
        context_id: context_t'(context_id),
        slot: slot,
        engine: engine,
        epoch: epoch
    };
    do begin
      @(posedge clk);
    end while (!lookup_ready[client]);
    accepted = cycle;
    @(negedge clk);
    lookup_valid[client] = 1'b0;
    lookup_request[client] = '{
        op: lookup_op_e'($urandom),
        context_id: context_t'($urandom),
        slot: 1'($urandom),
        engine: 1'($urandom),
        epoch: $urandom
    };
    found = '0;
    latency = RESPONSE_TIMEOUT;
    for (waited = 0; waited < RESPONSE_TIMEOUT; waited++) begin
      if (result_valid[client]) begin
        found   = seal_result;
        latency = int'(cycle - accepted);
        break;
      end
      @(posedge clk);
    end
    check(latency <= RESULT_BOUND, $sformatf(
          "lookup result within %0d cycles (took %0d)", RESULT_BOUND, latency));
  endtask

  // Release a hold
  task automatic release_hold(input int unsigned client, input int unsigned context_id,
                              input logic slot);
    @(negedge clk);
    if (client == CLIENT_RD) begin
      rd_release_valid = 1'b1;
      rd_release = '{context_id: context_t'(context_id), slot: slot};
    end else begin
      inb_release_valid = 1'b1;
      inb_release = '{context_id: context_t'(context_id), slot: slot};
    end
    @(negedge clk);
    rd_release_valid  = 1'b0;
    inb_release_valid = 1'b0;
  endtask

  task automatic finish_record(input int unsigned context_id);
    @(negedge clk);
    record_done = 1'b1;
    record_context = context_t'(context_id);
    @(negedge clk);
    record_done = 1'b0;
  endtask

  // Transfer on the key port; returns the transfer cycle
  task automatic key_transfer(input int unsigned context_id, input logic slot, input logic zeroize,
                              input logic [KEY_W-1:0] key, output longint unsigned transferred);
    @(negedge clk);
    kmgr_keys_valid = 1'b1;
    kmgr_keys_write = '{
        context_id: context_t'(context_id),
        slot: slot,
        zeroize: zeroize,
        key: key
    };
    do begin
      @(posedge clk);
    end while (!keys_kmgr_ready);
    transferred = cycle;
    @(negedge clk);
    kmgr_keys_valid = 1'b0;
    kmgr_keys_write = '{
        context_id: context_t'($urandom),
        slot: 1'($urandom),
        zeroize: 1'($urandom),
        key: {8{$urandom}}
    };
  endtask

  // Wait until the key port takes a request again; returns cycles since the last transfer
  task automatic wait_port_free(input longint unsigned since, output int unsigned cycles);
    longint unsigned transferred;
    // Probe with a zeroize of the last context, which holds no key in these tests
    key_transfer(NUM_CONTEXTS - 1, 1'b0, 1'b1, '0, transferred);
    cycles = int'(transferred - since);
    repeat (2) @(posedge clk);
  endtask

  // Write a key, wait for the load and check H and H squared
  task automatic load_key(input int unsigned context_id, input logic slot,
                          input int unsigned vector);
    longint unsigned transferred;
    int unsigned waited;
    gva_key_result_t found;
    int unsigned latency;
    logic [BLOCK_W-1:0] h;
    key_transfer(context_id, slot, 1'b0, vector_key(vector), transferred);
    for (waited = 0; waited < 2 * LOAD_BOUND; waited++) begin
      if (u_dut.slot_valid_q[{context_t'(context_id), slot}] && !keys_kmgr_ready) begin
        break;
      end
      @(posedge clk);
    end
    if (waited > load_cycles_max) begin
      load_cycles_max = waited;
    end
    check(waited <= LOAD_BOUND, $sformatf(
          "key load of %0d.%0d within %0d cycles (took %0d)", context_id, slot, LOAD_BOUND, waited
          ));
    lookup(CLIENT_OUT, LOOKUP_SLOT, context_id, slot, '0, found, latency);
    h = vector_h(vector);
    check(found.status == LOOKUP_OK, $sformatf("slot %0d.%0d valid after load", context_id, slot));
    check(found.h === h, $sformatf(
          "H of %0d.%0d: got %032x, expected %032x", context_id, slot, found.h, h));
    check(found.h_squared === gf128_multiply(h, h), $sformatf(
          "H squared of %0d.%0d", context_id, slot));
  endtask

  // Zeroize one context and measure until the port is free
  task automatic zeroize_context(input int unsigned context_id);
    longint unsigned transferred;
    int unsigned cycles;
    int unsigned pulses_before[NUM_CONTEXTS];
    pulses_before = zeroize_pulses;
    key_transfer(context_id, 1'($urandom), 1'b1, {8{$urandom}}, transferred);
    wait_port_free(transferred, cycles);
    if (cycles > zeroize_cycles_max) begin
      zeroize_cycles_max = cycles;
    end
    check(cycles <= ZEROIZE_BOUND, $sformatf(
          "zeroize of %0d frees the port within %0d (took %0d)", context_id, ZEROIZE_BOUND, cycles
          ));
    for (int index = 0; index < NUM_CONTEXTS; index++) begin
      check(
          zeroize_pulses[index] - pulses_before[index] ==
                ((index == context_id) || (index == NUM_CONTEXTS - 1) ? 1 : 0),
          $sformatf("zeroize pulse count of context %0d", index));
    end
  endtask

  // Check that both stores hold zeros for a context
  task automatic expect_stores_zero(input int unsigned context_id);
    for (int slot = 0; slot < 2; slot++) begin
      check(
          u_dut.u_loader.u_key_store.gen_macro.gen_column[0].gen_64x256.u_macro.memory[2*context_id+slot] === '0,
          $sformatf("key word %0d.%0d zero", context_id, slot));
      check(
          u_dut.u_lookup.u_h_store.gen_macro.gen_column[0].gen_64x256.u_macro.memory[2*context_id+slot] === '0,
          $sformatf("H word %0d.%0d zero", context_id, slot));
    end
  endtask

  // Expect a refusal with its reason
  task automatic expect_refusal(input int unsigned context_id, input logic slot,
                                input logic [1:0] reason, input int unsigned vector);
    longint unsigned transferred;
    int unsigned events;
    gva_key_result_t found;
    int unsigned latency;
    events = refusal_events;
    key_transfer(context_id, slot, 1'b0, vector_key(vector), transferred);
    repeat (4) @(posedge clk);
    check(refusal_events == events + 1, $sformatf("refusal event for reason %0d", reason));
    expect_register(OFFSET_KEY_REFUSAL, {1'b1, 11'h0, 4'(context_id), 7'h0, slot, 6'h0, reason},
                    $sformatf("KEY_REFUSAL reason %0d", reason));
    lookup(CLIENT_RD, LOOKUP_SLOT, context_id, slot, '0, found, latency);
    check(found.status == LOOKUP_OK, "refused write leaves the slot valid");
    register_write(OFFSET_KEY_REFUSAL, 32'h8000_0000);
    expect_register(OFFSET_KEY_REFUSAL, '0, "KEY_REFUSAL cleared");
  endtask

  // Tests

  task automatic test_reset_ready();
    longint unsigned transferred;
    longint unsigned released;
    int unsigned waited;
    $display("tb_gva_keys: key write offered in the first cycle after reset");
    @(negedge clk);
    rst_n = 1'b1;
    released = cycle;
    key_transfer(0, 1'b0, 1'b0, vector_key(0), transferred);
    $display("tb_gva_keys: first transfer %0d cycles after reset", transferred - released);
    check(transferred - released > STARTUP_CYCLES, $sformatf(
          "not ready for %0d cycles after reset (ready after %0d)",
          STARTUP_CYCLES,
          transferred - released
          ));
    for (waited = 0; waited < LOAD_BOUND; waited++) begin
      if (u_dut.slot_valid_q[0]) begin
        break;
      end
      @(posedge clk);
    end
    check(waited <= LOAD_BOUND, "first load completes");
  endtask

  task automatic test_registers();
    logic [31:0] data;
    bit answered;
    $display("tb_gva_keys: register reset values and access");
    expect_register(OFFSET_SEAL_GRACE, 32'd1000, "SEAL_GRACE reset");
    expect_register(OFFSET_SEAL_LIMIT_LO, 32'hFFFF_FFFF, "SEAL_LIMIT_LO reset");
    expect_register(OFFSET_SEAL_LIMIT_HI, 32'hFFFF_FFFF, "SEAL_LIMIT_HI reset");
    expect_register(OFFSET_KEY_REFUSAL, 32'h0, "KEY_REFUSAL reset");
    expect_register(OFFSET_KEY_STATUS, 32'h1, "KEY_STATUS with context 0 loaded");
    expect_register(14'h0658, 32'h0, "undefined global offset");
    expect_register(14'h069C, 32'h0, "last global offset");
    for (int context_id = 0; context_id < NUM_CONTEXTS; context_id += 5) begin
      expect_register(context_offset(context_id, CTX_SALT_SEND), '0, "CTX_SALT_SEND reset");
      expect_register(context_offset(context_id, CTX_EPOCH), '0, "CTX_EPOCH reset");
      expect_register(context_offset(context_id, CTX_COUNTER_HI), '0, "CTX_COUNTER_HI reset");
      expect_register(context_offset(context_id, CTX_HOLDS), '0, "CTX_HOLDS reset");
      expect_register(context_offset(context_id, 6'h20), '0, "undefined context offset");
    end
    expect_register(context_offset(0, CTX_KEY_STATUS), 32'h1, "CTX_KEY_STATUS of context 0");
    expect_register(14'h2400, '0, "offset past the last context");
    expect_register(14'h27FC, '0, "last context offset");
    register_write(14'h2404, 32'h1234_5678);
    expect_register(14'h2404, '0, "write past the last context ignored");

    // Byte enables
    register_write(context_offset(3, CTX_SALT_SEND), 32'hA1B2_C3D4);
    register_write(context_offset(3, CTX_SALT_SEND), 32'h5566_7788, 4'b0101);
    expect_register(context_offset(3, CTX_SALT_SEND), 32'hA166_C388, "salt with byte enables");
    register_write(context_offset(3, CTX_SALT_RECEIVE), 32'h0BAD_F00D);
    expect_register(context_offset(3, CTX_SALT_RECEIVE), 32'h0BAD_F00D, "CTX_SALT_RECEIVE");
    register_write(OFFSET_SEAL_GRACE, 32'hFFFF_1234, 4'b0001);
    expect_register(OFFSET_SEAL_GRACE, 32'h0000_0334, "SEAL_GRACE byte write");
    register_write(OFFSET_SEAL_GRACE, 32'd1000);
    register_write(context_offset(3, CTX_EPOCH), 32'h5555_5555);
    expect_register(context_offset(3, CTX_EPOCH), '0, "CTX_EPOCH is read-only");

    // Offsets that belong to others get no response
    register_access(1'b0, OFFSET_OUTSIDE, '0, 4'hF, data, answered);
    check(!answered, "no response outside the ranges");
    register_access(1'b0, 14'h2800, '0, 4'hF, data, answered);
    check(!answered, "no response at the seal context registers");
    register_access(1'b0, 14'h063C, '0, 4'hF, data, answered);
    check(!answered, "no response below the range");
  endtask

  task automatic test_allocate();
    gva_key_result_t found;
    int unsigned latency;
    record_counter_t expected;
    $display("tb_gva_keys: allocation");
    // Equal salts mean no key
    lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 0, 1'b0, '0, found, latency);
    check(found.status == LOOKUP_NO_KEY, "equal salts give NO_KEY");
    check(found.h === '0 && found.h_squared === '0, "NO_KEY carries no H");
    lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 5, 1'b0, '0, found, latency);
    check(found.status == LOOKUP_NO_KEY, "context without a key gives NO_KEY");
    set_salts(0, 32'h1111_1111, 32'h2222_2222);
    expected = 0;
    for (int index = 0; index < 5; index++) begin
      lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 0, 1'b0, '0, found, latency);
      check(
          found.status == LOOKUP_OK && found.counter == expected && found.slot == 1'b0 &&
                found.epoch == '0 && found.salt == 32'h1111_1111 && found.h === vector_h(
          0), $sformatf("allocation %0d of context 0", index));
      check(found.h_squared === gf128_multiply(vector_h(0), vector_h(0)), "allocation H squared");
      expected++;
    end
    expect_register(context_offset(0, CTX_KEY_STATUS), 32'h41, "record open after allocation");
    finish_record(0);
    expect_register(context_offset(0, CTX_KEY_STATUS), 32'h01, "record closed");
    expect_register(context_offset(0, CTX_COUNTER_LO), 32'd5, "counter after five records");
  endtask

  // Back-to-back allocations on the outbound port while the verifiers look up the same context
  task automatic test_allocate_stream();
    gva_key_result_t found;
    int unsigned latency;
    record_counter_t start;
    record_counter_t expected;
    int unsigned ok_count;
    $display("tb_gva_keys: back-to-back allocations with verifier traffic");
    read_counter(0, start);
    expected   = start;
    ok_count   = 0;
    traffic_on = 1'b1;
    fork
      begin
        for (int index = 0; index < 40; index++) begin
          lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 0, 1'b0, '0, found, latency);
          if (found.status == LOOKUP_OK && found.counter == expected) begin
            ok_count++;
          end
          expected++;
        end
      end
      begin
        gva_key_result_t other;
        int unsigned other_latency;
        for (int index = 0; index < 30; index++) begin
          lookup(CLIENT_INB, LOOKUP_RECEIVE, 0, 1'b0, '0, other, other_latency);
          check(other.status == LOOKUP_OK && other.salt == 32'h2222_2222 && other.slot == 1'b0,
                "receive lookup beside allocations");
          if (other.status == LOOKUP_OK) begin
            release_hold(CLIENT_INB, 0, other.slot);
          end
        end
      end
      begin
        gva_key_result_t other;
        int unsigned other_latency;
        for (int index = 0; index < 30; index++) begin
          lookup(CLIENT_RD, LOOKUP_READ, 0, 1'b0, '0, other, other_latency);
          check(other.status == LOOKUP_OK && other.salt == 32'h1111_1111,
                "read lookup beside allocations");
          if (other.status == LOOKUP_OK) begin
            release_hold(CLIENT_RD, 0, other.slot);
          end
        end
      end
    join
    traffic_on = 1'b0;
    check(ok_count == 40, $sformatf("40 consecutive counters (%0d)", ok_count));
    finish_record(0);
    repeat (4) @(posedge clk);
    expect_register(context_offset(0, CTX_HOLDS), '0, "holds released");
    read_counter(0, expected);
    check(expected == start + 40, "counter after the stream");
  endtask

  task automatic test_limit_and_restore();
    gva_key_result_t found;
    int unsigned latency;
    record_counter_t counter;
    $display("tb_gva_keys: counter restore and exhaustion");
    load_key(1, 1'b0, 1);
    set_salts(1, 32'hCAFE_0001, 32'hCAFE_0002);
    restore_counter(1, 64'h0000_0000_FFFF_FFFE);
    read_counter(1, counter);
    check(counter == 64'h0000_0000_FFFF_FFFE, "restore raises the counter");
    restore_counter(1, 64'h0000_0000_0000_0005);
    read_counter(1, counter);
    check(counter == 64'h0000_0000_FFFF_FFFE, "restore that lowers is ignored");
    restore_counter(1, 64'h0000_0000_FFFF_FFFE);
    read_counter(1, counter);
    check(counter == 64'h0000_0000_FFFF_FFFE, "restore to the same value is ignored");
    register_write(context_offset(1, CTX_COUNTER_LO), 32'h0000_0000);
    register_write(context_offset(1, CTX_COUNTER_HI), 32'h0000_0000);
    read_counter(1, counter);
    check(counter == 64'h0000_0000_FFFF_FFFE, "restore with a lower low half is ignored");

    // Carry into the upper half
    for (int index = 0; index < 3; index++) begin
      lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 1, 1'b0, '0, found, latency);
      check(found.status == LOOKUP_OK && found.counter == 64'hFFFF_FFFE + index, $sformatf(
            "allocation across the 32-bit boundary, step %0d", index));
    end
    read_counter(1, counter);
    check(counter == 64'h0000_0001_0000_0001, "counter carried into the upper half");

    // Limit one above the next counter
    register_write(OFFSET_SEAL_LIMIT_LO, 32'h0000_0003);
    register_write(OFFSET_SEAL_LIMIT_HI, 32'h0000_0001);
    lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 1, 1'b0, '0, found, latency);
    check(found.status == LOOKUP_OK && found.counter == 64'h1_0000_0001, "two below the limit");
    lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 1, 1'b0, '0, found, latency);
    check(found.status == LOOKUP_OK && found.counter == 64'h1_0000_0002, "one below the limit");
    lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 1, 1'b0, '0, found, latency);
    check(found.status == LOOKUP_EXHAUSTED, "exhausted at the limit");
    lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 1, 1'b0, '0, found, latency);
    check(found.status == LOOKUP_EXHAUSTED, "still exhausted");
    read_counter(1, counter);
    check(counter == 64'h1_0000_0003, "exhaustion leaves the counter at the limit");
    expect_register(context_offset(1, CTX_KEY_STATUS), 32'h61, "counter at the limit in status");

    // A limit below the counter in the upper half only
    register_write(OFFSET_SEAL_LIMIT_LO, 32'hFFFF_FFFF);
    register_write(OFFSET_SEAL_LIMIT_HI, 32'h0000_0000);
    lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 1, 1'b0, '0, found, latency);
    check(found.status == LOOKUP_EXHAUSTED, "exhausted with a larger low half in the limit");
    register_write(OFFSET_SEAL_LIMIT_LO, 32'hFFFF_FFFF);
    register_write(OFFSET_SEAL_LIMIT_HI, 32'hFFFF_FFFF);
    lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 1, 1'b0, '0, found, latency);
    check(found.status == LOOKUP_OK && found.counter == 64'h1_0000_0003, "limit raised again");
    finish_record(1);

    // Restore with byte enables on the upper half
    restore_counter(1, 64'h0000_0002_0000_0000);
    register_write(context_offset(1, CTX_COUNTER_LO), 32'h0000_0010);
    register_write(context_offset(1, CTX_COUNTER_HI), 32'hFFFF_FF03, 4'b0001);
    read_counter(1, counter);
    check(counter == 64'h0000_0003_0000_0010, "restore with a byte enable on the upper half");
  endtask

  task automatic test_receive();
    gva_key_result_t found;
    int unsigned latency;
    $display("tb_gva_keys: receive and read lookups");
    lookup(CLIENT_INB, LOOKUP_RECEIVE, 0, 1'b1, '0, found, latency);
    check(
        found.status == LOOKUP_OK && found.slot == 1'b0 && found.salt == 32'h2222_2222 &&
              found.epoch == '0 && found.h === vector_h(
        0), "receive under the current epoch");
    lookup(CLIENT_RD, LOOKUP_READ, 0, 1'b1, '0, found, latency);
    check(found.status == LOOKUP_OK && found.salt == 32'h1111_1111, "read uses the send salt");
    expect_register(context_offset(0, CTX_HOLDS), 32'h2, "two holds on slot 0");
    lookup(CLIENT_INB, LOOKUP_RECEIVE, 0, 1'b0, 32'd1, found, latency);
    check(found.status == LOOKUP_BAD_EPOCH && found.h === '0, "future epoch is refused");
    lookup(CLIENT_INB, LOOKUP_RECEIVE, 0, 1'b0, 32'hFFFF_FFFF, found, latency);
    check(found.status == LOOKUP_BAD_EPOCH, "previous epoch without grace is refused");
    lookup(CLIENT_INB, LOOKUP_SLOT, 0, 1'b1, '0, found, latency);
    check(found.status == LOOKUP_NO_KEY && found.h === '0, "empty slot lookup");
    release_hold(CLIENT_INB, 0, 1'b0);
    release_hold(CLIENT_RD, 0, 1'b0);
    expect_register(context_offset(0, CTX_HOLDS), 32'h0, "holds released");
  endtask

  // Measure the grace period of one rollover, in microseconds
  task automatic measure_grace(input int unsigned context_id, input int unsigned grace_us,
                               input epoch_t old_epoch, input longint unsigned started);
    longint unsigned ended;
    real elapsed;
    real upper;
    logic [31:0] status;
    gva_key_result_t found;
    int unsigned latency;
    do begin
      register_read(context_offset(context_id, CTX_KEY_STATUS), status);
    end while (status[4] && cycle - started < 3 * grace_us * CYCLES_PER_US + 1000);
    ended   = cycle;
    elapsed = real'(ended - started) / CYCLES_PER_US;
    // G + 1 us and a sweep pass, with the poll and the rollover's own cycles on top
    upper   = grace_us + 1.0 + real'(NUM_CONTEXTS + 1 + GRACE_POLL_CYCLES) / CYCLES_PER_US;
    $display("tb_gva_keys: grace of %0d us ended after %0.2f us", grace_us, elapsed);
    check(elapsed >= grace_us && elapsed <= upper, $sformatf(
          "grace of %0d us ends in [%0d, %0.1f] us (%0.2f)", grace_us, grace_us, upper, elapsed));
    lookup(CLIENT_INB, LOOKUP_RECEIVE, context_id, 1'b0, old_epoch, found, latency);
    check(found.status == LOOKUP_BAD_EPOCH, "previous epoch refused after grace");
  endtask

  task automatic test_rollover_and_refusals();
    gva_key_result_t found;
    int unsigned latency;
    logic [31:0] status;
    longint unsigned grace_start;
    $display("tb_gva_keys: rollover, grace and refused key writes");
    load_key(2, 1'b0, 2);
    set_salts(2, 32'h0202_0001, 32'h0202_0002);

    // Rollover without a standby key is ignored
    register_write(context_offset(2, CTX_CONTROL), 32'h1);
    expect_register(context_offset(2, CTX_KEY_STATUS), 32'h01, "rollover ignored without a key");

    load_key(2, 1'b1, 3);
    lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 2, 1'b0, '0, found, latency);
    check(found.status == LOOKUP_OK && found.slot == 1'b0, "record opened under slot 0");

    // Reason 1: the active slot of an enabled context
    expect_refusal(2, 1'b0, 2'd1, 4);

    // Pending until the record ends
    register_write(OFFSET_SEAL_GRACE, 32'd40);
    register_write(context_offset(2, CTX_CONTROL), 32'h1);
    expect_register(context_offset(2, CTX_KEY_STATUS), 32'h4B,
                    "rollover pending behind the record");
    expect_register(context_offset(2, CTX_EPOCH), 32'd0, "epoch kept while pending");
    lookup(CLIENT_OUT, LOOKUP_SLOT, 2, 1'b0, '0, found, latency);
    check(found.status == LOOKUP_OK, "continuation lookup on the open record's slot");
    finish_record(2);
    grace_start = cycle;
    expect_register(context_offset(2, CTX_EPOCH), 32'd1, "epoch after rollover");
    expect_register(context_offset(2, CTX_KEY_STATUS), 32'h17, "slot 1 active in grace");
    lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 2, 1'b0, '0, found, latency);
    check(
        found.status == LOOKUP_OK && found.slot == 1'b1 && found.epoch == 32'd1 &&
              found.counter == 64'd1 && found.h === vector_h(
        3), "allocation under the new key");
    finish_record(2);

    // Previous epoch in grace takes the previous slot and a hold on it
    lookup(CLIENT_INB, LOOKUP_RECEIVE, 2, 1'b0, 32'd0, found, latency);
    check(
        found.status == LOOKUP_OK && found.slot == 1'b0 && found.epoch == 32'd0 &&
              found.h === vector_h(
        2), "previous epoch in grace");
    lookup(CLIENT_INB, LOOKUP_RECEIVE, 2, 1'b0, 32'd1, found, latency);
    check(found.status == LOOKUP_OK && found.slot == 1'b1, "current epoch after rollover");
    release_hold(CLIENT_INB, 2, 1'b1);

    // Reason 2: the previous slot during grace
    expect_refusal(2, 1'b0, 2'd2, 5);

    // Grace ends; the hold on slot 0 remains
    measure_grace(2, 40, 32'd0, grace_start);

    // Reason 3: a held slot
    expect_register(context_offset(2, CTX_HOLDS), 32'h1, "hold on the previous slot");
    expect_refusal(2, 1'b0, 2'd3, 6);
    release_hold(CLIENT_INB, 2, 1'b0);
    load_key(2, 1'b0, 6);

    // Immediate rollover with no record open, and short and long grace periods
    register_write(OFFSET_SEAL_GRACE, 32'd5);
    register_write(context_offset(2, CTX_CONTROL), 32'h1);
    grace_start = cycle;
    expect_register(context_offset(2, CTX_EPOCH), 32'd2, "immediate rollover");
    expect_register(context_offset(2, CTX_KEY_STATUS), 32'h13, "slot 0 active again");
    measure_grace(2, 5, 32'd1, grace_start);
    register_write(OFFSET_SEAL_GRACE, 32'd300);
    register_write(context_offset(2, CTX_CONTROL), 32'h1);
    grace_start = cycle;
    expect_register(context_offset(2, CTX_EPOCH), 32'd3, "third epoch");
    measure_grace(2, 300, 32'd2, grace_start);
    register_write(OFFSET_SEAL_GRACE, 32'd1000);
  endtask

  // The outbound stage reports a record's end as its last piece is handed over, while the
  // requests of that piece are still being made under the old slot. A pending rollover and the
  // next allocation must wait for those requests, and then the allocation takes the new slot.
  // Engine allocations open no record.
  task automatic test_rollover_boundary();
    gva_key_result_t found;
    int unsigned latency;
    bit held_done;
    $display("tb_gva_keys: rollover at the record boundary behind the last requests");
    load_key(6, 1'b0, 7);
    set_salts(6, 32'h0606_0001, 32'h0606_0002);
    load_key(6, 1'b1, 8);
    lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 6, 1'b0, '0, found, latency);
    check(found.status == LOOKUP_OK && found.slot == 1'b0, "record A under slot 0");
    register_write(context_offset(6, CTX_CONTROL), 32'h1);
    expect_register(context_offset(6, CTX_KEY_STATUS), 32'h4B, "rollover pending behind A");

    // End A while its last requests are still being made
    @(negedge clk);
    issue_busy = 1'b1;
    issue_context = context_t'(6);
    finish_record(6);
    expect_register(context_offset(6, CTX_KEY_STATUS), 32'h0B, "A closed, rollover still waits");
    expect_register(context_offset(6, CTX_EPOCH), 32'd0, "epoch kept while A's requests run");

    // Allocation of B is held until the requests end
    held_done = 1'b0;
    fork
      begin
        lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 6, 1'b0, '0, found, latency);
        held_done = 1'b1;
      end
    join_none
    for (int index = 0; index < 12; index++) begin
      @(posedge clk);
      check(!(lookup_valid[CLIENT_OUT] && lookup_ready[CLIENT_OUT]),
            "allocation held behind the old slot's requests");
    end
    @(negedge clk);
    issue_busy = 1'b0;
    wait (held_done);
    check(found.status == LOOKUP_OK && found.slot == 1'b1 && found.epoch == 32'd1 &&
          found.h === vector_h(8), "record B under slot 1 and epoch 1");
    expect_register(context_offset(6, CTX_KEY_STATUS), 32'h57, "B open under slot 1");

    // An engine record neither opens nor closes the enclave record
    lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 6, 1'b0, '0, found, latency, 1'b1);
    check(found.status == LOOKUP_OK && found.slot == 1'b1, "engine record beside B");
    expect_register(context_offset(6, CTX_KEY_STATUS), 32'h57, "B still open");
    finish_record(6);
    lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 6, 1'b0, '0, found, latency, 1'b1);
    check(found.status == LOOKUP_OK, "engine record alone");
    expect_register(context_offset(6, CTX_KEY_STATUS), 32'h17, "engine record opens no record");

    // A rollover does not wait for an engine record
    register_write(context_offset(6, CTX_CONTROL), 32'h1);
    expect_register(context_offset(6, CTX_EPOCH), 32'd2, "rollover beside an engine record");
    zeroize_context(6);
  endtask

  task automatic test_zeroize();
    gva_key_result_t found;
    int unsigned latency;
    record_counter_t counter;
    logic [31:0] status;
    $display("tb_gva_keys: zeroize of one context");
    load_key(4, 1'b0, 7);
    load_key(4, 1'b1, 8);
    set_salts(4, 32'h0404_0001, 32'h0404_0002);
    restore_counter(4, 64'h0000_0007_0000_0000);
    lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 4, 1'b0, '0, found, latency);
    register_write(OFFSET_SEAL_GRACE, 32'd1000);
    register_write(context_offset(4, CTX_CONTROL), 32'h1);
    expect_register(context_offset(4, CTX_KEY_STATUS), 32'h4B, "pending before zeroize");
    lookup(CLIENT_INB, LOOKUP_RECEIVE, 4, 1'b0, '0, found, latency);
    traffic_on = 1'b1;
    zeroize_context(4);
    traffic_on = 1'b0;
    expect_register(context_offset(4, CTX_KEY_STATUS), 32'h00, "zeroize clears the context");
    expect_stores_zero(4);
    lookup(CLIENT_OUT, LOOKUP_SLOT, 4, 1'b0, '0, found, latency);
    check(found.status == LOOKUP_NO_KEY && found.h === '0, "slot 0 empty after zeroize");
    lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 4, 1'b0, '0, found, latency);
    check(found.status == LOOKUP_NO_KEY, "allocation after zeroize");
    read_counter(4, counter);
    check(counter == 64'h0000_0007_0000_0001, "counter kept through zeroize");
    expect_register(context_offset(4, CTX_SALT_SEND), 32'h0404_0001, "salt kept through zeroize");
    expect_register(context_offset(4, CTX_HOLDS), 32'h1, "hold kept through zeroize");
    release_hold(CLIENT_INB, 4, 1'b0);

    // Zeroize during grace ends it
    load_key(4, 1'b0, 9);
    load_key(4, 1'b1, 10);
    register_write(context_offset(4, CTX_CONTROL), 32'h1);
    expect_register(context_offset(4, CTX_KEY_STATUS), 32'h17, "grace before zeroize");
    zeroize_context(4);
    expect_register(context_offset(4, CTX_KEY_STATUS), 32'h04, "zeroize ends grace");
    expect_register(context_offset(4, CTX_EPOCH), 32'd1, "epoch kept through zeroize");
    expect_stores_zero(4);
    load_key(4, 1'b1, 11);
  endtask

  task automatic test_link_down();
    longint unsigned fell;
    longint unsigned transferred;
    int unsigned pulses_before[NUM_CONTEXTS];
    int unsigned cycles;
    record_counter_t counter;
    gva_key_result_t found;
    int unsigned latency;
    $display("tb_gva_keys: enclave link down");
    load_key(6, 1'b0, 12);
    load_key(15, 1'b1, 13);
    pulses_before = zeroize_pulses;
    traffic_on = 1'b1;
    @(negedge clk);
    enclave_link_up = 1'b0;
    fell = cycle;
    key_transfer(7, 1'b0, 1'b0, vector_key(14), transferred);
    traffic_on = 1'b0;
    cycles = int'(transferred - fell);
    link_down_cycles_max = cycles;
    check(cycles <= LINK_DOWN_BOUND, $sformatf(
          "link-down zeroize frees the port within %0d (took %0d)", LINK_DOWN_BOUND, cycles));
    for (int index = 0; index < NUM_CONTEXTS; index++) begin
      check(zeroize_pulses[index] - pulses_before[index] == 1, $sformatf(
            "one link-down pulse for context %0d", index));
    end
    repeat (LOAD_BOUND) @(posedge clk);
    expect_register(OFFSET_KEY_STATUS, 32'h80, "only the context loaded afterwards is enabled");
    for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
      if (context_id != 7) begin
        expect_stores_zero(context_id);
      end
    end
    lookup(CLIENT_OUT, LOOKUP_SLOT, 7, 1'b0, '0, found, latency);
    check(found.status == LOOKUP_OK && found.h === vector_h(14), "load after link down");
    read_counter(1, counter);
    check(counter == 64'h0000_0003_0000_0010, "counter kept through link down");
    enclave_link_up = 1'b1;

    // Link down in the middle of a load aborts it
    load_key(8, 1'b0, 15);
    @(negedge clk);
    kmgr_keys_valid = 1'b1;
    kmgr_keys_write = '{context_id: 4'd8, slot: 1'b1, zeroize: 1'b0, key: vector_key(16)};
    do begin
      @(posedge clk);
    end while (!keys_kmgr_ready);
    @(negedge clk);
    kmgr_keys_valid = 1'b0;
    repeat (2) @(negedge clk);
    enclave_link_up = 1'b0;
    repeat (LOAD_BOUND) @(posedge clk);
    expect_register(context_offset(8, CTX_KEY_STATUS), 32'h0, "aborted load leaves no key");
    expect_stores_zero(8);
    enclave_link_up = 1'b1;
  endtask

  // One extra microsecond tick in the next cycle
  task automatic pulse_tick();
    @(negedge clk);
    tick_request = 1'b1;
    @(negedge clk);
    tick_request = 1'b0;
  endtask

  // Wait for the sweep's read of the watched context
  task automatic wait_visit(output longint unsigned visited);
    do begin
      @(posedge clk);
    end while (u_dut.u_grace.sweep_context_q != CONTEXT_W'(watch_context));
    visited = cycle;
  endtask

  // Offset of the watched event from the nearest read of its context by the sweep
  function automatic int event_offset();
    int delta;
    delta = int'(watch_event - watch_visit);
    return (delta < int'(NUM_CONTEXTS / 2)) ? delta : delta - int'(NUM_CONTEXTS);
  endfunction

  // Rollover of a context whose grace expires just before the sweep reads it, at each offset
  // from the read. The rollover starts a new grace, which a stale read must not end.
  task automatic test_sweep_rollover();
    bit covered[7];
    longint unsigned visited;
    int offset;
    gva_key_result_t found;
    int unsigned latency;
    logic [31:0] status;
    $display("tb_gva_keys: grace sweep against a rollover around its read of the context");
    load_key(13, 1'b0, 30);
    load_key(13, 1'b1, 31);
    set_salts(13, 32'h0d0d_0001, 32'h0d0d_0002);
    tick_enable = 1'b0;
    watch_context = 13;
    covered = '{default: 1'b0};
    for (int launch = 0; launch < 24; launch++) begin
      // Grace of 0 us, which ends with the next tick
      register_write(OFFSET_SEAL_GRACE, 32'd0);
      register_write(context_offset(13, CTX_CONTROL), 32'h1);
      register_read(context_offset(13, CTX_KEY_STATUS), status);
      check(status[4], "short grace running while time stands still");

      // The next rollover waits behind an open record, with a long grace
      lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 13, 1'b0, '0, found, latency);
      check(found.status == LOOKUP_OK, "record open before the rollover");
      register_write(OFFSET_SEAL_GRACE, 32'd100);
      register_write(context_offset(13, CTX_CONTROL), 32'h1);

      // Expire the short grace half a pass before the read, and end the record at the swept delay
      wait_visit(visited);
      watch_event_seen = 1'b0;
      fork
        begin
          repeat (NUM_CONTEXTS / 2 - 1) @(posedge clk);
          pulse_tick();
        end
        begin
          repeat (launch) @(posedge clk);
          finish_record(13);
        end
      join
      while (!watch_event_seen) @(posedge clk);
      repeat (NUM_CONTEXTS / 2) @(posedge clk);
      offset = event_offset();
      if (offset >= -3 && offset <= 3) begin
        covered[offset+3] = 1'b1;
      end

      // Two passes later the new grace still runs
      repeat (2 * NUM_CONTEXTS) @(posedge clk);
      register_read(context_offset(13, CTX_KEY_STATUS), status);
      check(status[4], $sformatf(
            "grace runs after a rollover %0d cycles from the sweep's read", offset));
    end
    for (int index = 0; index < 7; index++) begin
      check(covered[index], $sformatf("rollover %0d cycles from the sweep's read covered", index - 3
            ));
    end
  endtask

  // Zeroize of a context in grace at each offset from the sweep's read; the grace of the
  // context read just before it must run on
  task automatic test_sweep_zeroize();
    bit covered[7];
    longint unsigned visited;
    longint unsigned transferred;
    int offset;
    gva_key_result_t found;
    int unsigned latency;
    logic [31:0] status;
    logic [31:0] epoch;
    $display("tb_gva_keys: grace sweep against a zeroize around its read of the context");
    set_salts(14, 32'h0e0e_0001, 32'h0e0e_0002);
    watch_context = 14;
    covered = '{default: 1'b0};
    for (int launch = 0; launch < 24; launch++) begin
      load_key(14, 1'b0, 32 + launch % 16);
      load_key(14, 1'b1, 48 + launch % 16);
      register_write(OFFSET_SEAL_GRACE, 32'd0);
      register_write(context_offset(14, CTX_CONTROL), 32'h1);
      register_read(context_offset(14, CTX_KEY_STATUS), status);
      check(status[4], "grace running before the zeroize");

      wait_visit(visited);
      watch_event_seen = 1'b0;
      fork
        begin
          if (launch % 2 == 0) begin
            repeat (NUM_CONTEXTS / 2 - 1) @(posedge clk);
            pulse_tick();
          end
        end
        begin
          repeat (launch / 2 + 6) @(posedge clk);
          key_transfer(14, 1'b0, 1'b1, '0, transferred);
        end
      join
      while (!watch_event_seen) @(posedge clk);
      repeat (NUM_CONTEXTS / 2) @(posedge clk);
      offset = event_offset();
      if (offset >= -3 && offset <= 3) begin
        covered[offset+3] = 1'b1;
      end

      repeat (2 * NUM_CONTEXTS) @(posedge clk);
      register_read(context_offset(14, CTX_KEY_STATUS), status);
      check(status[6:0] == 7'h04 || status[6:0] == 7'h00, $sformatf(
            "zeroize %0d cycles from the sweep's read ends grace (status 0x%02x)", offset, status));
      register_read(context_offset(14, CTX_EPOCH), epoch);
      lookup(CLIENT_INB, LOOKUP_RECEIVE, 14, 1'b0, epoch - 1'b1, found, latency);
      check(found.status == LOOKUP_BAD_EPOCH, "previous epoch refused after the zeroize");
      lookup(CLIENT_INB, LOOKUP_RECEIVE, 14, 1'b0, epoch, found, latency);
      check(found.status == LOOKUP_NO_KEY, "current epoch finds no key after the zeroize");
      register_read(context_offset(13, CTX_KEY_STATUS), status);
      check(status[4], "grace of the context read before runs on");
    end
    for (int index = 0; index < 7; index++) begin
      check(covered[index], $sformatf("zeroize %0d cycles from the sweep's read covered", index - 3
            ));
    end
    tick_enable = 1'b1;
  endtask

  // Lookups of the previous epoch in every cycle while grace ends
  task automatic test_grace_end_lookups();
    longint unsigned ticked;
    longint unsigned first_refused;
    longint unsigned last_accepted;
    bit refused_seen;
    int unsigned passed;
    int unsigned inbound_holds;
    int unsigned read_holds;
    logic [31:0] status;
    $display("tb_gva_keys: lookups in every cycle of a grace end");
    load_key(5, 1'b0, 40);
    load_key(5, 1'b1, 41);
    set_salts(5, 32'h0505_0001, 32'h0505_0002);
    tick_enable = 1'b0;
    register_write(OFFSET_SEAL_GRACE, 32'd0);
    register_write(context_offset(5, CTX_CONTROL), 32'h1);
    register_read(context_offset(5, CTX_KEY_STATUS), status);
    check(status[4] && status[2], "slot 1 active in grace");

    grace_end_accepted.delete();
    grace_end_results.delete();
    grace_end_clients.delete();
    grace_end_on   = 1'b1;
    grace_end_stop = 1'b0;
    for (int unsigned client = 0; client < NUM_CLIENTS; client++) begin
      automatic int unsigned this_client = client;
      fork
        begin
          gva_key_result_t found;
          int unsigned latency;
          while (!grace_end_stop) begin
            lookup(this_client, (this_client == CLIENT_RD) ? LOOKUP_READ : LOOKUP_RECEIVE, 5, 1'b0,
                   32'd0, found, latency);
          end
        end
      join_none
    end
    repeat (12) @(posedge clk);
    pulse_tick();
    ticked = cycle;
    repeat (2 * NUM_CONTEXTS + 12) @(posedge clk);
    grace_end_stop = 1'b1;
    wait fork;
    grace_end_on = 1'b0;

    // Results: the old slot until grace ends, then a bad epoch, with no gap between acceptances
    refused_seen = 1'b0;
    first_refused = 0;
    passed = 0;
    inbound_holds = 0;
    read_holds = 0;
    last_accepted = grace_end_accepted[0] - 1;
    foreach (grace_end_results[index]) begin
      gva_key_result_t found;
      found = grace_end_results[index];
      check(grace_end_accepted[index] == last_accepted + 1, $sformatf(
            "lookup accepted in cycle %0d follows one in %0d",
            grace_end_accepted[index],
            last_accepted
            ));
      last_accepted = grace_end_accepted[index];
      if (found.status == LOOKUP_OK) begin
        check(!refused_seen, "no previous-epoch lookup passes once one was refused");
        check(found.slot == 1'b0 && found.h === vector_h(40), "grace lookup takes the old slot");
        passed++;
        if (grace_end_clients[index] == CLIENT_RD) begin
          read_holds++;
        end else begin
          inbound_holds++;
        end
      end else begin
        check(found.status == LOOKUP_BAD_EPOCH && found.h === '0,
              "previous epoch refused after grace");
        if (!refused_seen) begin
          first_refused = grace_end_accepted[index];
        end
        refused_seen = 1'b1;
      end
    end
    check(refused_seen && passed > 0, $sformatf("grace ended among the lookups (%0d passed)", passed
          ));
    check(first_refused > ticked && first_refused <= ticked + NUM_CONTEXTS + 4, $sformatf(
          "grace ended %0d cycles after the tick that expired it", first_refused - ticked));
    $display("tb_gva_keys: %0d lookups, grace ended %0d cycles after its last tick",
             grace_end_results.size(), first_refused - ticked);
    for (int index = 0; index < int'(inbound_holds); index++) begin
      release_hold(CLIENT_INB, 5, 1'b0);
    end
    for (int index = 0; index < int'(read_holds); index++) begin
      release_hold(CLIENT_RD, 5, 1'b0);
    end
    expect_register(context_offset(5, CTX_HOLDS), 32'h0, "grace-end holds released");
    tick_enable = 1'b1;
  endtask

  // A lookup taken in the cycle after a salt write to its context sees the new equal-salts flag
  task automatic test_salt_then_lookup();
    bit answered;
    logic [31:0] unused;
    gva_key_result_t found;
    int unsigned latency;
    $display("tb_gva_keys: salt write and lookup of one context back to back");
    load_key(3, 1'b0, 42);
    set_salts(3, 32'h0303_0001, 32'h0303_0002);
    for (int round = 0; round < 4; round++) begin
      salt_t receive;
      receive = (round % 2 == 0) ? 32'h0303_0001 : 32'h0303_1000 + 32'(round);
      fork
        register_access(1'b1, context_offset(3, CTX_SALT_RECEIVE), receive, 4'hF, unused, answered);
        begin
          repeat (2) @(negedge clk);
          lookup(CLIENT_OUT, LOOKUP_ALLOCATE, 3, 1'b0, '0, found, latency);
        end
      join
      check(answered, "salt write answered");
      check(found.status == ((round % 2 == 0) ? LOOKUP_NO_KEY : LOOKUP_OK), $sformatf(
            "lookup behind salt write %0d sees the salts %s",
            round,
            (round % 2 == 0) ? "equal" : "different"
            ));
      if (found.status == LOOKUP_OK) begin
        finish_record(3);
      end
    end
  endtask

  // Random lookups of all three clients over every context
  task automatic test_random_lookups();
    $display("tb_gva_keys: random lookups from three clients");
    for (int context_id = 9; context_id < 12; context_id++) begin
      load_key(context_id, 1'b0, 20 + context_id);
      set_salts(context_id, 32'(context_id), 32'(context_id + 100));
    end
    traffic_on = 1'b1;
    for (int unsigned client = 0; client < NUM_CLIENTS; client++) begin
      automatic int unsigned this_client = client;
      fork
        begin
          gva_key_result_t found;
          int unsigned latency;
          for (int index = 0; index < 80; index++) begin
            int unsigned context_id;
            lookup_op_e  op;
            context_id = $urandom_range(8, 12);
            op = (this_client == CLIENT_OUT) ? lookup_op_e'($urandom_range(1)) :
                lookup_op_e'($urandom_range(3, 2));
            lookup(this_client, op, context_id, 1'($urandom), '0, found, latency);
            if ((op == LOOKUP_RECEIVE || op == LOOKUP_READ) && found.status == LOOKUP_OK) begin
              release_hold(this_client == CLIENT_RD ? CLIENT_RD : CLIENT_INB, context_id,
                           found.slot);
            end
            if (op == LOOKUP_ALLOCATE && found.status == LOOKUP_OK && $urandom_range(1)) begin
              finish_record(context_id);
            end
          end
        end
      join_none
    end
    wait fork;
    traffic_on = 1'b0;
  endtask

  initial begin
    logic [31:0] data;
    $readmemh("dv/tests/cases/gcm_records.hex", vector_words);
    check(vector_words[WORD_H] === 128'hdc95c078a2408989ad48a21492842087, "vector file read");
    cycle = 0;
    tests_passed = 0;
    tests_failed = 0;
    refusal_events = 0;
    load_cycles_max = 0;
    zeroize_cycles_max = 0;
    link_down_cycles_max = 0;
    traffic_on = 1'b0;
    tick_enable = 1'b1;
    tick_request = 1'b0;
    watch_context = 0;
    watch_event_seen = 1'b0;
    grace_end_on = 1'b0;
    for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
      zeroize_pulses[context_id] = 0;
    end
    rst_n = 1'b0;
    enclave_link_up = 1'b1;
    kmgr_keys_valid = 1'b0;
    kmgr_keys_write = '0;
    svc_sec_valid = 1'b0;
    svc_sec_req = '0;
    record_done = 1'b0;
    record_context = '0;
    issue_busy = 1'b0;
    issue_context = '0;
    inb_release_valid = 1'b0;
    inb_release = '0;
    rd_release_valid = 1'b0;
    rd_release = '0;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      lookup_valid[client]   = 1'b0;
      lookup_request[client] = '0;
    end
    repeat (5) @(posedge clk);
    check(!keys_kmgr_ready, "not ready in reset");

    test_reset_ready();
    test_registers();
    test_allocate();
    test_allocate_stream();
    test_limit_and_restore();
    test_receive();
    test_rollover_and_refusals();
    test_rollover_boundary();
    test_zeroize();
    test_link_down();
    test_sweep_rollover();
    test_sweep_zeroize();
    test_grace_end_lookups();
    test_salt_then_lookup();
    test_random_lookups();

    repeat (20) @(posedge clk);
    check(stray_events == 0, $sformatf(
          "%0d cycles with an event other than key refusal", stray_events));
    $display("tb_gva_keys: key load took at most %0d cycles", load_cycles_max);
    $display("tb_gva_keys: zeroize of one context freed the port after at most %0d cycles",
             zeroize_cycles_max);
    $display("tb_gva_keys: link-down zeroize freed the port after %0d cycles",
             link_down_cycles_max);
    $display("tb_gva_keys: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $fatal(1, "tb_gva_keys: %0d checks failed", tests_failed);
    end
    $finish;
  end

endmodule
