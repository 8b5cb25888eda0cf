// Key port, key load and zeroize sweep
module gva_keys_loader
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
    localparam type context_mask_t = logic [NUM_CONTEXTS-1:0],
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned NUM_SLOTS = 2 * NUM_CONTEXTS,
    localparam int unsigned SLOT_INDEX_W = $clog2(NUM_SLOTS),
    localparam int unsigned H_DEPTH = NUM_SLOTS + 1,
    localparam int unsigned H_ADDR_W = $clog2(H_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Key port
    input  logic           kmgr_keys_valid,
    output logic           keys_kmgr_ready,
    input  gva_key_write_t kmgr_keys_write,

    input logic enclave_link_up,

    // Key-store read of the AES engine
    input  logic                 aes_keys_rd_valid,
    input  context_t             aes_keys_rd_context,
    input  logic                 aes_keys_rd_slot,
    output logic     [KEY_W-1:0] keys_aes_rd_key,
    output logic                 keys_aes_rd_slot_valid,

    // Key-load client of the AES engine
    output logic     keys_aes_req_valid,
    input  logic     aes_keys_req_ready,
    output aes_req_t keys_aes_req,
    input  logic     aes_keys_rsp_valid,
    input  aes_rsp_t aes_keys_rsp,

    output logic keys_aes_hold,

    // Context state kept by the tables
    input logic [NUM_CONTEXTS-1:0] context_active,
    input logic [   NUM_SLOTS-1:0] slot_valid,
    input logic [NUM_CONTEXTS-1:0] grace_running,
    // Hold count of the written slot, nonzero
    input logic write_held,

    // Lookup pipeline occupancy
    input  logic stage1_busy,
    input  logic stage2_busy,
    output logic block_lookups,

    // Valid bits and contexts cleared in this cycle
    output logic          [NUM_SLOTS-1:0] slot_clear,
    output logic                          link_down,
    output context_mask_t                 context_zeroize,
    output context_mask_t                 keys_seal_zeroize,

    // Key loaded
    output logic                    slot_set,
    output logic [SLOT_INDEX_W-1:0] slot_set_index,

    // H store write
    output logic                 h_write,
    output logic [ H_ADDR_W-1:0] h_write_addr,
    output logic [2*BLOCK_W-1:0] h_write_data,

    // Context table scrub after reset
    output logic     table_init_write,
    output logic [CONTEXT_W-1:0] table_init_context,

    // Refused key write
    output logic           refusal_valid,
    output logic [CONTEXT_W-1:0] refusal_context,
    output logic           refusal_slot,
    output logic     [1:0] refusal_reason,
    output logic           key_refused_event
);

  // AES latency from accepted request to response
  localparam int unsigned AES_LATENCY = 16;
  localparam int unsigned WAIT_COUNT_W = $clog2(AES_LATENCY + 1) + 1;
  // Lookups stop in the cycles just before the response so that the H store is free for it
  localparam logic [WAIT_COUNT_W-1:0] WAIT_BLOCK_FROM = WAIT_COUNT_W'(AES_LATENCY - 4);
  // The key port waits for the scrub of the hold buffers, which takes 96 cycles at the product
  // sizes and shrinks with the buffers
  localparam int unsigned STARTUP_CYCLES = (96 * NUM_HOLD_BUFFERS * RECORD_BYTES) / (16 * 256);
  localparam int unsigned STARTUP_W = $clog2(STARTUP_CYCLES + 1);
  localparam logic [H_ADDR_W-1:0] SWEEP_LAST_ALL = H_ADDR_W'(NUM_SLOTS);
  localparam logic [7:0] LOAD_TAG = 8'h4b;

  localparam logic [1:0] REASON_ACTIVE = 2'd1;
  localparam logic [1:0] REASON_GRACE = 2'd2;
  localparam logic [1:0] REASON_HELD = 2'd3;

  typedef enum logic [2:0] {
    LOADER_SWEEP   = 3'd0,
    LOADER_IDLE    = 3'd1,
    LOADER_DRAIN   = 3'd2,
    LOADER_READY   = 3'd3,
    LOADER_REQUEST = 3'd4,
    LOADER_WAIT    = 3'd5
  } loader_state_e;

  loader_state_e                    state_q;
  loader_state_e                    state_d;
  logic [CONTEXT_W-1:0] context_q;
  logic                             slot_q;
  logic          [    H_ADDR_W-1:0] sweep_index_q;
  logic          [    H_ADDR_W-1:0] sweep_last_q;
  logic                             sweep_init_q;
  logic          [WAIT_COUNT_W-1:0] wait_count_q;
  logic          [   STARTUP_W-1:0] startup_count_q;
  logic                             startup_done;
  logic                             link_up_q;
  logic                             link_up_prev_q;
  logic                             link_event;
  context_mask_t                    zeroize_pulse_q;
  logic                             read_slot_valid_q;
  logic                             refused_q;
  logic                             abort_q;
  logic                             full_sweep;

  // Transfer on the key port
  logic [CONTEXT_W-1:0] write_context;
  logic                             write_slot;
  logic          [SLOT_INDEX_W-1:0] write_index;
  logic                             transfer;
  logic                             zeroize_transfer;
  logic                             refuse_active;
  logic                             refuse_grace;
  logic                             refuse_held;
  logic                             refused;
  logic                             key_write;

  // Sweep and load
  logic                             sweep_step;
  logic                             sweep_done;
  logic                             load_accept;
  logic                             load_response;
  logic                             key_ram_write;
  logic          [SLOT_INDEX_W-1:0] key_ram_addr;
  logic          [       KEY_W-1:0] key_ram_write_data;
  logic          [     BLOCK_W-1:0] h_value;
  logic          [       KEY_W-1:0] store_write_data;

  // Square in GF(2^128) with GCM bit order (bit 127 holds x^0)
  function automatic logic [BLOCK_W-1:0] gf128_square(input logic [BLOCK_W-1:0] value);
    logic [2*BLOCK_W-2:0] wide;
    logic [  BLOCK_W-1:0] result;
    wide = '0;
    for (int unsigned index = 0; index < BLOCK_W; index++) begin
      wide[2*index] = value[BLOCK_W-1-index];
    end
    for (int unsigned degree = 2 * BLOCK_W - 2; degree >= BLOCK_W; degree--) begin
      if (wide[degree]) begin
        wide[degree] = 1'b0;
        wide[degree-BLOCK_W] ^= 1'b1;
        wide[degree-BLOCK_W+1] ^= 1'b1;
        wide[degree-BLOCK_W+2] ^= 1'b1;
        wide[degree-BLOCK_W+7] ^= 1'b1;
      end
    end
    for (int unsigned index = 0; index < BLOCK_W; index++) begin
      result[BLOCK_W-1-index] = wide[index];
    end
    return result;
  endfunction

  // Link-down edge, taken from registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
      link_up_prev_q <= 1'b0;
    end else begin
      link_up_q <= enclave_link_up;
      link_up_prev_q <= link_up_q;
    end
  end

  assign link_event = link_up_prev_q && !link_up_q;

  // Count the post-reset scrub
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      startup_count_q <= '0;
    end else if (!startup_done) begin
      startup_count_q <= startup_count_q + 1'b1;
    end
  end

  assign startup_done = startup_count_q == STARTUP_W'(STARTUP_CYCLES);

  // Decode the transfer
  assign write_context = kmgr_keys_write.context_id[CONTEXT_W-1:0];
  assign write_slot = kmgr_keys_write.slot;
  assign write_index = {write_context, write_slot};
  assign transfer = (state_q == LOADER_READY) && kmgr_keys_valid;
  assign zeroize_transfer = transfer && kmgr_keys_write.zeroize;

  assign refuse_active = (write_slot == context_active[write_context]) &&
      slot_valid[{write_context, context_active[write_context]}];
  assign refuse_grace = (write_slot != context_active[write_context]) &&
      grace_running[write_context];
  assign refuse_held = write_held;
  assign refused = transfer && !kmgr_keys_write.zeroize &&
      (refuse_active || refuse_grace || refuse_held);
  assign key_write = transfer && !kmgr_keys_write.zeroize && !refused;

  assign refusal_valid = refused;
  assign refusal_context = write_context;
  assign refusal_slot = write_slot;
  assign refusal_reason = refuse_active ? REASON_ACTIVE : refuse_grace ? REASON_GRACE : REASON_HELD;

  // Clear valid bits and zeroize contexts
  always_comb begin
    slot_clear = '0;
    context_zeroize = '0;
    if (zeroize_transfer) begin
      slot_clear[{write_context, 1'b0}] = 1'b1;
      slot_clear[{write_context, 1'b1}] = 1'b1;
      context_zeroize[write_context] = 1'b1;
    end
    if (key_write) begin
      slot_clear[write_index] = 1'b1;
    end
    if (link_event) begin
      slot_clear = '1;
      context_zeroize[NUM_CONTEXTS-1:0] = '1;
    end
  end

  assign link_down = link_event;

  // Sweep one word per cycle once the pipeline is empty
  assign sweep_step = (state_q == LOADER_SWEEP) && !stage1_busy && !stage2_busy;
  assign sweep_done = sweep_step && (sweep_index_q == sweep_last_q);

  // Load handshakes
  assign load_accept = (state_q == LOADER_REQUEST) && aes_keys_req_ready;
  assign load_response = (state_q == LOADER_WAIT) && aes_keys_rsp_valid &&
      (aes_keys_rsp.tag == LOAD_TAG);

  // A link-down sweep waits until a load request has been accepted, so that it is not withdrawn
  assign full_sweep = (link_event && !sweep_init_q && (state_q != LOADER_REQUEST)) ||
      ((link_event || abort_q) && load_accept);

  // Next state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LOADER_SWEEP: begin
        if (sweep_done) begin
          state_d = LOADER_IDLE;
        end
      end
      LOADER_IDLE: begin
        if (kmgr_keys_valid && startup_done) begin
          state_d = LOADER_DRAIN;
        end
      end
      LOADER_DRAIN: begin
        if (!stage1_busy) begin
          state_d = LOADER_READY;
        end
      end
      LOADER_READY: begin
        if (zeroize_transfer) begin
          state_d = LOADER_SWEEP;
        end else if (key_write) begin
          state_d = LOADER_REQUEST;
        end else begin
          state_d = LOADER_IDLE;
        end
      end
      LOADER_REQUEST: begin
        if (load_accept) begin
          state_d = abort_q ? LOADER_SWEEP : LOADER_WAIT;
        end
      end
      LOADER_WAIT: begin
        if (load_response) begin
          state_d = LOADER_IDLE;
        end
      end
      default: begin
        state_d = LOADER_IDLE;
      end
    endcase
    if (full_sweep) begin
      state_d = LOADER_SWEEP;
    end
  end

  // State, sweep range and load target
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LOADER_SWEEP;
      context_q <= '0;
      slot_q <= 1'b0;
      sweep_index_q <= '0;
      sweep_last_q <= SWEEP_LAST_ALL;
      sweep_init_q <= 1'b1;
      wait_count_q <= '0;
      abort_q <= 1'b0;
    end else begin
      abort_q <= (state_q == LOADER_REQUEST) && !load_accept && (abort_q || link_event);
      state_q <= state_d;
      if (transfer) begin
        context_q <= write_context;
        slot_q <= write_slot;
      end
      if (full_sweep) begin
        sweep_index_q <= '0;
        sweep_last_q  <= SWEEP_LAST_ALL;
      end else if (zeroize_transfer) begin
        sweep_index_q <= H_ADDR_W'({write_context, 1'b0});
        sweep_last_q  <= H_ADDR_W'({write_context, 1'b1});
      end else if (sweep_step) begin
        sweep_index_q <= sweep_index_q + 1'b1;
      end
      if (sweep_done) begin
        sweep_init_q <= 1'b0;
      end
      if (load_accept) begin
        wait_count_q <= '0;
      end else if (state_q == LOADER_WAIT && wait_count_q != '1) begin
        wait_count_q <= wait_count_q + 1'b1;
      end
    end
  end

  // Pulses of zeroized contexts and refusals
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zeroize_pulse_q <= '0;
      refused_q <= 1'b0;
    end else begin
      zeroize_pulse_q <= context_zeroize;
      refused_q <= refused;
    end
  end

  assign keys_seal_zeroize = zeroize_pulse_q;
  assign key_refused_event = refused_q;

  // Port and engine handshakes
  assign keys_kmgr_ready = state_q == LOADER_READY;
  assign keys_aes_hold = (state_q == LOADER_READY) || (state_q == LOADER_SWEEP);
  assign block_lookups = (state_q == LOADER_SWEEP) || (state_q == LOADER_DRAIN) ||
      (state_q == LOADER_READY) || ((state_q == LOADER_WAIT) && (wait_count_q >= WAIT_BLOCK_FROM));

  assign keys_aes_req_valid = state_q == LOADER_REQUEST;
  assign keys_aes_req = '{
          context_id: context_t'(context_q),
          slot: slot_q,
          block: '0,
          tag: LOAD_TAG
      };

  // Share one write bus between both stores: the key in the transfer cycle, H while waiting for
  // it, and zeros in the sweep. No cycle writes both stores with different data.
  assign store_write_data =
      (kmgr_keys_write.key & {KEY_W{state_q == LOADER_READY}}) |
      ({gf128_square(h_value), h_value} & {KEY_W{state_q == LOADER_WAIT}});

  // Key store, read by the engine and written only under hold
  assign key_ram_write = key_write || (sweep_step && (sweep_index_q < H_ADDR_W'(NUM_SLOTS)));
  assign key_ram_addr = (state_q == LOADER_READY) ? write_index : SLOT_INDEX_W'(sweep_index_q);
  assign key_ram_write_data = store_write_data;

  gva_ram_sp #(
      .WIDTH(KEY_W),
      .DEPTH(NUM_SLOTS),
      .MACRO("fakeram7_64x256")
  ) u_key_store (
      .clk       (clk),
      .enable    (key_ram_write || aes_keys_rd_valid),
      .write     (key_ram_write),
      .addr      (key_ram_write ? key_ram_addr : {aes_keys_rd_context[CONTEXT_W-1:0], aes_keys_rd_slot}),
      .write_data(key_ram_write_data),
      .read_data (keys_aes_rd_key)
  );

  // Slot-valid bit of each engine read; the load's own read must pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot_valid_q <= 1'b0;
    end else begin
      read_slot_valid_q <= (slot_valid[{aes_keys_rd_context[CONTEXT_W-1:0], aes_keys_rd_slot}] && !link_event) ||
          load_accept;
    end
  end

  assign keys_aes_rd_slot_valid = read_slot_valid_q;

  // Store H and H squared, or zeros while sweeping
  assign h_value = aes_keys_rsp.block;
  assign h_write = sweep_step || load_response;
  assign h_write_addr = (state_q == LOADER_SWEEP) ? sweep_index_q : H_ADDR_W'({context_q, slot_q});
  assign h_write_data = store_write_data;

  assign slot_set = load_response && aes_keys_rsp.slot_valid && !link_event;
  assign slot_set_index = {context_q, slot_q};

  // Zero the context tables on the reset sweep
  assign table_init_write = sweep_step && sweep_init_q && !sweep_index_q[0] &&
      (sweep_index_q < H_ADDR_W'(NUM_SLOTS));
  assign table_init_context = sweep_index_q[SLOT_INDEX_W-1:1];

  // Context fields above the index are zero at reduced sizes
  logic unused_context_bits;
  assign unused_context_bits = ^aes_keys_rd_context;

endmodule
