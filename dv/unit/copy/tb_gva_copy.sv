// Copy engine unit testbench

module tb_gva_copy;
  import gva_pkg::*;
  import gva_seal_pkg::*;
  import gva_copy_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned TestCycles = 60000;
  localparam logic [63:0] RingBase = 64'h0000_0001_0000_0000;
  localparam logic [63:0] SourceBase = 64'h0000_0002_0000_0000;
  localparam logic [63:0] WindowBase = 64'h0000_0000_0010_0000;

  // Error kinds that the models inject
  typedef enum int {
    FAULT_NONE,
    FAULT_TIMEOUT,
    FAULT_UR,
    FAULT_POISON,
    FAULT_REFUSE,
    FAULT_NO_KEY,
    FAULT_FLUSH,
    FAULT_ABORT
  } fault_e;

  // Completion or report waiting for its time
  typedef struct {
    int          due;
    logic [63:0] address;
    int          bytes;
    int          byte_count;
    copy_tag_t   tag;
    cpl_status_e status;
    logic        bcm;
    logic        poisoned;
  } completion_t;

  typedef struct {
    int            due;
    copy_tag_t     tag;
    int            kind;
    copy_outcome_e outcome;
    verdict_e      verdict;
    logic          flag;
  } report_t;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  int                              cycle = 0;
  int                              passed = 0;
  int                              failed = 0;

  // Ports of the engine
  logic                            svc_copy_valid = 1'b0;
  gva_sec_req_t                    svc_copy_req = '0;
  logic                            copy_svc_rsp_valid;
  logic             [        31:0] copy_svc_rdata;
  gva_link_status_t                ectl_copy_status;
  logic                            hctl_copy_link_up = 1'b1;
  pnum_t                           rxp_copy_pnum = '0;
  logic                            copy_rxp_valid;
  gva_beat_t                       copy_rxp_beat;
  logic                            rxp_copy_ready = 1'b0;
  logic                            rxp_copy_refuse_valid = 1'b0;
  copy_tag_t                       rxp_copy_refuse_tag = '0;
  verdict_e                        rxp_copy_refuse_verdict = VERDICT_FORWARD;
  logic                            rxp_copy_refuse_write = 1'b0;
  logic                            copy_npt_valid;
  gva_desc_t                       copy_npt_desc;
  logic                            npt_copy_ready = 1'b0;
  logic                            cpb_copy_valid = 1'b0;
  gva_beat_t                       cpb_copy_beat = '0;
  gva_cpl_desc_t                   cpb_copy_desc = '0;
  logic                            copy_cpb_ready;
  logic                            cpb_copy_fill_valid = 1'b0;
  gva_beat_t                       cpb_copy_fill_beat = '0;
  gva_cpl_desc_t                   cpb_copy_fill_desc = '0;
  logic                            copy_cpb_fill_ready;
  logic                            seal_copy_outcome_valid = 1'b0;
  copy_tag_t                       seal_copy_outcome_tag = '0;
  copy_outcome_e                   seal_copy_outcome = OUTCOME_SEALED;
  logic                            txo_copy_meta_valid = 1'b0;
  copy_tag_t                       txo_copy_meta_tag = '0;
  logic                            txo_copy_meta_flushed = 1'b0;
  logic                            copy_txo_valid;
  gva_beat_t                       copy_txo_beat;
  gva_desc_t                       copy_txo_desc;
  logic                            txo_copy_ready = 1'b0;
  copy_events_t                    copy_svc_events;
  logic                            copy_svc_irq;
  logic             [VECTOR_W-1:0] copy_svc_irq_vector;

  gva_copy dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .svc_copy_valid         (svc_copy_valid),
      .svc_copy_req           (svc_copy_req),
      .copy_svc_rsp_valid     (copy_svc_rsp_valid),
      .copy_svc_rdata         (copy_svc_rdata),
      .ectl_copy_status       (ectl_copy_status),
      .hctl_copy_link_up      (hctl_copy_link_up),
      .rxp_copy_pnum          (rxp_copy_pnum),
      .copy_rxp_valid         (copy_rxp_valid),
      .copy_rxp_beat          (copy_rxp_beat),
      .rxp_copy_ready         (rxp_copy_ready),
      .rxp_copy_refuse_valid  (rxp_copy_refuse_valid),
      .rxp_copy_refuse_tag    (rxp_copy_refuse_tag),
      .rxp_copy_refuse_verdict(rxp_copy_refuse_verdict),
      .rxp_copy_refuse_write  (rxp_copy_refuse_write),
      .copy_npt_valid         (copy_npt_valid),
      .copy_npt_desc          (copy_npt_desc),
      .npt_copy_ready         (npt_copy_ready),
      .cpb_copy_valid         (cpb_copy_valid),
      .cpb_copy_beat          (cpb_copy_beat),
      .cpb_copy_desc          (cpb_copy_desc),
      .copy_cpb_ready         (copy_cpb_ready),
      .cpb_copy_fill_valid    (cpb_copy_fill_valid),
      .cpb_copy_fill_beat     (cpb_copy_fill_beat),
      .cpb_copy_fill_desc     (cpb_copy_fill_desc),
      .copy_cpb_fill_ready    (copy_cpb_fill_ready),
      .seal_copy_outcome_valid(seal_copy_outcome_valid),
      .seal_copy_outcome_tag  (seal_copy_outcome_tag),
      .seal_copy_outcome      (seal_copy_outcome),
      .txo_copy_meta_valid    (txo_copy_meta_valid),
      .txo_copy_meta_tag      (txo_copy_meta_tag),
      .txo_copy_meta_flushed  (txo_copy_meta_flushed),
      .copy_txo_valid         (copy_txo_valid),
      .copy_txo_beat          (copy_txo_beat),
      .copy_txo_desc          (copy_txo_desc),
      .txo_copy_ready         (txo_copy_ready),
      .copy_svc_events        (copy_svc_events),
      .copy_svc_irq           (copy_svc_irq),
      .copy_svc_irq_vector    (copy_svc_irq_vector)
  );

  // Clock and watchdog
  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_gva_copy: watchdog expired at cycle %0d", cycle);
    end
  end

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("tb_gva_copy: FAIL %s (cycle %0d)", what, cycle);
    end
  endfunction

  // Test knobs
  int ready_percent = 100;
  int read_delay_min = 20;
  int read_delay_max = 80;
  int fill_chunk = 256;
  int read_tag_limit = 32;
  int walker_entries = 4;
  bit return_in_order = 1'b0;
  int walker_free[4];
  logic enclave_link_up = 1'b1;
  logic bus_master_enable = 1'b1;

  always_comb begin
    ectl_copy_status = '0;
    ectl_copy_status.link_up = enclave_link_up;
    ectl_copy_status.bus_master_enable = bus_master_enable;
    ectl_copy_status.max_payload = SIZE_256;
    ectl_copy_status.max_read_request = SIZE_512;
  end

  // Memories and injected faults
  logic [7:0] enclave_mem[logic [63:0]];
  logic [7:0] window_mem[logic [63:0]];
  fault_e read_fault[logic [63:0]];
  fault_e window_fault[logic [63:0]];
  verdict_e refuse_verdict[logic [63:0]];

  function automatic logic [127:0] read_line(ref logic [7:0] memory[logic [63:0]],
                                             input logic [63:0] address);
    logic [127:0] line;
    for (int index = 0; index < 16; index++) begin
      line[8*index+:8] = memory.exists(address + index) ? memory[address+index] : 8'h00;
    end
    return line;
  endfunction

  function automatic logic [31:0] read_dw(ref logic [7:0] memory[logic [63:0]],
                                          input logic [63:0] address);
    logic [31:0] word;
    for (int index = 0; index < 4; index++) begin
      word[8*index+:8] = memory.exists(address + index) ? memory[address+index] : 8'h00;
    end
    return word;
  endfunction

  // Model state
  completion_t read_queue[$];
  completion_t fill_queue[$];
  report_t refuse_queue[$];
  report_t outcome_queue[$];
  report_t meta_queue[$];
  int read_tags_open[copy_tag_t];
  int spill_open;
  int fill_open;
  int status_writes;
  int irq_count;
  int spilled_count;
  int filled_count;
  int failed_count;
  logic tx_after_link_down;

  function automatic void clear_models();
    read_queue.delete();
    fill_queue.delete();
    refuse_queue.delete();
    outcome_queue.delete();
    meta_queue.delete();
    read_tags_open.delete();
    enclave_mem.delete();
    window_mem.delete();
    read_fault.delete();
    window_fault.delete();
    refuse_verdict.delete();
    spill_open = 0;
    fill_open = 0;
    status_writes = 0;
    irq_count = 0;
    spilled_count = 0;
    filled_count = 0;
    failed_count = 0;
    tx_after_link_down = 1'b0;
    for (int entry = 0; entry < 4; entry++) begin
      walker_free[entry] = 0;
    end
  endfunction

  // Inbound read path: take requests, answer each with one completion of its whole length
  always @(posedge clk) begin

    if (rst_n && copy_npt_valid && npt_copy_ready) begin
      completion_t entry;
      int length;
      length = (copy_npt_desc.hdr.length_dw == '0) ? 1024 : int'(copy_npt_desc.hdr.length_dw);
      check(copy_npt_desc.internal && (copy_npt_desc.hdr.kind == KIND_MRD) && (length <= 64),
            "enclave read is an internal read of at most 256 bytes");
      check((({copy_npt_desc.hdr.address, 2'b00} & 64'hFF) + 64'(4 * length)) <= 64'h100,
            "enclave read stays inside a 256-byte line");
      check(!read_tags_open.exists(copy_npt_desc.hdr.tag), "enclave read tag is unique");
      read_tags_open[copy_npt_desc.hdr.tag] = 1;
      entry.due = cycle + $urandom_range(read_delay_max, read_delay_min);
      entry.address = {copy_npt_desc.hdr.address, 2'b00};
      entry.bytes = 4 * length;
      entry.byte_count = entry.bytes;
      entry.tag = copy_npt_desc.hdr.tag;
      entry.status = CPL_SC;
      entry.bcm = 1'b0;
      entry.poisoned = 1'b0;
      if (entry.tag[7:6] == 2'(COPY_TAG_SPILL)) begin
        check(fill_open == 0, "spill read waits for every fill request to end");
        spill_open++;
      end
      if (read_fault.exists(entry.address)) begin
        case (read_fault[entry.address])
          FAULT_TIMEOUT: begin
            entry.status = CPL_CA;
            entry.bcm = 1'b1;
          end
          FAULT_UR: entry.status = CPL_UR;
          FAULT_POISON: entry.poisoned = 1'b1;
          default: ;
        endcase
      end
      read_queue.push_back(entry);
    end
    npt_copy_ready <= ($urandom_range(
        99, 0
    ) < ready_percent) && (read_tags_open.size() < read_tag_limit);
  end

  // Return enclave read completions in any order once due
  initial begin
    forever begin
      completion_t entry;
      int pick;
      pick = -1;
      for (int index = 0; index < read_queue.size(); index++) begin
        if ((read_queue[index].due <= cycle || !enclave_link_up) &&
            (pick < 0 || (!return_in_order && $urandom_range(
                1, 0
            ) == 0))) begin
          pick = index;
        end
      end
      if (pick < 0 || !rst_n) begin
        cpb_copy_valid <= 1'b0;
        @(posedge clk);
      end else begin
        bit with_data;
        int beats;
        entry = read_queue[pick];
        read_queue.delete(pick);
        if (!enclave_link_up) begin
          entry.status = CPL_CA;
          entry.bcm = 1'b1;
        end
        with_data = (entry.status == CPL_SC);
        beats = with_data ? entry.bytes / 16 : 0;
        for (int beat = 0; beat <= beats; beat++) begin
          cpb_copy_valid <= 1'b1;
          cpb_copy_beat.sop <= (beat == 0);
          cpb_copy_beat.eop <= (beat == beats);
          cpb_copy_beat.nullify <= 1'b0;
          cpb_copy_beat.data <= (beat == 0) ? 128'h0 : read_line(
              enclave_mem, entry.address + 64'(16 * (beat - 1))
          );
          cpb_copy_desc <= '0;
          cpb_copy_desc.hdr.status <= entry.status;
          cpb_copy_desc.hdr.bcm <= entry.bcm;
          cpb_copy_desc.hdr.poisoned <= entry.poisoned;
          cpb_copy_desc.hdr.with_data <= with_data;
          cpb_copy_desc.hdr.tag <= entry.tag;
          cpb_copy_desc.hdr.byte_count <= BYTE_COUNT_W'(entry.bytes);
          cpb_copy_desc.hdr.length_dw <= with_data ? LENGTH_W'(entry.bytes / 4) : '0;
          cpb_copy_desc.hdr.lower_addr <= entry.address[6:0];
          do @(posedge clk); while (!copy_cpb_ready);
          if (entry.status != CPL_SC || entry.poisoned) begin
            if (entry.tag[7:6] == 2'(COPY_TAG_SPILL)) begin
              spill_open--;
            end
          end
        end
        read_tags_open.delete(entry.tag);
      end
    end
  end

  // rx_parse(E): spill writes to the window, fill reads of the window
  logic [127:0] rxp_beats[$];
  always @(posedge clk) begin
    rxp_copy_ready <= ($urandom_range(99, 0) < ready_percent);
    if (rst_n && copy_rxp_valid && rxp_copy_ready) begin
      if (copy_rxp_beat.sop) begin
        rxp_beats.delete();
      end
      rxp_beats.push_back(copy_rxp_beat.data);
      if (copy_rxp_beat.eop) begin
        take_internal_tlp();
      end
    end
  end

  task automatic take_internal_tlp();
    logic [127:0] header;
    logic [63:0] address;
    int length;
    copy_tag_t tag;
    bit write;
    report_t report;
    header = rxp_beats[0];
    write  = (header[31:24] == FMT_TYPE_MWR64);
    check(write || (header[31:24] == FMT_TYPE_MRD64), "internal TLP is an MWr64 or MRd64");
    address = {header[95:64], header[127:98], 2'b00};
    length = (header[9:0] == '0) ? 1024 : int'(header[9:0]);
    tag = header[47:40];
    check(header[63:48] == 16'h0000 && header[39:32] == 8'hFF, "requester 0 and byte enables 0xFF");
    report.due = cycle + $urandom_range(12, 2);
    report.tag = tag;
    if (write) begin
      check(length == 64 && rxp_beats.size() == 17 && address[7:0] == 8'h00,
            "spill write is one record at a record boundary");
      if (refuse_verdict.exists(address)) begin
        report.verdict = refuse_verdict[address];
        report.flag = 1'b1;
        refuse_queue.push_back(report);
        return;
      end
      for (int beat = 0; beat < 16; beat++) begin
        for (int index = 0; index < 16; index++) begin
          window_mem[address+64'(16*beat+index)] = rxp_beats[beat+1][8*index+:8];
        end
      end
      report.outcome = OUTCOME_SEALED;
      if (window_fault.exists(address) && window_fault[address] == FAULT_NO_KEY) begin
        report.outcome = OUTCOME_NO_KEY;
      end
      report.flag = window_fault.exists(address) && window_fault[address] == FAULT_FLUSH;
      outcome_queue.push_back(report);
    end else begin
      int bytes;
      int abort_at;
      int walker;
      int start;
      check(spill_open == 0, "fill read waits for every spill request to end");
      check(rxp_beats.size() == 1, "fill read is one beat");
      check((address[11:0] + 64'(4 * length)) <= 64'h1000,
            "fill read does not cross a 4 KiB boundary of the window");
      bytes = 4 * length;
      if (refuse_verdict.exists(address)) begin
        report.verdict = refuse_verdict[address];
        report.flag = 1'b0;
        refuse_queue.push_back(report);
        return;
      end
      fill_open++;
      walker = 0;
      for (int entry = 1; entry < walker_entries; entry++) begin
        if (walker_free[entry] < walker_free[walker]) begin
          walker = entry;
        end
      end
      start = (walker_free[walker] > cycle) ? walker_free[walker] : cycle;
      start = start + $urandom_range(read_delay_max, read_delay_min);
      abort_at = bytes;
      for (int offset = 0; offset < bytes; offset += 256) begin
        if (abort_at == bytes && window_fault.exists(
                address + 64'(offset)
            ) && window_fault[address+64'(offset)] == FAULT_ABORT) begin
          abort_at = offset;
        end
      end
      for (int offset = 0; offset < abort_at; offset += fill_chunk) begin
        completion_t entry;
        entry.due = start + offset / 16;
        walker_free[walker] = entry.due;
        entry.address = address + 64'(offset);
        entry.bytes = fill_chunk;
        entry.byte_count = bytes - offset;
        entry.tag = tag;
        entry.status = CPL_SC;
        entry.bcm = 1'b0;
        entry.poisoned = 1'b0;
        fill_queue.push_back(entry);
      end
      if (abort_at != bytes) begin
        completion_t entry;
        entry.due = start + abort_at / 16;
        walker_free[walker] = entry.due;
        entry.address = address + 64'(abort_at);
        entry.bytes = 0;
        entry.byte_count = bytes - abort_at;
        entry.tag = tag;
        entry.status = CPL_CA;
        entry.bcm = 1'b1;
        entry.poisoned = 1'b0;
        fill_queue.push_back(entry);
      end
    end
  endtask

  // Refusals, outcomes and metadata reports, at most one of each per cycle
  always @(posedge clk) begin
    rxp_copy_refuse_valid <= 1'b0;
    seal_copy_outcome_valid <= 1'b0;
    txo_copy_meta_valid <= 1'b0;
    if (rst_n && refuse_queue.size() > 0 && refuse_queue[0].due <= cycle) begin
      report_t report;
      report = refuse_queue.pop_front();
      rxp_copy_refuse_valid <= 1'b1;
      rxp_copy_refuse_tag <= report.tag;
      rxp_copy_refuse_verdict <= report.verdict;
      rxp_copy_refuse_write <= report.flag;
      if (report.flag) begin
        spill_open--;
      end
    end
    if (rst_n && outcome_queue.size() > 0 && outcome_queue[0].due <= cycle) begin
      report_t report;
      report = outcome_queue.pop_front();
      seal_copy_outcome_valid <= 1'b1;
      seal_copy_outcome_tag <= report.tag;
      seal_copy_outcome <= report.outcome;
      if (report.outcome == OUTCOME_SEALED) begin
        report.due = cycle + $urandom_range(40, 5);
        meta_queue.push_back(report);
      end else begin
        spill_open--;
      end
    end
    if (rst_n && meta_queue.size() > 0 && meta_queue[0].due <= cycle) begin
      report_t report;
      report = meta_queue.pop_front();
      txo_copy_meta_valid <= 1'b1;
      txo_copy_meta_tag <= report.tag;
      txo_copy_meta_flushed <= report.flag;
      spill_open--;
    end
  end

  // Outbound read path: fill completions in order, split at the chunk size
  initial begin
    forever begin
      if (!rst_n || fill_queue.size() == 0 || fill_queue[0].due > cycle) begin
        cpb_copy_fill_valid <= 1'b0;
        @(posedge clk);
      end else begin
        completion_t entry;
        int beats;
        entry = fill_queue.pop_front();
        beats = entry.bytes / 16;
        for (int beat = 0; beat <= beats; beat++) begin
          cpb_copy_fill_valid <= 1'b1;
          cpb_copy_fill_beat.sop <= (beat == 0);
          cpb_copy_fill_beat.eop <= (beat == beats);
          cpb_copy_fill_beat.nullify <= 1'b0;
          cpb_copy_fill_beat.data <= (beat == 0) ? 128'h0 : read_line(
              window_mem, entry.address + 64'(16 * (beat - 1))
          );
          cpb_copy_fill_desc <= '0;
          cpb_copy_fill_desc.hdr.status <= entry.status;
          cpb_copy_fill_desc.hdr.bcm <= entry.bcm;
          cpb_copy_fill_desc.hdr.with_data <= (entry.bytes != 0);
          cpb_copy_fill_desc.hdr.tag <= entry.tag;
          cpb_copy_fill_desc.hdr.byte_count <= BYTE_COUNT_W'(entry.byte_count);
          cpb_copy_fill_desc.hdr.length_dw <= LENGTH_W'(entry.bytes / 4);
          cpb_copy_fill_desc.hdr.lower_addr <= entry.address[6:0];
          do @(posedge clk); while (!copy_cpb_fill_ready);
          // A fill request ends once its last write enters tx_order(E) P, on its header
          if (beat == 0 && (entry.status != CPL_SC || entry.byte_count == entry.bytes)) begin
            fill_open--;
          end
        end
      end
    end
  end

  // tx_order(E): fill writes into enclave memory and status writes
  logic [127:0] txo_beats[$];
  gva_desc_t txo_desc_held;
  logic [63:0] status_address_log[$];
  logic [31:0] status_word_log[$];
  always @(posedge clk) begin
    txo_copy_ready <= ($urandom_range(99, 0) < ready_percent);
    if (rst_n && copy_txo_valid && txo_copy_ready) begin
      if (copy_txo_beat.sop) begin
        txo_beats.delete();
        txo_desc_held = copy_txo_desc;
        check(
            copy_txo_desc.internal && copy_txo_desc.last && !copy_txo_desc.marker &&
              copy_txo_desc.hdr.kind == KIND_MWR,
            "engine write is an internal last-flagged MWr");
        if (!enclave_link_up) begin
          tx_after_link_down = 1'b1;
        end
      end
      txo_beats.push_back(copy_txo_beat.data);
      if (copy_txo_beat.eop) begin
        logic [63:0] address;
        int length;
        address = {txo_desc_held.hdr.address, 2'b00};
        length  = (txo_desc_held.hdr.length_dw == '0) ? 1024 : int'(txo_desc_held.hdr.length_dw);
        check(txo_beats[0] == copy_header(
              1'b1, txo_desc_held.hdr.address, LENGTH_W'(length), txo_desc_held.hdr.tag),
              "engine write header beat matches its descriptor");
        for (int dw = 0; dw < length; dw++) begin
          int lane;
          lane = (int'(address[3:2]) + dw);
          for (int index = 0; index < 4; index++) begin
            enclave_mem[address+64'(4*dw+index)] = txo_beats[1+lane/4][32*(lane%4)+8*index+:8];
          end
        end
        if (length == 1) begin
          status_writes++;
          status_address_log.push_back(address);
          status_word_log.push_back(read_dw(enclave_mem, address));
        end
      end
    end
  end

  // Events and interrupt
  always @(posedge clk) begin
    if (rst_n) begin
      irq_count += copy_svc_irq;
      spilled_count += copy_svc_events.record_spilled;
      filled_count += copy_svc_events.record_filled;
      failed_count += copy_svc_events.descriptor_failed;
    end
  end

  // Register access
  task automatic reg_access(input logic write, input logic [REG_ADDR_W-1:0] offset,
                            input logic [31:0] data, output logic [31:0] value);
    @(posedge clk);
    svc_copy_valid <= 1'b1;
    svc_copy_req.write <= write;
    svc_copy_req.dw_addr <= offset[REG_ADDR_W-1:2];
    svc_copy_req.byte_enable <= 4'hF;
    svc_copy_req.data <= data;
    @(posedge clk);
    svc_copy_valid <= 1'b0;
    do @(posedge clk); while (!copy_svc_rsp_valid);
    value = copy_svc_rdata;
  endtask

  task automatic reg_write(input logic [REG_ADDR_W-1:0] offset, input logic [31:0] data);
    logic [31:0] unused;
    reg_access(1'b1, offset, data, unused);
  endtask

  task automatic reg_read(input logic [REG_ADDR_W-1:0] offset, output logic [31:0] value);
    reg_access(1'b0, offset, '0, value);
  endtask

  // Descriptor in the ring
  task automatic put_descriptor(input int index, input int ring_size, input logic [31:0] dw0,
                                input logic [63:0] enclave_address,
                                input logic [63:0] window_offset, input logic [31:0] dw1 = '0);
    logic [ 63:0] slot_address;
    logic [255:0] bits;
    slot_address = RingBase + 64'(32 * (index % ring_size));
    bits = {32'h0, 32'h0, window_offset, enclave_address, dw1, dw0};
    for (int index_byte = 0; index_byte < 32; index_byte++) begin
      enclave_mem[slot_address+64'(index_byte)] = bits[8*index_byte+:8];
    end
  endtask

  function automatic logic [31:0] descriptor_status(int index, int ring_size);
    return read_dw(enclave_mem, RingBase + 64'(32 * (index % ring_size) + 24));
  endfunction

  function automatic logic [31:0] op_word(int operation, int records, bit irq);
    return {16'(records), 7'h0, irq, 4'h0, 4'(operation)};
  endfunction

  // Fill a range of a memory with a pattern of its own
  function automatic void fill_pattern(ref logic [7:0] memory[logic [63:0]],
                                       input logic [63:0] address, input int bytes);
    for (int index = 0; index < bytes; index++) begin
      memory[address+64'(index)] = 8'($urandom);
    end
  endfunction

  function automatic bit same_bytes(
      ref logic [7:0] first[logic [63:0]], ref logic [7:0] second[logic [63:0]],
      input logic [63:0] first_address, input logic [63:0] second_address, input int bytes);
    for (int index = 0; index < bytes; index++) begin
      if (!first.exists(
              first_address + 64'(index)
          ) || !second.exists(
              second_address + 64'(index)
          ) || first[first_address+64'(index)] != second[second_address+64'(index)]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Reset the engine and the models
  task automatic reset_all();
    rst_n <= 1'b0;
    enclave_link_up   = 1'b1;
    bus_master_enable = 1'b1;
    repeat (4) @(posedge clk);
    clear_models();
    status_address_log.delete();
    status_word_log.delete();
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // Program the ring and wait until the engine stops moving
  task automatic start_ring(input int ring_log2, input int producer, input bit irq);
    reg_write(OFFSET_COPY_RING_BASE_LO, RingBase[31:0]);
    reg_write(OFFSET_COPY_RING_BASE_HI, RingBase[63:32]);
    reg_write(OFFSET_COPY_RING_SIZE, 32'(ring_log2));
    reg_write(OFFSET_COPY_PRODUCER, 32'(producer));
    reg_write(OFFSET_COPY_CONTROL, {19'h0, 5'd7, 6'h0, irq, 1'b1});
  endtask

  task automatic wait_settled(input string name);
    logic [31:0] status;
    int start;
    start = cycle;
    forever begin
      repeat (50) @(posedge clk);
      reg_read(OFFSET_COPY_STATUS, status);
      if ((status[1:0] == COPY_STATE_IDLE || status[1:0] == COPY_STATE_STOPPED) &&
          read_queue.size() == 0 && fill_queue.size() == 0 && meta_queue.size() == 0 &&
          outcome_queue.size() == 0 && !copy_txo_valid && !copy_rxp_valid) begin
        break;
      end
      if (cycle - start > TestCycles) begin
        check(1'b0, $sformatf("%s settles", name));
        break;
      end
    end
    $display("tb_gva_copy: %s settled at cycle %0d", name, cycle);
  endtask

  // Spill descriptors back to back
  task automatic test_spill(input int descriptors, input int records);
    logic [31:0] value;
    $display("tb_gva_copy: test spill, %0d descriptors of %0d records", descriptors, records);
    reset_all();
    for (int index = 0; index < descriptors; index++) begin
      logic [63:0] source;
      logic [63:0] window;
      source = SourceBase + 64'(index * records * 256);
      window = WindowBase + 64'(index * records * 256);
      fill_pattern(enclave_mem, source, records * 256);
      put_descriptor(index, 16, op_word(1, records, index % 2 == 1), source, window);
    end
    start_ring(4, descriptors, 1'b1);
    wait_settled("spill");
    for (int index = 0; index < descriptors; index++) begin
      logic [63:0] source;
      logic [63:0] window;
      source = SourceBase + 64'(index * records * 256);
      window = WindowBase + 64'(index * records * 256);
      check(same_bytes(enclave_mem, window_mem, source, window, records * 256), $sformatf(
            "spill descriptor %0d records reach the window", index));
      check(descriptor_status(index, 16) == {16'(records), 8'h0, 4'h0, 4'h1}, $sformatf(
            "spill descriptor %0d status", index));
    end
    reg_read(OFFSET_COPY_CONSUMER, value);
    check(value == 32'(descriptors), "consumer reaches the producer");
    reg_read(OFFSET_COPY_STATUS, value);
    check(value == 32'h0, "status is idle with no cause");
    check(spilled_count == descriptors * records, "one spilled event per record");
    check(irq_count == descriptors / 2, "one interrupt per flagged descriptor");
    check(failed_count == 0, "no failed descriptor");
  endtask

  // Fill descriptors, one starting inside a 4 KiB page of the window
  task automatic test_fill(input int descriptors, input int records);
    logic [31:0] value;
    $display("tb_gva_copy: test fill, %0d descriptors of %0d records, chunk %0d", descriptors,
             records, fill_chunk);
    reset_all();
    for (int index = 0; index < descriptors; index++) begin
      logic [63:0] target;
      logic [63:0] window;
      target = SourceBase + 64'(index * records * 256);
      window = WindowBase + 64'(index * 8192 + (index % 3) * 768);
      fill_pattern(window_mem, window, records * 256);
      put_descriptor(index, 16, op_word(2, records, 1'b0), target, window);
    end
    start_ring(4, descriptors, 1'b0);
    wait_settled("fill");
    for (int index = 0; index < descriptors; index++) begin
      logic [63:0] target;
      logic [63:0] window;
      target = SourceBase + 64'(index * records * 256);
      window = WindowBase + 64'(index * 8192 + (index % 3) * 768);
      check(same_bytes(window_mem, enclave_mem, window, target, records * 256), $sformatf(
            "fill descriptor %0d records reach enclave memory", index));
      check(descriptor_status(index, 16) == {16'(records), 8'h0, 4'h0, 4'h1}, $sformatf(
            "fill descriptor %0d status", index));
    end
    reg_read(OFFSET_COPY_CONSUMER, value);
    check(value == 32'(descriptors), "consumer reaches the producer");
    check(filled_count == descriptors * records, "one filled event per record");
  endtask

  // One fill descriptor of more reads than a slot has tags, so that each tag is reused
  task automatic test_fill_tag_reuse(input int reads);
    logic [31:0] value;
    int records;
    records = 16 * reads;
    $display("tb_gva_copy: test fill tag reuse, %0d reads of 4 KiB in one descriptor", reads);
    reset_all();
    fill_pattern(window_mem, WindowBase, records * 256);
    put_descriptor(0, 16, op_word(2, records, 1'b0), SourceBase, WindowBase);
    start_ring(4, 1, 1'b0);
    wait_settled("fill tag reuse");
    for (int read = 0; read < reads; read++) begin
      check(same_bytes(
            window_mem,
            enclave_mem,
            WindowBase + 64'(read * 4096),
            SourceBase + 64'(read * 4096),
            4096
            ), $sformatf("fill tag reuse read %0d reaches enclave memory", read));
    end
    check(descriptor_status(0, 16) == {16'(records), 8'h0, 4'h0, 4'h1}, "fill tag reuse status");
    reg_read(OFFSET_COPY_CONSUMER, value);
    check(value == 32'd1, "fill tag reuse consumer reaches the producer");
    check(filled_count == records, "fill tag reuse one filled event per record");
  endtask

  // Spill and fill alternating, across the ring's end
  task automatic test_mixed();
    logic [31:0] value;
    int first;
    $display("tb_gva_copy: test mixed operations across the ring end");
    reset_all();
    first = 12;
    reg_write(OFFSET_COPY_CONSUMER, 32'(first));
    for (int index = first; index < first + 8; index++) begin
      logic [63:0] memory;
      logic [63:0] window;
      memory = SourceBase + 64'(index * 4096);
      window = WindowBase + 64'(index * 4096);
      if (index % 2 == 0) begin
        fill_pattern(enclave_mem, memory, 6 * 256);
        put_descriptor(index, 16, op_word(1, 6, 1'b0), memory, window);
      end else begin
        fill_pattern(window_mem, window, 6 * 256);
        put_descriptor(index, 16, op_word(2, 6, 1'b0), memory, window);
      end
    end
    start_ring(4, first + 8, 1'b0);
    wait_settled("mixed");
    for (int index = first; index < first + 8; index++) begin
      logic [63:0] memory;
      logic [63:0] window;
      memory = SourceBase + 64'(index * 4096);
      window = WindowBase + 64'(index * 4096);
      check(same_bytes(enclave_mem, window_mem, memory, window, 6 * 256), $sformatf(
            "mixed descriptor %0d data", index));
      check(descriptor_status(index, 16) == {16'd6, 8'h0, 4'h0, 4'h1}, $sformatf(
            "mixed descriptor %0d status", index));
    end
    reg_read(OFFSET_COPY_CONSUMER, value);
    check(value == 32'(first + 8), "consumer passes the ring end");
  endtask

  // An error in descriptor 1 at one record, with the cause each fault must give
  task automatic test_error(input string name, input int operation, input fault_e fault,
                            input int bad_record, input copy_cause_e cause);
    logic [31:0] value;
    logic [31:0] status;
    int records;
    $display("tb_gva_copy: test error %s", name);
    reset_all();
    records = 8;
    for (int index = 0; index < 3; index++) begin
      logic [63:0] memory;
      logic [63:0] window;
      memory = SourceBase + 64'(index * 4096);
      window = WindowBase + 64'(index * 4096);
      fill_pattern(enclave_mem, memory, records * 256);
      fill_pattern(window_mem, window, records * 256);
      put_descriptor(index, 16, op_word(operation, records, 1'b0), memory, window);
      if (index == 1) begin
        case (fault)
          FAULT_TIMEOUT, FAULT_UR, FAULT_POISON: read_fault[memory+64'(bad_record*256)] = fault;
          FAULT_REFUSE:
          refuse_verdict[window+64'((operation==1)?bad_record*256 : 0)] = VERDICT_SEGMENT_MISS;
          default: window_fault[window+64'(bad_record*256)] = fault;
        endcase
      end
    end
    start_ring(4, 3, 1'b1);
    wait_settled(name);
    reg_read(OFFSET_COPY_STATUS, status);
    check(status == {16'd1, 8'h0, 4'(cause), 4'(COPY_STATE_STOPPED)}, $sformatf(
          "%s: stopped with cause %0d at descriptor 1 (status %h)", name, cause, status));
    check(descriptor_status(0, 16) == {16'(records), 8'h0, 4'h0, 4'h1}, $sformatf(
          "%s: earlier descriptor completes", name));
    check(descriptor_status(1, 16) == {16'(bad_record), 8'h0, 4'(cause), 4'h1}, $sformatf(
          "%s: failing descriptor status %h", name, descriptor_status(1, 16)));
    value = descriptor_status(2, 16);
    check(
        value == 32'h0 || (value[7:0] == {4'(COPY_CAUSE_CANCELLED), 4'h1} &&
                             value[31:16] <= 16'(records)),
        $sformatf("%s: later descriptor untouched or cancelled (%h)", name, value));
    reg_read(OFFSET_COPY_CONSUMER, value);
    check(value == ((descriptor_status(2, 16) == 32'h0) ? 32'd2 : 32'd3), $sformatf(
          "%s: consumer passes every started descriptor", name));
    check(irq_count >= 1, $sformatf("%s: stop raises the interrupt", name));
    check(failed_count == ((descriptor_status(2, 16) == 32'h0) ? 1 : 2), $sformatf(
          "%s: failed descriptors counted", name));
    reg_write(OFFSET_COPY_ERROR_CLEAR, 32'h1);
    reg_read(OFFSET_COPY_STATUS, status);
    check(status[7:0] == 8'h00, $sformatf("%s: error clear returns to idle", name));
  endtask

  // A descriptor that breaks the format rules
  task automatic test_format();
    logic [31:0] status;
    $display("tb_gva_copy: test format error");
    reset_all();
    fill_pattern(enclave_mem, SourceBase, 4 * 256);
    put_descriptor(0, 16, op_word(1, 4, 1'b0), SourceBase, WindowBase);
    put_descriptor(1, 16, op_word(1, 4, 1'b0), SourceBase + 64'h80, WindowBase + 64'h1000);
    start_ring(4, 2, 1'b0);
    wait_settled("format");
    reg_read(OFFSET_COPY_STATUS, status);
    check(status == {16'd1, 8'h0, 4'(COPY_CAUSE_FORMAT), 4'(COPY_STATE_STOPPED)}, $sformatf(
          "format: stopped at descriptor 1 (%h)", status));
    check(descriptor_status(1, 16) == {16'd0, 8'h0, 4'(COPY_CAUSE_FORMAT), 4'h1},
          "format: status with no record done");
    check(descriptor_status(0, 16) == {16'd4, 8'h0, 4'h0, 4'h1}, "format: earlier descriptor done");
  endtask

  // Enclave link down with spill reads in flight
  task automatic test_link_down();
    logic [31:0] status;
    int writes;
    $display("tb_gva_copy: test enclave link down");
    reset_all();
    read_delay_min = 200;
    read_delay_max = 400;
    for (int index = 0; index < 4; index++) begin
      fill_pattern(enclave_mem, SourceBase + 64'(index * 4096), 16 * 256);
      put_descriptor(index, 16, op_word(1, 16, 1'b0), SourceBase + 64'(index * 4096),
                     WindowBase + 64'(index * 4096));
    end
    start_ring(4, 4, 1'b0);
    repeat (150) @(posedge clk);
    writes = status_writes;
    enclave_link_up = 1'b0;
    wait_settled("link down");
    reg_read(OFFSET_COPY_STATUS, status);
    check(status[7:0] == {4'(COPY_CAUSE_LINK_DOWN), 4'(COPY_STATE_STOPPED)}, $sformatf(
          "link down: stopped with its cause (%h)", status));
    check(!tx_after_link_down, "link down: no write leaves for the enclave");
    check(status_writes == writes, "link down: no status write");
    read_delay_min = 20;
    read_delay_max = 80;
  endtask

  // Records per cycle over many 4 KiB descriptors with a 1 us round trip on both links
  task automatic test_rate(input int operation, input int descriptors);
    int start;
    int elapsed;
    logic [31:0] value;
    $display("tb_gva_copy: test %s rate over %0d records", (operation == 1) ? "spill" : "fill",
             16 * descriptors);
    reset_all();
    read_delay_min  = 533;
    read_delay_max  = 533;
    return_in_order = 1'b1;
    for (int index = 0; index < descriptors; index++) begin
      logic [63:0] memory;
      logic [63:0] window;
      memory = SourceBase + 64'(index * 4096);
      window = WindowBase + 64'(index * 4096);
      if (operation == 1) begin
        fill_pattern(enclave_mem, memory, 16 * 256);
      end else begin
        fill_pattern(window_mem, window, 16 * 256);
      end
      put_descriptor(index, 128, op_word(operation, 16, 1'b0), memory, window);
    end
    start = cycle;
    start_ring(7, descriptors, 1'b0);
    forever begin
      reg_read(OFFSET_COPY_CONSUMER, value);
      if (value == 32'(descriptors) || cycle - start > 200000) begin
        break;
      end
      repeat (20) @(posedge clk);
    end
    elapsed = cycle - start;
    $display("tb_gva_copy: %s rate %0d cycles for %0d records, %0d.%02d cycles per record",
             (operation == 1) ? "spill" : "fill", elapsed, 16 * descriptors,
             elapsed / (16 * descriptors), (100 * elapsed / (16 * descriptors)) % 100);
    if (operation == 1) begin
      check(elapsed <= 24 * 16 * descriptors, "spill rate is at most 24 cycles per record");
    end else begin
      // 45 Gb/s at 533 MHz is 10.55 bytes per cycle, so a record may take 24.2 cycles
      check(100 * elapsed <= 2420 * 16 * descriptors, "fill rate is at least 45 Gb/s");
    end
    check(same_bytes(enclave_mem, window_mem, SourceBase, WindowBase, descriptors * 4096),
          "rate test data");
    return_in_order = 1'b0;
    read_delay_min  = 20;
    read_delay_max  = 80;
  endtask

  // Register rules: clamps, writes ignored while enabled, error clear only when stopped
  task automatic test_registers();
    logic [31:0] value;
    $display("tb_gva_copy: test registers");
    reset_all();
    reg_read(OFFSET_COPY_RING_SIZE, value);
    check(value == 32'd4, "ring size resets to 4");
    reg_write(OFFSET_COPY_RING_SIZE, 32'd2);
    reg_read(OFFSET_COPY_RING_SIZE, value);
    check(value == 32'd4, "ring size below 4 stores 4");
    reg_write(OFFSET_COPY_RING_SIZE, 32'd15);
    reg_read(OFFSET_COPY_RING_SIZE, value);
    check(value == 32'd12, "ring size above 12 stores 12");
    reg_write(OFFSET_COPY_RING_BASE_LO, 32'hFFFF_FFFF);
    reg_read(OFFSET_COPY_RING_BASE_LO, value);
    check(value == 32'hFFFF_FE00, "ring base low reads zero below bit 9");
    reg_write(OFFSET_COPY_CONTROL, 32'h0000_1F03);
    reg_read(OFFSET_COPY_CONTROL, value);
    check(value == 32'h0000_1F03, "control reads back");
    reg_write(OFFSET_COPY_CONSUMER, 32'd9);
    reg_read(OFFSET_COPY_CONSUMER, value);
    check(value == 32'd0, "consumer write ignored while enabled");
    reg_write(OFFSET_COPY_RING_SIZE, 32'd6);
    reg_read(OFFSET_COPY_RING_SIZE, value);
    check(value == 32'd12, "ring size write ignored while enabled");
    reg_write(OFFSET_COPY_ERROR_CLEAR, 32'h1);
    reg_read(OFFSET_COPY_ERROR_CLEAR, value);
    check(value == 32'd0, "error clear reads zero");
    reg_read(OFFSET_COPY_RECORDS_SPILLED, value);
    check(value == 32'd0, "counters are not answered by the engine");
    check(copy_svc_irq_vector == 5'h1F, "interrupt vector follows the control register");
  endtask

  // Nothing issues while bus mastering is off
  task automatic test_bus_master();
    logic [31:0] value;
    int reads;
    $display("tb_gva_copy: test bus master enable");
    reset_all();
    bus_master_enable = 1'b0;
    fill_pattern(enclave_mem, SourceBase, 2 * 256);
    put_descriptor(0, 16, op_word(1, 2, 1'b0), SourceBase, WindowBase);
    start_ring(4, 1, 1'b0);
    repeat (300) @(posedge clk);
    check(read_queue.size() == 0 && !copy_npt_valid && window_mem.size() == 0,
          "no request without bus master enable");
    bus_master_enable = 1'b1;
    wait_settled("bus master");
    check(descriptor_status(0, 16) == {16'd2, 8'h0, 4'h0, 4'h1}, "descriptor runs once enabled");
    reg_read(OFFSET_COPY_CONSUMER, value);
    check(value == 32'd1, "consumer advances once enabled");
  endtask

  // A failed descriptor fetch stops the engine with no status write
  task automatic test_fetch_error();
    logic [31:0] status;
    $display("tb_gva_copy: test failed descriptor fetch");
    reset_all();
    for (int index = 0; index < 3; index++) begin
      put_descriptor(index, 16, op_word(1, 2, 1'b0), SourceBase + 64'(index * 4096),
                     WindowBase + 64'(index * 4096));
    end
    read_fault[RingBase] = FAULT_TIMEOUT;
    start_ring(4, 3, 1'b1);
    wait_settled("fetch error");
    reg_read(OFFSET_COPY_STATUS, status);
    check(status == {16'd0, 8'h0, 4'(COPY_CAUSE_TIMEOUT), 4'(COPY_STATE_STOPPED)}, $sformatf(
          "fetch error: stopped with a timeout at descriptor 0 (%h)", status));
    check(status_writes == 0, "fetch error: no status write");
    check(irq_count == 1, "fetch error: stop raises the interrupt");
  endtask

  initial begin
    $display("tb_gva_copy: start");
    if ($test$plusargs("rate_spill")) begin
      test_rate(1, 125);
    end else if ($test$plusargs("rate_fill")) begin
      test_rate(2, 125);
    end else begin
      ready_percent = 100;
      test_spill(4, 16);
      test_fill(4, 16);
      ready_percent = 60;
      test_spill(6, 5);
      test_fill(3, 20);
      fill_chunk = 128;
      test_fill(2, 9);
      fill_chunk = 256;
      ready_percent = 100;
      test_fill_tag_reuse(20);
      ready_percent = 60;
      test_mixed();
      test_error("spill refused", 1, FAULT_REFUSE, 5, COPY_CAUSE_SEGMENT);
      test_error("spill timeout", 1, FAULT_TIMEOUT, 2, COPY_CAUSE_TIMEOUT);
      test_error("spill poisoned", 1, FAULT_POISON, 3, COPY_CAUSE_CPL_ERROR);
      test_error("spill no key", 1, FAULT_NO_KEY, 6, COPY_CAUSE_NO_KEY);
      test_error("spill flushed", 1, FAULT_FLUSH, 1, COPY_CAUSE_LINK_DOWN);
      test_error("fill refused", 2, FAULT_REFUSE, 0, COPY_CAUSE_SEGMENT);
      test_error("fill aborted", 2, FAULT_ABORT, 4, COPY_CAUSE_ABORTED);
      test_format();
      test_link_down();
      test_registers();
      test_bus_master();
      test_fetch_error();
    end
    $display("tb_gva_copy: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_gva_copy: %0d passed, %0d failed", passed, failed);
    end
    $finish;
  end

endmodule
