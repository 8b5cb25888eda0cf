// Read path unit testbench

// The model mixes int and longint arithmetic on purpose, so width growth is not flagged here
/* verilator lint_off WIDTHEXPAND */
module tb_gva_read_dir;

  import gva_pkg::*;

  localparam int MAX_REQUESTS = 8192;
  localparam int MAX_ITEMS = 4096;
  localparam int MAX_POISON = 72;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam bdf_t COMPLETER_BDF = 16'h0A18;
  localparam bdf_t REQUESTER_BDF = 16'h0300;
  // Cycles that a Completer Abort may come after the set timeout plus 2 us, by the interface
  localparam longint TIMEOUT_LATE_CYCLES = 48;

  // Fault injected on one sub-request of a read
  typedef enum int {
    FAULT_NONE = 0,
    FAULT_POISON = 1,
    FAULT_UR = 2,
    FAULT_CA = 3,
    FAULT_DROP = 4,
    FAULT_LATE = 5
  } fault_e;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;

  // The model and the directed cases both drive the stimulus, never in the same cycle
  /* verilator lint_off MULTIDRIVEN */
  logic                    rxp_npt_valid;
  gva_desc_t               rxp_npt_desc;
  logic                    npt_rxp_ready;
  logic                    npt_txo_valid;
  gva_desc_t               npt_txo_desc;
  logic                    txo_npt_ready;
  logic                    rxp_cpl_valid;
  gva_beat_t               rxp_cpl_beat;
  gva_cpl_desc_t           rxp_cpl_desc;
  logic                    cpl_rxp_ready;
  logic                    cpb_txo_valid;
  gva_beat_t               cpb_txo_beat;
  gva_cpl_desc_t           cpb_txo_desc;
  logic                    txo_cpb_ready;
  logic                    copy_npt_valid;
  gva_desc_t               copy_npt_desc;
  logic                    npt_copy_ready;
  logic                    cpb_copy_valid;
  gva_beat_t               cpb_copy_beat;
  gva_cpl_desc_t           cpb_copy_desc;
  logic                    copy_cpb_ready;
  /* verilator lint_on MULTIDRIVEN */
  gva_link_status_t        requester_status;
  gva_link_status_t        completer_status;
  pnum_t                   completer_pnum_next;
  logic                    svc_npt_tick_us;
  logic             [15:0] svc_npt_timeout_us;
  gva_events_t             npt_requester_events;
  gva_events_t             npt_completer_events;
  gva_error_log_t          npt_completer_error;

  logic                    txo_npt_sent_valid;
  logic             [ 7:0] txo_npt_sent_tag;
  logic                    txo_npt_held_valid;
  logic             [ 7:0] txo_npt_held_tag;

  gva_read_dir #(
      .NUM_TAGS(32)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rxp_npt_valid         (rxp_npt_valid),
      .rxp_npt_desc          (rxp_npt_desc),
      .npt_rxp_ready         (npt_rxp_ready),
      .copy_npt_valid        (copy_npt_valid),
      .copy_npt_desc         (copy_npt_desc),
      .npt_copy_ready        (npt_copy_ready),
      .npt_txo_valid         (npt_txo_valid),
      .npt_txo_desc          (npt_txo_desc),
      .txo_npt_ready         (txo_npt_ready),
      .txo_npt_sent_valid    (txo_npt_sent_valid),
      .txo_npt_sent_tag      (txo_npt_sent_tag),
      .txo_npt_held_valid    (txo_npt_held_valid),
      .txo_npt_held_tag      (txo_npt_held_tag),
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
      .metadata_base         ('0),
      .metadata_size_log2    ('0),
      .npt_rd_record_valid   (),
      .npt_rd_record         (),
      .rd_npt_record_ready   (1'b0),
      .sea_npt_verify_waiting(1'b0),
      .npt_rd_line_valid     (),
      .npt_rd_line           (),
      .rd_npt_line_ready     (1'b1),
      .rd_npt_result_valid   (1'b0),
      .rd_npt_result         ('0),
      .npt_rd_result_ready   (),
      .npt_rd_release_valid  (),
      .npt_rd_release_tag    (),
      .rd_npt_busy           ('0),
      .cpb_rd_keystream_read (),
      .cpb_rd_keystream_addr (),
      .rd_cpb_keystream_data ('0)
  );

  always #1 clk = ~clk;

  // Completer side TX: a sub-request leaves when it is taken with the link up, and is reported
  // in the next cycle as the TX orderer reports it. In hold mode the first sub-request taken
  // waits in the output register and the others queue behind it, until a directed case lets the
  // held one go. The output register keeps its header across a link fall, and from the cycle
  // after the fall until the cycle of the rise TX shows it to the tracker as held. It is reported
  // only when it leaves with the link up.
  bit         tx_hold_mode = 1'b0;
  bit         tx_release = 1'b0;
  logic       tx_link_up_q;
  logic       tx_held_q;
  logic [7:0] tx_held_tag_q;

  always @(posedge clk) begin
    tx_link_up_q <= rst_n && completer_status.link_up;
    if (!rst_n || !tx_hold_mode) begin
      tx_held_q <= 1'b0;
    end else if (tx_held_q && tx_release) begin
      tx_held_q <= 1'b0;
    end else if (!tx_held_q && npt_txo_valid && txo_npt_ready && completer_status.link_up) begin
      tx_held_q     <= 1'b1;
      tx_held_tag_q <= npt_txo_desc.hdr.tag;
    end
    if (tx_hold_mode) begin
      txo_npt_sent_valid <= rst_n && tx_held_q && tx_release && completer_status.link_up;
      txo_npt_sent_tag   <= tx_held_tag_q;
    end else begin
      txo_npt_sent_valid <= rst_n && npt_txo_valid && txo_npt_ready && completer_status.link_up;
      txo_npt_sent_tag   <= npt_txo_desc.hdr.tag;
    end
  end

  assign txo_npt_held_valid = tx_held_q && !tx_link_up_q;
  assign txo_npt_held_tag   = tx_held_tag_q;

  // Settings of the running phase
  int                 cfg_mps = 512;
  int                 cfg_mrrs = 4096;
  int                 cfg_rcb = 64;
  int                 cfg_delay_min = 4;
  int                 cfg_delay_max = 200;
  int                 cfg_tick_cycles = 16;
  int                 cfg_timeout_us = 50;
  int                 cfg_fault_percent = 0;
  int                 cfg_unexpected_percent = 0;
  int                 cfg_txo_ready_percent = 100;
  int                 cfg_cpb_ready_percent = 100;
  int                 cfg_request_gap_percent = 0;
  bit                 cfg_whole_completion = 1'b0;
  bit                 cfg_hold_completions = 1'b0;
  int                 cfg_fixed_round_trip = 0;
  bit                 cfg_exact_timeout = 1'b0;
  int                 exact_timeouts              [           3] = '{50, 77, 1000};
  int                 queued_holds                [           4] = '{0, 3, 279, 2000};
  longint             exact_shortest;
  longint             exact_longest;
  int                 cfg_release_id = 0;
  longint             cfg_release_below = 0;
  longint             requester_down_cycle = -1;

  // Results
  int                 passed = 0;
  int                 failed = 0;
  longint             cycle = 0;

  // Requests waiting for the driver
  int                 pending_ids                 [           $];

  // Reference model of every read
  bit                 req_used                    [MAX_REQUESTS];
  longint             req_start                   [MAX_REQUESTS];
  longint             req_end                     [MAX_REQUESTS];
  logic        [63:0] req_address                 [MAX_REQUESTS];
  logic        [ 9:0] req_length                  [MAX_REQUESTS];
  logic        [ 3:0] req_first_be                [MAX_REQUESTS];
  logic        [ 3:0] req_last_be                 [MAX_REQUESTS];
  logic        [ 7:0] req_tag                     [MAX_REQUESTS];
  logic        [ 2:0] req_tc                      [MAX_REQUESTS];
  logic        [ 2:0] req_attr                    [MAX_REQUESTS];
  fault_e             req_fault                   [MAX_REQUESTS];
  int                 req_fault_sub               [MAX_REQUESTS];
  bit                 req_sent                    [MAX_REQUESTS];
  int                 req_subs_seen               [MAX_REQUESTS];
  longint             req_sub_cursor              [MAX_REQUESTS];
  longint             req_next                    [MAX_REQUESTS];
  bit                 req_final                   [MAX_REQUESTS];
  bit                 req_excused                 [MAX_REQUESTS];
  bit                 req_abort_ok                [MAX_REQUESTS];
  pnum_t              req_last_stamp              [MAX_REQUESTS];
  bit                 req_has_stamp               [MAX_REQUESTS];
  longint             req_part_lo                 [MAX_REQUESTS]                   [MAX_POISON];
  longint             req_part_hi                 [MAX_REQUESTS]                   [MAX_POISON];
  pnum_t              req_part_stamp              [MAX_REQUESTS]                   [MAX_POISON];
  int                 req_part_count              [MAX_REQUESTS];
  longint             req_poison_lo               [MAX_REQUESTS]                   [MAX_POISON];
  longint             req_poison_hi               [MAX_REQUESTS]                   [MAX_POISON];
  int                 req_poison_count            [MAX_REQUESTS];
  longint             req_timeout_issue           [MAX_REQUESTS];
  cpl_status_e        req_final_status            [MAX_REQUESTS];
  int                 next_id = 1;
  int                 first_id_of_phase = 1;

  // Copy engine reads: their own queue, engine tag and completion monitor
  localparam int ENGINE_TAG_CAP = 24;
  bit     req_engine                   [MAX_REQUESTS];
  int     engine_pending               [           $];
  int     engine_tag_id                [         256];
  int     engine_held = 0;
  int     engine_held_max_host = 0;
  longint host_wait_since = -1;
  int     cfg_copy_ready_percent = 100;
  bit     cfg_check_cap = 1'b0;
  int     cfg_engine_gap_percent = 0;
  bit     copy_active = 1'b0;
  int     copy_id;
  int     copy_beat;
  int     copy_beats;
  longint copy_lo;
  longint copy_hi;
  int     copy_finals = 0;
  int     copy_host_seen = 0;

  // Sub-requests outstanding at the completer, by bridge tag
  bit     sub_live                     [         256];
  int     sub_req                      [         256];
  longint sub_lo                       [         256];
  longint sub_hi                       [         256];
  fault_e sub_fault                    [         256];
  longint sub_issue                    [         256];
  longint index_rest_from              [          32];

  // Completions scheduled at the completer
  typedef struct {
    longint      ready;
    logic [7:0]  tag;
    bdf_t        requester;
    longint      lo;
    longint      hi;
    longint      sub_hi;
    cpl_status_e status;
    bit          poisoned;
    bit          unexpected;
  } item_t;
  item_t         items                  [$];

  // Completion being sent
  bit            send_active = 1'b0;
  item_t         send_item;
  int            send_beat;
  int            send_beats;

  // Completion being received
  bit            mon_active = 1'b0;
  gva_cpl_desc_t mon_desc;
  int            mon_id;
  int            mon_beat;
  int            mon_beats;
  longint        mon_lo;
  longint        mon_hi;

  // Event counts
  int            expect_unexpected = 0;
  int            seen_unexpected = 0;
  int            expect_errors = 0;
  int            seen_errors = 0;
  int            seen_timeouts = 0;
  int            expect_timeouts = 0;
  longint        payload_bytes = 0;
  int            stall_cycles = 0;
  int            rest_cycles = 0;
  pnum_t         completer_pnum = '0;
  int            tick_count = 0;

  // Directed cases drive the ports themselves while the model is paused
  bit            directed_active = 1'b0;
  gva_cpl_desc_t directed_headers       [$];
  longint        directed_header_cycles [$];
  gva_cpl_desc_t directed_copy_headers  [$];

  `include "gva_sweep_race.svh"

  // Check helper
  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL @%0d: %s", cycle, what);
      if (failed > 40) $fatal(1, "tb_gva_read_dir: too many failures");
    end
  endtask

  // Memory contents seen through the completer
  function automatic logic [7:0] memory_byte(longint address);
    logic [63:0] a;
    a = 64'(address);
    return 8'(a[7:0] * 8'd37 + a[15:8] * 8'd11 + a[23:16] + 8'h5A);
  endfunction

  function automatic int first_bit(logic [3:0] be);
    for (int i = 0; i < 4; i++) if (be[i]) return i;
    return 0;
  endfunction

  function automatic int last_bit(logic [3:0] be);
    for (int i = 3; i >= 0; i--) if (be[i]) return i;
    return 0;
  endfunction

  // Byte range of a read as PCIe defines it
  function automatic void byte_range(input logic [63:0] address, input logic [9:0] length,
                                     input logic [3:0] first_be, input logic [3:0] last_be,
                                     output longint lo, output longint hi);
    longint dw;
    int len;
    dw  = longint'(address >> 2);
    len = (length == 0) ? 1024 : int'(length);
    if (len == 1) begin
      if (first_be == 0) begin
        lo = dw * 4;
        hi = dw * 4 + 1;
      end else begin
        lo = dw * 4 + first_bit(first_be);
        hi = dw * 4 + last_bit(first_be) + 1;
      end
    end else begin
      lo = dw * 4 + first_bit(first_be);
      hi = (dw + len - 1) * 4 + last_bit(last_be) + 1;
    end
  endfunction

  // Add a read of count bytes at a byte address
  function automatic int make_read(longint address, int count, fault_e fault);
    int id;
    longint last;
    int len;
    logic [3:0] fbe;
    logic [3:0] lbe;
    id = next_id;
    next_id = (next_id == MAX_REQUESTS - 1) ? 1 : next_id + 1;
    last = address + count - 1;
    len = int'((last >> 2) - (address >> 2) + 1);
    fbe = 4'b0;
    lbe = 4'b0;
    for (int b = 0; b < 4; b++) begin
      if (b >= (address % 4) && (len > 1 || b <= (last % 4))) fbe[b] = 1'b1;
      if (len > 1 && b <= (last % 4)) lbe[b] = 1'b1;
    end
    req_used[id] = 1'b1;
    req_address[id] = 64'(address) & ~64'h3;
    req_length[id] = 10'(len);
    req_first_be[id] = fbe;
    req_last_be[id] = lbe;
    req_tag[id] = 8'($urandom);
    req_tc[id] = 3'($urandom);
    req_attr[id] = 3'($urandom);
    req_fault[id] = fault;
    req_fault_sub[id] = 0;
    req_sent[id] = 1'b0;
    req_subs_seen[id] = 0;
    req_final[id] = 1'b0;
    req_excused[id] = 1'b0;
    req_abort_ok[id] = 1'b0;
    req_has_stamp[id] = 1'b0;
    req_part_count[id] = 0;
    req_poison_count[id] = 0;
    req_timeout_issue[id] = -1;
    req_engine[id] = 1'b0;
    byte_range(req_address[id], req_length[id], fbe, lbe, req_start[id], req_end[id]);
    req_next[id] = req_start[id];
    req_sub_cursor[id] = req_start[id];
    pending_ids.push_back(id);
    return id;
  endfunction

  // Read with raw byte enables
  function automatic int make_raw_read(longint dw_address, int len, logic [3:0] fbe,
                                       logic [3:0] lbe);
    int id;
    id = make_read(dw_address * 4, 4, FAULT_NONE);
    req_length[id] = 10'(len);
    req_first_be[id] = fbe;
    req_last_be[id] = lbe;
    byte_range(req_address[id], req_length[id], fbe, lbe, req_start[id], req_end[id]);
    req_next[id] = req_start[id];
    req_sub_cursor[id] = req_start[id];
    return id;
  endfunction

  // Copy engine read: whole DWs inside one 256-byte block, tagged with an engine tag
  function automatic int make_engine_read(longint address, int count, fault_e fault);
    int id;
    id = make_read(address, count, fault);
    void'(pending_ids.pop_back());
    req_engine[id] = 1'b1;
    req_tag[id] = 8'(id);
    req_tc[id] = 3'd0;
    req_attr[id] = 3'd0;
    engine_pending.push_back(id);
    return id;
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

  function automatic bit stamp_not_before(pnum_t later, pnum_t earlier);
    return pnum_reached(later, earlier);
  endfunction

  // Identify a read by the requester ID it carries
  function automatic int id_of(bdf_t requester);
    return int'(requester);
  endfunction

  // Schedule the completions of one sub-request
  task automatic schedule_sub(logic [7:0] tag, int id, longint lo, longint hi, fault_e fault);
    longint cur;
    longint at;
    longint stop;
    item_t  item;
    at = cycle + ((cfg_fixed_round_trip > 0) ? 0 :
        longint'(cfg_delay_min) + longint'($urandom_range(cfg_delay_max - cfg_delay_min)));
    if (fault == FAULT_DROP) return;
    if (fault == FAULT_UR || fault == FAULT_CA) begin
      item = '{
          ready: at,
          tag: tag,
          requester: COMPLETER_BDF,
          lo: lo,
          hi: lo,
          sub_hi: hi,
          status: (fault == FAULT_UR) ? CPL_UR : CPL_CA,
          poisoned: 1'b0,
          unexpected: 1'b0
      };
      items.push_back(item);
      return;
    end
    if (fault == FAULT_LATE) begin
      // Sent after the timeout has certainly expired
      at = cycle + longint'(cfg_timeout_us) * cfg_tick_cycles * 3 / 2 + 200;
    end
    cur = lo;
    while (cur < hi) begin
      if (cfg_whole_completion) begin
        stop = hi;
      end else begin
        stop = (cur / cfg_rcb + 1) * cfg_rcb + longint'(cfg_rcb) * $urandom_range(2);
        if (stop > hi) stop = hi;
      end
      if (cfg_fixed_round_trip > 0) begin
        // Round trip counts to the last beat of the completion
        at = cycle + cfg_fixed_round_trip - (((stop + 15) / 16 - cur / 16) + 1);
      end
      item = '{
          ready: at,
          tag: tag,
          requester: COMPLETER_BDF,
          lo: cur,
          hi: stop,
          sub_hi: hi,
          status: CPL_SC,
          poisoned: (fault == FAULT_POISON),
          unexpected: (fault == FAULT_LATE)
      };
      items.push_back(item);
      at  = at + $urandom_range(3);
      cur = stop;
    end
  endtask

  // Sub-request seen leaving toward the completer
  task automatic observe_sub(gva_desc_t desc);
    int id;
    longint lo;
    longint hi;
    longint boundary;
    longint expect_hi;
    int expect_len;
    logic [3:0] expect_fbe;
    logic [3:0] expect_lbe;
    bit first;
    bit last;
    logic [7:0] tag;
    fault_e fault;
    id = id_of(desc.hdr.requester_id);
    check(req_used[id] && req_sent[id], $sformatf("sub-request of unknown read %0d", id));
    if (!(req_used[id] && req_sent[id])) return;
    check(completer_status.link_up, "sub-request issued while the completer link is down");
    tag = desc.hdr.tag;
    check(!sub_live[tag], $sformatf("tag %02x issued while still outstanding", tag));
    check(cycle >= index_rest_from[tag[4:0]], $sformatf("index %0d issued while resting", tag[4:0]
          ));

    // Expected split
    boundary = (cfg_mrrs < 256) ? cfg_mrrs : 256;
    lo = req_sub_cursor[id];
    expect_hi = (lo / boundary + 1) * boundary;
    if (expect_hi > req_end[id]) expect_hi = req_end[id];
    first = (lo == req_start[id]);
    last = (expect_hi == req_end[id]);
    expect_len = int'((expect_hi + 3) / 4 - lo / 4);
    if (req_length[id] == 1) begin
      expect_fbe = req_first_be[id];
      expect_lbe = 4'b0;
    end else if (expect_len == 1) begin
      expect_fbe = first ? req_first_be[id] : req_last_be[id];
      expect_lbe = 4'b0;
    end else begin
      expect_fbe = first ? req_first_be[id] : 4'hF;
      expect_lbe = last ? req_last_be[id] : 4'hF;
    end
    check(desc.hdr.address == 62'((lo / 4) | (req_address[id] >> 2 & ~62'h3FF)), $sformatf(
          "read %0d sub address %x", id, {desc.hdr.address, 2'b00}));
    check(int'((desc.hdr.length_dw == 0) ? 1024 : desc.hdr.length_dw) == expect_len, $sformatf(
          "read %0d sub length %0d expected %0d", id, desc.hdr.length_dw, expect_len));
    check(expect_len * 4 <= cfg_mrrs, "sub-request above max read request size");
    check(desc.hdr.first_be == expect_fbe && desc.hdr.last_be == expect_lbe, $sformatf(
          "read %0d sub BEs %x %x expected %x %x",
          id,
          desc.hdr.first_be,
          desc.hdr.last_be,
          expect_fbe,
          expect_lbe
          ));
    check(desc.pnum == pnum_t'(id * 3), "sub-request stamp changed");
    check(desc.hdr.tc == req_tc[id] && desc.hdr.attr == req_attr[id],
          "sub-request TC or attributes");
    byte_range(64'({desc.hdr.address, 2'b00}), desc.hdr.length_dw, desc.hdr.first_be,
               desc.hdr.last_be, lo, hi);
    req_sub_cursor[id] = expect_hi;
    fault = (req_subs_seen[id] == req_fault_sub[id]) ? req_fault[id] : FAULT_NONE;
    req_subs_seen[id]++;
    if (fault == FAULT_DROP || fault == FAULT_LATE) begin
      if (req_timeout_issue[id] < 0) req_timeout_issue[id] = cycle;
    end
    if (req_engine[id]) begin
      engine_held++;
      // A host read that has waited since before this engine read was admitted caps the engine
      if (cfg_check_cap && host_wait_since >= 0 && cycle - host_wait_since > 2) begin
        if (engine_held > engine_held_max_host) engine_held_max_host = engine_held;
        check(engine_held <= ENGINE_TAG_CAP, $sformatf(
              "engine read %0d holds %0d tags while a host read waits", id, engine_held));
      end
    end
    sub_live[tag] = 1'b1;
    sub_req[tag] = id;
    sub_lo[tag] = lo;
    sub_hi[tag] = hi;
    sub_fault[tag] = fault;
    sub_issue[tag] = cycle;
    schedule_sub(tag, id, lo, hi, fault);
    if (fault == FAULT_DROP || fault == FAULT_LATE) begin
      // The tag is dead at the completer once its timeout has passed
      sub_live[tag] = 1'b0;
      if (tag[7:5] == 3'd7) begin
        index_rest_from[tag[4:0]] = cycle + longint'(cfg_timeout_us) * cfg_tick_cycles * 2 -
            2 * cfg_tick_cycles;
      end
    end
  endtask

  // Pick the next completion that is due, the earliest first
  function automatic int pick_item();
    int best;
    best = -1;
    for (int i = 0; i < items.size(); i++) begin
      if (cfg_hold_completions && !(sub_req[items[i].tag] == cfg_release_id &&
                                    items[i].lo < cfg_release_below)) begin
        continue;
      end
      if (items[i].ready <= cycle && (best < 0 || items[i].ready < items[best].ready)) best = i;
    end
    return best;
  endfunction

  // Completion header fields of an item
  function automatic gva_cpl_desc_t item_desc(item_t item);
    gva_cpl_desc_t desc;
    longint n;
    desc = '0;
    desc.hdr.status = item.status;
    desc.hdr.requester_id = item.requester;
    desc.hdr.tag = item.tag;
    desc.hdr.completer_id = 16'h0001;
    desc.hdr.lower_addr = 7'(item.lo);
    desc.hdr.byte_count = 12'(item.sub_hi - item.lo);
    desc.hdr.poisoned = item.poisoned;
    desc.stamp = completer_pnum;
    if (item.status == CPL_SC) begin
      n = (item.hi + 3) / 4 - item.lo / 4;
      desc.hdr.length_dw = 10'(n);
      desc.hdr.with_data = 1'b1;
    end
    return desc;
  endfunction

  function automatic logic [127:0] item_line(item_t item, int beat);
    logic [127:0] line;
    longint base;
    base = (item.lo / 16 + beat - 1) * 16;
    for (int b = 0; b < 16; b++) begin
      if (base + b >= (item.lo / 4) * 4 && base + b < ((item.hi + 3) / 4) * 4) begin
        line[8*b+:8] = memory_byte(base + b);
      end else begin
        line[8*b+:8] = 8'($urandom);
      end
    end
    return line;
  endfunction

  // Completion arriving at the requester
  task automatic monitor_header(gva_cpl_desc_t desc);
    int id;
    longint n;
    longint remain;
    id = id_of(desc.hdr.requester_id);
    mon_id = id;
    mon_desc = desc;
    check(req_used[id] && req_sent[id], $sformatf("completion for unknown read %0d", id));
    if (!(req_used[id] && req_sent[id])) return;
    check(!req_engine[id], $sformatf("engine read %0d completed to the requester", id));
    check(!req_final[id] || req_excused[id], $sformatf("read %0d completed twice", id));
    check(!req_excused[id] || requester_down_cycle < 0 || cycle < requester_down_cycle + 40,
          $sformatf("read %0d answered after its requester link went down", id));
    check(desc.hdr.tag == req_tag[id] && desc.hdr.tc == req_tc[id] && desc.hdr.attr == req_attr[id],
          $sformatf("read %0d tag, TC or attributes", id));
    if (req_has_stamp[id]) begin
      check(stamp_not_before(desc.stamp, req_last_stamp[id]), $sformatf(
            "read %0d stamp went back", id));
    end
    req_last_stamp[id] = desc.stamp;
    req_has_stamp[id] = 1'b1;
    remain = req_end[id] - req_next[id];
    check(desc.hdr.lower_addr == 7'(req_next[id]), $sformatf(
          "read %0d lower address %x expected %x", id, desc.hdr.lower_addr, 7'(req_next[id])));
    check(desc.hdr.byte_count == 12'(remain), $sformatf(
          "read %0d byte count %0d expected %0d", id, desc.hdr.byte_count, remain));
    if (desc.hdr.status != CPL_SC) begin
      check(!desc.hdr.with_data, "error completion with data");
      if (req_fault[id] == FAULT_UR) begin
        check(desc.hdr.status == CPL_UR, $sformatf("read %0d expected UR", id));
      end else if (req_fault[id] == FAULT_CA || req_fault[id] == FAULT_DROP ||
                   req_fault[id] == FAULT_LATE || req_abort_ok[id]) begin
        check(desc.hdr.status == CPL_CA, $sformatf("read %0d expected CA", id));
      end else begin
        check(1'b0, $sformatf("read %0d ended with status %0d", id, desc.hdr.status));
      end
      if (req_fault[id] == FAULT_DROP || req_fault[id] == FAULT_LATE) begin
        longint elapsed;
        elapsed = cycle - req_timeout_issue[id];
        check(
            elapsed >= longint'(cfg_timeout_us) * cfg_tick_cycles - 2 * cfg_tick_cycles &&
              elapsed <= longint'(cfg_timeout_us) * cfg_tick_cycles + 4 * cfg_tick_cycles +
              TIMEOUT_LATE_CYCLES + 200,
            $sformatf("read %0d timed out after %0d cycles", id, elapsed));
        // Interface tolerance, from the sub-request on the completer side to the Completer Abort
        if (cfg_exact_timeout) begin
          if (elapsed < exact_shortest) exact_shortest = elapsed;
          if (elapsed > exact_longest) exact_longest = elapsed;
          check(
              elapsed > longint'(cfg_timeout_us) * cfg_tick_cycles &&
                elapsed <= longint'(cfg_timeout_us + 2) * cfg_tick_cycles + TIMEOUT_LATE_CYCLES,
              $sformatf(
              "read %0d timed out after %0d cycles, outside %0d plus 2 us and %0d cycles",
              id,
              elapsed,
              longint'(cfg_timeout_us) * cfg_tick_cycles,
              TIMEOUT_LATE_CYCLES
              ));
        end
      end
      req_final[id] = 1'b1;
      req_final_status[id] = desc.hdr.status;
      mon_active = 1'b0;
      return;
    end
    check(desc.hdr.with_data, "successful completion without data");
    n = longint'(desc.hdr.length_dw) * 4 - longint'(desc.hdr.lower_addr[1:0]);
    if (n > remain) n = remain;
    check(desc.hdr.length_dw * 4 <= cfg_mps, $sformatf("read %0d completion above max payload", id
          ));
    check(n == remain || ((req_next[id] + n) % 64) == 0, $sformatf(
          "read %0d completion ends off a 64-byte boundary", id));
    check(int'(desc.hdr.length_dw) == int'((req_next[id] + n + 3) / 4 - req_next[id] / 4),
          $sformatf("read %0d completion length", id));
    // Never ahead of the completions that brought its data
    for (int p = 0; p < req_part_count[id]; p++) begin
      if (req_part_lo[id][p] < req_next[id] + n && req_part_hi[id][p] > req_next[id]) begin
        check(stamp_not_before(desc.stamp, req_part_stamp[id][p]), $sformatf(
              "read %0d completion passes its data's stamp", id));
      end
    end
    // Poisoned exactly where poisoned data lies
    begin
      bit expect_poison;
      expect_poison = 1'b0;
      for (int p = 0; p < req_poison_count[id]; p++) begin
        if (req_poison_lo[id][p] < req_next[id] + n && req_poison_hi[id][p] > req_next[id]) begin
          expect_poison = 1'b1;
        end
      end
      check(desc.hdr.poisoned == expect_poison, $sformatf("read %0d poison flag", id));
    end
    mon_lo = req_next[id];
    mon_hi = req_next[id] + n;
    mon_beat = 0;
    mon_beats = int'((mon_lo % 16 / 4 + desc.hdr.length_dw + 3) / 4);
    mon_active = 1'b1;
    req_next[id] = mon_hi;
    payload_bytes += n;
    if (n == remain) begin
      req_final[id] = 1'b1;
      req_final_status[id] = CPL_SC;
    end
  endtask

  task automatic monitor_data(gva_beat_t beat);
    longint base;
    bit ok;
    mon_beat++;
    base = (mon_lo / 16 + mon_beat - 1) * 16;
    ok   = 1'b1;
    for (int b = 0; b < 16; b++) begin
      if (base + b >= (mon_lo / 4) * 4 && base + b < ((mon_hi + 3) / 4) * 4) begin
        if (beat.data[8*b+:8] !== memory_byte(base + b)) ok = 1'b0;
      end
    end
    check(ok, $sformatf("read %0d data beat %0d", mon_id, mon_beat));
    check(!beat.sop, "sop inside a completion");
    check(beat.eop == (mon_beat == mon_beats), $sformatf("read %0d eop placement", mon_id));
    if (beat.eop || mon_beat >= mon_beats) mon_active = 1'b0;
  endtask

  // Completion arriving at the copy engine: one final completion of the whole read
  task automatic copy_monitor_header(gva_cpl_desc_t desc);
    int id;
    longint whole;
    bit expect_poison;
    id = engine_tag_id[desc.hdr.tag];
    copy_id = id;
    check(id > 0 && req_used[id] && req_engine[id] && req_sent[id], $sformatf(
          "copy engine completion with engine tag %02x of no engine read", desc.hdr.tag));
    if (!(id > 0 && req_used[id] && req_engine[id] && req_sent[id])) return;
    check(!req_final[id], $sformatf("engine read %0d completed twice", id));
    engine_held -= req_subs_seen[id];
    copy_finals++;
    whole = req_end[id] - req_start[id];
    check(desc.hdr.lower_addr == 7'(req_start[id]), $sformatf(
          "engine read %0d lower address %x", id, desc.hdr.lower_addr));
    check(desc.hdr.byte_count == 12'(whole), $sformatf(
          "engine read %0d byte count %0d expected %0d", id, desc.hdr.byte_count, whole));
    req_final[id] = 1'b1;
    req_final_status[id] = desc.hdr.status;
    if (desc.hdr.status != CPL_SC) begin
      check(!desc.hdr.with_data, "engine read error completion with data");
      if (req_fault[id] == FAULT_UR) begin
        check(desc.hdr.status == CPL_UR && !desc.hdr.bcm, $sformatf(
              "engine read %0d expected UR from the completer", id));
      end else if (req_fault[id] == FAULT_CA) begin
        check(desc.hdr.status == CPL_CA && !desc.hdr.bcm, $sformatf(
              "engine read %0d expected CA from the completer", id));
      end else if (req_fault[id] == FAULT_DROP || req_fault[id] == FAULT_LATE ||
                   req_abort_ok[id]) begin
        check(desc.hdr.status == CPL_CA && desc.hdr.bcm, $sformatf(
              "engine read %0d expected a bridge-made CA", id));
      end else begin
        check(1'b0, $sformatf("engine read %0d ended with status %0d", id, desc.hdr.status));
      end
      copy_active = 1'b0;
      return;
    end
    check(desc.hdr.with_data && !desc.hdr.bcm, $sformatf("engine read %0d data header", id));
    check(desc.hdr.length_dw == req_length[id], $sformatf(
          "engine read %0d completion of %0d DW, not the whole %0d",
          id,
          desc.hdr.length_dw,
          req_length[id]
          ));
    expect_poison = 1'b0;
    for (int p = 0; p < req_poison_count[id]; p++) expect_poison = 1'b1;
    check(desc.hdr.poisoned == expect_poison, $sformatf("engine read %0d poison flag", id));
    copy_lo = req_start[id];
    copy_hi = req_end[id];
    copy_beat = 0;
    copy_beats = int'((copy_lo % 16 / 4 + desc.hdr.length_dw + 3) / 4);
    copy_active = 1'b1;
    req_next[id] = req_end[id];
    payload_bytes += whole;
  endtask

  task automatic copy_monitor_data(gva_beat_t beat);
    longint base;
    bit ok;
    copy_beat++;
    base = (copy_lo / 16 + copy_beat - 1) * 16;
    ok   = 1'b1;
    for (int b = 0; b < 16; b++) begin
      if (base + b >= copy_lo && base + b < copy_hi) begin
        if (beat.data[8*b+:8] !== memory_byte(base + b)) ok = 1'b0;
      end
    end
    check(ok, $sformatf("engine read %0d data beat %0d", copy_id, copy_beat));
    check(!beat.sop, "sop inside an engine completion");
    check(beat.eop == (copy_beat == copy_beats), $sformatf("engine read %0d eop placement", copy_id
          ));
    if (beat.eop || copy_beat >= copy_beats) copy_active = 1'b0;
  endtask

  // Advance the microsecond tick and the completer's posted number
  task automatic advance_time_base();
    tick_count = (tick_count + 1) % cfg_tick_cycles;
    if (!race_active) svc_npt_tick_us <= (tick_count == 0);
    if ($urandom_range(3) == 0) completer_pnum = completer_pnum + 1'b1;
    completer_pnum_next <= completer_pnum;
  endtask

  // Record every completion header sent to the requester during a directed case, and the events
  int directed_unexpected = 0;
  int directed_errors = 0;
  int directed_timeouts = 0;

  always @(posedge clk) begin
    if (rst_n && directed_active && cpb_txo_valid && txo_cpb_ready && cpb_txo_beat.sop) begin
      directed_headers.push_back(cpb_txo_desc);
      directed_header_cycles.push_back(cycle);
    end
    if (rst_n && directed_active && cpb_copy_valid && copy_cpb_ready && cpb_copy_beat.sop) begin
      directed_copy_headers.push_back(cpb_copy_desc);
    end
    if (rst_n && directed_active) begin
      if (npt_completer_events[EVENT_UNEXPECTED_CPL]) directed_unexpected++;
      if (npt_requester_events[EVENT_CPL_ERROR]) directed_errors++;
      if (npt_requester_events[EVENT_CPL_TIMEOUT]) directed_timeouts++;
    end
  end

  // Clock-edge model of the requester, completer and monitor
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_gva_read_dir: watchdog at cycle %0d", cycle);
    if (!rst_n) begin
      rxp_npt_valid  <= 1'b0;
      rxp_cpl_valid  <= 1'b0;
      copy_npt_valid <= 1'b0;
      send_active = 1'b0;
      mon_active  = 1'b0;
      copy_active = 1'b0;
      engine_held = 0;
    end else if (directed_active || race_active) begin
      advance_time_base();
      if (race_active) race_watch();
    end else begin
      advance_time_base();

      if (dut.u_cpl_buf.cpb_npt_write_stall) stall_cycles++;
      if ((dut.u_np_track.tag_free_vector | dut.u_np_track.tag_wait_vector) != '1) rest_cycles++;

      // Events
      if (npt_completer_events[EVENT_UNEXPECTED_CPL]) begin
        seen_unexpected++;
        check(npt_completer_error.valid && npt_completer_error.cause == 4'(EVENT_UNEXPECTED_CPL),
              "unexpected completion not logged");
      end
      if (npt_requester_events[EVENT_CPL_ERROR]) seen_errors++;
      if (npt_requester_events[EVENT_CPL_TIMEOUT]) seen_timeouts++;

      // Requester: offer reads
      if (rxp_npt_valid && npt_rxp_ready) begin
        if (!requester_status.link_up) req_excused[id_of(rxp_npt_desc.hdr.requester_id)] = 1'b1;
        rxp_npt_valid <= 1'b0;
      end
      if ((!rxp_npt_valid || npt_rxp_ready) && pending_ids.size() > 0 &&
          requester_status.link_up && $urandom_range(
              99
          ) >= cfg_request_gap_percent) begin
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
        desc.verdict = VERDICT_FORWARD;
        desc.pnum = pnum_t'(id * 3);
        // The bridge may issue sub-requests before it takes the read
        req_sent[id] = 1'b1;
        rxp_npt_valid <= 1'b1;
        rxp_npt_desc  <= desc;
      end

      // Copy engine: offer reads
      if (rxp_npt_valid && !npt_rxp_ready) begin
        if (host_wait_since < 0) host_wait_since = cycle;
      end else begin
        host_wait_since = -1;
      end
      if (copy_npt_valid && npt_copy_ready) copy_npt_valid <= 1'b0;
      if ((!copy_npt_valid || npt_copy_ready) && engine_pending.size() > 0 && $urandom_range(
              99
          ) >= cfg_engine_gap_percent) begin
        int id;
        gva_desc_t desc;
        id = engine_pending.pop_front();
        desc = '0;
        desc.hdr.kind = KIND_MRD;
        desc.hdr.length_dw = req_length[id];
        desc.hdr.requester_id = bdf_t'(id);
        desc.hdr.tag = req_tag[id];
        desc.hdr.first_be = req_first_be[id];
        desc.hdr.last_be = req_last_be[id];
        desc.hdr.address = req_address[id][63:2];
        desc.verdict = VERDICT_FORWARD;
        desc.pnum = pnum_t'(id * 3);
        desc.internal = 1'b1;
        req_sent[id] = 1'b1;
        engine_tag_id[req_tag[id]] = id;
        copy_npt_valid <= 1'b1;
        copy_npt_desc  <= desc;
      end

      // Completer: take sub-requests
      if (npt_txo_valid && txo_npt_ready) observe_sub(npt_txo_desc);
      txo_npt_ready <= ($urandom_range(99) < cfg_txo_ready_percent);

      // Completer: send completions
      if (rxp_cpl_valid && cpl_rxp_ready) begin
        if (send_beat == 0) begin
          completer_pnum = completer_pnum + 1'b1;
          if (send_item.status != CPL_SC) begin
            sub_live[send_item.tag] = 1'b0;
          end
        end
        if (send_beat == send_beats - 1) begin
          send_active = 1'b0;
          if (send_item.status == CPL_SC && send_item.hi == send_item.sub_hi) begin
            sub_live[send_item.tag] = 1'b0;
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
          if (send_item.unexpected) begin
            expect_unexpected++;
          end else if (send_item.status != CPL_SC) begin
            expect_errors++;
          end else if (send_item.poisoned) begin
            int id;
            id = sub_req[send_item.tag];
            if (req_poison_count[id] < MAX_POISON) begin
              req_poison_lo[id][req_poison_count[id]] = send_item.lo;
              req_poison_hi[id][req_poison_count[id]] = send_item.hi;
              req_poison_count[id]++;
            end
          end
          if (!send_item.unexpected && send_item.status == CPL_SC) begin
            int id;
            id = sub_req[send_item.tag];
            if (req_part_count[id] < MAX_POISON) begin
              req_part_lo[id][req_part_count[id]] = send_item.lo;
              req_part_hi[id][req_part_count[id]] = send_item.hi;
              req_part_stamp[id][req_part_count[id]] = completer_pnum;
              req_part_count[id]++;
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

      // Unexpected completions injected now and then
      if (!send_active && cfg_unexpected_percent > 0 && $urandom_range(
              999
          ) < cfg_unexpected_percent && completer_status.link_up) begin
        item_t item;
        logic [7:0] tag;
        tag = 8'($urandom);
        if (!sub_live[tag] || $urandom_range(1) == 0) begin
          item = '{
              ready: cycle,
              tag: tag,
              requester: sub_live[tag] ? 16'hBEEF : COMPLETER_BDF,
              lo: 0,
              hi: 16,
              sub_hi: 4016,
              status: CPL_SC,
              poisoned: 1'b0,
              unexpected: 1'b1
          };
          items.push_back(item);
        end
      end

      // Requester: receive completions
      if (cpb_txo_valid && txo_cpb_ready) begin
        if (cpb_txo_beat.sop) begin
          check(!mon_active, "sop before the previous completion ended");
          monitor_header(cpb_txo_desc);
        end else if (mon_active) begin
          monitor_data(cpb_txo_beat);
        end else begin
          check(req_excused[mon_id], "data beat outside a completion");
        end
      end
      txo_cpb_ready <= ($urandom_range(99) < cfg_cpb_ready_percent);

      // Copy engine: receive completions
      if (cpb_copy_valid && copy_cpb_ready) begin
        if (cpb_copy_beat.sop) begin
          check(!copy_active, "engine sop before the previous completion ended");
          copy_monitor_header(cpb_copy_desc);
        end else if (copy_active) begin
          copy_monitor_data(cpb_copy_beat);
        end else begin
          check(1'b0, "engine data beat outside a completion");
        end
      end
      copy_cpb_ready <= ($urandom_range(99) < cfg_copy_ready_percent);
    end
  end

  // Link settings
  task automatic set_sizes(int mps, int mrrs, int rcb);
    cfg_mps  = mps;
    cfg_mrrs = mrrs;
    cfg_rcb  = rcb;
    requester_status.max_payload <= size_code_e'(size_code_of(mps));
    requester_status.max_read_request <= SIZE_512;
    completer_status.max_read_request <= size_code_e'(size_code_of(mrrs));
    completer_status.max_payload <= SIZE_256;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until every read of the phase has ended
  task automatic drain(string phase, longint limit);
    longint start;
    bit busy;
    start = cycle;
    do begin
      wait_cycles(64);
      busy = (pending_ids.size() > 0) || (engine_pending.size() > 0) || mon_active ||
          copy_active || send_active;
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

  task automatic start_phase(string name);
    first_id_of_phase = next_id;
    $display("tb_gva_read_dir: phase %s at cycle %0d (%0d passed, %0d failed)", name, cycle,
             passed, failed);
  endtask

  task automatic random_reads(int count, int fault_percent);
    for (int i = 0; i < count; i++) begin
      longint address;
      int bytes;
      fault_e fault;
      int id;
      longint boundary;
      bytes = ($urandom_range(3) == 0) ? 1 + $urandom_range(4095) : 1 + $urandom_range(300);
      address = (longint'($urandom_range(255)) << 32) * ($urandom_range(1)) +
          longint'($urandom) % 32'h1000_0000;
      if ((address % 4096) + bytes > 4096) address = address - (address % 4096) + 4096 - bytes;
      fault = FAULT_NONE;
      if ($urandom_range(99) < fault_percent) fault = fault_e'(1 + $urandom_range(4));
      id = make_read(address, bytes, fault);
      boundary = (cfg_mrrs < 256) ? cfg_mrrs : 256;
      req_fault_sub[id] = (fault == FAULT_NONE) ? 0 :
          $urandom_range(int'((req_end[id] - 1) / boundary - req_start[id] / boundary));
    end
  endtask

  // Engine reads over random 256-byte blocks, half of them whole records
  task automatic random_engine_reads(int count, int fault_percent);
    for (int i = 0; i < count; i++) begin
      longint block;
      int first_dw;
      int dws;
      fault_e fault;
      int id;
      block = (longint'($urandom_range(255)) << 32) * ($urandom_range(1)) +
          (longint'($urandom) % 32'h1000_0000) / 256 * 256;
      if ($urandom_range(1) == 0) begin
        first_dw = 0;
        dws = 64;
      end else begin
        first_dw = $urandom_range(62);
        dws = 2 + $urandom_range(62 - first_dw);
      end
      fault = FAULT_NONE;
      if ($urandom_range(99) < fault_percent) fault = fault_e'(1 + $urandom_range(3));
      id = make_engine_read(block + first_dw * 4, dws * 4, fault);
    end
  endtask

  // Wait until every host read of the phase has ended
  task automatic wait_host_reads(longint limit);
    longint start;
    bit busy;
    start = cycle;
    do begin
      wait_cycles(32);
      busy = (pending_ids.size() > 0) || mon_active;
      for (
          int id = first_id_of_phase; id != next_id; id = (id == MAX_REQUESTS - 1) ? 1 : id + 1
      ) begin
        if (req_used[id] && !req_engine[id] && !req_final[id] && !req_excused[id]) busy = 1'b1;
      end
    end while (busy && cycle - start < limit);
    check(!busy, "host reads did not end while the copy engine was stalled");
  endtask

  task automatic count_check(string phase);
    check(seen_unexpected == expect_unexpected, $sformatf(
          "%s: %0d unexpected completions counted, %0d sent",
          phase,
          seen_unexpected,
          expect_unexpected
          ));
    check(seen_errors == expect_errors, $sformatf(
          "%s: %0d completer errors counted, %0d sent", phase, seen_errors, expect_errors));
  endtask

  // One 4-DW read whose 16 bytes all arrive while the requester holds off its completions.
  // The completer link then goes down and up again (down_delay cycles after the last data beat),
  // or it stays up and the hold outlasts the completion timeout (down_delay < 0).
  task automatic directed_held_read(int down_delay);
    localparam bdf_t DirectedRequester = 16'hDFFF;
    localparam logic [7:0] DirectedTag = 8'hFF;
    localparam logic [63:0] DirectedAddress = 64'h0000_0009_8000_0040;
    gva_desc_t request;
    gva_cpl_desc_t completion;
    gva_beat_t beat;
    logic [7:0] bridge_tag;
    int finals;
    int status_count;
    int data_count;

    // Take over the ports with the requester held off
    @(posedge clk);
    directed_active = 1'b1;
    directed_headers.delete();
    txo_cpb_ready <= 1'b0;
    txo_npt_ready <= 1'b1;
    rxp_cpl_valid <= 1'b0;

    // Offer the read
    request = '0;
    request.hdr.kind = KIND_MRD;
    request.hdr.length_dw = 10'd4;
    request.hdr.requester_id = DirectedRequester;
    request.hdr.tag = DirectedTag;
    request.hdr.first_be = 4'hF;
    request.hdr.last_be = 4'hF;
    request.hdr.address = DirectedAddress[63:2];
    request.verdict = VERDICT_FORWARD;
    request.pnum = pnum_t'(5);
    rxp_npt_valid <= 1'b1;
    rxp_npt_desc  <= request;
    do @(posedge clk); while (!npt_rxp_ready);
    rxp_npt_valid <= 1'b0;

    // Catch the sub-request at the completer
    while (!npt_txo_valid) @(posedge clk);
    bridge_tag = npt_txo_desc.hdr.tag;
    check(npt_txo_desc.hdr.length_dw == 10'd4, "directed: sub-request length");

    // Return all 16 bytes in one completion
    completion = '0;
    completion.hdr.status = CPL_SC;
    completion.hdr.requester_id = COMPLETER_BDF;
    completion.hdr.completer_id = 16'h0001;
    completion.hdr.tag = bridge_tag;
    completion.hdr.lower_addr = DirectedAddress[6:0];
    completion.hdr.byte_count = 12'd16;
    completion.hdr.length_dw = 10'd4;
    completion.hdr.with_data = 1'b1;
    completion.stamp = completer_pnum;
    for (int b = 0; b < 2; b++) begin
      beat = '0;
      beat.sop = (b == 0);
      beat.eop = (b == 1);
      if (b == 0) begin
        beat.data = 128'(completion);
      end else begin
        for (int i = 0; i < 16; i++) beat.data[8*i+:8] = memory_byte(DirectedAddress + i);
      end
      rxp_cpl_valid <= 1'b1;
      rxp_cpl_beat  <= beat;
      rxp_cpl_desc  <= completion;
      do @(posedge clk); while (!cpl_rxp_ready);
    end
    rxp_cpl_valid <= 1'b0;

    // Take the completer link down and up, or hold past the timeout
    if (down_delay >= 0) begin
      repeat (down_delay) @(posedge clk);
      completer_status.link_up <= 1'b0;
      wait_cycles(20);
      completer_status.link_up <= 1'b1;
      wait_cycles(20);
    end else begin
      wait_cycles(cfg_timeout_us * cfg_tick_cycles * 2 + 200);
    end

    // Release the requester and count what it receives
    txo_cpb_ready <= 1'b1;
    wait_cycles(100);
    finals = 0;
    status_count = 0;
    data_count = 0;
    foreach (directed_headers[i]) begin
      gva_cpl_hdr_t header;
      header = directed_headers[i].hdr;
      check(header.requester_id == DirectedRequester && header.tag == DirectedTag,
            "directed: completion for another read");
      check(header.byte_count == 12'd16, $sformatf(
            "directed: byte count %0d expected 16", header.byte_count));
      check(header.lower_addr == DirectedAddress[6:0], "directed: lower address");
      if (header.status == CPL_SC) begin
        check(header.length_dw == 10'd4 && header.with_data, "directed: data completion length");
        data_count++;
      end else begin
        check(header.status == CPL_CA && !header.with_data, "directed: status completion");
        status_count++;
      end
      finals++;
    end
    check(finals == 1, $sformatf(
          "directed (delay %0d): %0d final completions (%0d SC, %0d CA) expected exactly one",
          down_delay,
          finals,
          data_count,
          status_count
          ));
    check(down_delay >= 0 || status_count == 0,
          "directed: timeout added a CA to a read with all data");
    directed_active = 1'b0;
  endtask


  // One 4-DW read whose sub-request waits hold_cycles at the completer side's TX, and whose
  // completer never answers. The Completer Abort must come more than the timeout after the
  // sub-request left, and at most the timeout plus 2 us and 48 cycles after.
  task automatic directed_queued_read(int hold_cycles);
    localparam bdf_t DirectedRequester = 16'hD7FF;
    localparam logic [7:0] DirectedTag = 8'hF7;
    localparam logic [63:0] DirectedAddress = 64'h0000_0009_A000_0080;
    gva_desc_t request;
    longint left_cycle;
    longint elapsed;
    longint shortest;
    longint longest;

    // Take over the ports with the completer side's TX held off
    @(posedge clk);
    directed_active = 1'b1;
    directed_headers.delete();
    directed_header_cycles.delete();
    txo_cpb_ready <= 1'b1;
    txo_npt_ready <= 1'b0;
    rxp_cpl_valid <= 1'b0;

    // Offer the read
    request = '0;
    request.hdr.kind = KIND_MRD;
    request.hdr.length_dw = 10'd4;
    request.hdr.requester_id = DirectedRequester;
    request.hdr.tag = DirectedTag;
    request.hdr.first_be = 4'hF;
    request.hdr.last_be = 4'hF;
    request.hdr.address = DirectedAddress[63:2];
    request.verdict = VERDICT_FORWARD;
    request.pnum = pnum_t'(7);
    rxp_npt_valid <= 1'b1;
    rxp_npt_desc  <= request;
    do @(posedge clk); while (!npt_rxp_ready);
    rxp_npt_valid <= 1'b0;

    // Hold the sub-request, then let it leave
    while (!npt_txo_valid) @(posedge clk);
    repeat (hold_cycles) @(posedge clk);
    txo_npt_ready <= 1'b1;
    do @(posedge clk); while (!(npt_txo_valid && txo_npt_ready));
    left_cycle = cycle;
    txo_npt_ready <= 1'b0;

    // Wait past the latest allowed abort
    wait_cycles((cfg_timeout_us + 3) * cfg_tick_cycles + 200);

    shortest = longint'(cfg_timeout_us) * cfg_tick_cycles;
    longest  = longint'(cfg_timeout_us + 2) * cfg_tick_cycles + TIMEOUT_LATE_CYCLES;
    check(directed_headers.size() == 1, $sformatf(
          "queued (hold %0d): %0d final completions expected exactly one",
          hold_cycles,
          directed_headers.size()
          ));
    if (directed_headers.size() == 1) begin
      elapsed = directed_header_cycles[0] - left_cycle;
      $display("tb_gva_read_dir: held %0d cycles at TX, Completer Abort %0d cycles after it left",
               hold_cycles, elapsed);
      check(directed_headers[0].hdr.status == CPL_CA && directed_headers[0].hdr.tag == DirectedTag,
            "queued: Completer Abort of the read");
      check(elapsed > shortest && elapsed <= longest, $sformatf(
            "queued (hold %0d): Completer Abort %0d cycles after the sub-request left, outside %0d to %0d",
            hold_cycles,
            elapsed,
            shortest + 1,
            longest
            ));
    end
    txo_npt_ready <= 1'b1;
    directed_active = 1'b0;
  endtask

  // Timeouts of sub-requests held at the completer side's TX, at a time base of 10 cycles and
  // a timeout of 85 us
  task automatic held_tx_timeouts();
    int saved_tick_cycles;
    saved_tick_cycles = cfg_tick_cycles;
    start_phase("timeout after a held sub-request");
    cfg_tick_cycles = 10;
    cfg_timeout_us  = 85;
    svc_npt_timeout_us <= 16'd85;
    wait_cycles(100);
    foreach (queued_holds[i]) directed_queued_read(queued_holds[i]);
    cfg_tick_cycles = saved_tick_cycles;
    cfg_timeout_us  = 50;
    svc_npt_timeout_us <= 16'd50;
    wait_cycles(100);
  endtask

  // Generation check of an index whose tag expired: the next generation, or a rest after
  // generation 7, which ends with generation 0
  task automatic check_expired_index(int index, int gen, string what);
    bit free_now;
    bit wait_now;
    free_now = dut.u_np_track.tag_free_vector[index];
    wait_now = dut.u_np_track.tag_wait_vector[index];
    check(!wait_now, $sformatf("%s: index %0d still waits", what, index));
    if (gen < 7) begin
      check(free_now && (int'(dut.u_np_track.u_tags.tag_gen_q[index]) == gen + 1), $sformatf(
            "%s: index %0d free with generation %0d, expected free with %0d",
            what,
            index,
            dut.u_np_track.u_tags.tag_gen_q[index],
            gen + 1
            ));
    end else begin
      check(!free_now || (dut.u_np_track.u_tags.tag_gen_q[index] == '0), $sformatf(
            "%s: index %0d left generation 7 without a rest", what, index));
    end
  endtask

  // Two 4-DW reads whose sub-requests TX has taken and still holds when the completer link goes
  // down, the first in its output register and the second queued behind it. The queued one is
  // flushed, so its tag expires in the cycle after the fall. The held one keeps its tag, detached
  // and queued. TX then sends it once the link is back and the completer answers it (outcome 0)
  // or never answers (outcome 1), or TX takes it while the link is still down (outcome 2). Each
  // read ends with one Completer Abort at the fall, and the answer is dropped without a count.
  // With engine set, the held read is a copy engine read, whose abort goes to the copy engine.
  task automatic directed_held_tx_read(int outcome, bit engine);
    localparam bdf_t DirectedRequester = 16'hD3FF;
    localparam logic [63:0] DirectedAddress = 64'h0000_0009_B000_0040;
    localparam int DownCycles = 30;
    gva_desc_t request;
    logic [7:0] bridge_tag[2];
    int index[2];
    int gen[2];
    int aborts[2];
    string what;

    what = $sformatf("held tx (outcome %0d%s)", outcome, engine ? ", engine read" : "");

    // Take over the ports with TX holding what it takes
    @(posedge clk);
    directed_active = 1'b1;
    directed_headers.delete();
    directed_copy_headers.delete();
    directed_unexpected = 0;
    directed_errors = 0;
    directed_timeouts = 0;
    tx_hold_mode = 1'b1;
    tx_release = 1'b0;
    txo_cpb_ready <= 1'b1;
    copy_cpb_ready <= 1'b1;
    txo_npt_ready <= 1'b1;
    rxp_cpl_valid <= 1'b0;

    // Offer the reads one after the other and catch their sub-requests as TX takes them
    for (int r = 0; r < 2; r++) begin
      request = '0;
      request.hdr.kind = KIND_MRD;
      request.hdr.length_dw = 10'd4;
      request.hdr.requester_id = DirectedRequester;
      request.hdr.tag = 8'hE0 + 8'(r);
      request.hdr.first_be = 4'hF;
      request.hdr.last_be = 4'hF;
      request.hdr.address = 62'((DirectedAddress + 64'(r) * 64'd256) >> 2);
      request.verdict = VERDICT_FORWARD;
      request.pnum = pnum_t'(9);
      if (engine && (r == 0)) begin
        request.internal = 1'b1;
        copy_npt_valid <= 1'b1;
        copy_npt_desc  <= request;
        do @(posedge clk); while (!npt_copy_ready);
        copy_npt_valid <= 1'b0;
      end else begin
        rxp_npt_valid <= 1'b1;
        rxp_npt_desc  <= request;
        do @(posedge clk); while (!npt_rxp_ready);
        rxp_npt_valid <= 1'b0;
      end
      while (!npt_txo_valid) @(posedge clk);
      bridge_tag[r] = npt_txo_desc.hdr.tag;
      index[r] = int'(bridge_tag[r][4:0]);
      gen[r] = int'(bridge_tag[r][7:5]);
      @(posedge clk);
    end
    wait_cycles(4);
    check(tx_held_q && (tx_held_tag_q == bridge_tag[0]), $sformatf(
          "%s: the first sub-request is not in the TX output register", what));
    for (int r = 0; r < 2; r++) begin
      check(dut.u_np_track.tag_wait_vector[index[r]] && dut.u_np_track.u_tags.tag_queued_q[index[r]],
            $sformatf("%s: tag %02x not waiting and queued before the fall", what, bridge_tag[r]));
    end

    // Take the completer link down, and check the tags in the middle of each cycle
    completer_status.link_up <= 1'b0;
    @(negedge clk);
    @(negedge clk);
    @(negedge clk);
    check(dut.u_np_track.u_tags.tag_expired_q[index[1]] || !dut.u_np_track.tag_wait_vector[index[1]],
          $sformatf("%s: queued tag %02x not expired in the cycle after the fall", what,
                    bridge_tag[1]));
    wait_cycles(2);
    @(negedge clk);
    check_expired_index(index[1], gen[1], {what, ": queued tag"});
    check(dut.u_np_track.tag_wait_vector[index[0]] && !dut.u_np_track.u_tags.tag_expired_q[index[0]] &&
            dut.u_np_track.u_tags.tag_detached_q[index[0]] &&
            dut.u_np_track.u_tags.tag_queued_q[index[0]] &&
            (int'(dut.u_np_track.u_tags.tag_gen_q[index[0]]) == gen[0]),
          $sformatf("%s: held tag %02x not kept waiting, detached and queued", what,
                    bridge_tag[0]));

    // TX takes the held header while the link is down: no report, and the tag expires
    if (outcome == 2) begin
      wait_cycles(10);
      tx_release = 1'b1;
      @(posedge clk);
      tx_release = 1'b0;
      wait_cycles(4);
      @(negedge clk);
      check_expired_index(index[0], gen[0], {what, ": tag taken while the link was down"});
    end
    wait_cycles(DownCycles);
    completer_status.link_up <= 1'b1;

    // TX sends the held header on the new link, which starts its timeout
    if (outcome != 2) begin
      wait_cycles(3);
      @(negedge clk);
      check(dut.u_np_track.tag_wait_vector[index[0]] && dut.u_np_track.u_tags.tag_queued_q[index[0]],
            $sformatf("%s: held tag %02x not waiting and queued after the rise", what,
                      bridge_tag[0]));
      @(posedge clk);
      tx_release = 1'b1;
      @(posedge clk);
      tx_release = 1'b0;
      wait_cycles(3);
      @(negedge clk);
      check(dut.u_np_track.tag_wait_vector[index[0]] && !dut.u_np_track.u_tags.tag_queued_q[index[0]] &&
              !dut.u_np_track.u_tags.tag_expired_q[index[0]],
            $sformatf("%s: sent tag %02x not waiting for its completion", what, bridge_tag[0]));
    end

    // The completer answers the held read, which frees the index with its generation
    if (outcome == 0) begin
      directed_completion(bridge_tag[0], DirectedAddress, DirectedAddress + 16, DirectedAddress + 16);
      wait_cycles(20);
      @(negedge clk);
      check(dut.u_np_track.tag_free_vector[index[0]] &&
              (int'(dut.u_np_track.u_tags.tag_gen_q[index[0]]) == gen[0]), $sformatf(
            "%s: index %0d not free with generation %0d after the completion",
            what,
            index[0],
            gen[0]
            ));
    end

    // Nobody answers, so the tag times out and takes a new generation
    if (outcome == 1) begin
      check(cfg_timeout_us * cfg_tick_cycles > 40, $sformatf("%s: timeout too short", what));
      wait_cycles(cfg_timeout_us * cfg_tick_cycles - 40);
      @(negedge clk);
      check(dut.u_np_track.tag_wait_vector[index[0]], $sformatf(
            "%s: tag %02x left before its timeout", what, bridge_tag[0]));
      wait_cycles(3 * cfg_tick_cycles + 200);
      @(negedge clk);
      check_expired_index(index[0], gen[0], {what, ": timed-out tag"});
    end

    // One Completer Abort for each read, and nothing counted. The abort of an engine read is made
    // by the bridge and goes to the copy engine.
    wait_cycles(20);
    aborts = '{0, 0};
    foreach (directed_headers[i]) begin
      gva_cpl_hdr_t header;
      header = directed_headers[i].hdr;
      check(header.requester_id == DirectedRequester &&
              ((header.tag == 8'hE0 && !engine) || header.tag == 8'hE1) &&
              header.status == CPL_CA && !header.with_data,
            $sformatf("%s: completion %0d is not a Completer Abort of a directed read", what, i));
      if (header.tag == 8'hE0) aborts[0]++;
      if (header.tag == 8'hE1) aborts[1]++;
    end
    foreach (directed_copy_headers[i]) begin
      gva_cpl_hdr_t header;
      header = directed_copy_headers[i].hdr;
      check(engine && header.tag == 8'hE0 && header.status == CPL_CA && header.bcm &&
              !header.with_data,
            $sformatf("%s: engine completion %0d is not the bridge's Completer Abort", what, i));
      if (header.tag == 8'hE0) aborts[0]++;
    end
    check(aborts[0] == 1 && aborts[1] == 1, $sformatf(
          "%s: %0d and %0d final completions, expected one each", what, aborts[0], aborts[1]));
    check(directed_unexpected == 0 && directed_errors == 0 && directed_timeouts == 0, $sformatf(
          "%s: %0d unexpected completions, %0d errors and %0d timeouts counted",
          what,
          directed_unexpected,
          directed_errors,
          directed_timeouts
          ));
    tx_hold_mode = 1'b0;
    directed_active = 1'b0;
  endtask

  // Read headers held at the completer side's TX across a completer link down
  task automatic held_tx_link_down();
    start_phase("header held at TX across a link down");
    wait_cycles(100);
    for (int outcome = 0; outcome < 3; outcome++) directed_held_tx_read(outcome, 1'b0);
    directed_held_tx_read(0, 1'b1);
    directed_held_tx_read(1, 1'b1);
    wait_cycles(100);
  endtask

  // Send one successful completion of the bytes lo to hi of a sub-request that ends at stop
  task automatic directed_completion(logic [7:0] bridge_tag, longint lo, longint hi, longint stop);
    gva_cpl_desc_t completion;
    gva_beat_t beat;
    int beats;
    completion = '0;
    completion.hdr.status = CPL_SC;
    completion.hdr.requester_id = COMPLETER_BDF;
    completion.hdr.completer_id = 16'h0001;
    completion.hdr.tag = bridge_tag;
    completion.hdr.lower_addr = 7'(lo);
    completion.hdr.byte_count = 12'(stop - lo);
    completion.hdr.length_dw = 10'((hi + 3) / 4 - lo / 4);
    completion.hdr.with_data = 1'b1;
    completion.stamp = completer_pnum;
    beats = int'((hi + 15) / 16 - lo / 16);
    for (int b = 0; b <= beats; b++) begin
      beat = '0;
      beat.sop = (b == 0);
      beat.eop = (b == beats);
      if (b == 0) begin
        beat.data = 128'(completion);
      end else begin
        for (int i = 0; i < 16; i++) beat.data[8*i+:8] = memory_byte((lo / 16 + b - 1) * 16 + i);
      end
      rxp_cpl_valid <= 1'b1;
      rxp_cpl_beat  <= beat;
      rxp_cpl_desc  <= completion;
      do @(posedge clk); while (!cpl_rxp_ready);
    end
    rxp_cpl_valid <= 1'b0;
  endtask

  // One read inside a 256-byte block that spans its middle, at a requester max payload size of
  // 128. It leaves as two completions split at the middle, and each piece goes out once its own
  // data is in, so the completer holds the upper half until the lower piece has left.
  task automatic directed_split_read(longint address, int bytes, bit split_lower);
    localparam bdf_t DirectedRequester = 16'hD5FF;
    localparam logic [7:0] DirectedTag = 8'hA5;
    localparam int LeaveCycles = 500;
    gva_desc_t request;
    logic [7:0] bridge_tag;
    longint middle;
    longint stop;

    // Take over the ports
    @(posedge clk);
    directed_active = 1'b1;
    directed_headers.delete();
    txo_cpb_ready <= 1'b1;
    txo_npt_ready <= 1'b1;
    rxp_cpl_valid <= 1'b0;
    middle = address / 256 * 256 + 128;
    stop = address + bytes;

    // Offer the read
    request = '0;
    request.hdr.kind = KIND_MRD;
    request.hdr.length_dw = 10'(bytes / 4);
    request.hdr.requester_id = DirectedRequester;
    request.hdr.tag = DirectedTag;
    request.hdr.first_be = 4'hF;
    request.hdr.last_be = 4'hF;
    request.hdr.address = 62'(address / 4);
    request.verdict = VERDICT_FORWARD;
    request.pnum = pnum_t'(7);
    rxp_npt_valid <= 1'b1;
    rxp_npt_desc  <= request;
    do @(posedge clk); while (!npt_rxp_ready);
    rxp_npt_valid <= 1'b0;

    // Catch the one sub-request at the completer
    while (!npt_txo_valid) @(posedge clk);
    bridge_tag = npt_txo_desc.hdr.tag;
    check(npt_txo_desc.hdr.length_dw == 10'(bytes / 4), $sformatf(
          "split read at %x: sub-request of %0d DW, %0d expected",
          address,
          npt_txo_desc.hdr.length_dw,
          bytes / 4
          ));
    @(posedge clk);

    // Return the lower half only, split at its last 64-byte boundary if asked
    if (split_lower) begin
      directed_completion(bridge_tag, address, middle - 64, stop);
      directed_completion(bridge_tag, middle - 64, middle, stop);
    end else begin
      directed_completion(bridge_tag, address, middle, stop);
    end
    for (
        int wait_cycle = 0; wait_cycle < LeaveCycles && directed_headers.size() == 0; wait_cycle++
    ) begin
      @(posedge clk);
    end
    check(directed_headers.size() == 1, $sformatf(
          "split read at %x: %0d completions within %0d cycles of the lower half, 1 expected",
          address,
          directed_headers.size(),
          LeaveCycles
          ));
    if (directed_headers.size() > 0) begin
      gva_cpl_hdr_t header;
      header = directed_headers[0].hdr;
      check(
          header.status == CPL_SC && header.with_data &&
                int'(header.length_dw) == int'((middle - address) / 4) &&
                header.byte_count == 12'(bytes) && header.lower_addr == 7'(address),
          $sformatf("split read at %x: lower completion header", address));
    end

    // Return the upper half
    directed_completion(bridge_tag, middle, stop, stop);
    for (
        int wait_cycle = 0; wait_cycle < LeaveCycles && directed_headers.size() < 2; wait_cycle++
    ) begin
      @(posedge clk);
    end
    wait_cycles(20);
    check(directed_headers.size() == 2, $sformatf(
          "split read at %x: %0d completions, 2 expected", address, directed_headers.size()));
    if (directed_headers.size() > 1) begin
      gva_cpl_hdr_t header;
      header = directed_headers[1].hdr;
      check(
          header.status == CPL_SC && header.with_data &&
                int'(header.length_dw) == int'((stop - middle) / 4) &&
                header.byte_count == 12'(stop - middle) && header.lower_addr == 7'(middle),
          $sformatf("split read at %x: upper completion header", address));
    end
    foreach (directed_headers[i]) begin
      check(
          directed_headers[i].hdr.requester_id == DirectedRequester &&
                directed_headers[i].hdr.tag == DirectedTag,
          $sformatf("split read at %x: completion for another read", address));
    end
    directed_active = 1'b0;
  endtask

  // Test sequence
  initial begin
    int seed;
    // The simulator's own seed holds unless +seed=N is given
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int i = 0; i < 32; i++) index_rest_from[i] = 0;
    rxp_npt_valid = 1'b0;
    rxp_npt_desc = '0;
    rxp_cpl_valid = 1'b0;
    rxp_cpl_beat = '0;
    rxp_cpl_desc = '0;
    txo_npt_ready = 1'b1;
    txo_cpb_ready = 1'b1;
    copy_npt_valid = 1'b0;
    copy_npt_desc = '0;
    copy_cpb_ready = 1'b1;
    svc_npt_tick_us = 1'b0;
    svc_npt_timeout_us = 16'd50;
    completer_pnum_next = '0;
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

    // A read offered in the first cycle after reset
    start_phase("reset");
    void'(make_read(64'h1234_5000, 64, FAULT_NONE));
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    drain("reset", 5000);

    // Run only the timeouts of held sub-requests when asked
    if ($test$plusargs("held_tx_only")) begin
      held_tx_timeouts();
      held_tx_link_down();
      $display("tb_gva_read_dir: %0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "tb_gva_read_dir: failures");
      $finish;
    end

    // Random reads over the size settings
    begin
      static
      int
      sizes[7][3] = '{
          '{512, 4096, 64},
          '{128, 128, 64},
          '{256, 512, 128},
          '{128, 4096, 128},
          '{512, 256, 64},
          '{256, 1024, 64},
          '{512, 2048, 128}
      };
      cfg_tick_cycles = 64;
      cfg_txo_ready_percent = 70;
      cfg_cpb_ready_percent = 80;
      cfg_request_gap_percent = 30;
      for (int s = 0; s < 7; s++) begin
        set_sizes(sizes[s][0], sizes[s][1], sizes[s][2]);
        start_phase($sformatf("random mps %0d mrrs %0d rcb %0d", cfg_mps, cfg_mrrs, cfg_rcb));
        random_reads(60, 0);
        drain("random", 400000);
      end
    end

    // Slow requester and fast completer: slots are refilled while still being read
    begin
      set_sizes(128, 4096, 64);
      start_phase("slot reuse under backpressure");
      cfg_cpb_ready_percent = 20;
      cfg_delay_min = 1;
      cfg_delay_max = 12;
      random_reads(150, 0);
      drain("slot reuse", 800000);
      $display("tb_gva_read_dir: %0d cycles with a write held for an unread line", stall_cycles);
      check(stall_cycles > 0, "slot reuse: no write was held");
      cfg_cpb_ready_percent = 80;
      cfg_delay_min = 4;
      cfg_delay_max = 200;
    end

    // Every alignment and length class
    begin
      static
      int
      lengths[25] = '{
          1,
          2,
          3,
          4,
          5,
          7,
          8,
          13,
          16,
          17,
          31,
          64,
          100,
          128,
          129,
          255,
          256,
          257,
          300,
          511,
          512,
          513,
          1000,
          2048,
          4096
      };
      static int mrrs_list[6] = '{128, 256, 512, 1024, 2048, 4096};
      static int mps_list[3] = '{128, 256, 512};
      cfg_request_gap_percent = 0;
      for (int m = 0; m < 6; m++) begin
        set_sizes(mps_list[m%3], mrrs_list[m], (m % 2 == 0) ? 64 : 128);
        start_phase($sformatf("alignment mps %0d mrrs %0d rcb %0d", cfg_mps, cfg_mrrs, cfg_rcb));
        for (int offset = 0; offset < 64; offset += (m == 0) ? 1 : 5) begin
          for (int l = 0; l < 25; l++) begin
            longint base;
            int bytes;
            bytes = lengths[l];
            base  = 64'h0000_0008_4000_0000 + longint'(offset) * 4096 + offset;
            if (offset % 4096 + bytes > 4096) bytes = 4096 - offset;
            void'(make_read(base, bytes, FAULT_NONE));
            // Also at the end of a page
            if (l % 5 == 0)
              void'(make_read(64'h7000 + offset * 4096 + 4096 - bytes, bytes, FAULT_NONE));
          end
        end
        // Zero-length and sparse byte enables
        void'(make_raw_read(64'h100_0001, 1, 4'b0000, 4'b0000));
        void'(make_raw_read(64'h100_0102, 1, 4'b0101, 4'b0000));
        void'(make_raw_read(64'h100_0203, 1, 4'b1001, 4'b0000));
        void'(make_raw_read(64'h100_033F, 2, 4'b1000, 4'b0001));
        void'(make_raw_read(64'h100_043F, 3, 4'b1100, 4'b0011));
        drain("alignment", 2000000);
      end
    end

    // Completer faults, late and unexpected completions
    begin
      set_sizes(256, 512, 64);
      start_phase("faults");
      cfg_tick_cycles = 16;
      cfg_timeout_us  = 50;
      svc_npt_timeout_us <= 16'd20;
      cfg_unexpected_percent = 5;
      cfg_delay_max = 150;
      seen_timeouts = 0;
      random_reads(250, 40);
      drain("faults", 2000000);
      cfg_unexpected_percent = 0;
      wait_cycles(cfg_timeout_us * cfg_tick_cycles * 2);
      count_check("faults");
      begin
        int timeouts;
        timeouts = 0;
        for (int id = first_id_of_phase; id != next_id; id++) begin
          if (req_fault[id] == FAULT_DROP || req_fault[id] == FAULT_LATE) timeouts++;
        end
        check(seen_timeouts == timeouts, $sformatf(
              "faults: %0d timeouts counted, %0d expected", seen_timeouts, timeouts));
      end
    end

    // Generation wrap: one index times out nine times in a row
    begin
      start_phase("generation rest");
      cfg_request_gap_percent = 0;
      for (int i = 0; i < 10; i++) begin
        int id;
        id = make_read(64'h2000_0000 + i * 64, 32, FAULT_LATE);
        drain("generation rest", 20000);
      end
      for (int i = 0; i < 20; i++) void'(make_read(64'h2100_0000 + i * 512, 512, FAULT_NONE));
      drain("generation rest", 100000);
      $display("tb_gva_read_dir: an index rested for %0d cycles", rest_cycles);
      check(rest_cycles >= cfg_timeout_us * cfg_tick_cycles,
            "generation rest: no index rested for a timeout");
      wait_cycles(cfg_timeout_us * cfg_tick_cycles * 2);
      count_check("generation rest");
    end

    // Every tag times out together with a tick in every cycle, at the shortest and a longer timeout
    foreach (exact_timeouts[k]) begin
      int timeout_us;
      int count;
      timeout_us = exact_timeouts[k];
      start_phase($sformatf("every tag times out, %0d us at one cycle per us", timeout_us));
      set_sizes(256, 512, 64);
      cfg_txo_ready_percent = 100;
      cfg_cpb_ready_percent = 100;
      cfg_request_gap_percent = 0;
      cfg_tick_cycles = 1;
      cfg_timeout_us = timeout_us;
      svc_npt_timeout_us <= 16'(timeout_us);
      cfg_exact_timeout = 1'b1;
      exact_shortest = longint'(timeout_us) * 2;
      exact_longest = 0;
      seen_timeouts = 0;
      wait_cycles(10);
      for (int i = 0; i < 32; i++) void'(make_read(64'h3800_0000 + i * 256, 256, FAULT_DROP));
      drain("every tag times out", 20000);
      count = 0;
      for (int id = first_id_of_phase; id != next_id; id++) begin
        if (req_final[id] && req_final_status[id] == CPL_CA) count++;
      end
      check(count == 32, $sformatf("every tag times out: %0d of 32 reads ended with CA", count));
      check(seen_timeouts == 32, $sformatf(
            "every tag times out: %0d timeouts counted", seen_timeouts));
      $display("tb_gva_read_dir: timeouts of %0d cycles came after %0d to %0d cycles", timeout_us,
               exact_shortest, exact_longest);
      cfg_exact_timeout = 1'b0;
      // Let the indexes that rest run out
      wait_cycles(timeout_us * 3);
    end
    cfg_tick_cycles = 64;
    cfg_timeout_us  = 50;
    svc_npt_timeout_us <= 16'd50;

    // Upper timeout limit: 60,000 us is taken as 50,000 us
    begin
      start_phase("timeout limit");
      cfg_tick_cycles = 1;
      cfg_timeout_us  = 50000;
      svc_npt_timeout_us <= 16'd60000;
      void'(make_read(64'h3000_0000, 8, FAULT_DROP));
      drain("timeout limit", 80000);
      // Let an index that rests after this timeout run out before the setting changes, because
      // a rest follows the setting of the moment and the model keeps the one of the issue
      wait_cycles(cfg_timeout_us * cfg_tick_cycles * 5 / 4);
      cfg_tick_cycles = 64;
      cfg_timeout_us  = 50;
      svc_npt_timeout_us <= 16'd50;
      wait_cycles(100);
    end

    // Completer link down with every tag out and a 4 KiB read half returned
    begin
      int big;
      set_sizes(512, 4096, 64);
      start_phase("completer link down");
      cfg_txo_ready_percent = 100;
      cfg_cpb_ready_percent = 100;
      cfg_hold_completions = 1'b1;
      big = make_read(64'h4000_0000, 4096, FAULT_NONE);
      cfg_release_id = big;
      cfg_release_below = req_start[big] + 2048;
      for (int i = 0; i < 30; i++)
      void'(make_read(64'h4100_0000 + i * 4096 + i, 200 + i * 7, FAULT_NONE));
      wait_cycles(3000);
      check(req_next[big] == req_start[big] + 2048,
            "completer link down: half of the 4 KiB read returned");
      check($countones(dut.u_np_track.tag_wait_vector) == 32, "completer link down: every tag out");
      wait (!send_active);
      @(posedge clk);
      completer_status.link_up <= 1'b0;
      items.delete();
      for (int t = 0; t < 256; t++) sub_live[t] = 1'b0;
      for (int id = first_id_of_phase; id != next_id; id++) req_abort_ok[id] = 1'b1;
      for (int i = 0; i < 4; i++) void'(make_read(64'h4200_0000 + i * 64, 64, FAULT_NONE));
      for (int id = first_id_of_phase; id != next_id; id++) req_abort_ok[id] = 1'b1;
      wait_cycles(500);
      completer_status.link_up <= 1'b1;
      cfg_hold_completions = 1'b0;
      cfg_release_id = 0;
      drain("completer link down", 100000);
      start_phase("after completer link down");
      random_reads(40, 0);
      drain("after completer link down", 400000);
    end

    // Requester link down with every tag out and a 4 KiB read half returned
    begin
      int big;
      start_phase("requester link down");
      cfg_hold_completions = 1'b1;
      big = make_read(64'h5000_0000, 4096, FAULT_NONE);
      cfg_release_id = big;
      cfg_release_below = req_start[big] + 2048;
      for (int i = 0; i < 30; i++)
      void'(make_read(64'h5100_0000 + i * 4096 + i, 200 + i * 7, FAULT_NONE));
      wait_cycles(3000);
      check(req_next[big] == req_start[big] + 2048,
            "requester link down: half of the 4 KiB read returned");
      check($countones(dut.u_np_track.tag_wait_vector) == 32, "requester link down: every tag out");
      @(posedge clk);
      requester_status.link_up <= 1'b0;
      requester_down_cycle = cycle;
      for (int id = first_id_of_phase; id != next_id; id++) begin
        if (req_sent[id]) req_excused[id] = 1'b1;
      end
      cfg_hold_completions = 1'b0;
      cfg_release_id = 0;
      wait_cycles(2000);
      check(items.size() == 0 && !send_active,
            "requester link down: completer answered everything");
      requester_status.link_up <= 1'b1;
      wait_cycles(10);
      start_phase("after requester link down");
      random_reads(40, 0);
      drain("after requester link down", 400000);
      requester_down_cycle = -1;
    end

    // Reset in the middle of traffic, then a read in the first cycle after it
    begin
      start_phase("reset in traffic");
      cfg_txo_ready_percent = 80;
      random_reads(60, 0);
      wait_cycles(400);
      @(negedge clk);
      rst_n = 1'b0;
      for (int id = first_id_of_phase; id != next_id; id++) req_excused[id] = 1'b1;
      pending_ids.delete();
      items.delete();
      for (int t = 0; t < 256; t++) sub_live[t] = 1'b0;
      for (int i = 0; i < 32; i++) index_rest_from[i] = 0;
      wait_cycles(5);
      start_phase("after reset");
      void'(make_read(64'h6000_0010, 300, FAULT_NONE));
      random_reads(30, 0);
      @(negedge clk);
      rst_n = 1'b1;
      drain("after reset", 400000);
    end

    // Copy engine reads mixed with host reads. Host completions split at max payload 128,
    // completer completions at 64 bytes, and each engine read still arrives as one completion.
    begin
      static int engine_sizes[3][3] = '{'{128, 4096, 64}, '{512, 512, 128}, '{128, 128, 64}};
      cfg_tick_cycles = 64;
      cfg_txo_ready_percent = 80;
      cfg_cpb_ready_percent = 80;
      cfg_copy_ready_percent = 70;
      cfg_request_gap_percent = 20;
      cfg_engine_gap_percent = 20;
      for (int s = 0; s < 3; s++) begin
        set_sizes(engine_sizes[s][0], engine_sizes[s][1], engine_sizes[s][2]);
        start_phase($sformatf("engine reads mps %0d mrrs %0d rcb %0d", cfg_mps, cfg_mrrs, cfg_rcb));
        copy_finals = 0;
        random_reads(40, 0);
        random_engine_reads(80, 0);
        drain("engine reads", 600000);
        check(copy_finals == 80, $sformatf(
              "engine reads: %0d completions to the copy engine", copy_finals));
      end
      cfg_copy_ready_percent  = 100;
      cfg_request_gap_percent = 0;
      cfg_engine_gap_percent  = 0;
    end

    // Tag cap: host reads keep flowing past a stalled copy engine, which holds at most 24 tags
    // while a host read waits, and every tag once none waits
    begin
      set_sizes(512, 4096, 64);
      start_phase("engine tag cap");
      cfg_cpb_ready_percent = 100;
      cfg_txo_ready_percent = 100;
      cfg_copy_ready_percent = 0;
      engine_held_max_host = 0;
      engine_held = 0;
      cfg_check_cap = 1'b1;
      for (int i = 0; i < 60; i++) void'(make_read(64'h5800_0000 + i * 512, 200, FAULT_NONE));
      wait_cycles(4);
      for (int i = 0; i < 40; i++)
      void'(make_engine_read(64'h5900_0000 + i * 256, 256, FAULT_NONE));
      wait_host_reads(400000);
      $display("tb_gva_read_dir: the engine held up to %0d tags while host reads waited",
               engine_held_max_host);
      check(engine_held_max_host > 0 && engine_held_max_host <= ENGINE_TAG_CAP, $sformatf(
            "engine tag cap: the engine held %0d tags while host reads waited, at most %0d",
            engine_held_max_host,
            ENGINE_TAG_CAP
            ));
      wait_cycles(2000);
      check(engine_held == 32, $sformatf(
            "engine tag cap: the engine holds %0d tags with no host read waiting", engine_held));
      cfg_copy_ready_percent = 100;
      cfg_check_cap = 1'b0;
      drain("engine tag cap", 400000);
    end

    // Engine read errors: completer UR and CA, poison and timeout, next to faulty host reads
    begin
      set_sizes(256, 512, 64);
      start_phase("engine faults");
      // The link-down phases leave completions that no count check has seen, so count afresh
      seen_unexpected = 0;
      expect_unexpected = 0;
      seen_errors = 0;
      expect_errors = 0;
      cfg_tick_cycles = 16;
      cfg_timeout_us = 50;
      svc_npt_timeout_us <= 16'd20;
      cfg_delay_max = 150;
      cfg_copy_ready_percent = 60;
      seen_timeouts = 0;
      copy_finals = 0;
      random_reads(60, 40);
      random_engine_reads(120, 60);
      drain("engine faults", 2000000);
      wait_cycles(cfg_timeout_us * cfg_tick_cycles * 2);
      count_check("engine faults");
      check(copy_finals == 120, $sformatf(
            "engine faults: %0d completions to the copy engine", copy_finals));
      cfg_copy_ready_percent = 100;
      cfg_tick_cycles = 64;
      svc_npt_timeout_us <= 16'd50;
    end

    // Engine reads across a completer link down end with a bridge-made Completer Abort, and
    // across a requester link down they still complete to the copy engine
    begin
      set_sizes(512, 4096, 64);
      start_phase("engine completer link down");
      cfg_hold_completions = 1'b1;
      cfg_release_id = 0;
      for (int i = 0; i < 12; i++)
      void'(make_engine_read(64'h5A00_0000 + i * 256, 256, FAULT_NONE));
      for (int i = 0; i < 8; i++) void'(make_read(64'h5B00_0000 + i * 4096, 300, FAULT_NONE));
      wait_cycles(1000);
      wait (!send_active);
      @(posedge clk);
      completer_status.link_up <= 1'b0;
      items.delete();
      for (int t = 0; t < 256; t++) sub_live[t] = 1'b0;
      for (int id = first_id_of_phase; id != next_id; id++) req_abort_ok[id] = 1'b1;
      wait_cycles(500);
      completer_status.link_up <= 1'b1;
      cfg_hold_completions = 1'b0;
      drain("engine completer link down", 100000);

      start_phase("engine requester link down");
      cfg_hold_completions = 1'b1;
      for (int i = 0; i < 12; i++)
      void'(make_engine_read(64'h5C00_0000 + i * 256, 256, FAULT_NONE));
      for (int i = 0; i < 8; i++) void'(make_read(64'h5D00_0000 + i * 4096, 300, FAULT_NONE));
      wait_cycles(1000);
      @(posedge clk);
      requester_status.link_up <= 1'b0;
      requester_down_cycle = cycle;
      for (int id = first_id_of_phase; id != next_id; id++) begin
        if (req_sent[id] && !req_engine[id]) req_excused[id] = 1'b1;
      end
      cfg_hold_completions = 1'b0;
      wait_cycles(2000);
      requester_status.link_up <= 1'b1;
      wait_cycles(10);
      drain("engine requester link down", 100000);
      for (int id = first_id_of_phase; id != next_id; id++) begin
        if (req_engine[id]) begin
          check(req_final[id] && req_final_status[id] == CPL_SC, $sformatf(
                "engine requester link down: engine read %0d did not complete with data", id));
        end
      end
      requester_down_cycle = -1;
    end

    // Throughput of 4 KiB reads with a 1 us round trip
    begin
      longint first_cycle;
      longint bytes_at_start;
      real gbps;
      set_sizes(512, 4096, 64);
      start_phase("throughput");
      cfg_txo_ready_percent = 100;
      cfg_cpb_ready_percent = 100;
      cfg_request_gap_percent = 0;
      cfg_whole_completion = 1'b1;
      cfg_fixed_round_trip = 533;
      cfg_tick_cycles = 533;
      svc_npt_timeout_us <= 16'd1000;
      cfg_timeout_us = 1000;
      for (int i = 0; i < 200; i++)
      void'(make_read(64'h0000_0010_0000_0000 + i * 4096, 4096, FAULT_NONE));
      wait (payload_bytes > 0);
      first_cycle = cycle;
      bytes_at_start = payload_bytes;
      drain("throughput", 400000);
      gbps = real'(payload_bytes - bytes_at_start) * 8.0 * 0.533 / real'(cycle - first_cycle);
      $display("tb_gva_read_dir: throughput %0.2f Gb/s (%0d bytes in %0d cycles)", gbps,
               payload_bytes - bytes_at_start, cycle - first_cycle);
      check(gbps >= 63.0, $sformatf("throughput %0.2f Gb/s below 63", gbps));
      cfg_whole_completion = 1'b0;
      cfg_fixed_round_trip = 0;
    end

    // A piece of a read split at the middle of its block leaves before the rest of its data
    begin
      set_sizes(128, 512, 64);
      start_phase("split piece before its upper half");
      wait_cycles(10);
      directed_split_read(64'h0000_0009_9000_0000, 256, 1'b0);
      directed_split_read(64'h0000_0009_9000_0140, 160, 1'b0);
      directed_split_read(64'h0000_0009_9000_0200, 256, 1'b1);
      directed_split_read(64'h0000_0009_9000_0310, 224, 1'b1);
    end

    // Completer link down and completion timeout while a read with all its data is held off
    begin
      start_phase("held read");
      cfg_tick_cycles = 4;
      cfg_timeout_us  = 50;
      svc_npt_timeout_us <= 16'd50;
      wait_cycles(100);
      for (int delay = 0; delay < 16; delay++) directed_held_read(delay);
      directed_held_read(-1);
    end

    // Completion timeout of a sub-request held at the completer side's TX, and a read header held
    // there across a completer link down
    held_tx_timeouts();
    held_tx_link_down();

    // Link down, last completion, new issue and long completion around the sweep's visit of the
    // same tag
    begin
      start_phase("sweep races");
      for (int kind = 0; kind < 4; kind++) begin
        for (int offset = -3; offset <= 3; offset++) sweep_race(race_e'(kind), offset);
      end
    end

    $display("tb_gva_read_dir: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_gva_read_dir: failures");
    $finish;
  end

endmodule
/* verilator lint_on WIDTHEXPAND */
