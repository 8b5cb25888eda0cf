// Record counter proof harness of the key store

module gva_keys_counter_formal
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_aes_pkg::aes_rsp_t;
(
    input logic            kmgr_keys_valid,
    input gva_key_write_t  kmgr_keys_write,
    input logic            enclave_link_up,
    input logic            tick_us,
    input logic            aes_keys_rd_valid,
    input context_t        aes_keys_rd_context,
    input logic            aes_keys_rd_slot,
    input logic            aes_keys_req_ready,
    input logic            aes_keys_rsp_valid,
    input aes_rsp_t        aes_keys_rsp,
    input logic            out_keys_lookup_valid,
    input gva_key_lookup_t out_keys_lookup,
    input logic            inb_keys_lookup_valid,
    input gva_key_lookup_t inb_keys_lookup,
    input logic            rd_keys_lookup_valid,
    input gva_key_lookup_t rd_keys_lookup,
    input logic            out_keys_record_done,
    input context_t        out_keys_record_context,
    input logic            out_keys_issue_busy,
    input context_t        out_keys_issue_context,
    input logic            inb_keys_release_valid,
    input gva_slot_ref_t   inb_keys_release,
    input logic            rd_keys_release_valid,
    input gva_slot_ref_t   rd_keys_release,
    input logic            svc_sec_valid,
    input gva_sec_req_t    svc_sec_req
);

  // Formal sizes
  localparam int unsigned FORMAL_CONTEXTS = 2;
  localparam int unsigned FORMAL_HOLD_BUFFERS = 2;
  localparam int unsigned FORMAL_RECORD_BYTES = 64;
  localparam int unsigned NUM_CLIENTS = 3;
  localparam int unsigned SWEEP_LAST = 2 * FORMAL_CONTEXTS;
  localparam logic [7:0] LOAD_TAG = 8'h4b;

  // Clock and reset
  logic clk;
  logic rst_n;
  logic sample;

  gva_formal_clock u_clock (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign sample = rst_n && !clk;

  // Unit under proof, with the engine, key port, lookups and registers free
  logic            keys_out_lookup_ready;
  logic            keys_inb_lookup_ready;
  logic            keys_rd_lookup_ready;
  logic            keys_out_result_valid;
  logic            keys_inb_result_valid;
  logic            keys_rd_result_valid;
  gva_key_result_t keys_seal_result;

  logic keys_aes_req_valid;
  logic keys_kmgr_ready;

  gva_keys #(
      .NUM_CONTEXTS    (FORMAL_CONTEXTS),
      .NUM_HOLD_BUFFERS(FORMAL_HOLD_BUFFERS),
      .RECORD_BYTES    (FORMAL_RECORD_BYTES)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .kmgr_keys_valid       (kmgr_keys_valid),
      .keys_kmgr_ready       (keys_kmgr_ready),
      .kmgr_keys_write       (kmgr_keys_write),
      .enclave_link_up       (enclave_link_up),
      .tick_us               (tick_us),
      .aes_keys_rd_valid     (aes_keys_rd_valid),
      .aes_keys_rd_context   (aes_keys_rd_context),
      .aes_keys_rd_slot      (aes_keys_rd_slot),
      .keys_aes_rd_key       (),
      .keys_aes_rd_slot_valid(),
      .keys_aes_req_valid    (keys_aes_req_valid),
      .aes_keys_req_ready    (aes_keys_req_ready),
      .keys_aes_req          (),
      .aes_keys_rsp_valid    (aes_keys_rsp_valid),
      .aes_keys_rsp          (aes_keys_rsp),
      .keys_aes_hold         (),
      .out_keys_lookup_valid (out_keys_lookup_valid),
      .keys_out_lookup_ready (keys_out_lookup_ready),
      .out_keys_lookup       (out_keys_lookup),
      .keys_out_result_valid (keys_out_result_valid),
      .inb_keys_lookup_valid (inb_keys_lookup_valid),
      .keys_inb_lookup_ready (keys_inb_lookup_ready),
      .inb_keys_lookup       (inb_keys_lookup),
      .keys_inb_result_valid (keys_inb_result_valid),
      .rd_keys_lookup_valid  (rd_keys_lookup_valid),
      .keys_rd_lookup_ready  (keys_rd_lookup_ready),
      .rd_keys_lookup        (rd_keys_lookup),
      .keys_rd_result_valid  (keys_rd_result_valid),
      .keys_seal_result      (keys_seal_result),
      .out_keys_record_done  (out_keys_record_done),
      .out_keys_record_context(out_keys_record_context),
      .out_keys_issue_busy   (out_keys_issue_busy),
      .out_keys_issue_context(out_keys_issue_context),
      .inb_keys_release_valid(inb_keys_release_valid),
      .inb_keys_release      (inb_keys_release),
      .rd_keys_release_valid (rd_keys_release_valid),
      .rd_keys_release       (rd_keys_release),
      .keys_seal_zeroize     (),
      .svc_sec_valid         (svc_sec_valid),
      .svc_sec_req           (svc_sec_req),
      .keys_svc_rsp_valid    (),
      .keys_svc_rdata        (),
      .keys_svc_sec_events   ()
  );

  // Collect the clients, in the unit's client order
  logic            [NUM_CLIENTS-1:0] lookup_valid;
  logic            [NUM_CLIENTS-1:0] lookup_ready;
  gva_key_lookup_t                   lookup         [NUM_CLIENTS];
  logic            [NUM_CLIENTS-1:0] result_valid;

  assign lookup_valid = {rd_keys_lookup_valid, inb_keys_lookup_valid, out_keys_lookup_valid};
  assign lookup_ready = {keys_rd_lookup_ready, keys_inb_lookup_ready, keys_out_lookup_ready};
  assign lookup[0] = out_keys_lookup;
  assign lookup[1] = inb_keys_lookup;
  assign lookup[2] = rd_keys_lookup;
  assign result_valid = {keys_rd_result_valid, keys_inb_result_valid, keys_out_result_valid};

  // Watched context
  // The counter table keeps the word of one freely picked context, so the
  // checks below cover every context.
  context_t        watched;
  record_counter_t stored;

  assign watched = u_dut.u_lookup.u_counter_table.watched_addr;
  assign stored  = u_dut.u_lookup.u_counter_table.watched_word;

  // Lookups taken by each client, until their result
  logic       [NUM_CLIENTS-1:0] outstanding_q;
  lookup_op_e                   accepted_op_q     [NUM_CLIENTS];
  context_t                     accepted_context_q[NUM_CLIENTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        if (lookup_valid[client] && lookup_ready[client]) begin
          outstanding_q[client] <= 1'b1;
        end else if (result_valid[client]) begin
          outstanding_q[client] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (lookup_valid[client] && lookup_ready[client]) begin
        accepted_op_q[client] <= lookup[client].op;
        accepted_context_q[client] <= lookup[client].context_id;
      end
    end
  end

  // Each client waits for its result before the next lookup
  always_comb begin
    if (sample) begin
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        assume (!(lookup_valid[client] && outstanding_q[client]));
      end
    end
  end

  // Every context number lies within the formal sizes
  always_comb begin
    if (sample) begin
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        assume (lookup[client].context_id < FORMAL_CONTEXTS);
      end
      assume (kmgr_keys_write.context_id < FORMAL_CONTEXTS);
      assume (aes_keys_rd_context < FORMAL_CONTEXTS);
      assume (out_keys_record_context < FORMAL_CONTEXTS);
      assume (out_keys_issue_context < FORMAL_CONTEXTS);
      assume (inb_keys_release.context_id < FORMAL_CONTEXTS);
      assume (rd_keys_release.context_id < FORMAL_CONTEXTS);
    end
  end

  // The engine is cut at its ports. Its results are free, but a key-load result comes only for
  // a load request that the engine has taken and not yet answered, as its interface states.
  logic [1:0] loads_open_q;
  logic       load_accept;
  logic       load_response;

  assign load_accept = keys_aes_req_valid && aes_keys_req_ready;
  assign load_response = aes_keys_rsp_valid && (aes_keys_rsp.tag == LOAD_TAG);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loads_open_q <= '0;
    end else begin
      loads_open_q <= loads_open_q + 2'(load_accept) - 2'(load_response);
    end
  end

  always_comb begin
    if (sample) begin
      assume (!load_response || (loads_open_q != '0));
      assume (!(load_accept && (loads_open_q == '1)));
    end
  end

  // Allocations of the watched context
  logic [NUM_CLIENTS-1:0] allocated_client;
  logic allocated;

  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      allocated_client[client] = result_valid[client] && (keys_seal_result.status == LOOKUP_OK) &&
          (accepted_op_q[client] == LOOKUP_ALLOCATE) && (accepted_context_q[client] == watched);
    end
  end

  assign allocated = |allocated_client;

  // Remember the last counter handed out and the table initialization
  logic            seen_q;
  record_counter_t last_q;
  logic            init_done_q;
  logic            init_write;
  logic            counter_write;

  assign init_write = u_dut.table_init_write && (u_dut.table_init_context == watched);
  assign counter_write = u_dut.u_lookup.counter_write && (u_dut.u_lookup.stage2_context_q == watched);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q      <= 1'b0;
      last_q      <= '0;
      init_done_q <= 1'b0;
    end else begin
      if (allocated) begin
        seen_q <= 1'b1;
        last_q <= keys_seal_result.counter;
      end
      if (init_write) begin
        init_done_q <= 1'b1;
      end
    end
  end

`ifdef GUIDE_COVER
  // Narrow the inputs for the cover task only, which keeps its search short. A trace found under
  // these assumptions is still a trace of the unit.
  always_comb begin
    if (sample) begin
      assume (!inb_keys_lookup_valid && !rd_keys_lookup_valid);
      assume (!inb_keys_release_valid && !rd_keys_release_valid);
      assume (!out_keys_record_done && !tick_us && !aes_keys_rd_valid);
      assume (enclave_link_up);
      assume (kmgr_keys_write.key == '0);
      assume (aes_keys_rsp.block == '0);
      assume (!svc_sec_valid || (svc_sec_req.write && (svc_sec_req.byte_enable == 4'hF)));
    end
  end
`endif

  // Reach an allocation after a zeroize and reload of the watched context
  logic zeroized_after_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zeroized_after_q <= 1'b0;
    end else if (seen_q && u_dut.u_loader.context_zeroize[watched]) begin
      zeroized_after_q <= 1'b1;
    end
  end

  always_comb begin
    if (sample) begin
      cover (allocated && !seen_q);
      cover (allocated && zeroized_after_q);
    end
  end

  // Every allocation is new and below the limit, and the counter only rises
  always_comb begin
    if (sample) begin
      allocate_below_limit_a : assert (!allocated || (keys_seal_result.counter < u_dut.limit));
      allocate_new_a : assert (!allocated || !seen_q || (keys_seal_result.counter > last_q));
      allocate_initialized_a : assert (!allocated || init_done_q);
      counter_raised_a : assert (!counter_write || (init_done_q && (u_dut.u_lookup.counter_write_value > stored)));
      counter_cleared_once_a : assert (!init_write || !init_done_q);
    end
  end

  // Induction invariants
  logic sweep_init;
  logic [5:0] sweep_index;
  logic [NUM_CLIENTS-1:0] stage_client[2];
  logic [1:0] stage_lookup;

  assign sweep_init = u_dut.u_loader.sweep_init_q;
  assign sweep_index = 6'(u_dut.u_loader.sweep_index_q);
  assign stage_lookup[0] = u_dut.u_lookup.stage1_valid_q && (u_dut.u_lookup.stage1_step_q == 2'd0);
  assign stage_lookup[1] = u_dut.u_lookup.stage2_valid_q && (u_dut.u_lookup.stage2_step_q == 2'd0);
  assign stage_client[0] = NUM_CLIENTS'(stage_lookup[0]) << u_dut.u_lookup.stage1_client_q;
  assign stage_client[1] = NUM_CLIENTS'(stage_lookup[1]) << u_dut.u_lookup.stage2_client_q;

  always_comb begin
    if (sample) begin
      // Reset sweep
      sweep_alone_a : assert (!sweep_init || ((u_dut.u_loader.state_q == 3'd0) &&
          !u_dut.u_lookup.stage1_valid_q && !u_dut.u_lookup.stage2_valid_q &&
          (6'(u_dut.u_loader.sweep_last_q) == 6'(SWEEP_LAST)) && (sweep_index <= 6'(SWEEP_LAST))));
      init_progress_a : assert (init_done_q == (!sweep_init || (sweep_index > {1'b0, watched, 1'b0})));

      // Shadow of the last allocation
      last_below_a : assert (!seen_q || (init_done_q && (last_q < stored)));

      // Pipeline of the context tables
      stage2_counter_a : assert (!(u_dut.u_lookup.stage2_valid_q && (u_dut.u_lookup.stage2_context_q == watched)) ||
          (u_dut.u_lookup.u_counter_table.read_data == stored));
      register_alone_1_a : assert (!(u_dut.u_lookup.stage1_valid_q && (u_dut.u_lookup.stage1_step_q == 2'd2)) ||
          !u_dut.u_lookup.stage2_valid_q);
      register_alone_2_a : assert (!(u_dut.u_lookup.stage2_valid_q && (u_dut.u_lookup.stage2_step_q == 2'd2)) ||
          !u_dut.u_lookup.stage1_valid_q);
      no_write_behind_a : assert (!(u_dut.u_lookup.stage1_valid_q && u_dut.u_lookup.stage2_writes &&
          (u_dut.u_lookup.stage1_context_q == u_dut.u_lookup.stage2_context_q)));

      // Lookups in the pipeline match the requests taken
      stage_clients_a : assert ((stage_client[0] & stage_client[1]) == '0);
      outstanding_a : assert (outstanding_q == (stage_client[0] | stage_client[1]));
      stage1_client_a : assert (!stage_lookup[0] || ((u_dut.u_lookup.stage1_client_q != 2'd3) &&
          (accepted_context_q[u_dut.u_lookup.stage1_client_q] == u_dut.u_lookup.stage1_context_q) &&
          (accepted_op_q[u_dut.u_lookup.stage1_client_q] == u_dut.u_lookup.stage1_op_q)));
      stage2_client_a : assert (!stage_lookup[1] || ((u_dut.u_lookup.stage2_client_q != 2'd3) &&
          (accepted_context_q[u_dut.u_lookup.stage2_client_q] == u_dut.u_lookup.stage2_context_q) &&
          (accepted_op_q[u_dut.u_lookup.stage2_client_q] == u_dut.u_lookup.stage2_op_q)));
    end
  end

endmodule
