// AES engine unit testbench

module tb_gva_aes_ctr;
  import gva_aes_pkg::*;

  localparam int unsigned NUM_CONTEXTS = 16;
  localparam int unsigned NUM_SLOTS = 2;
  localparam int unsigned CONTEXT_W = $clog2(NUM_CONTEXTS);
  localparam int unsigned LATENCY = 16;
  localparam int unsigned KLD_BOUND = 2;
  localparam int unsigned NUM_VECTORS = 64;
  localparam int unsigned VECTOR_WORDS = 40;
  localparam int unsigned BLOCKS_PER_VECTOR = 18;
  localparam int unsigned NUM_PORTS = 3;
  localparam int unsigned PORT_OUT = 0;
  localparam int unsigned PORT_IN = 1;
  localparam int unsigned PORT_KLD = 2;
  localparam longint unsigned WATCHDOG_CYCLES = 200_000;

  // Word offsets in a vector
  localparam int unsigned WORD_KEY_HIGH = 0;
  localparam int unsigned WORD_KEY_LOW = 1;
  localparam int unsigned WORD_J0 = 2;
  localparam int unsigned WORD_H = 4;
  localparam int unsigned WORD_EJ0 = 5;
  localparam int unsigned WORD_PLAIN = 6;
  localparam int unsigned WORD_CIPHER = 22;

  typedef struct {
    logic [AES_BLOCK_W-1:0] block;
    logic                   slot_valid;
    logic [AES_TAG_W-1:0]   tag;
    longint unsigned        accept_cycle;
  } expect_t;

  // S-box table of FIPS-197, section 5.1.1
  // verilog_format: off
  localparam logic [7:0] SBOX_TABLE[256] = '{
      8'h63, 8'h7c, 8'h77, 8'h7b, 8'hf2, 8'h6b, 8'h6f, 8'hc5, 8'h30, 8'h01, 8'h67, 8'h2b, 8'hfe, 8'hd7, 8'hab, 8'h76,
      8'hca, 8'h82, 8'hc9, 8'h7d, 8'hfa, 8'h59, 8'h47, 8'hf0, 8'had, 8'hd4, 8'ha2, 8'haf, 8'h9c, 8'ha4, 8'h72, 8'hc0,
      8'hb7, 8'hfd, 8'h93, 8'h26, 8'h36, 8'h3f, 8'hf7, 8'hcc, 8'h34, 8'ha5, 8'he5, 8'hf1, 8'h71, 8'hd8, 8'h31, 8'h15,
      8'h04, 8'hc7, 8'h23, 8'hc3, 8'h18, 8'h96, 8'h05, 8'h9a, 8'h07, 8'h12, 8'h80, 8'he2, 8'heb, 8'h27, 8'hb2, 8'h75,
      8'h09, 8'h83, 8'h2c, 8'h1a, 8'h1b, 8'h6e, 8'h5a, 8'ha0, 8'h52, 8'h3b, 8'hd6, 8'hb3, 8'h29, 8'he3, 8'h2f, 8'h84,
      8'h53, 8'hd1, 8'h00, 8'hed, 8'h20, 8'hfc, 8'hb1, 8'h5b, 8'h6a, 8'hcb, 8'hbe, 8'h39, 8'h4a, 8'h4c, 8'h58, 8'hcf,
      8'hd0, 8'hef, 8'haa, 8'hfb, 8'h43, 8'h4d, 8'h33, 8'h85, 8'h45, 8'hf9, 8'h02, 8'h7f, 8'h50, 8'h3c, 8'h9f, 8'ha8,
      8'h51, 8'ha3, 8'h40, 8'h8f, 8'h92, 8'h9d, 8'h38, 8'hf5, 8'hbc, 8'hb6, 8'hda, 8'h21, 8'h10, 8'hff, 8'hf3, 8'hd2,
      8'hcd, 8'h0c, 8'h13, 8'hec, 8'h5f, 8'h97, 8'h44, 8'h17, 8'hc4, 8'ha7, 8'h7e, 8'h3d, 8'h64, 8'h5d, 8'h19, 8'h73,
      8'h60, 8'h81, 8'h4f, 8'hdc, 8'h22, 8'h2a, 8'h90, 8'h88, 8'h46, 8'hee, 8'hb8, 8'h14, 8'hde, 8'h5e, 8'h0b, 8'hdb,
      8'he0, 8'h32, 8'h3a, 8'h0a, 8'h49, 8'h06, 8'h24, 8'h5c, 8'hc2, 8'hd3, 8'hac, 8'h62, 8'h91, 8'h95, 8'he4, 8'h79,
      8'he7, 8'hc8, 8'h37, 8'h6d, 8'h8d, 8'hd5, 8'h4e, 8'ha9, 8'h6c, 8'h56, 8'hf4, 8'hea, 8'h65, 8'h7a, 8'hae, 8'h08,
      8'hba, 8'h78, 8'h25, 8'h2e, 8'h1c, 8'ha6, 8'hb4, 8'hc6, 8'he8, 8'hdd, 8'h74, 8'h1f, 8'h4b, 8'hbd, 8'h8b, 8'h8a,
      8'h70, 8'h3e, 8'hb5, 8'h66, 8'h48, 8'h03, 8'hf6, 8'h0e, 8'h61, 8'h35, 8'h57, 8'hb9, 8'h86, 8'hc1, 8'h1d, 8'h9e,
      8'he1, 8'hf8, 8'h98, 8'h11, 8'h69, 8'hd9, 8'h8e, 8'h94, 8'h9b, 8'h1e, 8'h87, 8'he9, 8'hce, 8'h55, 8'h28, 8'hdf,
      8'h8c, 8'ha1, 8'h89, 8'h0d, 8'hbf, 8'he6, 8'h42, 8'h68, 8'h41, 8'h99, 8'h2d, 8'h0f, 8'hb0, 8'h54, 8'hbb, 8'h16
  };
  // verilog_format: on

  logic                     clk;
  logic                     rst_n;

  // Request ports, indexed by PORT_*
  logic                     req_valid              [NUM_PORTS];
  aes_req_t                 req                    [NUM_PORTS];
  logic                     req_ready              [NUM_PORTS];
  logic                     rsp_valid              [NUM_PORTS];
  aes_rsp_t                 rsp                    [NUM_PORTS];

  // Key store port
  logic                     aes_keys_rd_valid;
  logic     [CONTEXT_W-1:0] aes_keys_rd_context;
  logic                     aes_keys_rd_slot;
  logic     [AES_KEY_W-1:0] keys_aes_rd_key;
  logic                     keys_aes_rd_slot_valid;

  gva_aes_ctr #(
      .NUM_CONTEXTS(NUM_CONTEXTS),
      .TAG_W       (AES_TAG_W)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .out_aes_req_valid     (req_valid[PORT_OUT]),
      .aes_out_req_ready     (req_ready[PORT_OUT]),
      .out_aes_req           (req[PORT_OUT]),
      .aes_out_rsp_valid     (rsp_valid[PORT_OUT]),
      .aes_out_rsp           (rsp[PORT_OUT]),
      .in_aes_req_valid      (req_valid[PORT_IN]),
      .aes_in_req_ready      (req_ready[PORT_IN]),
      .in_aes_req            (req[PORT_IN]),
      .aes_in_rsp_valid      (rsp_valid[PORT_IN]),
      .aes_in_rsp            (rsp[PORT_IN]),
      .kld_aes_req_valid     (req_valid[PORT_KLD]),
      .aes_kld_req_ready     (req_ready[PORT_KLD]),
      .kld_aes_req           (req[PORT_KLD]),
      .aes_kld_rsp_valid     (rsp_valid[PORT_KLD]),
      .aes_kld_rsp           (rsp[PORT_KLD]),
      .aes_keys_rd_valid     (aes_keys_rd_valid),
      .aes_keys_rd_context   (aes_keys_rd_context),
      .aes_keys_rd_slot      (aes_keys_rd_slot),
      .keys_aes_rd_key       (keys_aes_rd_key),
      .keys_aes_rd_slot_valid(keys_aes_rd_slot_valid),
      .keys_aes_hold         (1'b0)
  );

  // Stand-alone S-box for the exhaustive check
  logic [7:0] sbox_probe_in;
  logic [7:0] sbox_probe_out;

  gva_aes_sbox u_sbox_probe (
      .sbox_in (sbox_probe_in),
      .sbox_out(sbox_probe_out)
  );

  // Vector file and key store contents
  logic [AES_BLOCK_W-1:0] vector_words[NUM_VECTORS*VECTOR_WORDS];
  int unsigned slot_vector[NUM_CONTEXTS][NUM_SLOTS];
  bit slot_loaded[NUM_CONTEXTS][NUM_SLOTS];

  // Scoreboard and measurements
  expect_t expected[NUM_PORTS][$];
  longint unsigned cycle;
  int unsigned errors;
  int unsigned checked;
  longint unsigned accepted_count[NUM_PORTS];
  longint unsigned response_count[NUM_PORTS];
  bit accepted[NUM_PORTS];
  int unsigned kld_wait;
  int unsigned kld_wait_max;
  int unsigned repeat_reads;
  logic [CONTEXT_W:0] last_read;
  bit last_read_valid;

  // Stimulus controls
  int unsigned issue_percent[NUM_PORTS];
  bit sweep_mode;
  int unsigned sweep_next[NUM_PORTS];
  int unsigned vector_mode_port;
  int unsigned vector_mode_index;
  bit vector_mode;

  int unsigned tests_passed;
  int unsigned tests_failed;

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_gva_aes_ctr: watchdog expired at cycle %0d", cycle);
    end
  end

  // Model the key store read
  always @(posedge clk) begin
    if (aes_keys_rd_valid) begin
      if (slot_loaded[aes_keys_rd_context][aes_keys_rd_slot]) begin
        keys_aes_rd_key <= {
          vector_words[slot_vector[aes_keys_rd_context][aes_keys_rd_slot]*VECTOR_WORDS+WORD_KEY_HIGH],
          vector_words[slot_vector[aes_keys_rd_context][aes_keys_rd_slot]*VECTOR_WORDS+WORD_KEY_LOW]
        };
        keys_aes_rd_slot_valid <= 1'b1;
      end else begin
        // Return a stale key so that zeroing must come from the engine
        keys_aes_rd_key <= {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
        keys_aes_rd_slot_valid <= 1'b0;
      end
    end else begin
      keys_aes_rd_key <= 'x;
      keys_aes_rd_slot_valid <= 1'bx;
    end
  end

  // Pick the input block and its expected output
  function automatic void vector_block(input int unsigned vector, input int unsigned index,
                                       output logic [AES_BLOCK_W-1:0] block,
                                       output logic [AES_BLOCK_W-1:0] result);
    int unsigned base;
    base = vector * VECTOR_WORDS;
    if (index == 0) begin
      block  = '0;
      result = vector_words[base+WORD_H];
    end else if (index == 1) begin
      block  = vector_words[base+WORD_J0];
      result = vector_words[base+WORD_EJ0];
    end else begin
      block  = {vector_words[base+WORD_J0][AES_BLOCK_W-1:32], 32'(index)};
      result = vector_words[base+WORD_PLAIN+index-2] ^ vector_words[base+WORD_CIPHER+index-2];
    end
  endfunction

  // Build the next request of a port
  function automatic aes_req_t next_request(input int unsigned port);
    aes_req_t request;
    int unsigned context_id;
    int unsigned slot;
    int unsigned index;
    logic [AES_BLOCK_W-1:0] result;
    if (sweep_mode) begin
      // Even steps go out and odd steps go in, so the issue order changes both fields every cycle
      context_id = (sweep_next[port] % NUM_CONTEXTS + sweep_next[port] / NUM_CONTEXTS) % NUM_CONTEXTS;
      slot = sweep_next[port] % NUM_SLOTS;
      sweep_next[port] += 2;
    end else begin
      context_id = $urandom_range(NUM_CONTEXTS - 1);
      slot = $urandom_range(NUM_SLOTS - 1);
    end
    if (vector_mode && port == vector_mode_port) begin
      context_id = (vector_mode_index / 17) % NUM_CONTEXTS;
      slot = (vector_mode_index / 17) / NUM_CONTEXTS;
      index = 1 + vector_mode_index % 17;
      vector_mode_index++;
    end else if (port == PORT_KLD) begin
      index = 0;
    end else begin
      index = $urandom_range(BLOCKS_PER_VECTOR - 1);
    end
    request.context_id = AES_CONTEXT_W'(context_id);
    request.slot = slot[0];
    vector_block(slot_vector[context_id][slot], index, request.block, result);
    request.tag = AES_TAG_W'($urandom);
    return request;
  endfunction

  // Expected response of an accepted request
  function automatic expect_t expect_for(input aes_req_t request);
    expect_t entry;
    int unsigned vector;
    logic [AES_BLOCK_W-1:0] block;
    logic [AES_BLOCK_W-1:0] result;
    entry.block = '0;
    entry.slot_valid = slot_loaded[request.context_id][request.slot];
    entry.tag = request.tag;
    entry.accept_cycle = cycle;
    vector = slot_vector[request.context_id][request.slot];
    if (entry.slot_valid) begin
      // Find the vector block that this input is
      for (int unsigned index = 0; index < BLOCKS_PER_VECTOR; index++) begin
        vector_block(vector, index, block, result);
        if (block == request.block) begin
          entry.block = result;
        end
      end
    end
    return entry;
  endfunction

  // Check a response
  task automatic check_response(input int unsigned port);
    expect_t entry;
    if (expected[port].size() == 0) begin
      errors++;
      $error("tb_gva_aes_ctr: port %0d response with nothing outstanding at cycle %0d", port,
             cycle);
      return;
    end
    entry = expected[port].pop_front();
    checked++;
    if (rsp[port].block !== entry.block || rsp[port].slot_valid !== entry.slot_valid
        || rsp[port].tag !== entry.tag || cycle - entry.accept_cycle != longint'(LATENCY)) begin
      errors++;
      $error(
          "tb_gva_aes_ctr: port %0d cycle %0d got %h/%b/%h after %0d, expected %h/%b/%h after %0d",
          port, cycle, rsp[port].block, rsp[port].slot_valid, rsp[port].tag,
          cycle - entry.accept_cycle, entry.block, entry.slot_valid, entry.tag, LATENCY);
    end
  endtask

  // Monitor handshakes and responses
  always @(posedge clk) begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      accepted[port] = rst_n && req_valid[port] && req_ready[port];
      if (accepted[port]) begin
        expected[port].push_back(expect_for(req[port]));
        accepted_count[port]++;
      end
      if (rst_n && rsp_valid[port]) begin
        response_count[port]++;
        check_response(port);
      end
    end

    if (rst_n && req_valid[PORT_KLD]) begin
      if (req_ready[PORT_KLD]) begin
        kld_wait_max = (kld_wait > kld_wait_max) ? kld_wait : kld_wait_max;
        kld_wait = 0;
      end else begin
        kld_wait++;
      end
    end

    if (rst_n && aes_keys_rd_valid) begin
      if (last_read_valid && last_read == {aes_keys_rd_context, aes_keys_rd_slot}) begin
        repeat_reads++;
      end
      last_read = {aes_keys_rd_context, aes_keys_rd_slot};
    end
    last_read_valid = rst_n && aes_keys_rd_valid;
  end

  // Drive requests between clock edges
  always @(negedge clk) begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n) begin
        req_valid[port] <= 1'b0;
      end else if (!req_valid[port] || accepted[port]) begin
        if (issue_percent[port] > 0 && $urandom_range(99) < issue_percent[port]) begin
          req_valid[port] <= 1'b1;
          req[port] <= next_request(port);
        end else begin
          req_valid[port] <= 1'b0;
          req[port] <= 'x;
        end
      end
    end
  end

  // Load the key store
  task automatic load_slots(input int unsigned first_vector, input int unsigned invalid_percent);
    for (int unsigned context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
      for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
        slot_vector[context_id][slot] = (first_vector + slot * NUM_CONTEXTS + context_id) % NUM_VECTORS;
        slot_loaded[context_id][slot] = $urandom_range(99) >= invalid_percent;
      end
    end
  endtask

  // Stop stimulus and let the pipeline drain
  task automatic drain();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      issue_percent[port] = 0;
    end
    sweep_mode  = 1'b0;
    vector_mode = 1'b0;
    repeat (LATENCY + 4) @(posedge clk);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (expected[port].size() != 0) begin
        errors++;
        $error("tb_gva_aes_ctr: port %0d lost %0d responses", port, expected[port].size());
        expected[port].delete();
      end
    end
  endtask

  task automatic clear_counts();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      accepted_count[port] = 0;
      response_count[port] = 0;
    end
    kld_wait_max = 0;
    repeat_reads = 0;
  endtask

  // Close a test and count it
  task automatic finish_test(input string name, input int unsigned errors_before,
                             input bit condition);
    if (errors == errors_before && condition) begin
      tests_passed++;
      $display("tb_gva_aes_ctr: PASS %s (cycle %0d, %0d blocks checked so far)", name, cycle,
               checked);
    end else begin
      tests_failed++;
      $display("tb_gva_aes_ctr: FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Run the tests
  initial begin
    int unsigned errors_before;
    int unsigned file;
    longint unsigned start_cycle;
    longint unsigned run_cycles;
    bit condition;

    // Start with an edge on the reset so that it also acts from a random start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    checked = 0;
    tests_passed = 0;
    tests_failed = 0;
    kld_wait = 0;
    last_read_valid = 1'b0;
    sweep_mode = 1'b0;
    vector_mode = 1'b0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      issue_percent[port] = 0;
      req_valid[port] = 1'b0;
      accepted[port] = 1'b0;
      sweep_next[port] = port;
    end
    clear_counts();

    // Read the vectors
    file = $fopen("dv/tests/cases/gcm_records.hex", "r");
    if (file == 0) begin
      $fatal(
          1,
          "tb_gva_aes_ctr: cannot open dv/tests/cases/gcm_records.hex (run from the repository root)");
    end
    $fclose(file);
    $readmemh("dv/tests/cases/gcm_records.hex", vector_words);
    if ($isunknown(
            vector_words[NUM_VECTORS*VECTOR_WORDS-1]
        ) || vector_words[WORD_J0] !== 128'd1) begin
      $fatal(1, "tb_gva_aes_ctr: vector file is short or malformed");
    end
    $display("tb_gva_aes_ctr: read %0d vectors", NUM_VECTORS);

    // Check the S-box circuit on every input
    errors_before = errors;
    for (int unsigned value = 0; value < 256; value++) begin
      sbox_probe_in = 8'(value);
      #1;
      if (sbox_probe_out !== SBOX_TABLE[value]) begin
        $display("tb_gva_aes_ctr: S-box of %02h gives %02h, expected %02h", value, sbox_probe_out,
                 SBOX_TABLE[value]);
        errors++;
      end
    end
    finish_test("S-box against the table, all 256 inputs", errors_before, 1'b1);
    load_slots(0, 0);

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Outbound alone over the first 32 vectors, at full rate
    errors_before = errors;
    clear_counts();
    vector_mode = 1'b1;
    vector_mode_port = PORT_OUT;
    vector_mode_index = 0;
    issue_percent[PORT_OUT] = 100;
    wait (accepted_count[PORT_OUT] == 1);
    start_cycle = cycle;
    wait (accepted_count[PORT_OUT] == 32 * 17);
    run_cycles = cycle - start_cycle + 1;
    issue_percent[PORT_OUT] = 0;
    drain();
    $display("tb_gva_aes_ctr: outbound alone, %0d blocks in %0d cycles (%0.3f blocks per cycle)",
             accepted_count[PORT_OUT], run_cycles,
             real'(accepted_count[PORT_OUT]) / real'(run_cycles));
    finish_test("outbound alone, every vector block", errors_before,
                run_cycles == accepted_count[PORT_OUT] && response_count[PORT_OUT] == 32 * 17);

    // Inbound alone over the other 32 vectors, at full rate
    errors_before = errors;
    load_slots(32, 0);
    clear_counts();
    vector_mode = 1'b1;
    vector_mode_port = PORT_IN;
    vector_mode_index = 0;
    issue_percent[PORT_IN] = 100;
    wait (accepted_count[PORT_IN] == 1);
    start_cycle = cycle;
    wait (accepted_count[PORT_IN] == 32 * 17);
    run_cycles = cycle - start_cycle + 1;
    issue_percent[PORT_IN] = 0;
    drain();
    $display("tb_gva_aes_ctr: inbound alone, %0d blocks in %0d cycles (%0.3f blocks per cycle)",
             accepted_count[PORT_IN], run_cycles,
             real'(accepted_count[PORT_IN]) / real'(run_cycles));
    finish_test("inbound alone, every vector block", errors_before,
                run_cycles == accepted_count[PORT_IN] && response_count[PORT_IN] == 32 * 17);

    // Key loads alone, every slot
    errors_before = errors;
    load_slots(16, 0);
    clear_counts();
    issue_percent[PORT_KLD] = 100;
    repeat (200) @(posedge clk);
    drain();
    finish_test("key load alone", errors_before, response_count[PORT_KLD] >= 190);

    // Both directions with context and slot changing every cycle
    errors_before = errors;
    load_slots(5, 0);
    clear_counts();
    sweep_mode = 1'b1;
    sweep_next[PORT_OUT] = 0;
    sweep_next[PORT_IN] = 1;
    issue_percent[PORT_OUT] = 100;
    issue_percent[PORT_IN] = 100;
    repeat (1000) @(posedge clk);
    drain();
    $display(
        "tb_gva_aes_ctr: both directions, %0d out and %0d in over 1000 cycles, %0d repeated key reads",
        accepted_count[PORT_OUT], accepted_count[PORT_IN], repeat_reads);
    condition = accepted_count[PORT_OUT] + accepted_count[PORT_IN] >= 999
        && (accepted_count[PORT_OUT] > accepted_count[PORT_IN]
            ? accepted_count[PORT_OUT] - accepted_count[PORT_IN]
            : accepted_count[PORT_IN] - accepted_count[PORT_OUT]) <= 1
        && repeat_reads == 0;
    finish_test("both directions, context and slot change every cycle", errors_before, condition);

    // Key load while both directions are saturated
    errors_before = errors;
    load_slots(11, 0);
    clear_counts();
    issue_percent[PORT_OUT] = 100;
    issue_percent[PORT_IN]  = 100;
    issue_percent[PORT_KLD] = 20;
    repeat (2000) @(posedge clk);
    drain();
    $display("tb_gva_aes_ctr: saturated, %0d key loads, longest wait %0d cycles (bound %0d)",
             accepted_count[PORT_KLD], kld_wait_max, KLD_BOUND);
    finish_test("key load preempts saturated directions", errors_before,
                kld_wait_max == KLD_BOUND && accepted_count[PORT_KLD] > 100);

    // Invalid slots with random gaps on every port
    errors_before = errors;
    load_slots(23, 40);
    clear_counts();
    issue_percent[PORT_OUT] = 60;
    issue_percent[PORT_IN]  = 45;
    issue_percent[PORT_KLD] = 10;
    repeat (3000) @(posedge clk);
    drain();
    finish_test("invalid slots with random gaps", errors_before, response_count[PORT_OUT] > 0);

    // Random gaps with every slot valid
    errors_before = errors;
    load_slots(37, 0);
    clear_counts();
    for (int unsigned round = 0; round < 8; round++) begin
      issue_percent[PORT_OUT] = $urandom_range(10, 100);
      issue_percent[PORT_IN]  = $urandom_range(10, 100);
      issue_percent[PORT_KLD] = $urandom_range(0, 15);
      repeat (500) @(posedge clk);
    end
    drain();
    finish_test("random gaps", errors_before, response_count[PORT_IN] > 0);

    // Reset in mid-stream, then a block on every port in the first cycle after it
    errors_before = errors;
    load_slots(41, 20);
    clear_counts();
    issue_percent[PORT_OUT] = 80;
    issue_percent[PORT_IN]  = 80;
    issue_percent[PORT_KLD] = 10;
    repeat (300 + $urandom_range(20)) @(posedge clk);
    #3;
    rst_n = 1'b0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      issue_percent[port] = 0;
      expected[port].delete();
    end
    clear_counts();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      issue_percent[port] = 100;
    end
    @(negedge clk);
    #1;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      issue_percent[port] = 50;
    end
    @(posedge clk);
    #1;
    condition = accepted[PORT_OUT] && accepted_count[PORT_OUT] == 1;
    repeat (500) @(posedge clk);
    drain();
    finish_test("reset in mid-stream, block in first cycle after", errors_before, condition);

    // Report
    $display("tb_gva_aes_ctr: %0d blocks checked against the vector file", checked);
    $display("tb_gva_aes_ctr: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0 || errors != 0) begin
      $fatal(1, "tb_gva_aes_ctr: %0d errors", errors);
    end
    $finish;
  end

endmodule
