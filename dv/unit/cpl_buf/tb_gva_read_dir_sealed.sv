// Sealed read unit testbench

// The model mixes int and longint arithmetic on purpose, so width growth is not flagged here
/* verilator lint_off WIDTHEXPAND */
module tb_gva_read_dir_sealed #(
    parameter int unsigned NUM_TAGS = gva_pkg::NUM_TAGS,
    parameter int unsigned RECORD_BYTES = gva_pkg::RECORD_BYTES
);

  import gva_pkg::*;
  import gva_read_pkg::*;

  localparam bit PRODUCT_SIZES = (NUM_TAGS == gva_pkg::NUM_TAGS) &&
      (RECORD_BYTES == gva_pkg::RECORD_BYTES);
  localparam int MAX_REQUESTS = 4096;
  localparam longint WATCHDOG_CYCLES = PRODUCT_SIZES ? 4_000_000 : 16_000_000;
  localparam int RECORD_LINES = RECORD_BYTES / 16;
  localparam int RECORDS_PER_PAGE = 4096 / RECORD_BYTES;
  localparam int WALK_DEPTH = (NUM_TAGS / 2 < 4) ? NUM_TAGS / 2 : 4;
  localparam int WALK_GROUPS = (NUM_TAGS / 2 < META_SLOTS) ? NUM_TAGS / 2 : META_SLOTS;
  // Records above 128 bytes are read in halves at a max read request size of 128 bytes
  localparam bit HALVES = (RECORD_BYTES > 128);
  localparam bdf_t COMPLETER_BDF = 16'h0A18;
  localparam bdf_t REQUESTER_BDF = 16'h0300;
  localparam logic [63:0] SEALED_BASE = 64'h0000_0012_3400_0000;
  localparam logic [63:0] PLAIN_BASE = 64'h0000_0034_5600_0000;
  localparam logic [63:0] METADATA_REGION = 64'h0000_00F0_0000_0000;
  localparam logic [63:0] METADATA_NOISE = 64'h0000_0000_0005_1234;
  localparam int METADATA_LOG2 = 20;
  localparam int INDEX_BASE = 32'h0000_7C00;
  localparam int CONTEXT_OF_READS = 5;
  localparam int ROUND_TRIP = 533;

  // Fault injected into one record of a sealed read
  typedef enum int {
    FAULT_NONE = 0,
    FAULT_META_POISON = 1,
    FAULT_META_UR = 2,
    FAULT_META_CA = 3,
    FAULT_META_DROP = 4,
    FAULT_DATA_POISON = 5,
    FAULT_DATA_UR = 6,
    FAULT_DATA_CA = 7,
    FAULT_DATA_DROP = 8,
    FAULT_FAIL = 9,
    FAULT_FAIL_EARLY = 10,
    FAULT_SECOND_POISON = 11,
    FAULT_FAIL_ALL = 12,
    FAULT_POISON_ALL = 13,
    FAULT_UR_ALL = 14,
    FAULT_CA_ALL = 15
  } fault_e;

  typedef enum int {
    SUB_PLAIN = 0,
    SUB_META  = 1,
    SUB_DATA  = 2
  } sub_kind_e;

  logic                                    clk = 1'b0;
  logic                                    rst_n = 1'b0;
  logic                                    rxp_npt_valid;
  gva_desc_t                               rxp_npt_desc;
  logic                                    npt_rxp_ready;
  logic                                    cpb_copy_valid;
  gva_beat_t                               cpb_copy_beat;
  gva_cpl_desc_t                           cpb_copy_desc;
  logic                                    copy_cpb_ready;
  logic                                    npt_txo_valid;
  gva_desc_t                               npt_txo_desc;
  logic                                    txo_npt_ready;
  logic                                    rxp_cpl_valid;
  gva_beat_t                               rxp_cpl_beat;
  gva_cpl_desc_t                           rxp_cpl_desc;
  logic                                    cpl_rxp_ready;
  logic                                    cpb_txo_valid;
  gva_beat_t                               cpb_txo_beat;
  gva_cpl_desc_t                           cpb_txo_desc;
  logic                                    txo_cpb_ready;
  gva_link_status_t                        requester_status;
  gva_link_status_t                        completer_status;
  pnum_t                                   completer_pnum_next;
  logic                                    svc_npt_tick_us;
  logic             [                15:0] svc_npt_timeout_us;
  gva_events_t                             npt_requester_events;
  gva_events_t                             npt_completer_events;
  gva_error_log_t                          npt_completer_error;
  logic                                    npt_rd_record_valid;
  gva_rd_record_t                          npt_rd_record;
  logic                                    rd_npt_record_ready;
  logic                                    sea_npt_verify_waiting = 1'b0;
  logic                                    npt_rd_line_valid;
  gva_rd_line_t                            npt_rd_line;
  logic                                    rd_npt_line_ready;
  logic                                    rd_npt_result_valid;
  gva_rd_result_t                          rd_npt_result;
  logic                                    npt_rd_result_ready;
  logic                                    npt_rd_release_valid;
  tag_index_t                              npt_rd_release_tag;
  logic             [        NUM_TAGS-1:0] rd_npt_busy;
  logic                                    cpb_rd_keystream_read;
  logic             [KEYSTREAM_ADDR_W-1:0] cpb_rd_keystream_addr;
  logic             [          DATA_W-1:0] rd_cpb_keystream_data;
  logic                                    txo_npt_sent_valid;
  logic             [                 7:0] txo_npt_sent_tag;

  gva_read_dir #(
      .NUM_TAGS    (NUM_TAGS),
      .RECORD_BYTES(RECORD_BYTES),
      .SEALED_READS(1'b1)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rxp_npt_valid         (rxp_npt_valid),
      .rxp_npt_desc          (rxp_npt_desc),
      .npt_rxp_ready         (npt_rxp_ready),
      .copy_npt_valid        (1'b0),
      .copy_npt_desc         ('0),
      .npt_copy_ready        (),
      .npt_txo_valid         (npt_txo_valid),
      .npt_txo_desc          (npt_txo_desc),
      .txo_npt_ready         (txo_npt_ready),
      .txo_npt_sent_valid    (txo_npt_sent_valid),
      .txo_npt_sent_tag      (txo_npt_sent_tag),
      .txo_npt_held_valid    (1'b0),
      .txo_npt_held_tag      ('0),
      .rxp_cpl_valid         (rxp_cpl_valid),
      .rxp_cpl_beat          (rxp_cpl_beat),
      .rxp_cpl_desc          (rxp_cpl_desc),
      .cpl_rxp_ready         (cpl_rxp_ready),
      .cpb_txo_valid         (cpb_txo_valid),
      .cpb_txo_beat          (cpb_txo_beat),
      .cpb_txo_desc          (cpb_txo_desc),
      .txo_cpb_ready         (txo_cpb_ready),
      .cpb_copy_valid        (cpb_copy_valid),
      .cpb_copy_beat         (cpb_copy_beat),
      .cpb_copy_desc         (cpb_copy_desc),
      .copy_cpb_ready        (copy_cpb_ready),
      .requester_status      (requester_status),
      .completer_status      (completer_status),
      .completer_pnum_next   (completer_pnum_next),
      .svc_npt_tick_us       (svc_npt_tick_us),
      .svc_npt_timeout_us    (svc_npt_timeout_us),
      .npt_requester_events  (npt_requester_events),
      .npt_completer_events  (npt_completer_events),
      .npt_completer_error   (npt_completer_error),
      .metadata_base         (METADATA_REGION | METADATA_NOISE),
      .metadata_size_log2    (6'(METADATA_LOG2)),
      .npt_rd_record_valid   (npt_rd_record_valid),
      .npt_rd_record         (npt_rd_record),
      .rd_npt_record_ready   (rd_npt_record_ready),
      .sea_npt_verify_waiting(sea_npt_verify_waiting),
      .npt_rd_line_valid     (npt_rd_line_valid),
      .npt_rd_line           (npt_rd_line),
      .rd_npt_line_ready     (rd_npt_line_ready),
      .rd_npt_result_valid   (rd_npt_result_valid),
      .rd_npt_result         (rd_npt_result),
      .npt_rd_result_ready   (npt_rd_result_ready),
      .npt_rd_release_valid  (npt_rd_release_valid),
      .npt_rd_release_tag    (npt_rd_release_tag),
      .rd_npt_busy           (rd_npt_busy),
      .cpb_rd_keystream_read (cpb_rd_keystream_read),
      .cpb_rd_keystream_addr (cpb_rd_keystream_addr),
      .rd_cpb_keystream_data (rd_cpb_keystream_data)
  );

  always #1 clk = ~clk;

  // Settings of the running phase
  int                 cfg_mps = 512;
  int                 cfg_mrrs = 4096;
  int                 cfg_rcb = 64;
  int                 cfg_delay_min = 4;
  int                 cfg_delay_max = 120;
  int                 cfg_tick_cycles = 16;
  int                 cfg_timeout_us = 50;
  int                 cfg_txo_ready_percent = 100;
  int                 cfg_tx_delay_max = 2;
  int                 cfg_cpb_ready_percent = 100;
  int                 cfg_record_ready_percent = 100;
  int                 cfg_line_ready_percent = 100;
  int                 cfg_result_delay_max = 20;
  int                 cfg_busy_delay_max = 20;
  bit                 cfg_hold_completions = 1'b0;
  int                 cfg_verify_waiting_percent = 0;
  longint             requester_down_cycle = -1;

  int                 passed = 0;
  int                 failed = 0;
  longint             cycle = 0;
  int                 pending_ids                    [           $];
  int                 next_id = 1;
  int                 first_id_of_phase = 1;
  int                 next_page = 0;

  // Reference model of every read
  bit                 req_used                       [MAX_REQUESTS];
  bit                 req_sealed                     [MAX_REQUESTS];
  bit                 req_engine                     [MAX_REQUESTS];
  logic        [63:0] req_address                    [MAX_REQUESTS];
  logic        [ 9:0] req_length                     [MAX_REQUESTS];
  logic        [ 3:0] req_first_be                   [MAX_REQUESTS];
  logic        [ 3:0] req_last_be                    [MAX_REQUESTS];
  logic        [ 7:0] req_tag                        [MAX_REQUESTS];
  logic        [ 2:0] req_tc                         [MAX_REQUESTS];
  logic        [ 2:0] req_attr                       [MAX_REQUESTS];
  longint             req_start                      [MAX_REQUESTS];
  longint             req_end                        [MAX_REQUESTS];
  longint             req_next                       [MAX_REQUESTS];
  bit                 req_sent                       [MAX_REQUESTS];
  bit                 req_final                      [MAX_REQUESTS];
  bit                 req_excused                    [MAX_REQUESTS];
  bit                 req_abort_ok                   [MAX_REQUESTS];
  bit                 req_counted                    [MAX_REQUESTS];
  bit                 req_taken                      [MAX_REQUESTS];
  int                 req_index                      [MAX_REQUESTS];
  longint             req_end_cycle                  [MAX_REQUESTS];
  longint             req_abort_cycle                [MAX_REQUESTS];
  cpl_status_e        req_final_status               [MAX_REQUESTS];
  fault_e             req_fault                      [MAX_REQUESTS];
  int                 req_fault_record               [MAX_REQUESTS];
  longint             req_fail_byte                  [MAX_REQUESTS];
  longint             req_plain_cursor               [MAX_REQUESTS];
  longint             first_record_in                [MAX_REQUESTS];
  longint             first_beat_out                 [MAX_REQUESTS];
  longint             last_beat_out                  [MAX_REQUESTS];
  // Sealed walk as seen at the completer
  int                 req_records                    [MAX_REQUESTS];
  int                 req_meta_next                  [MAX_REQUESTS];
  int                 req_data_next                  [MAX_REQUESTS];
  int                 req_half_next                  [MAX_REQUESTS];
  int                 req_groups_open                [MAX_REQUESTS];
  int                 req_group_first                [MAX_REQUESTS] [              16];
  int                 req_group_count                [MAX_REQUESTS] [              16];
  int                 req_group_tag                  [MAX_REQUESTS] [              16];
  bit                 req_group_in                   [MAX_REQUESTS] [              16];
  int                 req_groups                     [MAX_REQUESTS];
  int                 req_record_tag                 [MAX_REQUESTS] [RECORDS_PER_PAGE];

  // Sub-requests outstanding at the completer, by bridge tag
  bit                 sub_live                       [         256];
  int                 sub_req                        [         256];
  sub_kind_e          sub_kind                       [         256];
  int                 sub_record                     [         256];
  int                 sub_group                      [         256];
  bit                 sub_delivered                  [         256];
  int                 sub_items_left                 [         256];
  longint             sub_sent_at                    [         256];

  typedef struct {
    longint      ready;
    logic [7:0]  tag;
    longint      lo;
    longint      hi;
    longint      sub_hi;
    cpl_status_e status;
    bit          poisoned;
  } item_t;
  item_t                  items                        [           $];

  bit                     send_active = 1'b0;
  item_t                  send_item;
  int                     send_beat;
  int                     send_beats;

  bit                     mon_active = 1'b0;
  int                     mon_id;
  int                     mon_beat;
  int                     mon_beats;
  longint                 mon_lo;
  longint                 mon_hi;

  int                     expect_poison = 0;
  int                     seen_poison = 0;
  int                     expect_errors = 0;
  int                     seen_errors = 0;
  int                     seen_timeouts = 0;
  int                     tick_count = 0;
  pnum_t                  completer_pnum = '0;

  // Verifier stub state, by data tag
  bit                     stub_open                    [    NUM_TAGS];
  int                     stub_index                   [    NUM_TAGS];
  int                     stub_req                     [    NUM_TAGS];
  int                     stub_lines                   [    NUM_TAGS];
  bit                     stub_result_due              [    NUM_TAGS];
  longint                 stub_result_at               [    NUM_TAGS];
  bit                     stub_result_pass             [    NUM_TAGS];
  bit                     stub_result_done             [    NUM_TAGS];
  longint                 stub_busy_until              [    NUM_TAGS];
  bit                     stub_busy                    [    NUM_TAGS];
  int                     stub_key_index               [    NUM_TAGS];
  logic           [127:0] stub_meta                    [  META_SLOTS] [16];
  int                     stub_starts = 0;
  int                     stub_releases = 0;
  int                     stub_drops = 0;
  int                     stub_fails_of_read           [MAX_REQUESTS];
  int                     stub_passes = 0;
  int                     stub_fails = 0;
  bit                     result_valid_q = 1'b0;
  gva_rd_result_t         result_q;
  logic           [127:0] keystream_q = '0;
  int                     fail_of_index                [int];

  // Occupancy seen by the requester side: walker entries and tags in use, by kind
  int                     most_walk = 0;
  int                     most_tags = 0;
  int                     most_tags_sealed = 0;
  int                     most_tags_plain = 0;
  int                     full_mixed = 0;
  int                     discards = 0;
  int                     prepared = 0;
  int                     req_of_index                 [int];

  // Copy engine fill reads: whole records, completions to the copy engine
  int                     cfg_engine_percent = 0;
  int                     cfg_copy_ready_percent = 100;
  int                     engine_completions = 0;

  // End races: ports held by the race, completions and results held back, and the race read's
  // sub-requests by cycle of issue
  bit                     end_race_txo_own = 1'b0;
  bit                     end_race_txo_ready = 1'b1;
  bit                     end_race_record_own = 1'b0;
  bit                     end_race_record_ready = 1'b1;
  bit                     end_race_tick_own = 1'b0;
  bit                     end_race_tick = 1'b0;
  bit                     end_race_cpl_hold            [         256];
  int                     end_race_cpl_alone = -1;
  int                     end_race_result_index = -1;
  int                     end_race_result_alone = -1;
  int                     end_race_id = 0;
  bit                     end_race_blocker             [MAX_REQUESTS];
  bit                     end_race_hold_blockers = 1'b0;
  int                     end_race_blocker_tags        [           $];
  int                     end_race_hold_keys           [           $];
  int                     end_race_key_tag             [         int];
  longint                 end_race_issues              [           $];
  int                     end_race_issue_key           [           $];
  longint                 end_race_after = -1;
  int                     end_race_others = 0;

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL @%0d: %s", cycle, what);
      if (failed > 40) $fatal(1, "tb_gva_read_dir_sealed: too many failures");
    end
  endtask

  // Memory contents: plaintext, keystream, ciphertext and metadata
  function automatic logic [7:0] plain_byte(longint address);
    logic [63:0] a;
    a = 64'(address);
    return 8'(a[7:0] * 8'd29 + a[15:8] * 8'd13 + a[23:16] * 8'd7 + 8'hC3);
  endfunction

  function automatic logic [7:0] key_byte(int index, int line, int b);
    return 8'(index * 71 + line * 17 + b * 5 + (index >> 8) * 3 + 8'h3D);
  endfunction

  function automatic int index_of(longint address);
    return int'((64'(address) - SEALED_BASE) / RECORD_BYTES) + INDEX_BASE;
  endfunction

  function automatic logic [7:0] cipher_byte(longint address);
    return plain_byte(address) ^
        key_byte(index_of(address), int'((address % RECORD_BYTES) / 16), int'(address % 16));
  endfunction

  function automatic logic [63:0] meta_address(int index);
    logic [63:0] mask;
    mask = (64'd1 << METADATA_LOG2) - 1;
    return ((METADATA_REGION | METADATA_NOISE) & ~mask) | ((64'(index) << 5) & mask);
  endfunction

  function automatic logic [7:0] meta_byte(longint address);
    logic [63:0] a;
    a = 64'(address);
    return 8'(a[7:0] * 8'd53 + a[15:8] * 8'd3 + a[19:16] + 8'h11);
  endfunction

  function automatic logic [127:0] meta_line(int index, int half);
    logic [127:0] line;
    for (int b = 0; b < 16; b++) line[8*b+:8] = meta_byte(meta_address(index) + 16 * half + b);
    return line;
  endfunction

  function automatic logic [127:0] keystream_line(int index, int line);
    logic [127:0] value;
    for (int b = 0; b < 16; b++) value[8*b+:8] = key_byte(index, line, b);
    return value;
  endfunction

  // Line of the completion slot that holds a line of a record
  function automatic int slot_line(int index, int line);
    return int'(((longint'(index - INDEX_BASE) * RECORD_BYTES) % 256) / 16) + line;
  endfunction

  function automatic logic [7:0] completer_byte(int id, longint address);
    if (!req_sealed[id]) return plain_byte(address);
    if ((64'(address) >> METADATA_LOG2) == (METADATA_REGION >> METADATA_LOG2)) begin
      return meta_byte(address);
    end
    return cipher_byte(address);
  endfunction

  function automatic int size_code_of(int bytes);
    case (bytes)
      128: return 0;
      256: return 1;
      512: return 2;
      1024: return 3;
      2048: return 4;
      default: return 5;
    endcase
  endfunction

  // Add a read of count bytes at a page offset of a fresh page
  function automatic int make_read(bit sealed, int offset, int count, fault_e fault,
                                   int fault_record);
    int id;
    longint address;
    longint last;
    int len;
    logic [3:0] fbe;
    logic [3:0] lbe;
    // A read never crosses 4 KiB
    if (offset + count > 4096) count = 4096 - offset;
    id = next_id;
    next_id = (next_id == MAX_REQUESTS - 1) ? 1 : next_id + 1;
    address = (sealed ? SEALED_BASE : PLAIN_BASE) + longint'(next_page % 96) * 4096 + offset;
    next_page++;
    last = address + count - 1;
    len  = int'((last >> 2) - (address >> 2) + 1);
    fbe  = 4'b0;
    lbe  = 4'b0;
    for (int b = 0; b < 4; b++) begin
      if (b >= (address % 4) && (len > 1 || b <= (last % 4))) fbe[b] = 1'b1;
      if (len > 1 && b <= (last % 4)) lbe[b] = 1'b1;
    end
    req_used[id] = 1'b1;
    req_sealed[id] = sealed;
    req_engine[id] = 1'b0;
    req_address[id] = 64'(address) & ~64'h3;
    req_length[id] = 10'(len);
    req_first_be[id] = fbe;
    req_last_be[id] = lbe;
    req_tag[id] = 8'($urandom);
    req_tc[id] = 3'($urandom);
    req_attr[id] = 3'($urandom);
    req_start[id] = address;
    req_end[id] = last + 1;
    req_next[id] = address;
    req_sent[id] = 1'b0;
    req_final[id] = 1'b0;
    req_excused[id] = 1'b0;
    req_abort_ok[id] = 1'b0;
    req_counted[id] = 1'b0;
    req_taken[id] = 1'b0;
    req_end_cycle[id] = -1;
    req_abort_cycle[id] = -1;
    req_fault[id] = fault;
    stub_fails_of_read[id] = 0;
    req_records[id] = int'(last / RECORD_BYTES - address / RECORD_BYTES + 1);
    req_fault_record[id] = (fault_record < req_records[id]) ? fault_record : req_records[id] - 1;
    req_fail_byte[id] = -1;
    req_plain_cursor[id] = address;
    first_record_in[id] = -1;
    first_beat_out[id] = -1;
    last_beat_out[id] = -1;
    req_meta_next[id] = 0;
    req_data_next[id] = 0;
    req_half_next[id] = 0;
    req_groups_open[id] = 0;
    req_groups[id] = 0;
    if (sealed) begin
      for (int r = 0; r < req_records[id]; r++) begin
        int index;
        index = index_of(address) + r;
        req_of_index[index] = id;
        if (fault == FAULT_FAIL_ALL) begin
          fail_of_index[index] = int'(FAULT_FAIL);
        end else if (r == req_fault_record[id] && (fault == FAULT_FAIL || fault == FAULT_FAIL_EARLY)) begin
          fail_of_index[index] = int'(fault);
        end else if (fail_of_index.exists(index)) begin
          fail_of_index.delete(index);
        end
      end
      if (fault != FAULT_NONE) begin
        req_fail_byte[id] = (address / RECORD_BYTES + req_fault_record[id]) * RECORD_BYTES;
      end
    end
    pending_ids.push_back(id);
    return id;
  endfunction

  // Schedule the completions of one sub-request
  task automatic schedule_sub(logic [7:0] tag, longint lo, longint hi, bit poison, int status,
                              bit drop);
    longint cur;
    longint at;
    longint stop;
    item_t  item;
    at = cycle + longint'(cfg_delay_min) + longint'($urandom_range(cfg_delay_max - cfg_delay_min));
    sub_items_left[tag] = 0;
    if (drop) return;
    if (status != 0) begin
      item = '{
          ready: at,
          tag: tag,
          lo: lo,
          hi: lo,
          sub_hi: hi,
          status: (status == 1) ? CPL_UR : CPL_CA,
          poisoned: 1'b0
      };
      items.push_back(item);
      sub_items_left[tag] = 1;
      return;
    end
    cur = lo;
    while (cur < hi) begin
      stop = (cur / cfg_rcb + 1) * cfg_rcb + longint'(cfg_rcb) * $urandom_range(2);
      if (stop > hi) stop = hi;
      item = '{
          ready: at,
          tag: tag,
          lo: cur,
          hi: stop,
          sub_hi: hi,
          status: CPL_SC,
          poisoned: poison
      };
      items.push_back(item);
      sub_items_left[tag]++;
      at  = at + $urandom_range(3);
      cur = stop;
    end
  endtask

  // Sub-requests between the tracker and the link
  longint     tx_at [$];
  logic [7:0] tx_tag[$];

  // Line offered to the verifier in the cycle before and not taken
  bit             line_wait = 1'b0;
  gva_rd_line_t   line_seen;

  // Record start and data read expected next at the completer
  int expect_data_tag  [$];
  int expect_data_index[$];

  // Sub-request seen leaving toward the completer
  task automatic observe_sub(gva_desc_t desc);
    int id;
    longint lo;
    longint hi;
    logic [7:0] tag;
    logic [63:0] address;
    int length;
    id = id_of(desc.hdr.requester_id);
    check(req_used[id] && req_sent[id], $sformatf("sub-request of unknown read %0d", id));
    if (!(req_used[id] && req_sent[id])) return;
    tag = desc.hdr.tag;
    check(!sub_live[tag], $sformatf("tag %02x issued while still outstanding", tag));
    check(desc.pnum == pnum_t'(id * 3), "sub-request stamp changed");
    check(desc.hdr.tc == req_tc[id] && desc.hdr.attr == req_attr[id],
          "sub-request TC or attributes");
    address = {desc.hdr.address, 2'b00};
    length  = (desc.hdr.length_dw == 0) ? 1024 : int'(desc.hdr.length_dw);
    check(length * 4 <= cfg_mrrs, "sub-request above max read request size");
    sub_live[tag] = 1'b1;
    sub_req[tag] = id;
    sub_delivered[tag] = 1'b0;
    sub_sent_at[tag] = -1;
    if (!req_sealed[id]) begin
      // Plain reads are checked for coverage of the request, in order
      sub_kind[tag] = SUB_PLAIN;
      lo = req_plain_cursor[id];
      hi = (lo / 256 + 1) * 256;
      if (cfg_mrrs < 256) hi = (lo / cfg_mrrs + 1) * cfg_mrrs;
      if (hi > req_end[id]) hi = req_end[id];
      check(address == (lo & ~64'h3), $sformatf("plain read %0d sub address %x", id, address));
      req_plain_cursor[id] = hi;
      schedule_sub(tag, lo, hi, 1'b0, 0, 1'b0);
      return;
    end
    check(desc.hdr.first_be == 4'hF && desc.hdr.last_be == 4'hF, "sealed sub-request byte enables");
    lo = address;
    hi = address + length * 4;
    if ((address >> METADATA_LOG2) == (METADATA_REGION >> METADATA_LOG2)) begin
      int first;
      int group_size;
      int count;
      int index;
      bit fault_here;
      // Metadata of the records of one aligned group
      sub_kind[tag] = SUB_META;
      first = req_meta_next[id];
      index = index_of(req_start[id]) + first;
      group_size = (cfg_mrrs == 128) ? 4 : 8;
      count = group_size - index % group_size;
      if (count > req_records[id] - first) count = req_records[id] - first;
      check(first < req_records[id], $sformatf("read %0d metadata read past its records", id));
      check(address == meta_address(index), $sformatf(
            "read %0d metadata address %x expected %x", id, address, meta_address(index)));
      check(length == 8 * count, $sformatf(
            "read %0d metadata length %0d DW for %0d records", id, length, count));
      check(req_groups_open[id] < META_SLOTS, $sformatf(
            "read %0d has %0d metadata groups open", id, req_groups_open[id] + 1));
      sub_record[tag] = first;
      sub_group[tag] = req_groups[id];
      req_group_first[id][req_groups[id]] = first;
      req_group_count[id][req_groups[id]] = count;
      req_group_tag[id][req_groups[id]] = tag;
      req_group_in[id][req_groups[id]] = 1'b0;
      req_groups[id]++;
      req_groups_open[id]++;
      req_meta_next[id] = first + count;
      fault_here = req_fault_record[id] >= first && req_fault_record[id] < first + count;
      schedule_sub(tag, lo, hi, fault_here && req_fault[id] == FAULT_META_POISON,
                   (fault_here && req_fault[id] == FAULT_META_UR) ? 1 :
                   (fault_here && req_fault[id] == FAULT_META_CA) ? 2 : 0,
                   fault_here && req_fault[id] == FAULT_META_DROP);
    end else begin
      int record;
      bit second;
      bit fault_here;
      sub_kind[tag] = SUB_DATA;
      record = int'(address / RECORD_BYTES - req_start[id] / RECORD_BYTES);
      second = HALVES && (address % RECORD_BYTES) == RECORD_BYTES / 2;
      check(address % (HALVES ? RECORD_BYTES / 2 : RECORD_BYTES) == 0, $sformatf(
            "read %0d data read off a record", id));
      if (second) begin
        // Second half on the tag of the first, once the first has arrived
        check(cfg_mrrs == 128 && length == RECORD_BYTES / 8, "second half outside 128-byte mode");
        check(record == req_half_next[id], $sformatf(
              "read %0d second half of record %0d expected %0d", id, record, req_half_next[id]));
        check(req_record_tag[id][record] == int'(tag), $sformatf(
              "read %0d second half on tag %02x, first half on %02x",
              id,
              tag,
              req_record_tag[id][record]
              ));
        req_half_next[id]++;
      end else begin
        int group;
        int index;
        check(record == req_data_next[id], $sformatf(
              "read %0d data read of record %0d expected %0d", id, record, req_data_next[id]));
        check(length == ((HALVES && cfg_mrrs == 128) ? RECORD_BYTES / 8 : RECORD_BYTES / 4),
              $sformatf("read %0d data length %0d", id, length));
        index = index_of(address);
        check(expect_data_tag.size() > 0, "data read without a record start");
        if (expect_data_tag.size() > 0) begin
          int start_tag;
          int start_index;
          start_tag   = expect_data_tag.pop_front();
          start_index = expect_data_index.pop_front();
          check(start_tag == int'(tag) % NUM_TAGS && start_index == index, $sformatf(
                "read %0d data read on tag %02x of record %0d, record start on %0d of %0d",
                id,
                tag,
                index,
                start_tag,
                start_index
                ));
        end
        // The group of the record must have arrived
        group = -1;
        for (int g = 0; g < req_groups[id]; g++) begin
          if (record >= req_group_first[id][g] &&
              record < req_group_first[id][g] + req_group_count[id][g])
            group = g;
        end
        check(group >= 0, $sformatf("read %0d record %0d read before its metadata", id, record));
        if (group >= 0) begin
          check(req_group_in[id][group], $sformatf(
                "read %0d record %0d read before its metadata arrived", id, record));
          if (record == req_group_first[id][group] + req_group_count[id][group] - 1) begin
            req_groups_open[id]--;
          end
        end
        req_record_tag[id][record] = int'(tag);
        req_data_next[id]++;
      end
      sub_record[tag] = record;
      fault_here = (record == req_fault_record[id]) && (second == (req_fault[id] == FAULT_SECOND_POISON));
      if (!(HALVES && cfg_mrrs == 128) && req_fault[id] == FAULT_SECOND_POISON)
        fault_here = (record == req_fault_record[id]);
      schedule_sub(tag, lo, hi,
                   (fault_here && (req_fault[id] == FAULT_DATA_POISON ||
                                   req_fault[id] == FAULT_SECOND_POISON)) ||
                   req_fault[id] == FAULT_POISON_ALL,
                   (fault_here && req_fault[id] == FAULT_DATA_UR) ? 1 :
                   (fault_here && req_fault[id] == FAULT_DATA_CA) ? 2 :
                   (req_fault[id] == FAULT_UR_ALL) ? 1 : (req_fault[id] == FAULT_CA_ALL) ? 2 : 0,
                   fault_here && req_fault[id] == FAULT_DATA_DROP);
    end
    end_race_note_sub(tag, id, address);
    if (sub_items_left[tag] == 0) sub_live[tag] = 1'b0;
  endtask

  function automatic int id_of(bdf_t requester);
    return int'(requester);
  endfunction

  function automatic int pick_item();
    int best;
    best = -1;
    if (cfg_hold_completions) return -1;
    for (int i = 0; i < items.size(); i++) begin
      if (end_race_cpl_hold[items[i].tag]) continue;
      if (end_race_cpl_alone >= 0 && int'(items[i].tag) != end_race_cpl_alone) continue;
      if (items[i].ready <= cycle && (best < 0 || items[i].ready < items[best].ready)) best = i;
    end
    return best;
  endfunction

  function automatic gva_cpl_desc_t item_desc(item_t item);
    gva_cpl_desc_t desc;
    desc = '0;
    desc.hdr.status = item.status;
    desc.hdr.requester_id = COMPLETER_BDF;
    desc.hdr.tag = item.tag;
    desc.hdr.completer_id = 16'h0001;
    desc.hdr.lower_addr = 7'(item.lo);
    desc.hdr.byte_count = 12'(item.sub_hi - item.lo);
    desc.hdr.poisoned = item.poisoned;
    desc.stamp = completer_pnum;
    if (item.status == CPL_SC) begin
      desc.hdr.length_dw = 10'((item.hi + 3) / 4 - item.lo / 4);
      desc.hdr.with_data = 1'b1;
    end
    return desc;
  endfunction

  function automatic logic [127:0] item_line(item_t item, int beat);
    logic [127:0] line;
    longint base;
    int id;
    id   = sub_req[item.tag];
    base = (item.lo / 16 + beat - 1) * 16;
    for (int b = 0; b < 16; b++) begin
      if (base + b >= (item.lo / 4) * 4 && base + b < ((item.hi + 3) / 4) * 4) begin
        line[8*b+:8] = completer_byte(id, base + b);
      end else begin
        line[8*b+:8] = 8'($urandom);
      end
    end
    return line;
  endfunction

  // Completion arriving at the requester
  task automatic monitor_header(gva_cpl_desc_t desc, bit to_copy);
    int id;
    longint n;
    longint remain;
    id = id_of(desc.hdr.requester_id);
    mon_id = id;
    check(req_used[id] && req_sent[id], $sformatf("completion for unknown read %0d", id));
    if (!(req_used[id] && req_sent[id])) return;
    check(to_copy == req_engine[id], $sformatf(
          "read %0d (engine %0d) completed to the wrong output", id, req_engine[id]));
    if (to_copy) engine_completions++;
    if (req_engine[id] && desc.hdr.status != CPL_SC && !req_abort_ok[id]) begin
      check(desc.hdr.bcm == (req_fault[id] == FAULT_META_DROP || req_fault[id] == FAULT_DATA_DROP),
            $sformatf("engine read %0d bridge-made abort mark", id));
    end
    if (!req_engine[id]) check(!desc.hdr.bcm, $sformatf("read %0d completion with BCM", id));
    check(!req_final[id], $sformatf("read %0d completed twice", id));
    check(!req_excused[id] || requester_down_cycle < 0 || cycle < requester_down_cycle + 40,
          $sformatf("read %0d answered after its requester link went down", id));
    check(desc.hdr.tag == req_tag[id] && desc.hdr.tc == req_tc[id] && desc.hdr.attr == req_attr[id],
          $sformatf("read %0d tag, TC or attributes", id));
    remain = req_end[id] - req_next[id];
    check(desc.hdr.lower_addr == 7'(req_next[id]), $sformatf(
          "read %0d lower address %x expected %x", id, desc.hdr.lower_addr, 7'(req_next[id])));
    check(desc.hdr.byte_count == 12'(remain), $sformatf(
          "read %0d byte count %0d expected %0d", id, desc.hdr.byte_count, remain));
    if (desc.hdr.status != CPL_SC) begin
      check(!desc.hdr.with_data, "error completion with data");
      check(desc.hdr.status == CPL_CA, $sformatf(
            "read %0d ended with status %0d, expected CA", id, desc.hdr.status));
      check(req_fault[id] != FAULT_NONE || req_abort_ok[id], $sformatf(
            "read %0d ended with CA without a fault", id));
      req_abort_cycle[id] = cycle;
      req_final[id] = 1'b1;
      req_final_status[id] = desc.hdr.status;
      mon_active = 1'b0;
      return;
    end
    check(desc.hdr.with_data, "successful completion without data");
    check(!desc.hdr.poisoned, $sformatf("read %0d completion poisoned", id));
    n = longint'(desc.hdr.length_dw) * 4 - longint'(desc.hdr.lower_addr[1:0]);
    if (n > remain) n = remain;
    check(desc.hdr.length_dw * 4 <= cfg_mps, $sformatf("read %0d completion above max payload", id
          ));
    if (req_engine[id]) begin
      check(n <= 256 && (req_next[id] / RECORD_BYTES == (req_next[id] + n - 1) / RECORD_BYTES),
            $sformatf("engine read %0d completion of %0d bytes crosses a record", id, n));
    end
    check(n == remain || ((req_next[id] + n) % 64) == 0, $sformatf(
          "read %0d completion ends off a 64-byte boundary", id));
    check(int'(desc.hdr.length_dw) == int'((req_next[id] + n + 3) / 4 - req_next[id] / 4),
          $sformatf("read %0d completion length", id));
    if (req_fail_byte[id] >= 0) begin
      check(req_next[id] + n <= req_fail_byte[id], $sformatf(
            "read %0d sent bytes of its failing record (up to %x, record at %x)",
            id,
            req_next[id] + n,
            req_fail_byte[id]
            ));
    end
    mon_lo = req_next[id];
    mon_hi = req_next[id] + n;
    mon_beat = 0;
    mon_beats = int'((mon_lo % 16 / 4 + desc.hdr.length_dw + 3) / 4);
    mon_active = 1'b1;
    req_next[id] = mon_hi;
    if (n == remain) begin
      req_final[id] = 1'b1;
      req_final_status[id] = CPL_SC;
      check(req_fault[id] == FAULT_NONE, $sformatf("read %0d completed in spite of its fault", id));
    end
  endtask

  task automatic monitor_data(gva_beat_t beat);
    longint base;
    bit ok;
    mon_beat++;
    if (first_beat_out[mon_id] < 0) first_beat_out[mon_id] = cycle;
    base = (mon_lo / 16 + mon_beat - 1) * 16;
    ok   = 1'b1;
    for (int b = 0; b < 16; b++) begin
      if (base + b >= (mon_lo / 4) * 4 && base + b < ((mon_hi + 3) / 4) * 4) begin
        if (beat.data[8*b+:8] !== plain_byte(base + b)) ok = 1'b0;
      end else if (base + b < (mon_lo / 4) * 4 || base + b >= ((mon_hi + 3) / 4) * 4) begin
        if (beat.data[8*b+:8] !== 8'h00) ok = 1'b0;
      end
    end
    check(ok, $sformatf("read %0d data beat %0d", mon_id, mon_beat));
    check(!beat.sop, "sop inside a completion");
    check(beat.eop == (mon_beat == mon_beats), $sformatf("read %0d eop placement", mon_id));
    if (beat.eop) last_beat_out[mon_id] = cycle;
    if (beat.eop || mon_beat >= mon_beats) mon_active = 1'b0;
  endtask

  `include "gva_sweep_race.svh"

  // Verifier stub: record starts, lines, results, releases, busy and keystream
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        stub_open[t] = 1'b0;
        stub_busy[t] = 1'b0;
        stub_result_due[t] = 1'b0;
        stub_result_done[t] = 1'b0;
        stub_busy_until[t] = 0;
      end
      result_valid_q = 1'b0;
      rd_npt_busy <= '0;
      rd_npt_result_valid <= 1'b0;
    end else begin
      // Keystream: read data in the next cycle, held otherwise
      if (cpb_rd_keystream_read) begin
        int t;
        int line;
        t = int'(cpb_rd_keystream_addr[KEYSTREAM_ADDR_W-1:LINE_INDEX_W]);
        // A record sits at its own offset in the slot
        line = int'(cpb_rd_keystream_addr[LINE_INDEX_W-1:0]) % RECORD_LINES;
        keystream_q <= keystream_line(stub_key_index[t], line);
      end

      // A line offer holds until it is taken
      if (line_wait) begin
        check(npt_rd_line_valid && npt_rd_line == line_seen, $sformatf(
              "line offer of tag %0d withdrawn or changed before it was taken", line_seen.tag));
      end
      line_wait = npt_rd_line_valid && !rd_npt_line_ready;
      line_seen = npt_rd_line;

      // Result taken
      if (result_valid_q && npt_rd_result_ready) begin
        int t;
        t = int'(result_q.tag);
        result_valid_q = 1'b0;
        stub_result_done[t] = 1'b1;
        stub_busy_until[t] = cycle + $urandom_range(cfg_busy_delay_max);
        if (result_q.pass) begin
          stub_passes++;
        end else begin
          // A read counts one failure, so no fail is taken after the one that ends it
          stub_fails++;
          check(stub_fails_of_read[stub_req[t]] == 0, $sformatf(
                "read %0d: a second fail taken, for tag %0d", stub_req[t], t));
          stub_fails_of_read[stub_req[t]]++;
        end
      end

      // Record start
      if (npt_rd_record_valid && rd_npt_record_ready) begin
        int t;
        int index;
        int position;
        int slot;
        bit meta_ok;
        t = int'(npt_rd_record.tag);
        index = int'(npt_rd_record.record_index);
        position = int'(npt_rd_record.position);
        slot = int'(npt_rd_record.meta_slot);
        stub_starts++;
        check(!stub_busy[t], $sformatf("record start on busy tag %0d", t));
        check(!stub_open[t], $sformatf("record start on tag %0d with a record open", t));
        check(req_of_index.exists(index), $sformatf("record start of unknown record %0d", index));
        check(npt_rd_record.context_id == context_t'(CONTEXT_OF_READS), "record start context");
        check(position == index % 8, $sformatf("record %0d at position %0d", index, position));
        meta_ok = (stub_meta[slot][2*position] == meta_line(index, 0)) &&
            (stub_meta[slot][2*position+1] == meta_line(index, 1));
        check(meta_ok, $sformatf(
              "record %0d: metadata of slot %0d position %0d not in", index, slot, position));
        stub_open[t] = 1'b1;
        stub_busy[t] = 1'b1;
        stub_busy_until[t] = -1;
        stub_index[t] = index;
        stub_key_index[t] = index;
        stub_req[t] = req_of_index.exists(index) ? req_of_index[index] : 0;
        stub_lines[t] = 0;
        stub_result_done[t] = 1'b0;
        stub_result_due[t] = 1'b0;
        expect_data_tag.push_back(t);
        expect_data_index.push_back(index);
        if (fail_of_index.exists(index) && fail_of_index[index] == int'(FAULT_FAIL_EARLY)) begin
          stub_result_due[t]  = 1'b1;
          stub_result_pass[t] = 1'b0;
          stub_result_at[t]   = cycle + 1 + $urandom_range(cfg_result_delay_max);
        end
      end

      // Lines
      if (npt_rd_line_valid && rd_npt_line_ready) begin
        int t;
        t = int'(npt_rd_line.tag);
        if (npt_rd_line.kind == READ_META) begin
          stub_meta[npt_rd_line.meta_slot][npt_rd_line.line] = npt_rd_line.data;
        end else begin
          check(npt_rd_line.kind == READ_DATA, "line of a plain tag shown");
          check(stub_open[t], $sformatf("data line for tag %0d without a record", t));
          check(int'(npt_rd_line.line) == slot_line(stub_index[t], stub_lines[t]), $sformatf(
                "tag %0d line %0d expected %0d",
                t,
                npt_rd_line.line,
                slot_line(
                    stub_index[t], stub_lines[t]
                )
                ));
          begin
            logic [127:0] expect_line;
            for (int b = 0; b < 16; b++) begin
              expect_line[8*b+:8] = cipher_byte(longint'(stub_index[t] - INDEX_BASE) * RECORD_BYTES + SEALED_BASE +
                  16 * stub_lines[t] + b);
            end
            check(npt_rd_line.data == expect_line, $sformatf(
                  "tag %0d line %0d ciphertext", t, npt_rd_line.line));
          end
          stub_lines[t]++;
          if (stub_lines[t] == RECORD_LINES && !stub_result_due[t] && !stub_result_done[t]) begin
            stub_result_due[t]  = 1'b1;
            stub_result_pass[t] = !fail_of_index.exists(stub_index[t]);
            stub_result_at[t]   = cycle + 1 + $urandom_range(cfg_result_delay_max);
          end
        end
      end

      // Release: the record is over, and an answer not yet given is dropped
      if (npt_rd_release_valid) begin
        int t;
        t = int'(npt_rd_release_tag);
        stub_releases++;
        check(stub_open[t], $sformatf("release of tag %0d without a record", t));
        stub_open[t] = 1'b0;
        // A record start whose read ended before its data read is released without one
        if (!(npt_txo_valid && int'(npt_txo_desc.hdr.tag) % NUM_TAGS == t)) begin
          for (int k = 0; k < expect_data_tag.size(); k++) begin
            if (expect_data_tag[k] == t) begin
              expect_data_tag.delete(k);
              expect_data_index.delete(k);
              stub_drops++;
              break;
            end
          end
        end
        if (!stub_result_done[t]) begin
          stub_result_due[t] = 1'b0;
          if (result_valid_q && result_q.tag == tag_index_t'(t)) result_valid_q = 1'b0;
          stub_busy_until[t] = cycle + $urandom_range(cfg_busy_delay_max);
        end
      end

      // Offer the next due result
      if (!result_valid_q) begin
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (end_race_result_index >= 0 && stub_index[t] == end_race_result_index) continue;
          if (end_race_result_alone >= 0 && t != end_race_result_alone) continue;
          if (!result_valid_q && stub_result_due[t] && stub_result_at[t] <= cycle) begin
            stub_result_due[t] = 1'b0;
            result_valid_q = 1'b1;
            result_q = '{tag: tag_index_t'(t), pass: stub_result_pass[t]};
          end
        end
      end
      rd_npt_result_valid <= result_valid_q;
      rd_npt_result <= result_q;

      // Busy from record start until the answer or the release, and a while after
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (stub_busy[t] && stub_busy_until[t] >= 0 && cycle >= stub_busy_until[t]) begin
          stub_busy[t] = 1'b0;
        end
        rd_npt_busy[t] <= stub_busy[t];
      end
    end
    rd_npt_record_ready <= end_race_record_own ? end_race_record_ready :
        ($urandom_range(99) < cfg_record_ready_percent);
    rd_npt_line_ready   <= ($urandom_range(99) < cfg_line_ready_percent);
  end

  assign rd_cpb_keystream_data = keystream_q;

  // Inbound records waiting for verify, in stretches of a few hundred cycles
  always @(posedge clk) begin
    if (cycle % 256 == 0) begin
      sea_npt_verify_waiting <= ($urandom_range(99) < cfg_verify_waiting_percent);
    end
  end

  // Count walker entries, tags in use with both kinds of read, and prepared pieces
  always @(posedge clk) begin
    if (rst_n) begin
      int walk;
      int sealed_tags;
      int plain_tags;
      walk = $countones(dut.u_np_track.u_issue.gen_walk.u_walk.valid_q);
      sealed_tags = 0;
      plain_tags = 0;
      for (int t = 0; t < 256; t++) begin
        if (sub_live[t] && sub_kind[t] == SUB_PLAIN) plain_tags++;
        else if (sub_live[t]) sealed_tags++;
      end
      if (walk > most_walk) most_walk = walk;
      if ($countones(dut.u_np_track.tag_wait_vector) > most_tags)
        most_tags = $countones(dut.u_np_track.tag_wait_vector);
      if ($countones(
              dut.u_np_track.tag_wait_vector
          ) == NUM_TAGS && sealed_tags > 0 && plain_tags > 0)
        full_mixed++;
      if (dut.u_np_track.prep_discard) discards++;
      if (dut.u_np_track.prep_pick) prepared++;
    end
  end

  // Requester, completer and monitor
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_gva_read_dir_sealed: watchdog at cycle %0d", cycle);
    tick_count = (tick_count + 1) % cfg_tick_cycles;
    if (!race_active) svc_npt_tick_us <= end_race_tick_own ? end_race_tick : (tick_count == 0);
    completer_pnum_next <= completer_pnum;
    if (!rst_n) begin
      rxp_npt_valid <= 1'b0;
      rxp_cpl_valid <= 1'b0;
      send_active = 1'b0;
      mon_active  = 1'b0;
    end else if (!race_active) begin
      if (npt_requester_events[EVENT_POISON_DROP]) seen_poison++;
      if (npt_requester_events[EVENT_CPL_ERROR]) seen_errors++;
      if (npt_requester_events[EVENT_CPL_TIMEOUT]) seen_timeouts++;
      check(!npt_completer_events[EVENT_UNEXPECTED_CPL], "completion counted as unexpected");

      // Requester: offer reads
      if (rxp_npt_valid && npt_rxp_ready) begin
        if (!requester_status.link_up) req_excused[id_of(rxp_npt_desc.hdr.requester_id)] = 1'b1;
        rxp_npt_valid <= 1'b0;
      end
      if ((!rxp_npt_valid || npt_rxp_ready) && pending_ids.size() > 0 && requester_status.link_up
          && $urandom_range(
              3
          ) != 0) begin
        int id;
        gva_desc_t desc;
        id = pending_ids.pop_front();
        desc = '0;
        desc.hdr.kind = KIND_MRD;
        desc.hdr.tc = req_tc[id];
        desc.hdr.attr = req_attr[id];
        desc.hdr.length_dw = req_length[id];
        desc.hdr.requester_id = bdf_t'(id);
        desc.hdr.tag = req_tag[id];
        desc.hdr.first_be = req_first_be[id];
        desc.hdr.last_be = req_last_be[id];
        desc.hdr.address = req_address[id][63:2];
        desc.verdict = req_sealed[id] ? VERDICT_SEALED : VERDICT_FORWARD;
        desc.sealed = req_sealed[id];
        desc.internal = req_engine[id];
        desc.context_id = context_t'(CONTEXT_OF_READS);
        desc.record_index = req_sealed[id] ? 32'(index_of(req_start[id])) : 32'h0BAD_0BAD;
        desc.pnum = pnum_t'(id * 3);
        req_sent[id] = 1'b1;
        rxp_npt_valid <= 1'b1;
        rxp_npt_desc  <= desc;
      end

      // Completer: take sub-requests
      if (npt_txo_valid && txo_npt_ready) observe_sub(npt_txo_desc);
      txo_npt_ready <= end_race_txo_own ? end_race_txo_ready : ($urandom_range(
          99
      ) < cfg_txo_ready_percent);

      // Completer: send completions
      if (rxp_cpl_valid && cpl_rxp_ready) begin
        if (send_beat == 0) completer_pnum = completer_pnum + 1'b1;
        if (send_beat == send_beats - 1) begin
          send_active = 1'b0;
          sub_items_left[send_item.tag]--;
          if (sub_items_left[send_item.tag] == 0) begin
            sub_live[send_item.tag] = 1'b0;
            sub_delivered[send_item.tag] = 1'b1;
            if (sub_kind[send_item.tag] == SUB_META) begin
              req_group_in[sub_req[send_item.tag]][sub_group[send_item.tag]] = 1'b1;
            end
            if (sub_kind[send_item.tag] == SUB_DATA && sub_record[send_item.tag] == 0) begin
              first_record_in[sub_req[send_item.tag]] = cycle;
            end
          end
        end
        send_beat++;
        rxp_cpl_valid <= 1'b0;
      end
      if (!send_active && completer_status.link_up) begin
        int pick;
        pick = pick_item();
        if (pick >= 0) begin
          send_item = items[pick];
          items.delete(pick);
          send_active = 1'b1;
          send_beat = 0;
          send_beats = (send_item.status == CPL_SC) ?
              1 + int'((send_item.lo % 16 / 4 + (send_item.hi + 3) / 4 - send_item.lo / 4 + 3) / 4) : 1;
          begin
            int id;
            bit fault;
            id = sub_req[send_item.tag];
            fault = send_item.status != CPL_SC || send_item.poisoned;
            // A sealed read counts the completion that ends it, once; a plain read counts each
            // error completion
            if (!req_sealed[id]) begin
              if (send_item.status != CPL_SC) expect_errors++;
            end else if (fault && !req_counted[id] && !req_final[id]) begin
              req_counted[id] = 1'b1;
              if (send_item.status != CPL_SC) expect_errors++;
              else expect_poison++;
            end
          end
        end
      end
      if (send_active && (!rxp_cpl_valid || cpl_rxp_ready)) begin
        gva_beat_t beat;
        beat = '0;
        beat.sop = (send_beat == 0);
        beat.eop = (send_beat == send_beats - 1);
        if (send_beat == 0) begin
          beat.data = 128'(item_desc(send_item));
          rxp_cpl_desc <= item_desc(send_item);
        end else begin
          beat.data = item_line(send_item, send_beat);
        end
        rxp_cpl_valid <= 1'b1;
        rxp_cpl_beat  <= beat;
      end

      // Requester: receive completions
      // Both outputs share the buffer's output stage, so one monitor follows them in order
      if ((cpb_txo_valid && txo_cpb_ready) || (cpb_copy_valid && copy_cpb_ready)) begin
        gva_beat_t beat;
        beat = cpb_copy_valid ? cpb_copy_beat : cpb_txo_beat;
        if (beat.sop) begin
          check(!mon_active, "sop before the previous completion ended");
          monitor_header(cpb_copy_valid ? cpb_copy_desc : cpb_txo_desc, cpb_copy_valid);
        end else if (mon_active) begin
          monitor_data(beat);
        end else begin
          check(req_excused[mon_id], "data beat outside a completion");
        end
      end
      txo_cpb_ready  <= ($urandom_range(99) < cfg_cpb_ready_percent);
      copy_cpb_ready <= ($urandom_range(99) < cfg_copy_ready_percent);
    end else begin
      race_watch();
    end
  end

  // Completer side TX: a sub-request taken with the link up leaves in order after a random
  // delay, and is reported in the next cycle as the TX orderer reports it. The sweep races
  // wait for these reports too.
  always @(posedge clk) begin
    txo_npt_sent_valid <= 1'b0;
    if (!rst_n || !completer_status.link_up) begin
      tx_at.delete();
      tx_tag.delete();
    end else if (tx_at.size() > 0 && tx_at[0] <= cycle) begin
      txo_npt_sent_valid <= 1'b1;
      txo_npt_sent_tag   <= tx_tag[0];
      sub_sent_at[tx_tag[0]] = cycle + 1;
      void'(tx_tag.pop_front());
      void'(tx_at.pop_front());
    end
    if (rst_n && npt_txo_valid && txo_npt_ready && completer_status.link_up) begin
      tx_at.push_back(cycle + $urandom_range(cfg_tx_delay_max));
      tx_tag.push_back(npt_txo_desc.hdr.tag);
    end
  end

  // Reads in the request table, by entry, and whether a link was up in the cycle before
  int index_req               [NUM_TAGS];
  bit completer_was_up = 1'b0;
  bit requester_was_up = 1'b0;
  bit txo_shown = 1'b0;

  // A link fall ends every read in the tracker, and a requester link fall spares the copy
  // engine's reads
  task automatic end_reads(bit engine_too);
    for (int r = 0; r < NUM_TAGS; r++) begin
      int id;
      id = index_req[r];
      if (id > 0 && req_taken[id] && !req_final[id] && req_end_cycle[id] < 0 &&
          (engine_too || !req_engine[id]))
        req_end_cycle[id] = cycle;
    end
  endtask

  // Ends of reads, at the end port and by link falls, and the sub-requests shown toward
  // tx_order. A sub-request is issued in the cycle before it is shown, and no sub-request of a
  // sealed read may be issued in or after the cycle in which that read ended.
  always @(posedge clk) begin
    if (!rst_n) begin
      completer_was_up = 1'b0;
      requester_was_up = 1'b0;
      txo_shown = 1'b0;
      for (int r = 0; r < NUM_TAGS; r++) index_req[r] = 0;
    end else begin
      // Ends
      if (completer_was_up && !completer_status.link_up) end_reads(1'b1);
      if (requester_was_up && !requester_status.link_up) end_reads(1'b0);
      completer_was_up = completer_status.link_up;
      requester_was_up = requester_status.link_up;
      if (dut.u_np_track.end_valid) begin
        int id;
        id = index_req[int'(dut.u_np_track.end_request)];
        if (id > 0 && req_end_cycle[id] < 0) req_end_cycle[id] = cycle;
      end

      // Reads taken into the request table
      if (dut.u_np_track.take_keep) begin
        int id;
        id = id_of(dut.u_np_track.head_desc.hdr.requester_id);
        if (id < MAX_REQUESTS) begin
          index_req[int'(dut.u_np_track.free_request)] = id;
          req_taken[id] = 1'b1;
          req_index[id] = int'(dut.u_np_track.free_request);
        end else begin
          index_req[int'(dut.u_np_track.free_request)] = 0;
        end
      end

      // Sub-requests shown toward tx_order
      if (npt_txo_valid && !txo_shown) begin
        int id;
        id = id_of(npt_txo_desc.hdr.requester_id);
        txo_shown = 1'b1;
        if (id < MAX_REQUESTS && req_used[id] && req_sealed[id]) begin
          check(req_end_cycle[id] < 0 || cycle - 1 < req_end_cycle[id], $sformatf(
                "read %0d: host read issued in cycle %0d, at or after its end in cycle %0d",
                id,
                cycle - 1,
                req_end_cycle[id]
                ));
        end
        end_race_note_issue(id, cycle - 1, {npt_txo_desc.hdr.address, 2'b00});
      end
      if (npt_txo_valid && txo_npt_ready) txo_shown = 1'b0;
    end
  end

  task automatic set_sizes(int mps, int mrrs, int rcb);
    cfg_mps  = mps;
    cfg_mrrs = mrrs;
    cfg_rcb  = rcb;
    requester_status.max_payload <= size_code_e'(size_code_of(mps));
    completer_status.max_read_request <= size_code_e'(size_code_of(mrrs));
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until every read of the phase has ended, then check the verifier links are idle
  // Wait until every enclave read of the phase has ended
  task automatic wait_enclave_reads(longint limit);
    longint start;
    bit busy;
    start = cycle;
    do begin
      wait_cycles(32);
      busy = 1'b0;
      for (
          int id = first_id_of_phase; id != next_id; id = (id == MAX_REQUESTS - 1) ? 1 : id + 1
      ) begin
        if (req_used[id] && !req_engine[id] && !req_final[id] && !req_excused[id]) busy = 1'b1;
      end
    end while (busy && cycle - start < limit);
    check(!busy, "enclave reads did not end while the copy engine was stalled");
  endtask

  task automatic drain(string phase, longint limit);
    longint start;
    bit busy;
    start = cycle;
    do begin
      wait_cycles(64);
      busy = (pending_ids.size() > 0) || mon_active || send_active;
      for (
          int id = first_id_of_phase; id != next_id; id = (id == MAX_REQUESTS - 1) ? 1 : id + 1
      ) begin
        if (req_used[id] && !req_final[id] && !req_excused[id]) busy = 1'b1;
      end
    end while (busy && cycle - start < limit);
    for (
        int id = first_id_of_phase; id != next_id; id = (id == MAX_REQUESTS - 1) ? 1 : id + 1
    ) begin
      if (req_used[id] && !req_excused[id]) begin
        check(req_final[id], $sformatf("%s: read %0d got no final completion", phase, id));
      end
    end
  endtask

  // After the completer has answered everything, every record start has had its release
  task automatic settle(string phase);
    longint start;
    int open;
    start = cycle;
    do begin
      wait_cycles(64);
      open = 0;
      for (int t = 0; t < NUM_TAGS; t++) if (stub_open[t]) open++;
    end while ((open > 0 || items.size() > 0 || send_active) && cycle - start < 200000);
    check(open == 0, $sformatf("%s: %0d record starts without a release", phase, open));
    check(stub_starts == stub_releases, $sformatf(
          "%s: %0d record starts, %0d releases", phase, stub_starts, stub_releases));
    check(expect_data_tag.size() == 0, $sformatf(
          "%s: %0d record starts without a data read", phase, expect_data_tag.size()));
  endtask

  task automatic start_phase(string name);
    first_id_of_phase = next_id;
    $display("tb_gva_read_dir_sealed: phase %s at cycle %0d (%0d passed, %0d failed)", name, cycle,
             passed, failed);
  endtask

  // A mix of sealed reads of every size and alignment, with plain reads between them
  task automatic random_reads(int count, int fault_percent, int plain_percent);
    for (int i = 0; i < count; i++) begin
      int offset;
      int bytes;
      fault_e fault;
      bit sealed;
      sealed = ($urandom_range(99) >= plain_percent);
      case ($urandom_range(
          5
      ))
        0: begin
          offset = 0;
          bytes  = 4096;
        end
        1: begin
          offset = 256 * $urandom_range(15);
          bytes  = 256 * (1 + $urandom_range(15 - offset / 256));
        end
        2: begin
          offset = $urandom_range(4095);
          bytes  = 1 + $urandom_range(63);
        end
        default: begin
          offset = $urandom_range(4095);
          bytes  = 1 + $urandom_range(4095);
        end
      endcase
      if (offset + bytes > 4096) bytes = 4096 - offset;
      fault = FAULT_NONE;
      if (sealed && $urandom_range(99) < fault_percent) fault = fault_e'(1 + $urandom_range(10));
      if (sealed && $urandom_range(99) < cfg_engine_percent) begin
        int id;
        // A fill read covers whole records
        offset = offset / RECORD_BYTES * RECORD_BYTES;
        bytes  = (bytes + RECORD_BYTES - 1) / RECORD_BYTES * RECORD_BYTES;
        if (offset + bytes > 4096) bytes = 4096 - offset;
        id = make_read(sealed, offset, bytes, fault, $urandom_range(15));
        req_engine[id] = 1'b1;
      end else begin
        void'(make_read(sealed, offset, bytes, fault, $urandom_range(15)));
      end
    end
  endtask

  task automatic count_check(string phase);
    check(seen_poison == expect_poison, $sformatf(
          "%s: %0d poison drops counted, %0d sent", phase, seen_poison, expect_poison));
    check(seen_errors == expect_errors, $sformatf(
          "%s: %0d completer errors counted, %0d sent", phase, seen_errors, expect_errors));
  endtask

  `include "gva_end_race.svh"

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rxp_npt_valid = 1'b0;
    rxp_npt_desc = '0;
    rxp_cpl_valid = 1'b0;
    rxp_cpl_beat = '0;
    rxp_cpl_desc = '0;
    txo_npt_ready = 1'b1;
    txo_cpb_ready = 1'b1;
    copy_cpb_ready = 1'b1;
    svc_npt_tick_us = 1'b0;
    svc_npt_timeout_us = 16'd50;
    completer_pnum_next = '0;
    rd_npt_record_ready = 1'b1;
    rd_npt_line_ready = 1'b1;
    rd_npt_result = '0;
    for (int s = 0; s < META_SLOTS; s++) for (int l = 0; l < 16; l++) stub_meta[s][l] = '0;
    for (int t = 0; t < NUM_TAGS; t++) stub_key_index[t] = 0;
    requester_status = '{
        link_up: 1'b1,
        bus_master_enable: 1'b1,
        bdf: REQUESTER_BDF,
        max_payload: SIZE_512,
        max_read_request: SIZE_512
    };
    completer_status = '{
        link_up: 1'b1,
        bus_master_enable: 1'b1,
        bdf: COMPLETER_BDF,
        max_payload: SIZE_256,
        max_read_request: SIZE_4096
    };
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;

    // Run only the end races when asked
    if ($test$plusargs("end_races_only")) begin
      end_races();
      $display("tb_gva_read_dir_sealed: %0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "tb_gva_read_dir_sealed: failures");
      $finish;
    end

    // Whole and partial records, one at a time
    begin
      start_phase("directed records");
      cfg_result_delay_max = 0;
      void'(make_read(1'b1, 0, 256, FAULT_NONE, 0));
      drain("whole record", 20000);
      void'(make_read(1'b1, 'h13, 100, FAULT_NONE, 0));
      drain("part of a record", 20000);
      void'(make_read(1'b1, 200, 300, FAULT_NONE, 0));
      drain("two records", 20000);
      void'(make_read(1'b1, 0, 4096, FAULT_NONE, 0));
      drain("4 KiB", 40000);
      void'(make_read(1'b1, 'h5FE, 3, FAULT_NONE, 0));
      drain("three bytes", 20000);
      void'(make_read(1'b1, 'h700, 2304, FAULT_NONE, 0));
      drain("group boundary", 40000);
      settle("directed records");
      // First plaintext beat within 32 cycles of the last beat of the first record
      for (int id = first_id_of_phase; id != next_id; id++) begin
        $display("tb_gva_read_dir_sealed: read %0d first beat %0d cycles after its first record",
                 id, first_beat_out[id] - first_record_in[id]);
        check(first_record_in[id] >= 0 && first_beat_out[id] - first_record_in[id] <= 32, $sformatf(
              "read %0d first beat %0d cycles after its first record",
              id,
              first_beat_out[id] - first_record_in[id]
              ));
      end
      cfg_result_delay_max = 20;
    end

    // Random reads over the size settings, interleaved completions and back-pressure
    begin
      static
      int
      sizes[6][3] = '{
          '{512, 4096, 64},
          '{128, 128, 64},
          '{256, 512, 128},
          '{128, 4096, 128},
          '{512, 256, 64},
          '{256, 128, 128}
      };
      cfg_txo_ready_percent = 70;
      cfg_cpb_ready_percent = 80;
      cfg_record_ready_percent = 60;
      cfg_line_ready_percent = 75;
      cfg_verify_waiting_percent = 30;
      for (int s = 0; s < 6; s++) begin
        set_sizes(sizes[s][0], sizes[s][1], sizes[s][2]);
        start_phase($sformatf("random mps %0d mrrs %0d rcb %0d", cfg_mps, cfg_mrrs, cfg_rcb));
        random_reads(40, 0, 25);
        drain("random", 600000);
        settle("random");
      end
      $display(
          "tb_gva_read_dir_sealed: at most %0d walker entries and %0d tags in use, %0d cycles with every tag taken by sealed and plain reads",
          most_walk, most_tags, full_mixed);
      check(most_walk == WALK_DEPTH, $sformatf("the walker never held %0d sealed reads", WALK_DEPTH
            ));
      check(full_mixed > 0, $sformatf(
            "never were all %0d tags in use by sealed and plain reads together", NUM_TAGS));
      cfg_verify_waiting_percent = 0;
    end

    // Faults: verifier fail, poisoned, UR and CA metadata and data, dropped completions
    begin
      static int fault_sizes[2] = '{4096, 128};
      svc_npt_timeout_us <= 16'd50;
      cfg_tick_cycles = 16;
      for (int s = 0; s < 2; s++) begin
        set_sizes(256, fault_sizes[s], 64);
        start_phase($sformatf("faults mrrs %0d", cfg_mrrs));
        seen_poison   = 0;
        expect_poison = 0;
        seen_errors   = 0;
        expect_errors = 0;
        seen_timeouts = 0;
        for (int f = 1; f <= 11; f++) begin
          for (int k = 0; k < 3; k++) begin
            void'(make_read(
                1'b1,
                256 * $urandom_range(
                    3
                ) + $urandom_range(
                    255
                ),
                512 + $urandom_range(
                    3000
                ),
                fault_e'(f),
                $urandom_range(
                    8)
            ));
          end
        end
        random_reads(30, 30, 20);
        drain("faults", 800000);
        settle("faults");
        count_check("faults");
        begin
          int drops;
          drops = 0;
          for (int id = first_id_of_phase; id != next_id; id++) begin
            if (req_fault[id] == FAULT_META_DROP || req_fault[id] == FAULT_DATA_DROP) drops++;
          end
          check(seen_timeouts == drops, $sformatf(
                "faults: %0d timeouts counted, %0d dropped", seen_timeouts, drops));
          $display("tb_gva_read_dir_sealed: %0d poison drops, %0d completer errors, %0d timeouts",
                   seen_poison, seen_errors, seen_timeouts);
          check(seen_poison > 0 && seen_errors > 0 && seen_timeouts > 0,
                "faults: some kind of fault was never seen");
        end
      end
    end

    // Copy engine fill reads mixed with enclave reads: completions of whole records or halves
    // at max payload 128 go to the copy engine, with errors and a stalled copy engine
    begin
      static int engine_sizes[3][3] = '{'{128, 4096, 64}, '{256, 128, 64}, '{512, 512, 128}};
      cfg_engine_percent = 50;
      cfg_copy_ready_percent = 60;
      for (int s = 0; s < 3; s++) begin
        set_sizes(engine_sizes[s][0], engine_sizes[s][1], engine_sizes[s][2]);
        start_phase($sformatf("engine reads mps %0d mrrs %0d rcb %0d", cfg_mps, cfg_mrrs, cfg_rcb));
        engine_completions = 0;
        random_reads(40, 0, 25);
        drain("engine reads", 800000);
        settle("engine reads");
        check(engine_completions > 0, "engine reads: no completion reached the copy engine");
      end

      set_sizes(256, 4096, 64);
      start_phase("engine faults");
      seen_poison   = 0;
      expect_poison = 0;
      seen_errors   = 0;
      expect_errors = 0;
      seen_timeouts = 0;
      random_reads(60, 40, 20);
      drain("engine faults", 800000);
      settle("engine faults");
      count_check("engine faults");

      start_phase("copy engine stalled");
      cfg_copy_ready_percent = 0;
      begin
        int id;
        id = make_read(1'b1, 0, RECORD_BYTES, FAULT_NONE, 0);
        req_engine[id] = 1'b1;
      end
      wait_cycles(200);
      for (int i = 0; i < 6; i++)
      void'(make_read(1'b1, RECORD_BYTES * i, RECORD_BYTES * 2, FAULT_NONE, 0));
      wait_enclave_reads(200000);
      cfg_copy_ready_percent = 100;
      drain("copy engine stalled", 200000);
      settle("copy engine stalled");
      cfg_engine_percent = 0;
    end

    // A slow verifier: late answers and long busy times, so that tags wait for it
    begin
      set_sizes(256, 512, 64);
      start_phase("slow verifier");
      cfg_result_delay_max = 400;
      cfg_busy_delay_max = 300;
      cfg_record_ready_percent = 20;
      cfg_line_ready_percent = 30;
      // The held completion stream delays data far beyond the shortest timeout
      svc_npt_timeout_us <= 16'd2000;
      random_reads(30, 10, 20);
      drain("slow verifier", 800000);
      settle("slow verifier");
      cfg_result_delay_max = 20;
      cfg_busy_delay_max   = 20;
      svc_npt_timeout_us <= 16'd50;
    end

    // Verifier fails that come after the first beat of their record was prepared
    begin
      set_sizes(256, 4096, 64);
      start_phase("fail after a prepared beat");
      cfg_record_ready_percent = 100;
      cfg_line_ready_percent = 100;
      cfg_result_delay_max = 60;
      discards = 0;
      for (int k = 0; k < 12; k++) begin
        void'(make_read(1'b1, 0, 1024, FAULT_FAIL, $urandom_range(3)));
        void'(make_read(1'b0, $urandom_range(255), 300, FAULT_NONE, 0));
      end
      drain("fail after a prepared beat", 200000);
      settle("fail after a prepared beat");
      $display("tb_gva_read_dir_sealed: %0d prepared pieces dropped at a fail", discards);
      check(discards > 0, "no prepared piece was dropped by its fail");
      cfg_result_delay_max = 20;
    end

    // Reads whose every record fails: only the first fail is taken, and the others are
    // withdrawn by the releases of their tags
    begin
      int taken;
      set_sizes(256, 4096, 64);
      start_phase("every record fails");
      cfg_record_ready_percent = 100;
      cfg_line_ready_percent = 100;
      cfg_result_delay_max = 40;
      for (int k = 0; k < 12; k++) begin
        void'(make_read(1'b1, 0, 1024 + 256 * (k % 4), FAULT_FAIL_ALL, 0));
        void'(make_read(1'b0, $urandom_range(255), 300, FAULT_NONE, 0));
      end
      drain("every record fails", 200000);
      settle("every record fails");
      taken = 0;
      for (int id = first_id_of_phase; id != next_id; id++) begin
        if (req_sealed[id]) begin
          check(stub_fails_of_read[id] == 1, $sformatf(
                "read %0d: %0d fails taken, expected one", id, stub_fails_of_read[id]));
          taken += stub_fails_of_read[id];
        end
      end
      $display("tb_gva_read_dir_sealed: %0d fails taken for 12 reads of failing records", taken);
      cfg_result_delay_max = 20;
    end

    // Reads whose every completion is poisoned or failed count one case each
    begin
      int poison_before;
      int errors_before;
      set_sizes(256, 4096, 64);
      start_phase("one count per read");
      cfg_record_ready_percent = 100;
      cfg_line_ready_percent = 100;
      poison_before = seen_poison;
      errors_before = seen_errors;
      for (int k = 0; k < 4; k++) begin
        void'(make_read(1'b1, 2 * RECORD_BYTES, 2 * RECORD_BYTES, FAULT_POISON_ALL, 0));
        void'(make_read(1'b1, 2 * RECORD_BYTES, 2 * RECORD_BYTES, FAULT_UR_ALL, 0));
        void'(make_read(1'b1, 2 * RECORD_BYTES, 2 * RECORD_BYTES, FAULT_CA_ALL, 0));
      end
      drain("one count per read", 200000);
      settle("one count per read");
      wait_cycles(10);
      $display("tb_gva_read_dir_sealed: %0d poison drops and %0d completer errors for 12 reads",
               seen_poison - poison_before, seen_errors - errors_before);
      check(seen_poison - poison_before == 4, "poison drops of four poisoned reads");
      check(seen_errors - errors_before == 8, "completer errors of eight failed reads");
      count_check("one count per read");
    end

    // Reads that fail on a middle record while the verifier is slow to take lines and the host
    // link is slow to send reads. No line offer may be withdrawn, and no host read of a read may
    // be issued in or after the cycle of its end.
    begin
      set_sizes(256, 4096, 64);
      start_phase("middle record fails");
      cfg_line_ready_percent = 25;
      cfg_tx_delay_max = 40;
      cfg_result_delay_max = 4;
      // The slow line port delays data far beyond the shortest timeout
      svc_npt_timeout_us <= 16'd2000;
      for (int k = 0; k < 48; k++) begin
        void'(make_read(1'b1, 0, 4096, (k % 3 == 0) ? FAULT_FAIL_EARLY : FAULT_FAIL,
                        (k * 5) % RECORDS_PER_PAGE));
        if (k % 4 == 0) void'(make_read(1'b1, 0, 4096, FAULT_NONE, 0));
      end
      drain("middle record fails", 800000);
      settle("middle record fails");
      cfg_line_ready_percent = 100;
      cfg_tx_delay_max = 2;
      cfg_result_delay_max = 20;
      svc_npt_timeout_us <= 16'd50;
    end

    // Timeout with the walker full, then a full load
    begin
      set_sizes(512, 4096, 64);
      start_phase("timeout with the walker full");
      cfg_record_ready_percent = 100;
      cfg_line_ready_percent   = 100;
      cfg_hold_completions     = 1'b1;
      // With few tags a long plain read would hold the queue head and keep the walker from
      // filling, so the plain reads are single sub-requests there
      for (int i = 0; i < (PRODUCT_SIZES ? 8 : WALK_DEPTH); i++) begin
        void'(make_read(1'b1, 0, 4096, FAULT_NONE, 0));
        void'(make_read(1'b0, 0, PRODUCT_SIZES ? 2048 : 256, FAULT_NONE, 0));
      end
      wait_cycles(600);
      check($countones(dut.u_np_track.u_issue.gen_walk.u_walk.valid_q) == WALK_DEPTH,
            "timeout: the walker is not full");
      for (int id = first_id_of_phase; id != next_id; id++) req_abort_ok[id] = 1'b1;
      items.delete();
      seen_timeouts = 0;
      drain("timeout with the walker full", 200000);
      items.delete();
      cfg_hold_completions = 1'b0;
      for (int t = 0; t < 256; t++) sub_live[t] = 1'b0;
      expect_data_tag.delete();
      expect_data_index.delete();
      settle("timeout with the walker full");
      check(seen_timeouts > 0, "timeout: no timeout counted");
      start_phase("after the timeout");
      random_reads(30, 0, 20);
      drain("after the timeout", 400000);
      settle("after the timeout");
    end

    // Throughput of 4 KiB sealed reads with a 1 us round trip and a verifier at line rate
    begin
      longint first;
      longint last;
      longint bytes;
      real gbps;
      set_sizes(512, 4096, 256);
      start_phase("throughput");
      cfg_txo_ready_percent = 100;
      cfg_cpb_ready_percent = 100;
      cfg_delay_min = ROUND_TRIP - 17;
      cfg_delay_max = ROUND_TRIP - 17;
      cfg_result_delay_max = 4;
      cfg_busy_delay_max = 4;
      svc_npt_timeout_us <= 16'd2000;
      // The target is for the product sizes, so fewer reads are timed at other sizes
      for (int i = 0; i < (PRODUCT_SIZES ? 16 : 2); i++) begin
        void'(make_read(1'b1, 0, 4096, FAULT_NONE, 0));
      end
      drain("throughput", 200000);
      settle("throughput");
      first = -1;
      last  = 0;
      bytes = 0;
      for (int id = first_id_of_phase; id != next_id; id++) begin
        if (first < 0 || first_beat_out[id] < first) first = first_beat_out[id];
        if (last_beat_out[id] > last) last = last_beat_out[id];
        bytes += req_end[id] - req_start[id];
      end
      gbps = real'(bytes) * 8.0 * 0.533 / real'(last - first + 1);
      $display("tb_gva_read_dir_sealed: sealed-read throughput %0.2f Gb/s over %0d bytes", gbps,
               bytes);
      if (PRODUCT_SIZES) begin
        check(gbps >= 45.0, $sformatf("sealed-read throughput %0.2f Gb/s, under 45", gbps));
      end
      cfg_delay_min = 4;
      cfg_delay_max = 120;
      cfg_result_delay_max = 20;
      cfg_busy_delay_max = 20;
      svc_npt_timeout_us <= 16'd50;
    end

    // Completer link down with sealed reads out
    begin
      set_sizes(512, 4096, 64);
      start_phase("completer link down");
      cfg_record_ready_percent = 100;
      cfg_line_ready_percent   = 100;
      for (int i = 0; i < 12; i++) void'(make_read(1'b1, 0, 4096, FAULT_NONE, 0));
      wait_cycles(400);
      cfg_hold_completions = 1'b1;
      wait_cycles(200);
      wait (!send_active);
      @(posedge clk);
      completer_status.link_up <= 1'b0;
      for (int id = first_id_of_phase; id != next_id; id++) req_abort_ok[id] = 1'b1;
      wait_cycles(2);
      items.delete();
      for (int t = 0; t < 256; t++) sub_live[t] = 1'b0;
      wait_cycles(300);
      completer_status.link_up <= 1'b1;
      cfg_hold_completions = 1'b0;
      drain("completer link down", 200000);
      expect_data_tag.delete();
      expect_data_index.delete();
      settle("completer link down");
      start_phase("after completer link down");
      random_reads(20, 0, 20);
      drain("after completer link down", 400000);
      settle("after completer link down");
    end

    // Completer link down and up again three times with the walker full, at the metadata, the
    // data and the verify stage, then a full load that must complete
    begin
      static string stages[3] = '{"metadata out", "data out", "verifying"};
      set_sizes(512, 4096, 64);
      cfg_record_ready_percent = 100;
      cfg_line_ready_percent   = 100;
      for (int stage = 0; stage < 3; stage++) begin
        start_phase($sformatf("completer link down %0d at stage %s", stage + 1, stages[stage]));
        cfg_hold_completions = (stage == 0);
        cfg_result_delay_max = (stage == 2) ? 4000 : 20;
        for (int i = 0; i < (PRODUCT_SIZES ? 6 : WALK_DEPTH); i++) begin
          void'(make_read(1'b1, 0, 4096, FAULT_NONE, 0));
          if (PRODUCT_SIZES) void'(make_read(1'b0, $urandom_range(255), 700, FAULT_NONE, 0));
          else void'(make_read(1'b0, $urandom_range(55), 200, FAULT_NONE, 0));
        end
        wait_cycles((stage == 0) ? 300 : 250 * stage);
        cfg_hold_completions = 1'b1;
        wait_cycles(20);
        wait (!send_active);
        @(posedge clk);
        check($countones(dut.u_np_track.u_issue.gen_walk.u_walk.valid_q) == WALK_DEPTH, $sformatf(
              "link down %0d: the walker is not full", stage + 1));
        begin
          int waiting;
          int verifying;
          waiting   = 0;
          verifying = 0;
          for (int t = 0; t < NUM_TAGS; t++) begin
            if (stub_open[t] && stub_lines[t] < RECORD_LINES) waiting++;
            if (stub_open[t] && stub_lines[t] == RECORD_LINES && !stub_result_done[t]) verifying++;
          end
          $display(
              "tb_gva_read_dir_sealed: link down with %0d records waiting for data, %0d verifying",
              waiting, verifying);
          check(stage == 0 || waiting + verifying > 0, "link down with no record started");
          check(stage != 2 || verifying > 0, "link down with no record verifying");
        end
        completer_status.link_up <= 1'b0;
        for (int id = first_id_of_phase; id != next_id; id++) req_abort_ok[id] = 1'b1;
        wait_cycles(2);
        items.delete();
        for (int t = 0; t < 256; t++) sub_live[t] = 1'b0;
        wait_cycles(100 + $urandom_range(200));
        completer_status.link_up <= 1'b1;
        cfg_hold_completions = 1'b0;
        drain($sformatf("completer link down %0d", stage + 1), 200000);
        expect_data_tag.delete();
        expect_data_index.delete();
        settle($sformatf("completer link down %0d", stage + 1));
      end
      cfg_result_delay_max = 20;
      start_phase("load after three completer link downs");
      for (int i = 0; i < 8; i++) void'(make_read(1'b1, 0, 4096, FAULT_NONE, 0));
      random_reads(40, 0, 25);
      drain("load after three completer link downs", 600000);
      settle("load after three completer link downs");
    end

    // Requester link down with sealed reads out
    begin
      start_phase("requester link down");
      for (int i = 0; i < 12; i++) void'(make_read(1'b1, 0, 4096, FAULT_NONE, 0));
      wait_cycles(600);
      @(posedge clk);
      requester_status.link_up <= 1'b0;
      requester_down_cycle = cycle;
      for (int id = first_id_of_phase; id != next_id; id++) begin
        if (req_sent[id]) req_excused[id] = 1'b1;
      end
      wait_cycles(3000);
      requester_status.link_up <= 1'b1;
      wait_cycles(10);
      drain("requester link down", 200000);
      settle("requester link down");
      expect_data_tag.delete();
      expect_data_index.delete();
      start_phase("after requester link down");
      requester_down_cycle = -1;
      random_reads(20, 0, 20);
      drain("after requester link down", 400000);
      settle("after requester link down");
    end

    // Sealed reads that end in the cycle in which the walker would issue their next step
    end_races();

    // Link down, last completion, new issue and long completion of plain reads around the sweep's
    // visit of the same tag, in the build with sealed reads
    begin
      start_phase("sweep races");
      for (int kind = 0; kind < 4; kind++) begin
        for (int offset = -3; offset <= 3; offset++) sweep_race(race_e'(kind), offset);
      end
      svc_npt_timeout_us <= 16'(cfg_timeout_us);
      settle("sweep races");
    end

    $display("tb_gva_read_dir_sealed: %0d record starts, %0d passes, %0d fails, %0d dropped",
             stub_starts, stub_passes, stub_fails, stub_drops);
    $display("tb_gva_read_dir_sealed: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_gva_read_dir_sealed: failures");
    $finish;
  end

endmodule
/* verilator lint_on WIDTHEXPAND */
