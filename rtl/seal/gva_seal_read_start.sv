// Sealed-read record start
module gva_seal_read_start
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_read_pkg::*;
  import gva_aes_pkg::aes_req_t;
  import gva_aes_pkg::aes_rsp_t;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned TAG_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1,
    localparam int unsigned LINES = RECORD_BYTES / DATA_BYTES,
    localparam int unsigned LINE_W = (LINES > 1) ? $clog2(LINES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Record starts and metadata lines
    input  logic           npt_rd_record_valid,
    input  gva_rd_record_t npt_rd_record,
    output logic           rd_npt_record_ready,
    input  logic           meta_line_valid,
    input  gva_rd_line_t   meta_line,
    input  logic           prep_room,
    input  logic           zeroize_busy,

    // Keys
    output logic            rd_keys_lookup_valid,
    input  logic            keys_rd_lookup_ready,
    output gva_key_lookup_t rd_keys_lookup,
    input  logic            keys_rd_result_valid,
    input  gva_key_result_t keys_rd_result,

    // AES engine
    output logic     rd_aes_req_valid,
    input  logic     aes_rd_req_ready,
    output aes_req_t rd_aes_req,
    input  logic     aes_rd_rsp_valid,
    input  aes_rsp_t aes_rd_rsp,

    // Record taken, with its AAD fields
    output logic                          start_valid,
    output logic     [         TAG_W-1:0] start_tag,
    output context_t                      start_context,
    output logic     [RECORD_INDEX_W-1:0] start_record_index,

    // Expected tag and epoch
    output logic                 record_write_valid,
    output logic   [  TAG_W-1:0] record_write_tag,
    output logic   [BLOCK_W-1:0] record_write_expected,
    output logic                 epoch_write_valid,
    output epoch_t               epoch_write_data,

    // Lookup outcome
    output logic                   lookup_done_valid,
    output logic     [  TAG_W-1:0] lookup_done_tag,
    output logic                   lookup_done_ok,
    output logic                   lookup_done_slot,
    output context_t               lookup_done_context,
    output logic     [BLOCK_W-1:0] lookup_done_h,
    output logic     [BLOCK_W-1:0] lookup_done_h_squared,

    // AES responses
    output logic                    ekj0_write_valid,
    output logic [       TAG_W-1:0] ekj0_write_tag,
    output logic [     BLOCK_W-1:0] ekj0_write_data,
    output logic                    keystream_write_valid,
    output logic [TAG_W+LINE_W-1:0] keystream_write_addr,
    output logic [      DATA_W-1:0] keystream_write_data,
    output logic                    response_bad_valid,
    output logic [       TAG_W-1:0] response_tag,
    output logic                    response_last_valid,
    output logic                    response_open,
    output logic [       TAG_W-1:0] response_open_tag,

    // Record whose lookup is open, up to its result
    output logic             lookup_open,
    output logic [TAG_W-1:0] lookup_open_tag
);

  localparam int unsigned META_ADDR_W = META_SLOT_W + LINE_INDEX_W;
  localparam int unsigned META_DEPTH = META_SLOTS * (SLOT_BYTES / DATA_BYTES);
  localparam int unsigned RECORD_AES_BLOCKS = LINES + 1;
  localparam int unsigned AES_INDEX_W = $clog2(RECORD_AES_BLOCKS);

  typedef logic [TAG_W-1:0] tag_t;

  // AES job of one record, without its counter
  typedef struct packed {
    tag_t     tag;
    context_t context_id;
    logic     slot;
    salt_t    salt;
  } aes_job_t;

  // Record fields kept while its lookup is open
  typedef struct packed {
    tag_t                        tag;
    logic [META_SLOT_W-1:0]      meta_slot;
    logic [GROUP_POSITION_W-1:0] position;
    context_t                    context_id;
  } fetch_t;

  // Metadata store
  logic                   meta_read_enable;
  logic [META_ADDR_W-1:0] meta_read_addr;
  logic [     DATA_W-1:0] meta_read_data;

  gva_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(META_DEPTH),
      .MACRO("fakeregfile_64x64")
  ) u_meta_store (
      .clk         (clk),
      .write_enable(meta_line_valid),
      .write_addr  ({meta_line.meta_slot, meta_line.line}),
      .write_data  (meta_line.data),
      .read_enable (meta_read_enable),
      .read_addr   (meta_read_addr),
      .read_data   (meta_read_data)
  );

  // Take a record and read its tag line, then its counter line, which then stays on the store's
  // output for the lookup. A record is taken only while the lookup stage is idle, so both lines
  // are read in the two cycles after the take, before the tracker can give the metadata slot to
  // another group. The take also waits for room in the hash stage's preparation queue, which the
  // lookup fills, and until no zeroized context waits.
  logic   fetch_valid_q;
  logic   fetch_counter_line_q;
  fetch_t fetch_q;
  logic   record_take;
  logic   counter_step;
  logic   lookup_idle;
  logic   fetch_clk;

  assign rd_npt_record_ready = !fetch_valid_q && lookup_idle && prep_room && !zeroize_busy;
  assign record_take = npt_rd_record_valid && rd_npt_record_ready;
  assign counter_step = fetch_valid_q && !fetch_counter_line_q;

  always_comb begin
    meta_read_enable = 1'b0;
    meta_read_addr   = {npt_rd_record.meta_slot, npt_rd_record.position, 1'b1};
    if (record_take) begin
      meta_read_enable = 1'b1;
    end else if (counter_step) begin
      meta_read_enable = 1'b1;
      meta_read_addr   = {fetch_q.meta_slot, fetch_q.position, 1'b0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q        <= 1'b0;
      fetch_counter_line_q <= 1'b0;
    end else if (record_take) begin
      fetch_valid_q        <= 1'b1;
      fetch_counter_line_q <= 1'b0;
    end else if (counter_step) begin
      fetch_counter_line_q <= 1'b1;
    end else if (fetch_counter_line_q) begin
      fetch_valid_q        <= 1'b0;
      fetch_counter_line_q <= 1'b0;
    end
  end

  // Gate the clock of the record fields, which stay put for the whole lookup
  gva_clock_gate u_fetch_gate (
      .clk        (clk),
      .enable     (record_take),
      .test_enable(1'b0),
      .clk_gated  (fetch_clk)
  );

  always_ff @(posedge fetch_clk) begin
    fetch_q <= '{
        tag: tag_t'(npt_rd_record.tag),
        meta_slot: npt_rd_record.meta_slot,
        position: npt_rd_record.position,
        context_id: npt_rd_record.context_id
    };
  end

  assign start_valid = record_take;
  assign start_tag = tag_t'(npt_rd_record.tag);
  assign start_context = npt_rd_record.context_id;
  assign start_record_index = npt_rd_record.record_index;

  // Lookup stage
  typedef enum logic [1:0] {
    LOOKUP_IDLE = 2'd0,
    LOOKUP_ASK  = 2'd1,
    LOOKUP_WAIT = 2'd2
  } lookup_state_e;

  lookup_state_e lookup_state_q;
  epoch_t        lookup_epoch;
  logic          lookup_result;

  assign lookup_result = (lookup_state_q == LOOKUP_WAIT) && keys_rd_result_valid;
  assign lookup_idle = (lookup_state_q == LOOKUP_IDLE);

  assign rd_keys_lookup_valid = (lookup_state_q == LOOKUP_ASK);
  assign rd_keys_lookup = '{
          op: LOOKUP_READ,
          context_id: fetch_q.context_id,
          slot: 1'b0,
          engine: 1'b0,
          epoch: lookup_epoch
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_state_q <= LOOKUP_IDLE;
    end else begin
      unique case (lookup_state_q)
        LOOKUP_ASK: begin
          if (rd_keys_lookup_valid && keys_rd_lookup_ready) begin
            lookup_state_q <= LOOKUP_WAIT;
          end
        end
        LOOKUP_WAIT: begin
          if (keys_rd_result_valid) begin
            lookup_state_q <= LOOKUP_IDLE;
          end
        end
        default: begin
          if (counter_step) begin
            lookup_state_q <= LOOKUP_ASK;
          end
        end
      endcase
    end
  end

  // Counter line: bytes 0-7 counter and 8-11 epoch, both little-endian. It is read last, so it
  // stays on the store's output until the next take, which waits for the lookup to end.
  assign lookup_epoch = meta_read_data[RECORD_COUNTER_W+:EPOCH_W];

  // Store the expected tag, then the epoch
  assign record_write_valid = counter_step;
  assign record_write_tag = fetch_q.tag;
  assign record_write_expected = beat_to_block(meta_read_data);
  assign epoch_write_valid = fetch_counter_line_q;
  assign epoch_write_data = lookup_epoch;

  assign lookup_open = fetch_valid_q || !lookup_idle;
  assign lookup_open_tag = fetch_q.tag;

  assign lookup_done_valid = lookup_result;
  assign lookup_done_tag = fetch_q.tag;
  assign lookup_done_ok = keys_rd_result.status == LOOKUP_OK;
  assign lookup_done_slot = keys_rd_result.slot;
  assign lookup_done_context = fetch_q.context_id;
  assign lookup_done_h = keys_rd_result.h;
  assign lookup_done_h_squared = keys_rd_result.h_squared;

  // AES jobs in arrival order, in register files used as a ring. The counter is written at
  // the free position as soon as it is read, and the job is pushed there if the lookup is good.
  logic                      job_push;
  logic                      job_valid;
  logic            [TAG_W:0] job_write_q;
  logic            [TAG_W:0] job_read_q;
  logic                      job_read;
  aes_job_t                  job_word;
  aes_job_t                  job_new;
  record_counter_t           job_counter;
  logic                      job_active_q;
  logic                      job_last;

  assign job_push = lookup_result && lookup_done_ok;
  assign job_new = '{
          tag: fetch_q.tag,
          context_id: fetch_q.context_id,
          slot: keys_rd_result.slot,
          salt: keys_rd_result.salt
      };

  // Every tag has at most one job, so the ring never overflows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_write_q <= '0;
      job_read_q  <= '0;
    end else begin
      if (job_push) begin
        job_write_q <= job_write_q + 1'b1;
      end
      if (job_read) begin
        job_read_q <= job_read_q + 1'b1;
      end
    end
  end

  assign job_valid = job_write_q != job_read_q;

  gva_ram_1r1w #(
      .WIDTH($bits(aes_job_t)),
      .DEPTH(NUM_TAGS),
      .MACRO("fakeregfile_32x46")
  ) u_job_words (
      .clk         (clk),
      .write_enable(job_push),
      .write_addr  (job_write_q[TAG_W-1:0]),
      .write_data  (job_new),
      .read_enable (job_read),
      .read_addr   (job_read_q[TAG_W-1:0]),
      .read_data   (job_word)
  );

  gva_ram_1r1w #(
      .WIDTH(RECORD_COUNTER_W),
      .DEPTH(NUM_TAGS),
      .MACRO("fakeregfile_32x46")
  ) u_job_counters (
      .clk         (clk),
      .write_enable(fetch_counter_line_q),
      .write_addr  (job_write_q[TAG_W-1:0]),
      .write_data  (meta_read_data[RECORD_COUNTER_W-1:0]),
      .read_enable (job_read),
      .read_addr   (job_read_q[TAG_W-1:0]),
      .read_data   (job_counter)
  );

  // Issue J0, then the keystream blocks with block counters 2 to LINES + 1
  logic [AES_INDEX_W-1:0] issue_index_q;
  logic                   issue_fire;

  assign rd_aes_req_valid = job_active_q;
  assign rd_aes_req = '{
          context_id: job_word.context_id,
          slot: job_word.slot,
          block: counter_block(job_word.salt, job_counter, 32'(issue_index_q) + 32'd1),
          tag: 8'((1 << AES_TAG_READ) | int'(job_word.tag))
      };
  assign issue_fire = rd_aes_req_valid && aes_rd_req_ready;
  assign job_last = issue_fire && (issue_index_q == AES_INDEX_W'(RECORD_AES_BLOCKS - 1));

  // Read the next job's fields as the last block of the current one goes
  assign job_read = job_valid && (!job_active_q || job_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q <= 1'b0;
    end else if (job_read) begin
      job_active_q <= 1'b1;
    end else if (job_last) begin
      job_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_index_q <= '0;
    end else if (job_last) begin
      issue_index_q <= '0;
    end else if (issue_fire) begin
      issue_index_q <= issue_index_q + 1'b1;
    end
  end

  // Responses come back in issue order, so one count places them
  logic [AES_INDEX_W-1:0] response_index_q;
  logic                   response_j0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_index_q <= '0;
    end else if (aes_rd_rsp_valid) begin
      response_index_q <= response_last_valid ? '0 : response_index_q + 1'b1;
    end
  end

  // Keep the tag of the record between its J0 and its last block
  logic [TAG_W-1:0] response_open_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_open_tag_q <= '0;
    end else if (ekj0_write_valid) begin
      response_open_tag_q <= response_tag;
    end
  end

  assign response_open = response_index_q != '0;
  assign response_open_tag = response_open_tag_q;

  assign response_j0 = (response_index_q == '0);
  assign response_tag = aes_rd_rsp.tag[TAG_W-1:0];
  assign ekj0_write_valid = aes_rd_rsp_valid && response_j0;
  assign ekj0_write_tag = response_tag;
  assign ekj0_write_data = aes_rd_rsp.block;
  assign keystream_write_valid = aes_rd_rsp_valid && !response_j0;
  assign keystream_write_addr = {response_tag, LINE_W'(response_index_q - AES_INDEX_W'(1))};
  assign keystream_write_data = block_to_beat(aes_rd_rsp.block);
  assign response_bad_valid = aes_rd_rsp_valid && !aes_rd_rsp.slot_valid;
  assign response_last_valid = aes_rd_rsp_valid &&
      (response_index_q == AES_INDEX_W'(RECORD_AES_BLOCKS - 1));

  // Unused result fields, upper tag bits and queue flags
  logic unused_signals;
  assign unused_signals = ^{
    keys_rd_result.epoch,
    keys_rd_result.counter,
    aes_rd_rsp.tag,
    meta_line.kind,
    meta_line.tag,
    npt_rd_record.tag
  };

endmodule
