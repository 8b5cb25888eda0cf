// Bridge reference model

localparam int SIDE_E = 0;
localparam int SIDE_H = 1;
localparam int VECTOR_SOURCE_DOORBELL = 0;
localparam int VECTOR_SOURCE_MESSAGE = 1;
localparam int VECTOR_SOURCE_LINK = 2;
localparam int VECTOR_SOURCE_ERROR = 3;
localparam int VECTOR_SOURCE_SEAL = 4;

// Cycles by which a completion or interrupt made on one side may trail a write on the other
localparam int CROSS_SIDE_MARGIN = 16;

// Cycles by which the bridge may sample a rise of link_up after the model sees it
localparam int LINK_RISE_CYCLES = 2;

typedef class gva_tb_seal_model;
typedef class gva_tb_inbound;
typedef class gva_tb_sealed_read;
typedef class gva_tb_copy;

class gva_tb_model;
  gva_tb_side_cfg cfg[2];
  gva_tb_scoreboard scoreboard;
  gva_tb_memory shadow[2];
  gva_tb_seal_model seal;

  // Register state per side
  bit [31:0] doorbell_status[2];
  bit [31:0] doorbell_mask[2];
  bit [31:0] message_in[2][4];
  bit [3:0] message_status[2];
  bit [3:0] message_mask[2];
  bit [1:0] link_event[2];
  bit [1:0] link_event_mask[2];
  bit [4:0] vector[2][4];
  bit first_error_valid[2];
  bit [3:0] first_error_cause[2];
  bit [127:0] first_error_header[2];
  bit first_error_unknown[2];
  bit error_mask[2];
  bit [31:0] scratchpad[16];
  bit [31:0] counter[2][16];
  int counter_slack[2][16];
  int counter_low_slack[2][16];

  // Translation state per side
  bit direct_enable[2][2];
  bit [5:0] direct_size[2][2];
  bit [63:0] direct_base[2][2];
  bit lut_enable[2];
  bit [5:0] lut_size[2];
  bit requester_check[2];
  bit [63:0] metadata_base;
  bit [5:0] metadata_size;
  bit [11:0] segment_ctrl[2][64];
  bit [63:12] segment_base[2][64];
  bit [31:12] segment_low_held[2][64];
  bit [18:0] requester[2][32];
  bit [9:0] time_base;
  bit [15:0] cpl_timeout;

  bit link_seen[2];
  longint link_change_cycle[2] = '{-1_000_000, -1_000_000};
  longint cycle;

  // Register accesses whose effect may still be reordered against events or the other side
  int access_seq;
  int counter_clear_seq[2][16];
  longint counter_event_cycle[2][16][$];
  int first_error_clear_seq[2];
  bit first_error_late[2];
  longint first_error_cycle[2];
  bit [31:0] first_error_alt_status[2][$];
  bit [31:0] first_error_alt_status_care[2][$];
  bit [127:0] first_error_alt_header[2][$];
  bit first_error_alt_header_care[2][$];
  bit last_error_late[2];
  longint last_error_cycle[2];
  event_e last_error_cause[2];
  bit [127:0] last_error_header[2];
  int reads_forwarded;
  int completer_errors;
  bit expect_timeouts;
  int writes_forwarded;
  gva_tb_inbound inbound;
  gva_tb_sealed_read sealed_read;
  gva_tb_copy copy;

  function new(gva_tb_side_cfg cfg_e, gva_tb_side_cfg cfg_h, gva_tb_scoreboard scoreboard);
    cfg[0] = cfg_e;
    cfg[1] = cfg_h;
    this.scoreboard = scoreboard;
    shadow[0] = new(8'h3C);
    shadow[1] = new(8'hA5);
    seal = new(this);
    inbound = new(this);
    sealed_read = new(this);
    copy = new(this);
    reset();
  endfunction

  function void reset();
    for (int s = 0; s < 2; s++) begin
      doorbell_status[s] = '0;
      doorbell_mask[s]   = '1;
      for (int i = 0; i < 4; i++) message_in[s][i] = '0;
      message_status[s] = '0;
      message_mask[s] = 4'hF;
      link_event[s] = cfg[1-s].link_up ? 2'b10 : 2'b00;
      link_event_mask[s] = 2'h3;
      for (int i = 0; i < 4; i++) vector[s][i] = 5'(i);
      first_error_valid[s] = 0;
      first_error_cause[s] = '0;
      first_error_header[s] = '0;
      first_error_unknown[s] = 0;
      error_mask[s] = 1;
      for (int i = 0; i < 16; i++) begin
        counter[s][i] = '0;
        counter_slack[s][i] = 0;
        counter_low_slack[s][i] = 0;
      end
      for (int w = 0; w < 2; w++) begin
        direct_enable[s][w] = 0;
        direct_size[s][w]   = '0;
        direct_base[s][w]   = '0;
      end
      lut_enable[s] = 0;
      lut_size[s] = '0;
      requester_check[s] = 0;
      for (int n = 0; n < 64; n++) segment_ctrl[s][n] = '0;
      for (int n = 0; n < 32; n++) requester[s][n] = '0;
      link_seen[s] = cfg[s].link_up;
    end
    for (int i = 0; i < 16; i++) scratchpad[i] = '0;
    for (int s = 0; s < 2; s++) begin
      for (int e = 0; e < 16; e++) begin
        counter_clear_seq[s][e] = -1;
        counter_event_cycle[s][e].delete();
      end
      first_error_clear_seq[s] = -1;
      first_error_late[s] = 0;
      last_error_cycle[s] = -CROSS_SIDE_MARGIN;
      last_error_late[s] = 0;
      clear_first_error_alternatives(s);
    end
    metadata_base = '0;
    metadata_size = '0;
    seal.reset();
    time_base = 10'd533;
    cpl_timeout = 16'd50000;
    if (inbound != null) inbound.reset();
    if (sealed_read != null) sealed_read.reset();
    if (copy != null) copy.reset();
  endfunction

  // Events, log and interrupts
  function void count(int side, event_e event_id);
    int clear_seq = counter_clear_seq[side][event_id];
    counter_event_cycle[side][event_id].push_back(cycle);
    while (counter_event_cycle[side][event_id][0] < cycle - CROSS_SIDE_MARGIN)
    void'(counter_event_cycle[side][event_id].pop_front());

    // A clear not yet confirmed by a read of its side may still land after this event
    if (clear_seq >= 0 && !scoreboard.reg_order.settled(side, clear_seq))
      counter_slack[side][event_id]++;
    else if (counter[side][event_id] != '1) counter[side][event_id]++;
  endfunction

  function void raise(int side, int source, bit required, bit same_stream);
    int writes;
    if (same_stream) writes = scoreboard.writes_entered[side];
    else writes = scoreboard.writes_before(side, cycle - CROSS_SIDE_MARGIN);
    scoreboard.expect_irq(side, int'(vector[side][source]), source, required, writes);
  endfunction

  // Errors from completion matching are late, because that stage follows RX decode
  function void log_error(int side, event_e event_id, bit [127:0] header, bit late = 0);
    int clear_seq = first_error_clear_seq[side];
    bit clear_open = clear_seq >= 0 && !scoreboard.reg_order.settled(side, clear_seq);
    bit beside_late = first_error_valid[side] && first_error_late[side] &&
        cycle - first_error_cycle[side] < CROSS_SIDE_MARGIN;
    last_error_late[side] = late;
    last_error_cycle[side] = cycle;
    last_error_cause[side] = event_id;
    last_error_header[side] = header;
    if (first_error_unknown[side]) return;

    // An alternative empty log takes the error as well
    foreach (first_error_alt_status[side][i])
    if (!first_error_alt_status[side][i][31]) begin
      if (!clear_open) first_error_alt_status[side].delete(i);
      add_first_error_alternative(side, 1, event_id, header);
      break;
    end

    // A decode error beside a completion-matching error may be logged in its place
    if (first_error_valid[side]) begin
      if (beside_late && !late) add_first_error_alternative(side, 1, event_id, header);
      return;
    end
    first_error_valid[side]  = 1;
    first_error_cause[side]  = 4'(event_id);
    first_error_header[side] = header;
    first_error_late[side]   = late;
    first_error_cycle[side]  = cycle;

    // The error may have been logged before the clear took effect, and then cleared
    if (clear_open) add_first_error_alternative(side, 0, event_id, header);
    if (!error_mask[side]) raise(side, VECTOR_SOURCE_ERROR, !clear_open, 0);
  endfunction

  function void add_first_error_alternative(int side, bit valid, event_e event_id,
                                            bit [127:0] header);
    if (!valid) begin
      first_error_alt_status[side].push_back('0);
      first_error_alt_status_care[side].push_back(32'hFFFF_FFF0);
      first_error_alt_header[side].push_back('0);
      first_error_alt_header_care[side].push_back(0);
    end else begin
      first_error_alt_status[side].push_back({1'b1, 27'h0, 4'(event_id)});
      first_error_alt_status_care[side].push_back('1);
      first_error_alt_header[side].push_back(header);
      first_error_alt_header_care[side].push_back(1);
    end
  endfunction

  function void clear_first_error_alternatives(int side);
    first_error_alt_status[side].delete();
    first_error_alt_status_care[side].delete();
    first_error_alt_header[side].delete();
    first_error_alt_header_care[side].delete();
  endfunction

  // Event that may or may not be logged
  function void log_unknown(int side);
    if (first_error_valid[side]) return;
    first_error_unknown[side] = 1;
    if (!error_mask[side]) raise(side, VECTOR_SOURCE_ERROR, 0, 0);
  endfunction

  function void refuse(int side, gva_tb_tlp tlp, event_e posted_event, event_e np_event);
    if (tlp.is_posted()) begin
      count(side, posted_event);
      log_error(side, posted_event, tlp.header);
    end else begin
      count(side, np_event);
      log_error(side, np_event, tlp.header);
      expect_status(side, tlp, 1, 0);
    end
  endfunction

  function void expect_status(int side, gva_tb_tlp tlp, bit allow_ur, bit allow_ca);
    gva_tb_cpl_expect item = new();
    item.kind = EXPECT_STATUS;
    item.side = side;
    item.request = tlp;
    item.allow_ur = allow_ur;
    item.allow_ca = allow_ca;
    item.required_writes = scoreboard.writes_before(side, tlp.sop_cycle - CROSS_SIDE_MARGIN);
    item.optional = !cfg[side].link_up;
    scoreboard.expect_completion(item);
  endfunction

  // Verdict of one TLP taken on RX
  function void rx_tlp(int side, gva_tb_tlp tlp);
    tlp_class_e kind = tlp.classify();
    int len = tlp.length_dw();
    bit malformed = 0;
    int other = 1 - side;
    bit [63:0] offset;
    bit [63:0] translated;
    int window_log2;
    int segment;
    bit upper;
    bit is_read = (kind == TLP_MRD);
    inbound.expire();

    // Malformed
    if (kind == TLP_RESERVED) begin
      count(side, EVENT_MALFORMED);
      log_error(side, EVENT_MALFORMED, tlp.header);
      return;
    end
    // The stream carries no DW valid, so a payload error shows only as a wrong beat count
    if (tlp.has_data() && tlp.data_beats(tlp.payload.size()) != tlp.data_beats(len)) malformed = 1;
    if ((kind == TLP_MWR || (kind == TLP_CPL && tlp.has_data())) && len * 4 > cfg[side].mps_bytes())
      malformed = 1;
    if (kind == TLP_MRD && len * 4 > cfg[side].mrrs_bytes()) malformed = 1;
    if (kind == TLP_MWR || kind == TLP_MRD) begin
      if (int'(tlp.address[11:0]) + len * 4 > 4096) malformed = 1;
      if (len == 1 && tlp.last_be != 0) malformed = 1;
      if (len > 1 && (tlp.first_be == 0 || tlp.last_be == 0)) malformed = 1;
    end
    if (malformed) begin
      refuse(side, tlp, EVENT_MALFORMED, EVENT_MALFORMED);
      return;
    end

    // Unsupported types
    if (kind == TLP_MSG_POSTED || kind == TLP_OTHER_NP) begin
      refuse(side, tlp, EVENT_UNSUPPORTED_POSTED, EVENT_UR_SENT);
      return;
    end

    // Completions
    if (kind == TLP_CPL_LOCKED) begin
      count(side, EVENT_UNEXPECTED_CPL);
      log_error(side, EVENT_UNEXPECTED_CPL, tlp.header);
      return;
    end
    if (kind == TLP_CPL) begin
      completion_in(side, tlp);
      return;
    end

    // Registers
    if (tlp.bar == 0) begin
      if (len <= 2) register_access(side, tlp);
      else refuse(side, tlp, EVENT_REGISTER_UNSUPPORTED, EVENT_UR_SENT);
      return;
    end

    // Window decode
    upper   = 0;
    segment = 0;
    if (tlp.bar inside {3'd1, 3'd2, 3'd4}) scoreboard.check_settled(side, tlp);
    case (tlp.bar)
      1, 2: begin
        if (!direct_enable[side][tlp.bar-1]) begin
          refuse(side, tlp, EVENT_UNSUPPORTED_POSTED, EVENT_UR_SENT);
          return;
        end
        window_log2 = int'(direct_size[side][tlp.bar-1]);
      end
      4: begin
        if (!lut_enable[side]) begin
          refuse(side, tlp, EVENT_UNSUPPORTED_POSTED, EVENT_UR_SENT);
          return;
        end
        window_log2 = int'(lut_size[side]);
      end
      default: begin
        refuse(side, tlp, EVENT_UNSUPPORTED_POSTED, EVENT_UR_SENT);
        return;
      end
    endcase
    offset = tlp.address & ((64'h1 << window_log2) - 1);
    if (tlp.bar == 4) begin
      upper   = offset[window_log2-1];
      segment = int'((offset >> (window_log2 - 7)) & 64'h3F);
      if (upper && (side == SIDE_E || is_read)) begin
        refuse(side, tlp, EVENT_UNSUPPORTED_POSTED, EVENT_UR_SENT);
        return;
      end
    end

    // Requester check
    if (requester_check[side] && !requester_admitted(side, tlp.requester_id, is_read)) begin
      refuse(side, tlp, EVENT_REQUESTER_DENIED, EVENT_REQUESTER_DENIED);
      return;
    end

    // Segment check
    if (tlp.bar == 4 && !upper) begin
      bit [11:0] control = segment_ctrl[side][segment];
      if (!control[0] || (is_read && !control[2]) || (!is_read && !control[3])) begin
        refuse(side, tlp, EVENT_UNSUPPORTED_POSTED, EVENT_UR_SENT);
        return;
      end
    end

    // Bus master enable of the egress controller
    if (!cfg[other].bus_master_enable) begin
      refuse(side, tlp, EVENT_UNSUPPORTED_POSTED, EVENT_UR_SENT);
      return;
    end

    // Inbound sealed records
    if (side == SIDE_H && !is_read && (upper || (tlp.bar == 4 && segment_ctrl[side][segment][1]))) begin
      inbound.piece(tlp, upper, segment, offset, window_log2);
      return;
    end

    // Outbound sealed writes
    if (side == SIDE_E && !upper && !is_read && tlp.bar == 4 && segment_ctrl[side][segment][1]) begin
      bit [63:0] segment_mask = (64'h1 << (window_log2 - 7)) - 1;
      bit [63:0] lower = offset & ((64'h1 << (window_log2 - 1)) - 1);
      translated = ({segment_base[side][segment], 12'h000} & ~segment_mask) | (offset & segment_mask);
      if (copy.shared_context[segment_ctrl[side][segment][11:8]])
        copy.enclave_piece(tlp, int'(segment_ctrl[side][segment][11:8]), lower >> 8,
                           int'(lower[7:0]), translated);
      else
        seal.outbound(tlp, int'(segment_ctrl[side][segment][11:8]), lower >> 8, int'(lower[7:0]),
                      translated);
      return;
    end

    // Enclave reads of sealed segments
    if (side == SIDE_E && is_read && !upper && tlp.bar == 4 && segment_ctrl[side][segment][1]) begin
      sealed_read.request(tlp, int'(segment_ctrl[side][segment][11:8]), offset, window_log2);
      return;
    end

    // Host reads of sealed segments or the metadata aperture are answered with UR
    if (upper || (tlp.bar == 4 && segment_ctrl[side][segment][1])) begin
      if (is_read) begin
        count(side, EVENT_UR_SENT);
        log_error(side, EVENT_UR_SENT, tlp.header);
        expect_status(side, tlp, 1, 0);
      end else begin
        count(side, tlp.ep ? EVENT_POISON_DROP : EVENT_SEALED_DROP);
        log_error(side, tlp.ep ? EVENT_POISON_DROP : EVENT_SEALED_DROP, tlp.header);
      end
      return;
    end

    // Translation
    if (tlp.bar == 4) begin
      bit [63:0] segment_mask = (64'h1 << (window_log2 - 7)) - 1;
      translated = ({segment_base[side][segment], 12'h000} & ~segment_mask) | (offset & segment_mask);
    end else begin
      bit [63:0] window_mask = (64'h1 << window_log2) - 1;
      translated = (direct_base[side][tlp.bar-1] & ~window_mask) | offset;
    end

    // Egress link down. A read that reaches the tag allocator while the link is down gets one
    // Completer Abort, and one still in the NP ingress queue when the link comes back is forwarded.
    if (!cfg[other].link_up) begin
      if (is_read) begin
        forward_read(side, tlp, translated, 1);
        counter_slack[side][EVENT_UR_SENT]++;
        counter_slack[side][EVENT_CPL_TIMEOUT]++;
        log_unknown(side);
      end else begin
        // Near the change the write may be flushed instead of counted
        if (cycle - link_change_cycle[other] < CROSS_SIDE_MARGIN) begin
          counter_slack[side][EVENT_LINK_DOWN_DROP]++;
          counter_low_slack[side][EVENT_LINK_DOWN_DROP]++;
        end else begin
          count(side, EVENT_LINK_DOWN_DROP);
        end
      end
      return;
    end

    if (is_read && link_rising(other)) begin
      forward_read(side, tlp, translated, 1);
      counter_slack[side][EVENT_UR_SENT]++;
      counter_slack[side][EVENT_CPL_TIMEOUT]++;
      log_unknown(side);
    end else if (is_read) begin
      forward_read(side, tlp, translated);
    end else begin
      forward_write(side, tlp, translated);
    end
  endfunction

  // A read that enters just as a side's link comes up may still reach the tag allocator while the
  // bridge samples the link down
  function bit link_rising(int side);
    return cfg[side].link_up && cycle - link_change_cycle[side] <= LINK_RISE_CYCLES;
  endfunction

  function bit requester_admitted(int side, bit [15:0] id, bit is_read);
    for (int n = 0; n < 32; n++) begin
      bit [18:0] entry = requester[side][n];
      if (entry[16] && entry[15:0] == id && (is_read ? entry[17] : entry[18])) return 1;
    end
    return 0;
  endfunction

  // Posted write toward the other side, split at its max payload size
  function void forward_write(int side, gva_tb_tlp tlp, bit [63:0] translated);
    int other = 1 - side;
    int len = tlp.length_dw();
    int mps = cfg[other].mps_bytes();
    int write_index = scoreboard.writes_entered[other];
    int done = 0;
    writes_forwarded++;
    scoreboard.writes_entered[other]++;
    scoreboard.write_cycle[other].push_back(tlp.eop_cycle);
    scoreboard.write_required[other].push_back(1);
    while (done < len) begin
      gva_tb_tlp piece = new();
      bit [63:0] address = translated + 64'(done * 4);
      int piece_len = len - done;
      if (len * 4 > mps) begin
        int to_boundary = int'((64'(mps) - (address % 64'(mps))) / 4);
        if (piece_len > to_boundary) piece_len = to_boundary;
      end
      piece.fmt_type = (address[63:32] != 0) ? FMT_TYPE_MWR64 : FMT_TYPE_MWR32;
      piece.tc = tlp.tc;
      piece.attr = tlp.attr;
      piece.ep = tlp.ep;
      piece.length = 10'(piece_len);
      piece.requester_id = cfg[other].bdf;
      piece.tag = 8'h00;
      piece.address = address;
      if (piece_len == 1) begin
        if (done == 0) piece.first_be = tlp.first_be;
        else if (done + 1 == len) piece.first_be = tlp.last_be;
        else piece.first_be = 4'hF;
        piece.last_be = 4'h0;
      end else begin
        piece.first_be = (done == 0) ? tlp.first_be : 4'hF;
        piece.last_be  = (done + piece_len == len) ? tlp.last_be : 4'hF;
      end
      for (int i = 0; i < piece_len; i++) piece.payload.push_back(tlp.payload[done+i]);
      piece.pack();
      scoreboard.expect_posted(other, piece, write_index, done + piece_len == len);
      done += piece_len;
    end

    // Update the image of the egress memory, and let reads that this write may pass see it
    if (!tlp.ep) begin
      for (int i = 0; i < len; i++)
      for (int b = 0; b < 4; b++)
      if (tlp.byte_enabled(i, b)) begin
        shadow[other].write_byte(translated + 64'(i * 4 + b), tlp.payload[i][8*b+:8]);
        scoreboard.write_after_read(other, translated + 64'(i * 4 + b), tlp.payload[i][8*b+:8]);
      end
    end
  endfunction

  // Read toward the other side, or one that may end with a Completer Abort since it entered while
  // that side's link was down. Such an abort is made by the bridge and waits for the posted writes
  // toward the requester that entered before the read.
  function void forward_read(int side, gva_tb_tlp tlp, bit [63:0] translated, bit link_down = 0);
    int other = 1 - side;
    gva_tb_read read = new();
    gva_tb_cpl_expect item = new();
    reads_forwarded++;
    read.may_abort = link_down;
    if (link_down)
      item.required_writes = scoreboard.writes_before(side, tlp.sop_cycle - CROSS_SIDE_MARGIN);
    read.source = side;
    read.egress = other;
    read.request = tlp;
    read.translated = translated;
    read.length_bytes = tlp.length_dw() * 4;
    read.start_offset = tlp.first_byte_offset();
    read.total_bytes = tlp.request_bytes();
    read.dw_covered = new[tlp.length_dw()];
    read.required_writes = scoreboard.writes_entered[other];
    if (expect_timeouts && translated >= cfg[other].error_base &&
        translated < cfg[other].error_limit) begin
      read.may_abort = 1;
      counter_slack[side][EVENT_CPL_TIMEOUT]++;
      log_unknown(side);
    end
    for (int i = 0; i < read.length_bytes; i++)
    read.data.push_back(shadow[other].read_byte(translated + 64'(i)));
    scoreboard.reads[other].push_back(read);
    item.kind = EXPECT_READ;
    item.side = side;
    item.request = tlp;
    item.read = read;
    scoreboard.expect_completion(item);
  endfunction

  // Completion from a completer, toward the requester on the other side
  function void completion_in(int side, gva_tb_tlp tlp);
    int found = -1;
    gva_tb_sub sub;
    gva_tb_read read;
    int other = 1 - side;
    int bytes;
    if (side == SIDE_H && sealed_read.completion(tlp)) return;
    if (side == SIDE_E && copy.enclave_completion(tlp)) return;
    for (int i = 0; i < scoreboard.subs[side].size(); i++)
    if (found < 0 && scoreboard.subs[side][i].tag == tlp.tag &&
        scoreboard.subs[side][i].requester_id == tlp.requester_id)
      found = i;
    if (found < 0) begin
      count(side, EVENT_UNEXPECTED_CPL);
      log_error(side, EVENT_UNEXPECTED_CPL, tlp.header, 1);
      return;
    end
    sub  = scoreboard.subs[side][found];
    read = sub.read;

    // The read of a header held over a link down has ended, so a completion for it is discarded.
    // After the set value it may have timed out instead, and then the completion is unexpected.
    if (sub.held) begin
      if (cycle - sub.left_cycle > scoreboard.timeout_cycles) begin
        counter_slack[side][EVENT_UNEXPECTED_CPL]++;
        log_unknown(side);
        scoreboard.subs[side].delete(found);
        return;
      end
      if (tlp.status != 3'(CPL_SC)) begin
        counter_slack[other][EVENT_CPL_ERROR]++;
        log_unknown(side);
        scoreboard.subs[side].delete(found);
        return;
      end
    end
    if (tlp.status != 3'(CPL_SC)) begin
      // An error completion counts on the requester's side
      completer_errors++;
      counter_slack[other][EVENT_CPL_ERROR]++;
      log_unknown(side);
      if (!read.error_seen) begin
        read.error_seen   = 1;
        read.error_status = tlp.status;
      end
      scoreboard.subs[side].delete(found);
      return;
    end
    bytes = tlp.length_dw() * 4 - int'(tlp.lower_addr[1:0]);
    if (bytes > sub.bytes_expected - sub.bytes_received)
      bytes = sub.bytes_expected - sub.bytes_received;
    if (tlp.byte_count > 12'(sub.bytes_expected - sub.bytes_received) || tlp.length_dw() == 0) begin
      count(side, EVENT_UNEXPECTED_CPL);
      log_error(side, EVENT_UNEXPECTED_CPL, tlp.header, 1);
      return;
    end
    if (sub.held) begin
      sub.bytes_received += bytes;
      if (sub.bytes_received >= sub.bytes_expected) scoreboard.subs[side].delete(found);
      return;
    end
    if (tlp.ep) read.poisoned = 1;
    read.piece_start.push_back(sub.offset + sub.first_byte + sub.bytes_received);
    read.piece_end.push_back(sub.offset + sub.first_byte + sub.bytes_received + bytes);
    read.piece_writes.push_back(scoreboard.writes_entered[other]);
    sub.bytes_received += bytes;
    if (sub.bytes_received >= sub.bytes_expected) scoreboard.subs[side].delete(found);
  endfunction

  // Register access through BAR0
  function void register_access(int side, gva_tb_tlp tlp);
    int len = tlp.length_dw();
    bit [13:0] offset = {tlp.address[13:2], 2'b00};
    access_seq = scoreboard.reg_order.take_seq(side);
    if (tlp.is_posted()) begin
      for (int i = 0; i < len; i++) begin
        bit [31:0] enables = '0;
        for (int b = 0; b < 4; b++) if (tlp.byte_enabled(i, b)) enables[8*b+:8] = 8'hFF;
        register_write(side, offset + 14'(4 * i), tlp.payload[i], enables);
      end
    end else begin
      gva_tb_cpl_expect item = new();
      item.kind = EXPECT_REGISTER;
      item.side = side;
      item.request = tlp;
      item.required_writes = scoreboard.writes_before(side, tlp.sop_cycle - CROSS_SIDE_MARGIN);
      if (side == SIDE_E) item.config_serial = scoreboard.config_serial;
      item.access_seq = access_seq;
      for (int i = 0; i < len; i++) begin
        bit [31:0] care;
        bit [31:0] low;
        bit [31:0] high;
        bit [13:0] address = offset + 14'(4 * i);
        int key = scoreboard.reg_order.key_of(side, address);
        item.data[i] = register_read(side, address, care);
        item.care[i] = care;
        if (key >= 0) begin
          item.track_key[i]  = key;
          item.track_read[i] = scoreboard.reg_order.open_read(key, tlp.eop_cycle);
        end
        if (address == REG_FIRST_ERROR) begin
          item.alt_value[i] = first_error_alt_status[side];
          item.alt_care[i]  = first_error_alt_status_care[side];
        end
        if (address inside {[REG_FIRST_ERROR_HEADER : REG_FIRST_ERROR_HEADER_LAST]}) begin
          foreach (first_error_alt_header[side][k]) begin
            item.alt_value[i].push_back(first_error_alt_header[side][k][32*address[3:2]+:32]);
            item.alt_care[i].push_back(first_error_alt_header_care[side][k] ? '1 : '0);
          end
        end
        if (address inside {[REG_COUNTER : REG_COUNTER_LAST]} && counter_slack[side][address[5:2]] > 0) begin
          item.use_range[i] = 1;
          item.low[i] = item.data[i];
          item.high[i] = item.data[i] + 32'(counter_slack[side][address[5:2]]);
          item.data[i] = item.data[i] + 32'(counter_low_slack[side][address[5:2]]);
          item.high[i] = item.data[i] + 32'(counter_slack[side][address[5:2]]);
        end
        if (side == SIDE_E && seal.read_range(address, low, high)) begin
          item.use_range[i] = 1;
          item.low[i] = low;
          item.high[i] = high;
          item.data[i] = low;
        end
        if (side == SIDE_E && address inside {[REG_PEER_COUNTER : REG_PEER_COUNTER_LAST]} &&
            counter_slack[SIDE_H][address[5:2]] > 0) begin
          item.use_range[i] = 1;
          item.low[i] = item.data[i];
          item.data[i] = item.data[i] + 32'(counter_low_slack[SIDE_H][address[5:2]]);
          item.high[i] = item.data[i] + 32'(counter_slack[SIDE_H][address[5:2]]);
        end

        // An event whose TLP is taken after this read may be counted before the read executes,
        // so the upper bound is the highest count until the completion leaves, or until a clear
        // of the counter that arrives behind the read on its side. The two sides execute in
        // either order, so a side H event taken just before a read from side E may also be
        // counted after it.
        if (address inside {[REG_COUNTER : REG_COUNTER_LAST]} ||
            (side == SIDE_E && address inside {[REG_PEER_COUNTER : REG_PEER_COUNTER_LAST]})) begin
          int index = int'(address[5:2]);
          int counted = (address >= REG_PEER_COUNTER) ? SIDE_H : side;
          int recent = 0;
          if (counted != side)
            foreach (counter_event_cycle[counted][index][k])
            if (counter_event_cycle[counted][index][k] >= cycle - CROSS_SIDE_MARGIN) recent++;
          if (!item.use_range[i]) begin
            item.use_range[i] = 1;
            item.low[i] = item.data[i];
            item.high[i] = item.data[i];
          end
          item.low[i] = (item.low[i] > 32'(recent)) ? item.low[i] - 32'(recent) : '0;
          item.counter_side[i] = counted;
          item.counter_index[i] = index;
          item.counter_peak[i] = item.high[i];
        end
      end
      scoreboard.expect_completion(item);
    end
  endfunction

  function bit [31:0] merge(bit [31:0] old_value, bit [31:0] data, bit [31:0] enables);
    return (old_value & ~enables) | (data & enables);
  endfunction

  function int reg_order_key(int side, bit [13:0] address);
    return scoreboard.reg_order.key_of(side, address);
  endfunction

  // Status bits set in some and in every order of the accesses that may still move
  function void status_bits(int key, int side, output bit [31:0] set_any,
                            output bit [31:0] set_all);
    bit [31:0] values[$];
    scoreboard.reg_order.values(key, side, access_seq, cycle, gva_tb_reg_order::NEVER, values);
    set_any = '0;
    set_all = '1;
    foreach (values[i]) begin
      set_any |= values[i];
      set_all &= values[i];
    end
  endfunction

  function void register_write(int side, bit [13:0] address, bit [31:0] data, bit [31:0] enables);
    int other = 1 - side;
    bit [31:0] set_any;
    bit [31:0] set_all;
    bit [31:0] value;
    if (enables == 0) return;
    case (address) inside
      REG_DOORBELL_RING: begin
        int key = reg_order_key(other, REG_DOORBELL_STATUS);
        if ((data & enables & ~doorbell_mask[other]) != 0) raise(other, VECTOR_SOURCE_DOORBELL, 1, 1);
        doorbell_status[other] |= data & enables;
        scoreboard.reg_order.add(key, side, access_seq, cycle, REG_OP_SET, data & enables, '1);
      end
      REG_DOORBELL_STATUS: begin
        doorbell_status[side] &= ~(data & enables);
        scoreboard.reg_order.add(reg_order_key(side, address), side, access_seq, cycle,
                                 REG_OP_CLEAR, data & enables, '1);
      end
      REG_DOORBELL_MASK: begin
        value = merge(doorbell_mask[side], data, enables);
        status_bits(reg_order_key(side, REG_DOORBELL_STATUS), side, set_any, set_all);
        if ((doorbell_mask[side] & ~value & set_any) != 0)
          raise(side, VECTOR_SOURCE_DOORBELL, (doorbell_mask[side] & ~value & set_all) != 0, 0);
        doorbell_mask[side] = value;
      end
      [REG_MESSAGE_OUT : REG_MESSAGE_OUT_LAST]: begin
        int index = int'(address[3:2]);
        int key = reg_order_key(other, REG_MESSAGE_STATUS);
        message_in[other][index] = merge(message_in[other][index], data, enables);
        if (!message_mask[other][index]) raise(other, VECTOR_SOURCE_MESSAGE, 1, 1);
        message_status[other][index] = 1;
        scoreboard.reg_order.add(key, side, access_seq, cycle, REG_OP_SET, 32'h1 << index, '1);
        scoreboard.reg_order.add(reg_order_key(other, message_in_reg(index)), side, access_seq,
                                 cycle, REG_OP_MERGE, data, enables);
      end
      REG_MESSAGE_STATUS: begin
        value = {28'h0, data[3:0] & enables[3:0]};
        message_status[side] &= ~value[3:0];
        scoreboard.reg_order.add(reg_order_key(side, address), side, access_seq, cycle,
                                 REG_OP_CLEAR, value, '1);
      end
      REG_MESSAGE_MASK: begin
        value = merge({28'h0, message_mask[side]}, data, enables);
        status_bits(reg_order_key(side, REG_MESSAGE_STATUS), side, set_any, set_all);
        if ((message_mask[side] & ~value[3:0] & set_any[3:0]) != 0)
          raise(side, VECTOR_SOURCE_MESSAGE, (message_mask[side] & ~value[3:0] & set_all[3:0]) != 0,
                0);
        message_mask[side] = value[3:0];
      end
      REG_LINK_EVENT: begin
        link_event[side] &= ~(data[1:0] & enables[1:0]);
      end
      REG_LINK_EVENT_MASK: begin
        value = merge({30'h0, link_event_mask[side]}, data, enables);
        if ((link_event_mask[side] & ~value[1:0] & link_event[side]) != 0)
          raise(side, VECTOR_SOURCE_LINK, 1, 0);
        link_event_mask[side] = value[1:0];
      end
      [REG_VECTOR_DOORBELL : REG_VECTOR_ERROR]: begin
        value = merge({27'h0, vector[side][address[3:2]]}, data, enables);
        vector[side][address[3:2]] = value[4:0];
      end
      REG_FIRST_ERROR: begin
        if (data[31] && enables[31]) begin
          first_error_valid[side]   = 0;
          first_error_unknown[side] = 0;
          first_error_clear_seq[side] = access_seq;
          clear_first_error_alternatives(side);

          // A completion-matching error just before the clear may be logged after it
          if (last_error_late[side] && cycle - last_error_cycle[side] < CROSS_SIDE_MARGIN)
            add_first_error_alternative(side, 1, last_error_cause[side], last_error_header[side]);
        end
      end
      REG_ERROR_MASK: begin
        if (enables[0]) begin
          if (error_mask[side] && !data[0] && first_error_valid[side])
            raise(side, VECTOR_SOURCE_ERROR, 1, 0);
          if (error_mask[side] && !data[0] && first_error_unknown[side])
            raise(side, VECTOR_SOURCE_ERROR, 0, 0);
          error_mask[side] = data[0];
        end
      end
      [REG_SCRATCHPAD : REG_SCRATCHPAD_LAST]: begin
        int index = int'(address[5:2]);
        scratchpad[index] = merge(scratchpad[index], data, enables);
        scoreboard.reg_order.add(reg_order_key(side, address), side, access_seq, cycle,
                                 REG_OP_MERGE, data, enables);
      end
      [REG_COUNTER : REG_COUNTER_LAST]: begin
        int index = int'(address[5:2]);
        longint before_clear = longint'(counter[side][index]) + longint'(counter_slack[side][index]);
        scoreboard.freeze_counter_reads(side, index,
                                        (before_clear > longint'(32'hFFFF_FFFF)) ? '1 : 32'(before_clear));
        counter[side][index] = '0;
        counter_clear_seq[side][index] = access_seq;

        // Events just before the clear may be counted after it
        counter_slack[side][index] = 0;
        foreach (counter_event_cycle[side][index][i])
        if (counter_event_cycle[side][index][i] >= cycle - CROSS_SIDE_MARGIN)
          counter_slack[side][index]++;
        counter_low_slack[side][index] = 0;
      end
      default: if (side == SIDE_E) control_write(address, data, enables);
    endcase
  endfunction

  // Enclave-only controls
  //
  // A translation change is applied at once, although the bridge may still translate a few
  // requests with the old setting. Tests read a register of side E back before they rely on the
  // change, and the scoreboard flags a window request that enters earlier.
  function void control_write(bit [13:0] address, bit [31:0] data, bit [31:0] enables);
    int block;
    bit [31:0] value;
    if (copy.register_write(address, data, enables)) return;
    inbound.register_write(address, data, enables);
    if (seal.register_write(address, data, enables)) return;
    if (address >= REG_XLATE_E && address < REG_XLATE_END) note_config(address >= REG_XLATE_H);
    if (address >= REG_SEGMENT_E && address < REG_SEGMENT_END) note_config(address >= REG_SEGMENT_H);
    if (address >= REG_REQUESTER_E && address < REG_REQUESTER_END)
      note_config(address >= REG_REQUESTER_H);
    if (address >= REG_XLATE_E && address < REG_XLATE_END) begin
      block = (address >= REG_XLATE_H) ? SIDE_H : SIDE_E;
      case (address[7:0])
        8'(XLATE_DIRECT0_CTRL), 8'(XLATE_DIRECT1_CTRL): begin
          int w = int'(address[4]);
          value =
              merge({18'h0, direct_size[block][w], 7'h0, direct_enable[block][w]}, data, enables);
          direct_enable[block][w] = value[0];
          direct_size[block][w] = value[13:8];
        end
        8'(XLATE_DIRECT0_BASE_LO), 8'(XLATE_DIRECT1_BASE_LO): begin
          int w = int'(address[4]);
          direct_base[block][w][31:0] = merge(direct_base[block][w][31:0], data, enables);
        end
        8'(XLATE_DIRECT0_BASE_HI), 8'(XLATE_DIRECT1_BASE_HI): begin
          int w = int'(address[4]);
          direct_base[block][w][63:32] = merge(direct_base[block][w][63:32], data, enables);
        end
        8'(XLATE_LUT_CTRL): begin
          value = merge({18'h0, lut_size[block], 7'h0, lut_enable[block]}, data, enables);
          lut_enable[block] = value[0];
          lut_size[block] = value[13:8];
        end
        8'(XLATE_REQUESTER_CTRL): begin
          value = merge({31'h0, requester_check[block]}, data, enables);
          requester_check[block] = value[0];
        end
        8'(XLATE_METADATA_BASE_LO): if (block == SIDE_E) metadata_base[31:0] = merge(metadata_base[31:0], data, enables);
        8'(XLATE_METADATA_BASE_HI):
        if (block == SIDE_E) metadata_base[63:32] = merge(metadata_base[63:32], data, enables);
        8'(XLATE_METADATA_CTRL): begin
          if (block == SIDE_E) begin
            value = merge({18'h0, metadata_size, 8'h0}, data, enables);
            metadata_size = value[13:8];
          end
        end
        default: ;
      endcase
    end else if (address == REG_TIME_BASE) begin
      value = merge({22'h0, time_base}, data, enables);
      time_base = value[9:0];
    end else if (address == REG_CPL_TIMEOUT) begin
      value = merge({16'h0, cpl_timeout}, data, enables);
      cpl_timeout = value[15:0];
      if (cpl_timeout < 50) cpl_timeout = 50;
      if (cpl_timeout > 50000) cpl_timeout = 50000;
    end else if (address >= REG_SEGMENT_E && address < REG_SEGMENT_END) begin
      int n = int'(address[9:4]);
      block = (address >= REG_SEGMENT_H) ? SIDE_H : SIDE_E;
      case (address[3:0])
        4'(SEGMENT_CTRL): begin
          value = merge({20'h0, segment_ctrl[block][n]}, data, enables);
          segment_ctrl[block][n] = value[11:0] & 12'hF0F;
        end
        4'(SEGMENT_BASE_LO): begin
          value = merge({segment_low_held[block][n], 12'h0}, data, enables);
          segment_low_held[block][n] = value[31:12];
        end
        4'(SEGMENT_BASE_HI): begin
          value = merge(segment_base[block][n][63:32], data, enables);
          segment_base[block][n] = {value, segment_low_held[block][n]};
        end
        default: ;
      endcase
    end else if (address >= REG_REQUESTER_E && address < REG_REQUESTER_END) begin
      int n = int'(address[6:2]);
      block = (address >= REG_REQUESTER_H) ? SIDE_H : SIDE_E;
      value = merge({13'h0, requester[block][n]}, data, enables);
      requester[block][n] = value[18:0];
    end
  endfunction

  function void note_config(bit block);
    scoreboard.config_serial++;
    scoreboard.config_block_serial[block] = scoreboard.config_serial;
  endfunction

  function bit [31:0] register_read(int side, bit [13:0] address, output bit [31:0] care);
    int other = 1 - side;
    care = '1;
    case (address) inside
      REG_ID: return 32'h4756_4E42;
      REG_CAPS: return {7'h0, 1'(side), 8'(NUM_HOLD_BUFFERS), 8'(NUM_TAGS), 8'(NUM_CONTEXTS)};
      REG_DOORBELL_RING, [REG_MESSAGE_OUT : REG_MESSAGE_OUT_LAST]: begin
        care = '0;
        return '0;
      end
      REG_DOORBELL_STATUS: return doorbell_status[side];
      REG_DOORBELL_MASK: return doorbell_mask[side];
      [REG_MESSAGE_IN : REG_MESSAGE_IN_LAST]: return message_in[side][address[3:2]];
      REG_MESSAGE_STATUS: return {28'h0, message_status[side]};
      REG_MESSAGE_MASK: return {28'h0, message_mask[side]};
      REG_LINK_STATUS: return {31'h0, cfg[other].link_up};
      REG_LINK_EVENT: return {30'h0, link_event[side]};
      REG_LINK_EVENT_MASK: return {30'h0, link_event_mask[side]};
      [REG_VECTOR_DOORBELL : REG_VECTOR_ERROR]: return {27'h0, vector[side][address[3:2]]};
      REG_FIRST_ERROR: begin
        // The event number of an empty log is left open
        if (first_error_unknown[side]) care = '0;
        else if (!first_error_valid[side]) care = 32'hFFFF_FFF0;
        return {first_error_valid[side], 27'h0, first_error_cause[side]};
      end
      REG_ERROR_MASK: return {31'h0, error_mask[side]};
      [REG_FIRST_ERROR_HEADER : REG_FIRST_ERROR_HEADER_LAST]: begin
        if (first_error_unknown[side] || !first_error_valid[side]) care = '0;
        return first_error_header[side][32*address[3:2]+:32];
      end
      [REG_SCRATCHPAD : REG_SCRATCHPAD_LAST]: return scratchpad[address[5:2]];
      [REG_COUNTER : REG_COUNTER_LAST]: return counter[side][address[5:2]];
      default: return control_read(side, address, care);
    endcase
  endfunction

  function bit [31:0] control_read(int side, bit [13:0] address, inout bit [31:0] care);
    int block;
    bit [31:0] sealed_value;
    if (side == SIDE_E && copy.owns(address)) return copy.register_read(address, care);
    if (side == SIDE_E && sealed_read.register_read(address, care, sealed_value)) return sealed_value;
    if (side == SIDE_E && inbound.register_read(address, care, sealed_value)) return sealed_value;
    if (seal.owns(address))
      return (side == SIDE_E) ? seal.register_read(address, care) : 32'h0;
    if (side == SIDE_E && address inside {[REG_PEER_COUNTER : REG_PEER_COUNTER_LAST]})
      return counter[SIDE_H][address[5:2]];
    if (address >= REG_XLATE_E && address < REG_XLATE_END) begin
      block = (address >= REG_XLATE_H) ? SIDE_H : SIDE_E;
      if (side == SIDE_H && block == SIDE_E) return '0;
      case (address[7:0])
        8'(XLATE_DIRECT0_CTRL), 8'(XLATE_DIRECT1_CTRL):
        return {18'h0, direct_size[block][address[4]], 7'h0, direct_enable[block][address[4]]};
        8'(XLATE_DIRECT0_BASE_LO), 8'(XLATE_DIRECT1_BASE_LO): return direct_base[block][address[4]][31:0];
        8'(XLATE_DIRECT0_BASE_HI), 8'(XLATE_DIRECT1_BASE_HI): return direct_base[block][address[4]][63:32];
        8'(XLATE_LUT_CTRL): return {18'h0, lut_size[block], 7'h0, lut_enable[block]};
        8'(XLATE_REQUESTER_CTRL): return {31'h0, requester_check[block]};
        8'(XLATE_METADATA_BASE_LO): return (block == SIDE_E) ? metadata_base[31:0] : 32'h0;
        8'(XLATE_METADATA_BASE_HI): return (block == SIDE_E) ? metadata_base[63:32] : 32'h0;
        8'(XLATE_METADATA_CTRL): return (block == SIDE_E) ? {18'h0, metadata_size, 8'h0} : 32'h0;
        default: return '0;
      endcase
    end
    if (side == SIDE_E && address == REG_TIME_BASE) return {22'h0, time_base};
    if (side == SIDE_E && address == REG_CPL_TIMEOUT) return {16'h0, cpl_timeout};
    if (address >= REG_SEGMENT_E && address < REG_SEGMENT_END) begin
      int n = int'(address[9:4]);
      block = (address >= REG_SEGMENT_H) ? SIDE_H : SIDE_E;
      if (side == SIDE_H && block == SIDE_E) return '0;
      case (address[3:0])
        4'(SEGMENT_CTRL): return {20'h0, segment_ctrl[block][n]};
        4'(SEGMENT_BASE_LO): return {segment_base[block][n][31:12], 12'h0};
        4'(SEGMENT_BASE_HI): return segment_base[block][n][63:32];
        default: return '0;
      endcase
    end
    if (address >= REG_REQUESTER_E && address < REG_REQUESTER_END) begin
      block = (address >= REG_REQUESTER_H) ? SIDE_H : SIDE_E;
      if (side == SIDE_H && block == SIDE_E) return '0;
      return {13'h0, requester[block][address[6:2]]};
    end
    return '0;
  endfunction

  // Link change of one controller
  function void link_change(int side, bit up);
    int other = 1 - side;
    if (up == link_seen[side]) return;
    link_seen[side] = up;
    copy.link_change(side, up);

    // Every write toward the side that entered before now has left, was dropped or still waits
    // on TX ahead of what enters from here, so the ordering checks that the link-down relaxed
    // apply again
    if (up) begin
      scoreboard.writes_done[side] = scoreboard.writes_entered[side];
      scoreboard.order_check[side] = 1;
    end
    link_change_cycle[side] = cycle;
    link_event[other] |= up ? 2'b10 : 2'b01;
    if (!link_event_mask[other][up?1 : 0]) raise(other, VECTOR_SOURCE_LINK, 1, 0);
    if (!up) begin
      // Traffic toward the lost side may or may not have left
      scoreboard.relax_side(side);
      scoreboard.abort_reads(side);
      // Tags toward the lost side are answered by the bridge and free again. A header still offered
      // on TX takes its tag back when it is taken after the link came back.
      scoreboard.subs[side].delete();
      for (int i = 0; i < scoreboard.reads[side].size(); i++)
      scoreboard.reads[side][i].optional = 0;
      for (int i = 0; i < scoreboard.reads[other].size(); i++)
      scoreboard.reads[other][i].optional = 1;
      counter_slack[other][EVENT_LINK_DOWN_DROP] += 64;
      if (side == SIDE_E) seal.link_down();
      if (side == SIDE_H) sealed_read.link_down();
      counter_slack[other][EVENT_CPL_TIMEOUT] += 32;
      log_unknown(other);
    end
    inbound.link_change(side, up);
  endfunction
endclass
