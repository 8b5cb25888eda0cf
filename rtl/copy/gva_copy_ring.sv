// Copy engine ring: fetch, descriptor intake, start, retire and stop
module gva_copy_ring
  import gva_pkg::*;
  import gva_copy_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input logic        [ADDR_W-1:2] ring_base,
    input logic        [       3:0] ring_log2,
    input copy_index_t              producer,
    input logic                     enable,
    input logic                     irq_enable,
    input logic                     consumer_write,
    input copy_index_t              consumer_value,
    input logic                     error_clear,
    input logic                     enclave_link_up,
    input logic                     bus_master_enable,

    // State shown in the registers
    output copy_state_e state,
    output copy_cause_e stop_cause,
    output copy_index_t stop_index,
    output copy_index_t consumer,

    // Descriptor fetch
    output logic                       fetch_valid,
    output logic                       fetch_wanted,
    output logic        [  ADDR_W-1:2] fetch_address,
    output logic        [LENGTH_W-1:0] fetch_length_dw,
    output copy_slot_t                 fetch_slot,
    input  logic                       fetch_ready,
    input  logic                       fetch_start_valid,
    input  copy_slot_t                 fetch_start_slot,
    input  logic                       fetch_beat_valid,
    input  logic        [  DATA_W-1:0] fetch_beat_data,
    input  logic                       fetch_beat_eop,
    input  logic                       fetch_error_valid,
    input  copy_cause_e                fetch_error_cause,
    input  copy_slot_t                 fetch_error_slot,

    // Descriptor addresses toward the RAMs
    output logic                    issue_ram_write,
    output copy_slot_t              issue_ram_slot,
    output logic       [ADDR_W-1:0] issue_ram_data,
    output logic                    path_ram_write,
    output copy_slot_t              path_ram_slot,
    output logic       [ADDR_W-1:0] path_ram_data,

    // Fields of the fetched descriptors
    output copy_records_t                           slot_length    [COPY_SLOTS],
    output logic          [COPY_PAGE_RECORDS_W-1:0] slot_page_start[COPY_SLOTS],

    // Progress of the slots
    input copy_slot_view_t slot_view       [COPY_SLOTS],
    input logic            slot_idle       [COPY_SLOTS],
    input copy_cause_e     slot_fail_cause [COPY_SLOTS],
    input copy_records_t   slot_fail_record[COPY_SLOTS],
    input logic            fail_seen,

    // Request issue
    output logic                 issue_go,
    output copy_slot_t           issue_slot,
    output copy_tag_kind_e       issue_kind,
    input  logic                 issue_busy,
    input  logic                 issue_fire,
    input  logic           [4:0] issue_count,
    output copy_account_t        start_account,

    // Status write and retire
    output logic                           status_valid,
    output logic              [ADDR_W-1:2] status_address,
    output copy_status_word_t              status_data,
    input  logic                           status_ready,
    input  logic                           status_done,
    output logic                           retire_valid,
    output copy_slot_t                     retire_slot,
    output logic                           flush,

    // Events and interrupt
    output logic descriptor_failed,
    output logic irq
);

  copy_index_t                              consumer_q;
  copy_index_t                              fetch_q;
  copy_index_t                              issue_q;
  copy_slot_t                               intake_slot_q;
  logic                                     intake_half_q;
  logic           [                    2:0] fetch_pending_q;
  logic                                     fetch_busy;
  logic                                     fetch_done;
  copy_slot_t                               fetch_slot_q;
  copy_index_t                              fetch_error_index;
  logic                                     fetch_error_first;
  logic                                     fetch_valid_q;
  logic           [                    3:0] fetch_count_q;
  logic                                     stopping_q;
  logic                                     stopped_q;
  logic                                     link_stop_q;
  logic                                     own_found_q;
  copy_cause_e                              external_cause_q;
  copy_index_t                              external_index_q;
  copy_cause_e                              stop_cause_q;
  copy_index_t                              stop_index_q;
  logic                                     last_fill_q;
  logic                                     irq_q;
  logic                                     status_sent_q;
  logic                                     failed_q;
  logic           [         COPY_SLOTS-1:0] loaded_q;
  logic           [         COPY_SLOTS-1:0] started_q;
  logic           [         COPY_SLOTS-1:0] finished_q;
  logic           [         COPY_SLOTS-1:0] bad_q;
  logic           [         COPY_SLOTS-1:0] irq_flag_q;
  logic           [         COPY_SLOTS-1:0] fill_q;
  copy_records_t                            length_q          [COPY_SLOTS];
  logic           [COPY_PAGE_RECORDS_W-1:0] page_start_q      [COPY_SLOTS];

  copy_index_t                              in_flight;
  copy_index_t                              pending;
  copy_index_t                              ahead;
  copy_index_t                              ring_mask;
  copy_index_t                              ring_position;
  copy_index_t                              to_ring_end;
  copy_index_t                              to_line_end;
  copy_index_t                              fetch_count;
  logic                                     fetch_allowed;
  logic                                     producer_bad;
  logic                                     fetch_fire;
  copy_slot_t                               intake_slot;
  logic                                     first_half_bad;
  logic                                     second_half_bad;
  logic                                     range_carry;
  copy_records_t                            range_low;
  logic                                     range_over;
  // Only the half of the descriptor in the current beat is read
  /* verilator lint_off UNUSEDSIGNAL */
  copy_desc_mem_t                           intake_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  copy_slot_t                               head_slot;
  logic                                     head_in_flight;
  logic                                     head_ready;
  copy_cause_e                              head_cause;
  copy_records_t                            head_records;
  logic                                     status_fire;
  logic                                     all_idle;
  logic                                     issue_slot_ready;
  logic                                     stop_start;
  logic                                     stop_end;
  logic                                     link_stop_start;
  logic                                     issue_finished;

  // Descriptors in flight and pending
  assign in_flight = fetch_q - consumer_q;
  assign pending = producer - consumer_q;
  assign ahead = producer - fetch_q;
  assign ring_mask = copy_index_t'((1 << ring_log2) - 1);
  assign ring_position = fetch_q & ring_mask;
  assign to_ring_end = (ring_mask - ring_position) + 1'b1;
  assign to_line_end = copy_index_t'(8) - copy_index_t'(fetch_q[2:0]);

  // Fetch at most four, never past the ring end, the producer or a 256-byte line
  always_comb begin
    fetch_count = copy_index_t'(COPY_FETCH_MAX) - in_flight;
    if (ahead < fetch_count) begin
      fetch_count = ahead;
    end
    if (to_ring_end < fetch_count) begin
      fetch_count = to_ring_end;
    end
    if (to_line_end < fetch_count) begin
      fetch_count = to_line_end;
    end
  end
  assign fetch_busy = (fetch_pending_q != '0);
  assign fetch_done = (fetch_beat_valid && fetch_beat_eop) || fetch_error_valid;
  assign fetch_allowed = enable && !stopping_q && !stopped_q && bus_master_enable &&
      enclave_link_up && (fetch_q != producer) && !fetch_valid_q &&
      (in_flight < copy_index_t'(COPY_FETCH_MAX));
  assign producer_bad = fetch_allowed && (pending > (copy_index_t'(1) << ring_log2));
  assign fetch_fire = fetch_valid_q && fetch_ready;
  assign fetch_wanted = fetch_allowed;
  assign fetch_slot = fetch_slot_q;

  // A failed fetch counts when it is earlier in the ring than any failure seen
  assign fetch_error_index = consumer_q +
      copy_index_t'(copy_slot_t'(fetch_error_slot - consumer_q[COPY_SLOT_W-1:0]));
  assign fetch_error_first = !stopping_q || (external_cause_q == COPY_CAUSE_CANCELLED) ||
      ((fetch_error_index - consumer_q) < (external_index_q - consumer_q));

  // Head of the ring and its status word
  assign head_slot = consumer_q[COPY_SLOT_W-1:0];
  assign head_in_flight = (in_flight != '0);
  assign head_ready = head_in_flight && started_q[head_slot] && slot_idle[head_slot] &&
      (finished_q[head_slot] || stopping_q) && !link_stop_q && bus_master_enable &&
      enclave_link_up && !(issue_busy && (issue_slot == head_slot));
  // Every descriptor after the stop's failing one is cancelled, even one with a failure of its own
  always_comb begin
    head_cause   = slot_fail_cause[head_slot];
    head_records = slot_view[head_slot].issued;
    if (slot_fail_cause[head_slot] != COPY_CAUSE_NONE) begin
      head_records = slot_fail_record[head_slot];
    end
    if (own_found_q || ((slot_fail_cause[head_slot] == COPY_CAUSE_NONE) &&
                        (slot_view[head_slot].issued != length_q[head_slot]))) begin
      head_cause = COPY_CAUSE_CANCELLED;
    end
  end
  assign status_valid = head_ready && !status_sent_q;
  assign status_address = ring_base | ((ADDR_W - 2)'(consumer_q & ring_mask) << ($clog2(
      COPY_DESC_BYTES
  ) - 2)) | (ADDR_W - 2)'(COPY_STATUS_DW);
  assign status_data = '{
          records_done: head_records,
          reserved_hi: '0,
          cause: head_cause,
          reserved_lo: '0,
          done: 1'b1
      };
  assign status_fire = status_done;
  assign retire_valid = status_fire;
  assign retire_slot = head_slot;

  // Stop when a failure is seen, and end the stop once every started descriptor has retired
  always_comb begin
    all_idle = !fetch_busy && !fetch_valid_q && !issue_busy && !status_sent_q;
    for (int slot = 0; slot < COPY_SLOTS; slot++) begin
      all_idle = all_idle && slot_idle[slot];
    end
  end
  assign link_stop_start = !enclave_link_up && !stopped_q && !link_stop_q &&
      ((in_flight != '0) || fetch_busy || fetch_valid_q);
  assign stop_start = !stopping_q && !stopped_q &&
      (fail_seen || fetch_error_valid || producer_bad || start_account.valid || link_stop_start);
  assign stop_end = stopping_q && all_idle &&
      (link_stop_q || !head_in_flight || !started_q[head_slot]);
  assign flush = stop_end || consumer_write;

  // Start the descriptor at the issue index
  assign issue_slot = issue_q[COPY_SLOT_W-1:0];
  assign issue_slot_ready = (issue_q != fetch_q) && loaded_q[issue_slot] && !finished_q[issue_slot];
  always_comb begin
    start_account = '0;
    start_account.valid = issue_slot_ready && !started_q[issue_slot] && bad_q[issue_slot] &&
        !stopping_q && !stopped_q;
    start_account.slot = issue_slot;
    start_account.fail = 1'b1;
    start_account.cause = COPY_CAUSE_FORMAT;
  end
  assign issue_kind = fill_q[issue_slot] ? COPY_TAG_FILL : COPY_TAG_SPILL;
  always_comb begin
    issue_go = issue_slot_ready && !bad_q[issue_slot] && !stopping_q && !stopped_q &&
        bus_master_enable && enclave_link_up;
    if (!started_q[issue_slot] && (fill_q[issue_slot] != last_fill_q)) begin
      for (int slot = 0; slot < COPY_SLOTS; slot++) begin
        issue_go = issue_go && slot_idle[slot];
      end
    end
  end
  assign issue_finished = issue_fire &&
      ((slot_view[issue_slot].issued + copy_records_t'(issue_count)) == length_q[issue_slot]);

  // Split the fetched beats into descriptor halves
  assign intake_slot = intake_slot_q;
  assign intake_desc = copy_desc_mem_t'({fetch_beat_data, fetch_beat_data});
  assign first_half_bad = (intake_desc.reserved0_lo != '0) || (intake_desc.reserved0_hi != '0) ||
      (intake_desc.length == '0) || (intake_desc.reserved1 != '0) ||
      (intake_desc.enclave_address[7:0] != '0) ||
      ((intake_desc.operation != COPY_OP_SPILL) && (intake_desc.operation != COPY_OP_FILL)) ||
      range_over;

  // The range passes 2^64 only if the length's carry runs through all-ones upper bits
  assign {range_carry, range_low} = {1'b0, intake_desc.enclave_address[RECORD_OFFSET_W-1:8]} +
      17'(intake_desc.length);
  assign range_over = range_carry && (range_low != '0) &&
      (&intake_desc.enclave_address[ADDR_W-1:RECORD_OFFSET_W]);
  assign second_half_bad = (fetch_beat_data[7:0] != '0) || (fetch_beat_data[127:96] != '0);

  // Write the addresses into the RAM that each path reads
  assign issue_ram_slot = intake_slot;
  assign path_ram_slot = intake_slot;
  always_comb begin
    issue_ram_write = 1'b0;
    path_ram_write  = 1'b0;
    issue_ram_data  = intake_desc.enclave_address;
    path_ram_data   = intake_desc.enclave_address;
    if (fetch_beat_valid && !intake_half_q) begin
      issue_ram_write = (intake_desc.operation != COPY_OP_FILL);
      path_ram_write  = (intake_desc.operation == COPY_OP_FILL);
    end else if (fetch_beat_valid) begin
      issue_ram_data  = fetch_beat_data[63:0];
      path_ram_data   = fetch_beat_data[63:0];
      issue_ram_write = fill_q[intake_slot];
      path_ram_write  = !fill_q[intake_slot];
    end
  end

  // Fetch, intake and ring indices
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      consumer_q      <= '0;
      fetch_q         <= '0;
      issue_q         <= '0;
      intake_slot_q   <= '0;
      intake_half_q   <= 1'b0;
      fetch_pending_q <= '0;
      fetch_slot_q    <= '0;
      fetch_valid_q   <= 1'b0;
      fetch_count_q   <= '0;
      last_fill_q     <= 1'b0;
      fill_q          <= '0;
      loaded_q        <= '0;
      started_q       <= '0;
      finished_q      <= '0;
      bad_q           <= '0;
      irq_flag_q      <= '0;
    end else begin
      if (fetch_allowed && !producer_bad && !link_stop_start) begin
        fetch_valid_q <= 1'b1;
        fetch_count_q <= fetch_count[3:0];
        fetch_slot_q  <= fetch_q[COPY_SLOT_W-1:0];
      end else if (fetch_fire) begin
        fetch_valid_q <= 1'b0;
        fetch_q       <= fetch_q + copy_index_t'(fetch_count_q);
      end
      fetch_pending_q <= fetch_pending_q + 3'(fetch_fire) - 3'(fetch_done);

      // Descriptors of a fetch land in consecutive slots from the one its tag names
      if (fetch_start_valid) begin
        intake_slot_q <= fetch_start_slot;
        intake_half_q <= 1'b0;
      end

      // Take the descriptor halves
      if (fetch_beat_valid) begin
        intake_half_q <= !intake_half_q;
        if (!intake_half_q) begin
          fill_q[intake_slot]     <= (intake_desc.operation == COPY_OP_FILL);
          irq_flag_q[intake_slot] <= intake_desc.irq_flag;
          length_q[intake_slot]   <= intake_desc.length;
          bad_q[intake_slot]      <= first_half_bad;
        end else begin
          page_start_q[intake_slot] <= fetch_beat_data[11:8];
          bad_q[intake_slot]        <= bad_q[intake_slot] || second_half_bad;
          loaded_q[intake_slot]     <= 1'b1;
          intake_slot_q             <= intake_slot_q + 1'b1;
        end
      end

      // Start and finish descriptors in ring order
      if (start_account.valid) begin
        started_q[issue_slot]  <= 1'b1;
        finished_q[issue_slot] <= 1'b1;
        issue_q                <= issue_q + 1'b1;
      end else if (issue_fire) begin
        started_q[issue_slot] <= 1'b1;
        last_fill_q           <= fill_q[issue_slot];
        if (issue_finished) begin
          finished_q[issue_slot] <= 1'b1;
          issue_q                <= issue_q + 1'b1;
        end
      end

      // Retire the head
      if (status_fire) begin
        consumer_q            <= consumer_q + 1'b1;
        loaded_q[head_slot]   <= 1'b0;
        started_q[head_slot]  <= 1'b0;
        finished_q[head_slot] <= 1'b0;
      end

      // Drop what never started
      if (stop_end) begin
        fetch_q    <= consumer_q;
        issue_q    <= consumer_q;
        loaded_q   <= '0;
        started_q  <= '0;
        finished_q <= '0;
      end
      if (consumer_write) begin
        consumer_q <= consumer_value;
        fetch_q    <= consumer_value;
        issue_q    <= consumer_value;
        loaded_q   <= '0;
        started_q  <= '0;
        finished_q <= '0;
      end
    end
  end

  assign fetch_valid = fetch_valid_q;
  // The fetch index and the ring base hold while a fetch waits
  assign fetch_address = ring_base | ((ADDR_W - 2)'(ring_position) << ($clog2(
      COPY_DESC_BYTES
  ) - 2));
  assign fetch_length_dw = LENGTH_W'({fetch_count_q, 3'b000});

  // Stop state and the first failure in ring order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopping_q       <= 1'b0;
      stopped_q        <= 1'b0;
      link_stop_q      <= 1'b0;
      own_found_q      <= 1'b0;
      external_cause_q <= COPY_CAUSE_NONE;
      external_index_q <= '0;
      stop_cause_q     <= COPY_CAUSE_NONE;
      stop_index_q     <= '0;
    end else begin
      if (stop_start) begin
        stopping_q       <= 1'b1;
        own_found_q      <= 1'b0;
        external_cause_q <= COPY_CAUSE_CANCELLED;
        external_index_q <= consumer_q;
      end
      if (fetch_error_valid && fetch_error_first) begin
        external_cause_q <= fetch_error_cause;
        external_index_q <= fetch_error_index;
      end else if (producer_bad && !stopping_q) begin
        external_cause_q <= COPY_CAUSE_FORMAT;
        external_index_q <= consumer_q;
      end
      if (link_stop_start || (!enclave_link_up && stopping_q)) begin
        link_stop_q <= 1'b1;
      end
      if (status_fire && stopping_q && !own_found_q &&
          (slot_fail_cause[head_slot] != COPY_CAUSE_NONE)) begin
        own_found_q  <= 1'b1;
        stop_cause_q <= slot_fail_cause[head_slot];
        stop_index_q <= consumer_q;
      end
      // Forget the stop's own failure, so that the next run writes its statuses afresh
      if (stop_end) begin
        stopping_q  <= 1'b0;
        stopped_q   <= 1'b1;
        link_stop_q <= 1'b0;
        own_found_q <= 1'b0;
        if (link_stop_q) begin
          stop_cause_q <= COPY_CAUSE_LINK_DOWN;
          stop_index_q <= consumer_q;
        end else if (!own_found_q) begin
          stop_cause_q <= external_cause_q;
          stop_index_q <= external_index_q;
        end
      end
      if (error_clear) begin
        stopped_q    <= 1'b0;
        stop_cause_q <= COPY_CAUSE_NONE;
      end
    end
  end

  // Hold the head from the status write's hand-over until it enters tx_order(E) P
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_sent_q <= 1'b0;
    end else if (status_valid && status_ready) begin
      status_sent_q <= 1'b1;
    end else if (status_done) begin
      status_sent_q <= 1'b0;
    end
  end

  // Interrupt and failed-descriptor event after the status write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q    <= 1'b0;
      failed_q <= 1'b0;
    end else begin
      irq_q <= irq_enable && ((status_fire && irq_flag_q[head_slot]) || stop_end);
      failed_q <= status_fire && (head_cause != COPY_CAUSE_NONE);
    end
  end

  assign irq = irq_q;
  assign descriptor_failed = failed_q;

  // State in the status register
  always_comb begin
    if (stopped_q) begin
      state = COPY_STATE_STOPPED;
    end else if (stopping_q) begin
      state = COPY_STATE_STOPPING;
    end else if ((in_flight != '0) || fetch_busy || fetch_valid_q) begin
      state = COPY_STATE_RUNNING;
    end else begin
      state = COPY_STATE_IDLE;
    end
  end

  assign stop_cause = stop_cause_q;
  assign stop_index = stop_index_q;
  assign consumer   = consumer_q;

  for (genvar slot = 0; slot < COPY_SLOTS; slot++) begin : gen_fields
    assign slot_length[slot] = length_q[slot];
    assign slot_page_start[slot] = page_start_q[slot];
  end

endmodule
