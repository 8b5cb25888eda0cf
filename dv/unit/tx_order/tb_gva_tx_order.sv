// TX orderer unit testbench

module tb_gva_tx_order;
  import gva_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;

  // Expected TLP on TX
  class expect_tlp;
    logic [127:0] header;
    logic [127:0] data[$];
    int number;
    int stamp;
    bit optional;
  endclass

  // Ordered expectations, where optional entries may vanish
  class expect_queue;
    expect_tlp entries[$];

    function automatic bit take(logic [127:0] header, logic [127:0] data[$],
                                output expect_tlp found);
      while (entries.size() > 0) begin
        expect_tlp head;
        bit same;
        head = entries.pop_front();
        same = (head.header == header) && (head.data.size() == data.size());
        for (int index = 0; same && index < data.size(); index++) begin
          same = (head.data[index] == data[index]);
        end
        if (same) begin
          found = head;
          return 1'b1;
        end
        if (!head.optional) begin
          $display("tb_gva_tx_order: expected %h got %h", head.header, header);
          for (int index = 0; index < data.size() || index < head.data.size(); index++) begin
            $display("tb_gva_tx_order:   beat %0d expected %h got %h", index,
                     (index < head.data.size()) ? head.data[index] : 'x,
                     (index < data.size()) ? data[index] : 'x);
          end
          return 1'b0;
        end
      end
      $display("tb_gva_tx_order: nothing expected for %h", header);
      return 1'b0;
    endfunction
  endclass

  // Posted TLP or marker offered to the unit
  class posted_item;
    logic [63:0] address;
    int length;
    logic [3:0] first_be;
    logic [3:0] last_be;
    int number;
    bit last;
    bit marker;
    bit cut;
    bit internal;
    logic [7:0] tag;
    bit loose;
    bit follows;
    int eop_delay;
    logic [127:0] beats[$];
  endclass

  logic clk = 1'b0;
  logic rst_n;
  int cycle = 0;
  int passed = 0;
  int failed = 0;

  logic seal_txo_valid = 1'b0;
  gva_beat_t seal_txo_beat = '0;
  gva_desc_t seal_txo_desc = '0;
  logic txo_seal_ready;
  logic npt_txo_valid = 1'b0;
  gva_desc_t npt_txo_desc = '0;
  logic txo_npt_ready;
  logic cpb_txo_valid = 1'b0;
  gva_beat_t cpb_txo_beat = '0;
  gva_cpl_desc_t cpb_txo_desc = '0;
  logic txo_cpb_ready;
  logic rxp_txo_cpl_valid = 1'b0;
  gva_local_cpl_t rxp_txo_cpl = '0;
  logic txo_rxp_cpl_ready;
  logic svc_txo_cpl_valid = 1'b0;
  gva_local_cpl_t svc_txo_cpl = '0;
  logic txo_svc_cpl_ready;
  logic svc_txo_irq_valid = 1'b0;
  gva_irq_t svc_txo_irq = '0;
  logic txo_svc_irq_ready;
  logic txo_ctl_valid;
  gva_beat_t txo_ctl_beat;
  logic txo_ctl_nullify;
  logic ctl_txo_ready = 1'b0;
  logic txo_ctl_irq_valid;
  logic [VECTOR_W-1:0] txo_ctl_irq_vector;
  logic ctl_txo_irq_ready = 1'b0;
  gva_tx_credit_t ctl_txo_credit;
  gva_link_status_t ctl_txo_status;
  pnum_t txo_pnum_done;
  gva_events_t txo_svc_events;
  logic txo_copy_meta_valid;
  logic [7:0] txo_copy_meta_tag;
  logic txo_copy_meta_flushed;
  logic unused_copy_ready;
  logic txo_npt_sent_valid;
  logic [7:0] txo_npt_sent_tag;
  logic txo_npt_held_valid;
  logic [7:0] txo_npt_held_tag;

  gva_tx_order #(
      .SIDE_IS_HOST(1'b1)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seal_txo_valid       (seal_txo_valid),
      .seal_txo_beat        (seal_txo_beat),
      .seal_txo_desc        (seal_txo_desc),
      .txo_seal_ready       (txo_seal_ready),
      .copy_txo_valid       (1'b0),
      .copy_txo_beat        ('0),
      .copy_txo_desc        ('0),
      .txo_copy_ready       (unused_copy_ready),
      .npt_txo_valid        (npt_txo_valid),
      .npt_txo_desc         (npt_txo_desc),
      .txo_npt_ready        (txo_npt_ready),
      .txo_npt_sent_valid   (txo_npt_sent_valid),
      .txo_npt_sent_tag     (txo_npt_sent_tag),
      .txo_npt_held_valid   (txo_npt_held_valid),
      .txo_npt_held_tag     (txo_npt_held_tag),
      .cpb_txo_valid        (cpb_txo_valid),
      .cpb_txo_beat         (cpb_txo_beat),
      .cpb_txo_desc         (cpb_txo_desc),
      .txo_cpb_ready        (txo_cpb_ready),
      .rxp_txo_cpl_valid    (rxp_txo_cpl_valid),
      .rxp_txo_cpl          (rxp_txo_cpl),
      .txo_rxp_cpl_ready    (txo_rxp_cpl_ready),
      .svc_txo_cpl_valid    (svc_txo_cpl_valid),
      .svc_txo_cpl          (svc_txo_cpl),
      .txo_svc_cpl_ready    (txo_svc_cpl_ready),
      .svc_txo_irq_valid    (svc_txo_irq_valid),
      .svc_txo_irq          (svc_txo_irq),
      .txo_svc_irq_ready    (txo_svc_irq_ready),
      .txo_ctl_valid        (txo_ctl_valid),
      .txo_ctl_beat         (txo_ctl_beat),
      .txo_ctl_nullify      (txo_ctl_nullify),
      .ctl_txo_ready        (ctl_txo_ready),
      .txo_ctl_irq_valid    (txo_ctl_irq_valid),
      .txo_ctl_irq_vector   (txo_ctl_irq_vector),
      .ctl_txo_irq_ready    (ctl_txo_irq_ready),
      .ctl_txo_credit       (ctl_txo_credit),
      .ctl_txo_status       (ctl_txo_status),
      .txo_pnum_done        (txo_pnum_done),
      .txo_copy_meta_valid  (txo_copy_meta_valid),
      .txo_copy_meta_tag    (txo_copy_meta_tag),
      .txo_copy_meta_flushed(txo_copy_meta_flushed),
      .txo_svc_events       (txo_svc_events)
  );

  // Clock and watchdog
  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_gva_tx_order: watchdog expired at cycle %0d", cycle);
    end
  end

  // Checks
  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("tb_gva_tx_order: FAIL %s (cycle %0d)", what, cycle);
    end
  endfunction

  // Test knobs
  int sop_fire_cycle = 0;
  bit link_up_seen = 1'b1;
  int ready_percent = 100;
  int gap_percent = 0;
  bit link_up = 1'b1;
  size_code_e max_payload = SIZE_512;
  bit credit_infinite = 1'b1;
  bit partner_frozen = 1'b0;

  // Link partner credit model (index 0 PH, 1 PD, 2 NPH, 3 NPD, 4 CPLH, 5 CPLD)
  // sent counts the TLPs taken on the present link, and credit_epoch the flow-control restarts.
  // Tasks change own and limit at the falling edge, so that the unit and the TX monitor see each
  // value from the same rising edge on.
  int sent[6];
  int own[6];
  int limit[6];
  int window[6] = '{8, 64, 4, 0, 6, 40};
  int credit_epoch = 0;

  always_comb begin
    ctl_txo_credit.ph.limit = 8'(limit[0]);
    ctl_txo_credit.ph.own_consumed = 8'(own[0]);
    ctl_txo_credit.ph.infinite = credit_infinite;
    ctl_txo_credit.pd.limit = 12'(limit[1]);
    ctl_txo_credit.pd.own_consumed = 12'(own[1]);
    ctl_txo_credit.pd.infinite = credit_infinite;
    ctl_txo_credit.nph.limit = 8'(limit[2]);
    ctl_txo_credit.nph.own_consumed = 8'(own[2]);
    ctl_txo_credit.nph.infinite = credit_infinite;
    ctl_txo_credit.npd.limit = 12'(limit[3]);
    ctl_txo_credit.npd.own_consumed = 12'(own[3]);
    ctl_txo_credit.npd.infinite = 1'b1;
    ctl_txo_credit.cplh.limit = 8'(limit[4]);
    ctl_txo_credit.cplh.own_consumed = 8'(own[4]);
    ctl_txo_credit.cplh.infinite = credit_infinite;
    ctl_txo_credit.cpld.limit = 12'(limit[5]);
    ctl_txo_credit.cpld.own_consumed = 12'(own[5]);
    ctl_txo_credit.cpld.infinite = credit_infinite;
    ctl_txo_status = '0;
    ctl_txo_status.link_up = link_up;
    ctl_txo_status.bus_master_enable = 1'b1;
    ctl_txo_status.bdf = 16'hB1D5;
    ctl_txo_status.max_payload = max_payload;
    ctl_txo_status.max_read_request = SIZE_512;
  end

  // Return credits as the partner drains its buffers
  always @(posedge clk) begin
    for (int kind = 0; kind < 6; kind++) begin
      if (!partner_frozen && ($urandom_range(99) < 30)) begin
        limit[kind] <= sent[kind] + own[kind] + window[kind];
      end
    end
  end

  // Restart flow control after the link comes back
  task automatic restart_credits();
    for (int kind = 0; kind < 6; kind++) begin
      sent[kind]  = 0;
      own[kind]   = 0;
      limit[kind] = window[kind];
    end
    credit_epoch++;
  endtask

  // Credit rule of the interface specification for one type
  function automatic bit credit_fits(int kind, int need, int limit_value, int own_value);
    int modulus;
    int room;
    if (need == 0) begin
      return 1'b1;
    end
    modulus = 1 << ((kind % 2 == 0) ? 8 : 12);
    room = (limit_value - (sent[kind] + own_value + need)) % modulus;
    if (room < 0) begin
      room += modulus;
    end
    return room <= modulus / 2;
  endfunction

  // Judge a header as TX first sees it, with the limits and own counts of the cycle before
  int own_prev[6];
  int limit_prev[6];
  bit infinite_prev = 1'b1;
  bit link_prev = 1'b0;
  bit offered_prev = 1'b0;
  bit offer_checked = 1'b0;
  bit offer_fits = 1'b1;
  int offer_epoch = 0;
  string offer_note = "";

  function automatic void judge_offer(logic [127:0] header);
    logic [7:0] fmt_type;
    int header_kind;
    int data_need;
    fmt_type = header[31:24];
    data_need = fmt_type[6] ? (int'(header[9:0]) + 3) / 4 : 0;
    header_kind = (fmt_type[4:0] == 5'h0A) ? 4 : fmt_type[6] ? 0 : 2;
    offer_checked = link_prev && !infinite_prev;
    offer_epoch = credit_epoch;
    offer_fits = credit_fits(header_kind, 1, limit_prev[header_kind], own_prev[header_kind]) &&
        credit_fits(header_kind + 1, data_need, limit_prev[header_kind+1], own_prev[header_kind+1]);
    offer_note = $sformatf(
        "type %0d limit %0d sent %0d own %0d, data limit %0d sent %0d own %0d need %0d",
        header_kind,
        limit_prev[header_kind],
        sent[header_kind],
        own_prev[header_kind],
        limit_prev[header_kind+1],
        sent[header_kind+1],
        own_prev[header_kind+1],
        data_need
    );
  endfunction

  // Charge a TLP whose last beat TX took, on the link on which it left
  bit tlp_counts;

  function automatic void charge_tlp(int header_kind, int data_need, string what);
    if (offer_checked && offer_epoch == credit_epoch) begin
      check(offer_fits, $sformatf("%s first offered without credit: %s", what, offer_note));
    end
    if (tlp_counts) begin
      sent[header_kind] += 1;
      sent[header_kind+1] += data_need;
    end
  endfunction

  // Reference queues
  expect_tlp posted_expect[$];
  expect_queue np_expect = new();
  expect_queue cpl_expect[3];
  size_code_e max_payload_codes[3] = '{SIZE_128, SIZE_256, SIZE_512};
  int irq_expect_stamp[$];
  int irq_expect_vector[$];
  int posted_number = 0;
  posted_item posted_queue[$];
  int drops_expected = 0;
  int last_down_cycle = -1;
  int record_first_cycle = 0;
  bit record_lost = 1'b0;
  int doomed_count = 0;
  int drops_seen = 0;
  int nullified_seen = 0;

  // Header expected for a memory request
  function automatic logic [127:0] expect_request(
      logic [63:0] address, int length, logic [3:0] first_be, logic [3:0] last_be, bit write,
      logic [7:0] tag, logic [2:0] tc, logic [2:0] attr, bit poisoned);
    logic [31:0] dw[4];
    bit wide;
    wide = (address[63:32] != 0);
    dw[0] = {
      1'b0,
      write,
      wide,
      5'b00000,
      1'b0,
      tc,
      1'b0,
      attr[2],
      2'b00,
      1'b0,
      poisoned,
      attr[1:0],
      2'b00,
      10'(length)
    };
    dw[1] = {16'hB1D5, tag, last_be, first_be};
    dw[2] = wide ? address[63:32] : {address[31:2], 2'b00};
    dw[3] = wide ? {address[31:2], 2'b00} : 32'h0;
    return {dw[3], dw[2], dw[1], dw[0]};
  endfunction

  // Header expected for a completion
  function automatic logic [127:0] expect_completion(gva_cpl_hdr_t hdr);
    logic [31:0] dw[3];
    dw[0] = {
      1'b0,
      hdr.with_data,
      1'b0,
      5'b01010,
      1'b0,
      hdr.tc,
      1'b0,
      hdr.attr[2],
      2'b00,
      1'b0,
      hdr.poisoned,
      hdr.attr[1:0],
      2'b00,
      hdr.length_dw
    };
    dw[1] = {16'hB1D5, hdr.status, hdr.bcm, hdr.byte_count};
    dw[2] = {hdr.requester_id, hdr.tag, 1'b0, hdr.lower_addr};
    return {32'h0, dw[2], dw[1], dw[0]};
  endfunction

  // Split a write the way the specification describes
  function automatic void expect_posted(posted_item item, int payload_bytes);
    int limit_dw;
    int start;
    int first_beat;
    limit_dw = payload_bytes / 4;
    start = 0;
    first_beat = int'(item.address[3:2]);
    while (start < item.length) begin
      expect_tlp tlp;
      int stop;
      int boundary;
      logic [3:0] first_be;
      logic [3:0] last_be;
      logic [63:0] address;
      address = item.address + 64'(start * 4);
      if (item.length <= limit_dw) begin
        stop = item.length;
      end else begin
        boundary = ((int'(address[11:2]) / limit_dw) + 1) * limit_dw - int'(item.address[11:2]);
        stop = (boundary < item.length) ? boundary : item.length;
      end
      if (item.length <= limit_dw) begin
        first_be = item.first_be;
        last_be  = item.last_be;
      end else begin
        first_be = (start == 0) ? item.first_be : 4'hF;
        last_be  = (stop == item.length) ? item.last_be : 4'hF;
        if (stop - start == 1) begin
          if (stop == item.length) begin
            first_be = first_be & item.last_be;
          end
          last_be = 4'h0;
        end
      end
      tlp = new();
      tlp.header =
          expect_request(address, stop - start, first_be, last_be, 1'b1, 8'h00, 3'd2, 3'b101, 1'b0);
      for (int beat = (first_beat + start) / 4; beat <= (first_beat + stop - 1) / 4; beat++) begin
        tlp.data.push_back(item.beats[beat]);
      end
      tlp.number   = item.number;
      tlp.optional = item.cut || item.loose;
      posted_expect.push_back(tlp);
      start = stop;
    end
  endfunction

  // Make a posted write and its expectation
  task automatic add_posted(logic [63:0] address, int length, bit cut, bit marker);
    posted_item item;
    int beats;
    item = new();
    item.address = address;
    item.length = length;
    item.first_be = (length == 1) ? 4'hF : 4'(1 + $urandom_range(14));
    item.last_be = (length == 1) ? 4'h0 : 4'(8 + $urandom_range(7));
    item.number = posted_number++;
    item.last = 1'b1;
    item.marker = marker;
    item.cut = cut;
    beats = (int'(address[3:2]) + length + 3) / 4;
    for (int beat = 0; beat < beats; beat++) begin
      item.beats.push_back({$urandom(), $urandom(), $urandom(), 16'(item.number), 16'(beat)});
    end
    posted_queue.push_back(item);
  endtask

  // Random legal write within one 4 KiB page
  task automatic add_random_posted(int max_bytes, bit allow_cut);
    logic [63:0] address;
    int length;
    length = 1 + $urandom_range(max_bytes / 4 - 1);
    address = {($urandom_range(1) == 1) ? 32'h0000_0012 : 32'h0, $urandom() & 32'hFFFF_F000};
    address[11:2] = 10'($urandom_range(1023 - length + 1));
    add_posted(address, length, allow_cut && ($urandom_range(9) == 0), $urandom_range(7) == 0);
  endtask

  // Drive posted beats
  initial begin
    forever begin
      posted_item item;
      int count;
      bit up;
      bit doomed;
      if (posted_queue.size() == 0) begin
        seal_txo_valid <= 1'b0;
        while (posted_queue.size() == 0) begin
          @(posedge clk);
        end
      end
      item  = posted_queue.pop_front();
      count = item.marker ? 1 : 1 + item.beats.size();
      if (item.cut && !item.marker) begin
        count = (item.beats.size() > 1 && $urandom_range(1) == 1) ? item.beats.size() :
            item.beats.size() + 2;
      end
      for (int beat = 0; beat < count; beat++) begin
        while ($urandom_range(
            99
        ) < gap_percent) begin
          seal_txo_valid <= 1'b0;
          @(posedge clk);
        end
        if (beat == count - 1 && item.eop_delay > 0) begin
          seal_txo_valid <= 1'b0;
          repeat (item.eop_delay) @(posedge clk);
        end
        seal_txo_valid <= 1'b1;
        seal_txo_beat.sop <= (beat == 0);
        seal_txo_beat.eop <= (beat == count - 1);
        seal_txo_beat.nullify <= item.cut && !item.marker && (beat == count - 1);
        seal_txo_beat.data <= (beat == 0) ? 128'hDEAD : item.beats[(beat-1)%item.beats.size()];
        if (beat == 0) begin
          seal_txo_desc <= '0;
          seal_txo_desc.hdr.kind <= KIND_MWR;
          seal_txo_desc.hdr.tc <= 3'd2;
          seal_txo_desc.hdr.attr <= 3'b101;
          seal_txo_desc.hdr.length_dw <= 10'(item.length);
          seal_txo_desc.hdr.requester_id <= 16'h0101;
          seal_txo_desc.hdr.tag <= item.internal ? item.tag : 8'h5A;
          seal_txo_desc.internal <= item.internal;
          seal_txo_desc.hdr.first_be <= item.first_be;
          seal_txo_desc.hdr.last_be <= item.last_be;
          seal_txo_desc.hdr.address <= item.address[63:2];
          seal_txo_desc.pnum <= pnum_t'(item.number);
          seal_txo_desc.last <= item.last;
          seal_txo_desc.marker <= item.marker;
        end
        do @(negedge clk); while (!(txo_seal_ready && seal_txo_valid));
        up = link_up_seen;
        if (beat == 0) begin
          sop_fire_cycle = cycle;
        end
        @(posedge clk);
        if (beat == 0 && !item.last) begin
          record_first_cycle = sop_fire_cycle;
          record_lost = !up;
        end
        doomed = beat == 0 && item.follows && up &&
            (record_lost || last_down_cycle >= record_first_cycle);
        if (doomed) begin
          doomed_count++;
        end
        if (beat == 0 && !item.marker && (!up || doomed)) begin
          drops_expected++;
        end
        if (beat == 0 && !item.marker && up && !doomed) begin
          expect_posted(item,
                        (max_payload == SIZE_128) ? 128 : (max_payload == SIZE_256) ? 256 : 512);
        end
      end
    end
  end


  // Link state as the unit samples it
  always @(posedge clk) begin
    link_up_seen <= link_up;
    if (!link_up_seen) begin
      last_down_cycle <= cycle;
    end
  end

  // Non-posted requests
  task automatic add_np();
    expect_tlp tlp;
    gva_desc_t desc;
    bit up;
    desc = '0;
    desc.hdr.kind = KIND_MRD;
    desc.hdr.tc = 3'($urandom_range(7));
    desc.hdr.attr = 3'($urandom_range(7));
    desc.hdr.length_dw = 10'(1 + $urandom_range(63));
    desc.hdr.tag = 8'($urandom_range(255));
    desc.hdr.first_be = 4'hF;
    desc.hdr.last_be = 4'hF;
    desc.hdr.address =
        62'({($urandom_range(1) == 1) ? 32'h0000_0003 : 32'h0, $urandom() & 32'hFFFF_FF00} >> 2);
    desc.pnum = pnum_t'(posted_number);
    tlp = new();
    tlp.header = expect_request(
        {
          desc.hdr.address, 2'b00
        },
        int'(desc.hdr.length_dw),
        4'hF,
        4'hF,
        1'b0,
        desc.hdr.tag,
        desc.hdr.tc,
        desc.hdr.attr,
        1'b0
    );
    tlp.stamp = posted_number;
    while ($urandom_range(
        99
    ) < gap_percent) begin
      @(posedge clk);
    end
    npt_txo_valid <= 1'b1;
    npt_txo_desc  <= desc;
    do @(negedge clk); while (!(txo_npt_ready && npt_txo_valid));
    up = link_up_seen;
    @(posedge clk);
    if (up) begin
      np_expect.entries.push_back(tlp);
    end
    npt_txo_valid <= 1'b0;
    @(posedge clk);
  endtask

  // Completion header of a given source
  function automatic gva_cpl_hdr_t random_completion(int source, int length);
    gva_cpl_hdr_t hdr;
    hdr = '0;
    hdr.status = CPL_SC;
    hdr.byte_count = 12'(length * 4);
    hdr.completer_id = 16'h7777;
    hdr.requester_id = 16'h0200 + 16'(source);
    hdr.tag = 8'(source * 64 + $urandom_range(63));
    hdr.lower_addr = 7'($urandom_range(31) * 4);
    hdr.length_dw = 10'(length);
    hdr.tc = 3'($urandom_range(7));
    hdr.attr = 3'($urandom_range(7));
    hdr.with_data = (length != 0);
    return hdr;
  endfunction

  // Completion stream from the read path
  task automatic add_cpb(int length);
    expect_tlp tlp;
    gva_cpl_hdr_t hdr;
    int beats;
    bit up;
    hdr = random_completion(0, length);
    tlp = new();
    tlp.header = expect_completion(hdr);
    tlp.stamp = posted_number;
    beats = (length == 0) ? 0 : (int'(hdr.lower_addr[3:2]) + length + 3) / 4;
    for (int beat = 0; beat < beats; beat++) begin
      tlp.data.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
    end
    for (int beat = 0; beat <= beats; beat++) begin
      while ($urandom_range(
          99
      ) < gap_percent) begin
        cpb_txo_valid <= 1'b0;
        @(posedge clk);
      end
      cpb_txo_valid <= 1'b1;
      cpb_txo_beat.sop <= (beat == 0);
      cpb_txo_beat.eop <= (beat == beats);
      cpb_txo_beat.nullify <= 1'b0;
      cpb_txo_beat.data <= (beat == 0) ? 128'h0 : tlp.data[beat-1];
      if (beat == 0) begin
        cpb_txo_desc.hdr   <= hdr;
        cpb_txo_desc.stamp <= pnum_t'(tlp.stamp);
      end
      do @(negedge clk); while (!(txo_cpb_ready && cpb_txo_valid));
      up = link_up_seen;
      @(posedge clk);
      if (beat == 0 && up) begin
        cpl_expect[0].entries.push_back(tlp);
      end
    end
    cpb_txo_valid <= 1'b0;
    @(posedge clk);
  endtask

  // Local completion with up to two DWs
  task automatic add_local(int source);
    expect_tlp tlp;
    gva_local_cpl_t cpl;
    int length;
    logic [255:0] placed;
    bit up;
    length = $urandom_range(2);
    cpl = '0;
    cpl.hdr = random_completion(source, length);
    cpl.hdr.status = (length == 0) ? CPL_UR : CPL_SC;
    cpl.stamp = pnum_t'(posted_number);
    cpl.data = {$urandom(), $urandom()};
    tlp = new();
    tlp.header = expect_completion(cpl.hdr);
    tlp.stamp = posted_number;
    placed = '0;
    if (length >= 1) begin
      placed[32*cpl.hdr.lower_addr[3:2]+:32] = cpl.data[31:0];
    end
    if (length == 2) begin
      placed[32*(int'(cpl.hdr.lower_addr[3:2])+1)+:32] = cpl.data[63:32];
    end
    if (length != 0) begin
      tlp.data.push_back(placed[127:0]);
    end
    if (int'(cpl.hdr.lower_addr[3:2]) + length > 4) begin
      tlp.data.push_back(placed[255:128]);
    end
    while ($urandom_range(
        99
    ) < gap_percent) begin
      @(posedge clk);
    end
    if (source == 1) begin
      rxp_txo_cpl_valid <= 1'b1;
      rxp_txo_cpl <= cpl;
      do @(negedge clk); while (!(txo_rxp_cpl_ready && rxp_txo_cpl_valid));
      up = link_up_seen;
      @(posedge clk);
      if (up) begin
        cpl_expect[source].entries.push_back(tlp);
      end
      rxp_txo_cpl_valid <= 1'b0;
      @(posedge clk);
    end else begin
      svc_txo_cpl_valid <= 1'b1;
      svc_txo_cpl <= cpl;
      do @(negedge clk); while (!(txo_svc_cpl_ready && svc_txo_cpl_valid));
      up = link_up_seen;
      @(posedge clk);
      if (up) begin
        cpl_expect[source].entries.push_back(tlp);
      end
      svc_txo_cpl_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  // Interrupt request
  task automatic add_irq();
    logic [4:0] vector;
    int stamp;
    bit up;
    vector = 5'($urandom_range(31));
    stamp  = posted_number;
    svc_txo_irq_valid  <= 1'b1;
    svc_txo_irq.vector <= vector;
    svc_txo_irq.stamp  <= pnum_t'(stamp);
    do @(negedge clk); while (!(txo_svc_irq_ready && svc_txo_irq_valid));
    up = link_up_seen;
    @(posedge clk);
    if (up) begin
      irq_expect_stamp.push_back(stamp);
      irq_expect_vector.push_back(int'(vector));
    end
    svc_txo_irq_valid <= 1'b0;
    @(posedge clk);
  endtask

  // Random TX and interrupt ready
  always @(posedge clk) begin
    ctl_txo_ready <= ($urandom_range(99) < ready_percent);
    ctl_txo_irq_ready <= ($urandom_range(99) < ready_percent);
  end

  // Every posted expectation with a lower number has left
  function automatic void check_stamp(int stamp, string what);
    bit ok;
    ok = 1'b1;
    foreach (posted_expect[index]) begin
      if (!posted_expect[index].optional && posted_expect[index].number < stamp) begin
        ok = 1'b0;
      end
    end
    foreach (posted_queue[index]) begin
      if (!posted_queue[index].marker && posted_queue[index].number < stamp) begin
        ok = 1'b0;
      end
    end
    check(ok, $sformatf("%s with stamp %0d passed a posted write", what, stamp));
  endfunction

  // Match a posted write
  function automatic bit posted_take(logic [127:0] header, logic [127:0] data[$]);
    expect_queue queue;
    expect_tlp found;
    bit ok;
    queue = new();
    queue.entries = posted_expect;
    ok = queue.take(header, data, found);
    posted_expect = queue.entries;
    return ok;
  endfunction

  // TX monitor
  logic [127:0] tx_header;
  logic [127:0] tx_data[$];
  bit tx_open = 1'b0;
  int tx_posted_count = 0;
  int tx_last_eop_cycle = 0;
  int tx_first_sop_cycle = 0;
  int tx_sop_count = 0;

  int tx_read_count = 0;
  int tx_cpl_count = 0;
  int tlp_epoch = 0;
  bit tlp_live = 1'b0;

  always @(posedge clk) begin
    if (rst_n && txo_ctl_valid && txo_ctl_beat.sop && !offered_prev) begin
      judge_offer(txo_ctl_beat.data);
    end
    if (rst_n && txo_ctl_valid && ctl_txo_ready) begin
      if (txo_ctl_beat.sop) begin
        check(!tx_open, "sop inside a TLP");
        tx_open   = 1'b1;
        tx_header = txo_ctl_beat.data;
        tx_data.delete();
        tlp_epoch = credit_epoch;
        tlp_live  = link_up;
        tx_sop_count++;
        if (tx_sop_count == 1) begin
          tx_first_sop_cycle = cycle;
        end
      end else begin
        check(tx_open, "data beat outside a TLP");
        tx_data.push_back(txo_ctl_beat.data);
      end
      if (txo_ctl_beat.eop) begin
        tx_open = 1'b0;
        tx_last_eop_cycle = cycle;
        tlp_counts = tlp_live && link_up && (tlp_epoch == credit_epoch);
        if (txo_ctl_nullify) begin
          nullified_seen++;
        end else begin
          tx_classify();
        end
      end
    end
    own_prev      = own;
    limit_prev    = limit;
    infinite_prev = credit_infinite;
    link_prev     = link_up;
    offered_prev  = rst_n && txo_ctl_valid && !ctl_txo_ready;
    if (rst_n && txo_ctl_irq_valid && ctl_txo_irq_ready) begin
      check(irq_expect_stamp.size() > 0, "interrupt expected");
      if (irq_expect_stamp.size() > 0) begin
        check_stamp(irq_expect_stamp[0], "interrupt");
        check(int'(txo_ctl_irq_vector) == irq_expect_vector[0], "interrupt vector");
        void'(irq_expect_stamp.pop_front());
        void'(irq_expect_vector.pop_front());
      end
    end
    if (rst_n && txo_svc_events[EVENT_LINK_DOWN_DROP]) begin
      drops_seen++;
    end
  end

  // Read reports: each read header that TX takes while the port's link_up is high is reported
  // with its tag in the next cycle, and nothing else is reported
  bit report_due_q = 1'b0;
  logic [7:0] report_tag_q;
  int reports_seen = 0;

  always @(posedge clk) begin
    bit read_left;
    read_left = rst_n && txo_ctl_valid && ctl_txo_ready && txo_ctl_beat.sop &&
        (txo_ctl_beat.data[31:24] == 8'h00 || txo_ctl_beat.data[31:24] == 8'h20) &&
        ctl_txo_status.link_up;
    if (rst_n) begin
      check(txo_npt_sent_valid == report_due_q, $sformatf(
            "read report %0b expected %0b", txo_npt_sent_valid, report_due_q));
      if (report_due_q && txo_npt_sent_valid) begin
        check(txo_npt_sent_tag == report_tag_q, $sformatf(
              "read report tag %h expected %h", txo_npt_sent_tag, report_tag_q));
        reports_seen++;
      end
    end
    report_due_q <= read_left;
    report_tag_q <= txo_ctl_beat.data[47:40];
  end

  // Sort a finished TLP into its queue
  task automatic tx_classify();
    expect_tlp found;
    logic [7:0] fmt_type;
    int source;
    fmt_type = tx_header[31:24];
    if (fmt_type == 8'h40 || fmt_type == 8'h60) begin
      tx_posted_count++;
      if (tx_header[95:77] == 19'h60000) begin
        meta_left[int'(tx_header[76:69])] = 1'b1;
      end
      charge_tlp(0, (int'(tx_header[9:0]) + 3) / 4, "posted");
      check(posted_take(tx_header, tx_data), "posted write in order");
    end else if (fmt_type == 8'h00 || fmt_type == 8'h20) begin
      tx_read_count++;
      charge_tlp(2, 0, "read");
      if (np_expect.take(tx_header, tx_data, found)) begin
        passed++;
        check_stamp(found.stamp, "read");
      end else begin
        check(1'b0, "read in order");
      end
    end else if (fmt_type == 8'h0A || fmt_type == 8'h4A) begin
      source = int'(tx_header[79:72]) / 64;
      tx_cpl_count++;
      charge_tlp(4, (fmt_type == 8'h4A) ? (int'(tx_header[9:0]) + 3) / 4 : 0, "completion");
      if (source < 3 && cpl_expect[source].take(tx_header, tx_data, found)) begin
        passed++;
        check_stamp(found.stamp, "completion");
      end else begin
        check(1'b0, $sformatf("completion of source %0d in order", source));
      end
    end else begin
      check(1'b0, $sformatf("unknown TLP type %h", fmt_type));
    end
  endtask

  // Wait for the unit to drain
  task automatic drain(int limit_cycles);
    int quiet;
    quiet = 0;
    for (int step = 0; step < limit_cycles && quiet < 40; step++) begin
      @(posedge clk);
      if (posted_queue.size() == 0 && !seal_txo_valid && !npt_txo_valid && !cpb_txo_valid &&
          !rxp_txo_cpl_valid && !svc_txo_cpl_valid && !svc_txo_irq_valid && !txo_ctl_valid &&
          !txo_ctl_irq_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  // Everything mandatory has left
  task automatic check_empty(string phase);
    int mandatory;
    mandatory = 0;
    foreach (posted_expect[index]) begin
      mandatory += posted_expect[index].optional ? 0 : 1;
    end
    check(mandatory == 0, $sformatf("%s: %0d posted writes never left", phase, mandatory));
    check(np_expect.entries.size() == 0, $sformatf(
          "%s: %0d reads never left", phase, np_expect.entries.size()));
    for (int source = 0; source < 3; source++) begin
      check(cpl_expect[source].entries.size() == 0, $sformatf(
            "%s: completions of source %0d never left", phase, source));
    end
    check(irq_expect_stamp.size() == 0, $sformatf("%s: interrupts never left", phase));
    posted_expect.delete();
  endtask

  // Mixed traffic of every class
  task automatic mixed_traffic(int count, int max_bytes, bit allow_cut);
    fork
      begin
        for (int index = 0; index < count; index++) begin
          add_random_posted(max_bytes, allow_cut);
          while (posted_queue.size() > 4) begin
            @(posedge clk);
          end
        end
      end
      begin
        for (int index = 0; index < count / 4; index++) begin
          add_np();
          repeat ($urandom_range(20)) @(posedge clk);
        end
      end
      begin
        for (int index = 0; index < count / 6; index++) begin
          add_cpb($urandom_range(40));
          repeat ($urandom_range(20)) @(posedge clk);
        end
      end
      begin
        for (int index = 0; index < count / 6; index++) begin
          add_local(1 + $urandom_range(1));
          repeat ($urandom_range(20)) @(posedge clk);
        end
      end
      begin
        for (int index = 0; index < count / 10; index++) begin
          add_irq();
          repeat ($urandom_range(40)) @(posedge clk);
        end
      end
    join
  endtask

  // Count posted TLPs that leave while credits are held
  task automatic credit_step(int hold_cycles, int expected, string what);
    int start_count;
    start_count = tx_posted_count;
    repeat (hold_cycles) @(posedge clk);
    check(tx_posted_count - start_count == expected, $sformatf(
          "%s: %0d posted sent, %0d expected", what, tx_posted_count - start_count, expected));
  endtask

  // Directed credit test with own consumption
  task automatic credit_test(string phase);
    $display("tb_gva_tx_order: credits (%s), sent PH %0d PD %0d", phase, sent[0], sent[1]);
    drain(2000);
    credit_infinite = 1'b0;
    partner_frozen  = 1'b1;
    @(negedge clk);
    own[0] += 5;
    own[1] += 37;
    limit[0] = sent[0] + own[0] + 3;
    limit[1] = sent[1] + own[1] + 1000;
    for (int index = 0; index < 6; index++) begin
      add_posted(64'h0000_0000_4000_1000 + 64'(index * 256), 64, 1'b0, 1'b0);
    end
    credit_step(200, 3, "header credits");
    @(negedge clk);
    own[0] += 2;
    limit[0] += 3;
    credit_step(100, 1, "own header consumption");
    @(negedge clk);
    own[1] += 20;
    limit[0] += 10;
    limit[1] = sent[1] + own[1] + 16;
    credit_step(100, 1, "data credits");
    @(negedge clk);
    limit[1] += 32;
    credit_step(100, 1, "data credits raised");
    partner_frozen = 1'b0;
    drain(2000);
    check_empty(phase);
  endtask

  // Offer one beat of a posted write and wait for it to be taken
  task automatic offer_posted_beat(posted_item item, int beat, int count);
    seal_txo_valid <= 1'b1;
    seal_txo_beat.sop <= (beat == 0);
    seal_txo_beat.eop <= (beat == count - 1);
    seal_txo_beat.nullify <= 1'b0;
    seal_txo_beat.data <= (beat == 0) ? 128'hDEAD : item.beats[beat-1];
    if (beat == 0) begin
      seal_txo_desc <= '0;
      seal_txo_desc.hdr.kind <= KIND_MWR;
      seal_txo_desc.hdr.tc <= 3'd2;
      seal_txo_desc.hdr.attr <= 3'b101;
      seal_txo_desc.hdr.length_dw <= 10'(item.length);
      seal_txo_desc.hdr.first_be <= item.first_be;
      seal_txo_desc.hdr.last_be <= item.last_be;
      seal_txo_desc.hdr.address <= item.address[63:2];
      seal_txo_desc.pnum <= pnum_t'(item.number);
      seal_txo_desc.last <= 1'b1;
    end
    do @(negedge clk); while (!(txo_seal_ready && seal_txo_valid));
    @(posedge clk);
  endtask

  // Drop the link between beats of an arriving posted write
  // A write cut on its way in before its header was issued is never sent. Later writes to the same
  // page and to another page must still leave in order.
  task automatic dead_same_page_test();
    $display("tb_gva_tx_order: cut write ahead of writes to the same page");
    drain(2000);
    ready_percent = 0;
    add_posted(64'h0000_0000_B000_0000, 16, 1'b0, 1'b0);
    add_posted(64'h0000_0000_B000_0040, 16, 1'b1, 1'b0);
    add_posted(64'h0000_0000_B000_0100, 16, 1'b0, 1'b0);
    add_posted(64'h0000_0000_B000_1000, 16, 1'b0, 1'b0);
    repeat (200) @(posedge clk);
    ready_percent = 100;
    drain(2000);
    check_empty("cut write on a shared page");
  endtask

  task automatic cut_input_test(bit eop_while_down, string phase);
    posted_item item;
    int count;
    int posted_before;
    int split;
    $display("tb_gva_tx_order: link down inside an arriving write (%s)", phase);
    drain(2000);
    add_posted(64'h0000_0000_A000_0000, 48, 1'b0, 1'b0);
    item = posted_queue.pop_back();
    count = 1 + item.beats.size();
    posted_before = tx_posted_count;

    // Send the header and part of the payload
    split = eop_while_down ? count - 1 : 2;
    for (int beat = 0; beat < split; beat++) begin
      offer_posted_beat(item, beat, count);
    end
    seal_txo_valid <= 1'b0;

    // Take the link down, offering the eop beat in its first cycle if asked
    @(negedge clk);
    link_up = 1'b0;
    @(posedge clk);
    if (eop_while_down) begin
      offer_posted_beat(item, count - 1, count);
      seal_txo_valid <= 1'b0;
    end
    repeat (6) @(posedge clk);
    posted_expect.delete();
    restart_credits();
    link_up = 1'b1;
    repeat (6) @(posedge clk);

    // Finish the cut write after the link is back
    if (!eop_while_down) begin
      for (int beat = split; beat < count; beat++) begin
        offer_posted_beat(item, beat, count);
      end
      seal_txo_valid <= 1'b0;
    end
    repeat (20) @(posedge clk);
    check(tx_posted_count == posted_before, $sformatf("%s: no part of the cut write sent", phase));

    // Later writes leave whole and in order
    for (int index = 0; index < 3; index++) begin
      add_posted(64'h0000_0000_A100_0000 + 64'(index * 256), 16 + 8 * index, 1'b0, 1'b0);
    end
    drain(2000);
    check(tx_posted_count - posted_before == 3, $sformatf(
          "%s: %0d writes sent after the cut, 3 expected", phase, tx_posted_count - posted_before));
    check_empty(phase);
  endtask

  // Bring the link back up while the abort of a held TLP is still pending
  task automatic link_flap_test(int rounds);
    $display("tb_gva_tx_order: link back up before the abort has left (%0d rounds)", rounds);
    for (int round = 0; round < rounds; round++) begin
      drain(2000);

      // Hold the header of a started completion with TX ready low
      ready_percent = 0;
      repeat (2) @(posedge clk);
      fork
        add_cpb(16);
      join_none
      do @(negedge clk); while (!(txo_ctl_valid && txo_ctl_beat.sop));

      // Drop the link for one cycle, so that the abort waits behind the held header
      link_up = 1'b0;
      @(negedge clk);
      cpl_expect[0].entries.delete();
      restart_credits();
      link_up = 1'b1;
      wait fork;

      // Issue new traffic behind the abort while ready toggles
      ready_percent = 50;
      mixed_traffic(12, 256, 1'b0);
      drain(20000);
      check_empty($sformatf("link flap %0d", round));
    end
  endtask

  // Open every credit type to its window, at the falling edge
  task automatic open_credits();
    @(negedge clk);
    for (int kind = 0; kind < 6; kind++) begin
      limit[kind] = sent[kind] + own[kind] + window[kind];
    end
  endtask

  // Taken TLPs of one header type (0 posted, 2 read, 4 completion)
  function automatic int taken_count(int kind);
    return (kind == 0) ? tx_posted_count : (kind == 2) ? tx_read_count : tx_cpl_count;
  endfunction

  // Check that TX offers nothing for a number of cycles
  task automatic hold_quiet(int cycles, string what);
    bit offered;
    offered = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      offered |= txo_ctl_valid;
    end
    check(!offered, $sformatf("%s: header offered without credit", what));
  endtask

  // The controller commits a TLP of its own while a granted header of the same type waits
  // The waiting header sits in the issue stage behind a TLP of another class that TX holds offered.
  // The own TLP takes the last credit, so the header must stay unoffered after TX takes the TLP
  // ahead, and again when a credit returns together with another own TLP. It leaves only when a
  // credit is free.
  task automatic own_wait_case(int kind, string what);
    int taken_before;
    $display("tb_gva_tx_order: own TLP committed while a %s header waits", what);
    drain(2000);
    partner_frozen = 1'b1;
    open_credits();
    ready_percent = 0;
    repeat (2) @(posedge clk);

    // Hold a TLP of another class offered on TX
    fork
      if (kind == 2) add_cpb(0);
      else add_np();
    join_none
    do @(negedge clk); while (!(txo_ctl_valid && txo_ctl_beat.sop));

    // Leave one credit for the waiting header and let it be granted into the stage
    limit[kind]  = sent[kind] + own[kind] + 1;
    taken_before = taken_count(kind);
    @(posedge clk);
    fork
      if (kind == 0) add_posted(64'h0000_0000_4400_0000, 8, 1'b0, 1'b0);
      else if (kind == 2) add_np();
      else add_cpb(8);
    join_none
    repeat (30) @(posedge clk);

    // Take the last credit with an own TLP, then let TX take the TLP ahead
    @(negedge clk);
    own[kind] += 1;
    repeat (20) @(posedge clk);
    ready_percent = 100;
    do @(negedge clk); while (txo_ctl_valid);
    hold_quiet(100, $sformatf("%s behind an own TLP", what));

    // Return a credit together with another own TLP while the header waits in the output register
    own[kind] += 1;
    limit[kind] += 1;
    hold_quiet(60, $sformatf("%s with a credit and an own TLP", what));

    // Return a free credit
    limit[kind] += 1;
    repeat (20) @(posedge clk);
    wait fork;
    check(
        taken_count(kind) == taken_before + 1, $sformatf(
        "%s: %0d sent after the credit returned, 1 expected", what, taken_count(kind) - taken_before
        ));
    partner_frozen = 1'b0;
    drain(2000);
    check_empty($sformatf("own TLP beside a waiting %s", what));
  endtask

  // A TLP of one beat waits on TX over a link down
  // TX takes it in the cycle in which link_up falls, while link_up is low, in the cycle in which
  // link_up rises, or later. Taken with link_up high again it counts against the new link's
  // credits, and otherwise it counts nowhere. With the partner frozen at its window, the held TLP
  // and the new ones that leave on the new link then fill exactly the window when it counts, and
  // the new ones alone fill it when it does not.
  typedef enum int {
    TAKE_AT_FALL,
    TAKE_WHILE_DOWN,
    TAKE_AT_RISE,
    TAKE_AFTER_RISE
  } take_e;

  task automatic held_flap_case(bit read, take_e take);
    int kind;
    int taken_before;
    int reports_before;
    int expected;
    bit counted;
    logic [7:0] tag;
    string what;
    kind = read ? 2 : 4;
    counted = (take == TAKE_AT_RISE) || (take == TAKE_AFTER_RISE);
    what = $sformatf(
        "%s held over a link down, taken %s",
        read ? "read" : "completion",
        (take == TAKE_AT_FALL) ? "in the cycle of the fall" :
                     (take == TAKE_WHILE_DOWN) ? "while down" :
                     (take == TAKE_AT_RISE) ? "in the cycle of the rise" : "after the rise"
    );
    $display("tb_gva_tx_order: %s", what);
    drain(2000);
    partner_frozen = 1'b1;
    open_credits();
    ready_percent = 0;
    repeat (2) @(posedge clk);

    // Offer the TLP and hold it
    fork
      if (read) add_np();
      else add_cpb(0);
    join_none
    do @(negedge clk); while (!(txo_ctl_valid && txo_ctl_beat.sop));
    tag = txo_ctl_beat.data[47:40];
    wait fork;
    repeat (5) @(negedge clk);
    reports_before = reports_seen;

    // Drop the link, with TX ready raised for the cycle of the fall if asked
    if (take == TAKE_AT_FALL) begin
      ready_percent = 100;
      @(negedge clk);
      ready_percent = 0;
    end
    link_up = 1'b0;
    repeat (3) @(negedge clk);
    check(txo_ctl_valid == (take != TAKE_AT_FALL), $sformatf(
          "%s: TLP offered %0b", what, txo_ctl_valid));
    check(txo_npt_held_valid == (read && take != TAKE_AT_FALL), $sformatf(
          "%s: held read shown %0b", what, txo_npt_held_valid));
    check(!txo_npt_held_valid || txo_npt_held_tag == tag, $sformatf(
          "%s: held tag %h, expected %h", what, txo_npt_held_tag, tag));
    if (take == TAKE_WHILE_DOWN) begin
      ready_percent = 100;
      do @(negedge clk); while (txo_ctl_valid);
      ready_percent = 0;
      @(negedge clk);
      check(!txo_npt_held_valid, $sformatf("%s: nothing held after the take", what));
    end
    repeat (40) @(negedge clk);

    // Bring the link back with fresh credits, with TX ready raised for the cycle of the rise if
    // asked, then let TX take what it holds
    if (take == TAKE_AT_RISE) begin
      ready_percent = 100;
      @(negedge clk);
    end
    restart_credits();
    link_up = 1'b1;
    taken_before = taken_count(kind);
    @(negedge clk);
    check((take == TAKE_AFTER_RISE) == txo_ctl_valid, $sformatf(
          "%s: TLP offered %0b after the rise", what, txo_ctl_valid));
    ready_percent = 100;
    repeat (3) @(negedge clk);
    check(!txo_npt_held_valid, $sformatf("%s: nothing held with the link up", what));
    check(reports_seen - reports_before == int'(read && counted), $sformatf(
          "%s: %0d read reports", what, reports_seen - reports_before));

    // Offer more than the window and count what leaves
    // The input tasks start at a rising edge.
    @(posedge clk);
    fork
      for (int index = 0; index <= window[kind]; index++) begin
        if (read) add_np();
        else add_cpb(0);
      end
    join_none
    repeat (300) @(posedge clk);
    expected = window[kind];
    check(taken_count(kind) - taken_before == expected, $sformatf(
          "%s: %0d sent on the new link, %0d expected",
          what,
          taken_count(
              kind
          ) - taken_before,
          expected
          ));
    partner_frozen = 1'b0;
    wait fork;
    drain(2000);
    check_empty(what);
  endtask

  task automatic held_flap_test();
    for (int take = TAKE_AT_FALL; take <= TAKE_AFTER_RISE; take++) begin
      held_flap_case(1'b1, take_e'(take));
      held_flap_case(1'b0, take_e'(take));
    end
  endtask

  // Engine metadata writes on side H, reported once each in the order taken
  int meta_expect[$];
  bit meta_left[256];
  int meta_sent = 0;
  int meta_flushed = 0;

  always @(posedge clk) begin
    if (rst_n && seal_txo_valid && txo_seal_ready && seal_txo_beat.sop &&
        seal_txo_desc.internal && seal_txo_desc.last && !seal_txo_desc.marker) begin
      meta_expect.push_back(int'(seal_txo_desc.hdr.tag));
    end
    if (rst_n && txo_copy_meta_valid) begin
      check(meta_expect.size() > 0, "metadata report for a write taken");
      if (meta_expect.size() > 0) begin
        check(int'(txo_copy_meta_tag) == meta_expect[0], $sformatf(
              "metadata report tag %0d, expected %0d", txo_copy_meta_tag, meta_expect[0]));
        void'(meta_expect.pop_front());
      end
      if (txo_copy_meta_flushed) begin
        meta_flushed++;
      end else begin
        meta_sent++;
        check(meta_left[txo_copy_meta_tag], $sformatf(
              "metadata of tag %0d reported sent before it left", txo_copy_meta_tag));
      end
    end
  end

  // Queue an engine metadata write of 8 DWs, placed in its own address range by tag
  task automatic add_meta(int tag);
    posted_item item;
    add_posted(64'h0000_0000_C000_0000 + 64'(tag * 32), 8, 1'b0, 1'b0);
    item = posted_queue[$];
    item.marker = 1'b0;
    item.first_be = 4'hF;
    item.last_be = 4'hF;
    item.internal = 1'b1;
    item.tag = 8'(tag);
    meta_left[tag] = 1'b0;
  endtask

  task automatic meta_report_test();
    $display("tb_gva_tx_order: engine metadata writes reported as sent");
    drain(2000);
    meta_sent = 0;
    meta_flushed = 0;
    ready_percent = 70;
    for (int index = 0; index < 24; index++) begin
      add_meta(index);
      if (index % 3 == 0) add_random_posted(256, 1'b0);
      while (posted_queue.size() > 4) @(posedge clk);
    end
    drain(20000);
    check(meta_sent == 24 && meta_flushed == 0, $sformatf(
          "%0d metadata reports sent and %0d flushed, 24 and 0 expected", meta_sent, meta_flushed));
    check(meta_expect.size() == 0, "every metadata write reported");
    check_empty("metadata sent");

    $display("tb_gva_tx_order: engine metadata writes flushed under withheld posted credits");
    meta_sent = 0;
    meta_flushed = 0;
    credit_infinite = 1'b0;
    partner_frozen = 1'b1;
    @(negedge clk);
    limit[0] = sent[0] + own[0];
    for (int index = 0; index < 6; index++) begin
      add_meta(32 + index);
    end
    repeat (300) @(posedge clk);
    check(meta_sent + meta_flushed == 0, "no metadata report while the writes are held");
    link_up = 1'b0;
    repeat (2) @(posedge clk);
    foreach (posted_expect[index]) posted_expect[index].optional = 1'b1;
    for (int index = 0; index < 3; index++) begin
      add_meta(40 + index);
    end
    repeat (100) @(posedge clk);
    restart_credits();
    partner_frozen = 1'b0;
    link_up = 1'b1;
    drain(4000);
    check(meta_flushed == 9 && meta_sent == 0, $sformatf(
          "%0d metadata reports flushed and %0d sent, 9 and 0 expected", meta_flushed, meta_sent));
    for (int index = 0; index < 4; index++) begin
      add_meta(50 + index);
    end
    drain(4000);
    check(meta_sent == 4, $sformatf("%0d metadata reports sent after link up, 4 expected", meta_sent
          ));
    check(meta_expect.size() == 0, "every metadata write reported after the flush");
    check_empty("metadata flushed");
  endtask

  // Sealed records on side H, each a data TLP that completes its record followed by its metadata
  // write under the same posted number. The record's tag places both in their address ranges.
  localparam logic [31:0] RecordDataBase = 32'hE000_0000;
  localparam logic [31:0] RecordMetaBase = 32'hC000_0000;

  int record_last_data = -1;
  int record_lone_meta = 0;
  int record_complete = 0;

  always @(posedge clk) begin
    if (rst_n && txo_ctl_valid && ctl_txo_ready && txo_ctl_beat.eop) begin
      logic [31:0] address;
      address = tx_header[95:64];
      if (txo_ctl_nullify) begin
        record_last_data = -1;
      end else if (address[31:16] == RecordDataBase[31:16]) begin
        record_last_data = int'(address[15:8]);
      end else if (address[31:16] == RecordMetaBase[31:16]) begin
        if (record_last_data == int'(address[12:5])) begin
          record_complete++;
        end else begin
          record_lone_meta++;
          $display("tb_gva_tx_order: metadata write of record %0d left without its data TLP",
                   address[12:5]);
        end
        record_last_data = -1;
      end else begin
        record_last_data = -1;
      end
    end
  end

  // Queue one record, the metadata write's last beat held as the outbound stage holds its tag
  task automatic add_record(int tag, bit loose, int tag_wait);
    posted_item data;
    posted_item meta;
    add_posted({32'h0, RecordDataBase + 32'(tag * 256)}, 64, 1'b0, 1'b0);
    data = posted_queue[$];
    data.marker = 1'b0;
    data.first_be = 4'hF;
    data.last_be = 4'hF;
    data.last = 1'b0;
    data.internal = 1'b1;
    data.tag = 8'(tag);
    data.loose = loose;
    add_meta(tag);
    meta = posted_queue[$];
    meta.address = {32'h0, RecordMetaBase + 32'(tag * 32)};
    meta.number = data.number;
    posted_number--;
    meta.follows = 1'b1;
    meta.loose = loose;
    meta.eop_delay = tag_wait;
  endtask

  // Flap the link while records stream
  task automatic record_flap_test(int flaps);
    int records;
    int drops_before;
    int expected_before;
    int doomed_before;
    bit stop;
    $display("tb_gva_tx_order: sealed records across %0d link flaps", flaps);
    drain(4000);
    ready_percent = 80;
    gap_percent = 0;
    record_lone_meta = 0;
    record_complete = 0;
    drops_before = drops_seen;
    expected_before = drops_expected;
    doomed_before = doomed_count;
    records = 0;
    stop = 1'b0;
    fork
      begin
        while (!stop) begin
          add_record(records % 256, 1'b1, 10 + $urandom_range(25));
          records++;
          while (posted_queue.size() > 2) @(posedge clk);
        end
      end
      begin
        for (int flap = 0; flap < flaps; flap++) begin
          repeat (20 + $urandom_range(80)) @(posedge clk);
          link_up = 1'b0;
          repeat (1 + $urandom_range(60)) @(posedge clk);
          restart_credits();
          link_up = 1'b1;
        end
        repeat (100) @(posedge clk);
        stop = 1'b1;
      end
    join
    drain(20000);
    $display("tb_gva_tx_order: %0d records, %0d complete on TX, %0d lone metadata writes", records,
             record_complete, record_lone_meta);
    $display(
        "tb_gva_tx_order: %0d metadata writes behind a lost TLP, %0d drops counted, %0d expected",
        doomed_count - doomed_before, drops_seen - drops_before, drops_expected - expected_before);
    check(record_lone_meta == 0, "no metadata write leaves without its data TLP");
    check(doomed_count > doomed_before, "metadata writes arrived behind lost TLPs");
    check(record_complete > 0, "records complete between the flaps");
    check(drops_seen - drops_before == drops_expected - expected_before, "record drops counted");
    check(meta_expect.size() == 0, "every metadata write of a flapped record reported");
    check_empty("records across link flaps");

    // Records after the flaps leave whole
    record_complete = 0;
    for (int index = 0; index < 8; index++) begin
      add_record(index, 1'b0, 20);
      while (posted_queue.size() > 2) @(posedge clk);
    end
    drain(20000);
    check(record_complete == 8, $sformatf(
          "%0d records complete after the flaps, 8 expected", record_complete));
    check(meta_expect.size() == 0, "every metadata write reported after the flaps");
    check_empty("records after the flaps");
  endtask

  // Side E: engine writes merged with the posted stream and the local stamp
  logic e_seal_valid = 1'b0;
  gva_beat_t e_seal_beat = '0;
  gva_desc_t e_seal_desc = '0;
  logic e_seal_ready;
  logic e_copy_valid = 1'b0;
  gva_beat_t e_copy_beat = '0;
  gva_desc_t e_copy_desc = '0;
  logic e_copy_ready;
  logic e_npt_valid = 1'b0;
  gva_desc_t e_npt_desc = '0;
  logic e_npt_ready;
  logic e_cpb_valid = 1'b0;
  gva_beat_t e_cpb_beat = '0;
  gva_cpl_desc_t e_cpb_desc = '0;
  logic e_cpb_ready;
  logic e_svc_valid = 1'b0;
  gva_local_cpl_t e_svc_cpl = '0;
  logic e_svc_ready;
  logic e_rxp_ready;
  logic e_irq_valid = 1'b0;
  gva_irq_t e_irq = '0;
  logic e_irq_ready;
  logic e_tx_valid;
  gva_beat_t e_tx_beat;
  logic e_tx_nullify;
  logic e_tx_ready = 1'b1;
  logic e_irq_out_valid;
  logic [VECTOR_W-1:0] e_irq_out_vector;
  logic e_irq_out_ready = 1'b1;
  gva_tx_credit_t e_credit;
  gva_link_status_t e_status;
  pnum_t e_pnum_done;
  gva_events_t e_events;
  logic e_meta_valid;
  logic [7:0] e_meta_tag;
  logic e_meta_flushed;
  bit e_link_up = 1'b1;
  bit e_link_seen = 1'b1;
  bit e_ph_hold = 1'b0;
  int e_ph_sent = 0;
  bit e_nph_hold = 1'b0;
  int e_nph_sent = 0;
  int e_pnum_next = 0;

  always_comb begin
    e_credit = '0;
    e_credit.ph.infinite = !e_ph_hold;
    e_credit.ph.limit = 8'(e_ph_sent);
    e_credit.pd.infinite = 1'b1;
    e_credit.nph.infinite = !e_nph_hold;
    e_credit.nph.limit = 8'(e_nph_sent);
    e_credit.npd.infinite = 1'b1;
    e_credit.cplh.infinite = 1'b1;
    e_credit.cpld.infinite = 1'b1;
    e_status = '0;
    e_status.link_up = e_link_up;
    e_status.bus_master_enable = 1'b1;
    e_status.bdf = 16'hE1D5;
    e_status.max_payload = SIZE_256;
    e_status.max_read_request = SIZE_512;
  end

  gva_tx_order #(
      .SIDE_IS_HOST(1'b0)
  ) dut_enclave (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seal_txo_valid       (e_seal_valid),
      .seal_txo_beat        (e_seal_beat),
      .seal_txo_desc        (e_seal_desc),
      .txo_seal_ready       (e_seal_ready),
      .copy_txo_valid       (e_copy_valid),
      .copy_txo_beat        (e_copy_beat),
      .copy_txo_desc        (e_copy_desc),
      .txo_copy_ready       (e_copy_ready),
      .npt_txo_valid        (e_npt_valid),
      .npt_txo_desc         (e_npt_desc),
      .txo_npt_ready        (e_npt_ready),
      .txo_npt_sent_valid   (),
      .txo_npt_sent_tag     (),
      .txo_npt_held_valid   (),
      .txo_npt_held_tag     (),
      .cpb_txo_valid        (e_cpb_valid),
      .cpb_txo_beat         (e_cpb_beat),
      .cpb_txo_desc         (e_cpb_desc),
      .txo_cpb_ready        (e_cpb_ready),
      .rxp_txo_cpl_valid    (1'b0),
      .rxp_txo_cpl          ('0),
      .txo_rxp_cpl_ready    (e_rxp_ready),
      .svc_txo_cpl_valid    (e_svc_valid),
      .svc_txo_cpl          (e_svc_cpl),
      .txo_svc_cpl_ready    (e_svc_ready),
      .svc_txo_irq_valid    (e_irq_valid),
      .svc_txo_irq          (e_irq),
      .txo_svc_irq_ready    (e_irq_ready),
      .txo_ctl_valid        (e_tx_valid),
      .txo_ctl_beat         (e_tx_beat),
      .txo_ctl_nullify      (e_tx_nullify),
      .ctl_txo_ready        (e_tx_ready),
      .txo_ctl_irq_valid    (e_irq_out_valid),
      .txo_ctl_irq_vector   (e_irq_out_vector),
      .ctl_txo_irq_ready    (e_irq_out_ready),
      .ctl_txo_credit       (e_credit),
      .ctl_txo_status       (e_status),
      .txo_pnum_done        (e_pnum_done),
      .txo_copy_meta_valid  (e_meta_valid),
      .txo_copy_meta_tag    (e_meta_tag),
      .txo_copy_meta_flushed(e_meta_flushed),
      .txo_svc_events       (e_events)
  );

  // Count engine writes as they enter and leave, and what each request waits for on arrival
  int e_local_in = 0;
  int e_local_out = 0;
  int e_inbound_out = 0;
  int e_need_np[$];
  int e_need_cpb[$];
  int e_need_svc[$];
  int e_need_irq[$];
  bit e_np_seen = 1'b0;
  bit e_cpb_seen = 1'b0;
  bit e_svc_seen = 1'b0;
  bit e_irq_seen = 1'b0;
  int e_np_need = 0;
  int e_cpb_need = 0;
  int e_svc_need = 0;
  int e_irq_need = 0;
  logic [127:0] e_tx_header;
  int e_left[4];

  always @(posedge clk) begin
    int entered_before;
    e_link_seen <= e_link_up;
    if (rst_n) begin
      entered_before = e_local_in;
      check(!e_meta_valid && (e_meta_tag == '0) && !e_meta_flushed, "no metadata report on side E");
      if (e_npt_valid && e_npt_ready && e_link_seen) begin
        e_need_np.push_back(e_np_seen ? e_np_need : entered_before);
      end
      if (e_cpb_valid && e_cpb_ready && e_cpb_beat.sop && e_link_seen) begin
        e_need_cpb.push_back(e_cpb_seen ? e_cpb_need : entered_before);
      end
      if (e_svc_valid && e_svc_ready && e_link_seen) begin
        e_need_svc.push_back(e_svc_seen ? e_svc_need : entered_before);
      end
      if (e_irq_valid && e_irq_ready && e_link_seen) begin
        e_need_irq.push_back(e_irq_seen ? e_irq_need : entered_before);
      end
      if (!e_np_seen) e_np_need = entered_before;
      if (!e_cpb_seen) e_cpb_need = entered_before;
      if (!e_svc_seen) e_svc_need = entered_before;
      if (!e_irq_seen) e_irq_need = entered_before;
      e_np_seen = e_npt_valid && !e_npt_ready;
      e_cpb_seen = e_cpb_valid && e_cpb_beat.sop && !e_cpb_ready;
      e_svc_seen = e_svc_valid && !e_svc_ready;
      e_irq_seen = e_irq_valid && !e_irq_ready;
      if (e_copy_valid && e_copy_ready && e_copy_beat.sop) e_local_in++;

      // Check each leaving request against the engine writes that have left
      if (e_tx_valid && e_tx_ready) begin
        if (e_tx_beat.sop) e_tx_header = e_tx_beat.data;
        if (e_tx_beat.eop && !e_tx_nullify) begin
          case (e_tx_header[31:24])
            8'h40, 8'h60: begin
              e_ph_sent++;
              if (e_tx_header[95:92] == 4'h5) e_local_out++;
              else e_inbound_out++;
            end
            8'h00, 8'h20: begin
              e_nph_sent++;
              check(e_need_np.size() > 0, "side E read expected");
              if (e_need_np.size() > 0) begin
                check(e_local_out >= e_need_np[0], $sformatf(
                      "read left after %0d engine writes, %0d entered before it",
                      e_local_out,
                      e_need_np[0]
                      ));
                void'(e_need_np.pop_front());
                e_left[0]++;
              end
            end
            8'h0A, 8'h4A: begin
              if (e_tx_header[95:80] == 16'h0200) begin
                check(e_need_cpb.size() > 0, "side E completion of the read path expected");
                if (e_need_cpb.size() > 0) begin
                  check(e_local_out >= e_need_cpb[0], $sformatf(
                        "completion left after %0d engine writes, %0d entered before it",
                        e_local_out,
                        e_need_cpb[0]
                        ));
                  void'(e_need_cpb.pop_front());
                  e_left[1]++;
                end
              end else begin
                check(e_need_svc.size() > 0, "side E register completion expected");
                if (e_need_svc.size() > 0) begin
                  check(e_local_out >= e_need_svc[0], $sformatf(
                        "register completion left after %0d engine writes, %0d entered before it",
                        e_local_out,
                        e_need_svc[0]
                        ));
                  void'(e_need_svc.pop_front());
                  e_left[2]++;
                end
              end
            end
            default: check(1'b0, $sformatf("side E: unknown TLP type %h", e_tx_header[31:24]));
          endcase
        end
      end
      if (e_irq_out_valid && e_irq_out_ready) begin
        check(e_need_irq.size() > 0, "side E interrupt expected");
        if (e_need_irq.size() > 0) begin
          check(e_local_out >= e_need_irq[0], $sformatf(
                "interrupt raised after %0d engine writes, %0d entered before it",
                e_local_out,
                e_need_irq[0]
                ));
          void'(e_need_irq.pop_front());
          e_left[3]++;
        end
      end
    end
  end

  // One write of 16 DWs from the engine or from the inbound flow
  task automatic e_write(bit engine, int index);
    gva_desc_t desc;
    desc = '0;
    desc.hdr.kind = KIND_MWR;
    desc.hdr.length_dw = 10'd16;
    desc.hdr.first_be = 4'hF;
    desc.hdr.last_be = 4'hF;
    desc.hdr.address = engine ? 62'((32'h5000_0000 + 32'(index * 64)) >> 2) :
        62'((32'h6000_0000 + 32'(index * 64)) >> 2);
    desc.last = 1'b1;
    if (engine) begin
      desc.internal = 1'b1;
      desc.hdr.tag  = 8'(index);
    end
    for (int beat = 0; beat < 5; beat++) begin
      gva_beat_t value;
      value = '{
          data: {$urandom(), $urandom(), $urandom(), $urandom()},
          sop: beat == 0,
          eop: beat == 4,
          nullify: 1'b0
      };
      e_copy_valid <= engine;
      e_seal_valid <= !engine;
      if (engine) begin
        e_copy_beat <= value;
        if (beat == 0) e_copy_desc <= desc;
        do @(negedge clk); while (!(e_copy_ready && e_copy_valid));
      end else begin
        if (beat == 0) begin
          desc.pnum = pnum_t'(e_pnum_next);
          e_pnum_next++;
          e_seal_desc <= desc;
        end
        e_seal_beat <= value;
        do @(negedge clk); while (!(e_seal_ready && e_seal_valid));
      end
      @(posedge clk);
    end
  endtask

  // Requests of every other class, offered back to back
  task automatic e_read(int index);
    gva_desc_t desc;
    desc = '0;
    desc.hdr.kind = KIND_MRD;
    desc.hdr.length_dw = 10'd1;
    desc.hdr.first_be = 4'hF;
    desc.hdr.tag = 8'(index);
    desc.hdr.address = 62'((32'h7000_0000 + 32'(index * 4)) >> 2);
    desc.pnum = pnum_t'(e_pnum_next);
    e_npt_valid <= 1'b1;
    e_npt_desc  <= desc;
    do @(negedge clk); while (!(e_npt_ready && e_npt_valid));
    @(posedge clk);
  endtask

  task automatic e_read_completion(int index);
    gva_cpl_desc_t desc;
    desc = '0;
    desc.hdr.status = CPL_SC;
    desc.hdr.requester_id = 16'h0200;
    desc.hdr.tag = 8'(index);
    desc.stamp = pnum_t'(e_pnum_next);
    e_cpb_valid <= 1'b1;
    e_cpb_beat  <= '{data: '0, sop: 1'b1, eop: 1'b1, nullify: 1'b0};
    e_cpb_desc  <= desc;
    do @(negedge clk); while (!(e_cpb_ready && e_cpb_valid));
    @(posedge clk);
  endtask

  task automatic e_register_completion(int index);
    gva_local_cpl_t cpl;
    cpl = '0;
    cpl.hdr.status = CPL_SC;
    cpl.hdr.requester_id = 16'h0300;
    cpl.hdr.tag = 8'(index);
    cpl.hdr.byte_count = 12'd4;
    cpl.hdr.length_dw = 10'd1;
    cpl.hdr.with_data = 1'b1;
    cpl.stamp = pnum_t'(e_pnum_next);
    cpl.data = 64'(index);
    e_svc_valid <= 1'b1;
    e_svc_cpl   <= cpl;
    do @(negedge clk); while (!(e_svc_ready && e_svc_valid));
    @(posedge clk);
  endtask

  task automatic e_interrupt(int index);
    e_irq_valid <= 1'b1;
    e_irq <= '{vector: VECTOR_W'(index), stamp: pnum_t'(e_pnum_next)};
    do @(negedge clk); while (!(e_irq_ready && e_irq_valid));
    @(posedge clk);
  endtask

  // Keep valid high between requests, so that one is offered in every cycle
  task automatic e_requests(int count, int kind);
    int index;
    index = 0;
    while (index < count) begin
      if (kind == 0) e_read(index);
      else if (kind == 1) e_read_completion(index);
      else if (kind == 2) e_register_completion(index);
      else e_interrupt(index);
      index++;
    end
    if (kind == 0) e_npt_valid <= 1'b0;
    else if (kind == 1) e_cpb_valid <= 1'b0;
    else if (kind == 2) e_svc_valid <= 1'b0;
    else e_irq_valid <= 1'b0;
  endtask

  task automatic e_writes(int first, int count);
    int index;
    index = 0;
    while (index < count) begin
      e_write(1'b1, first + index);
      if (index % 3 == 2) e_write(1'b0, first + index);
      index++;
    end
    e_copy_valid <= 1'b0;
    e_seal_valid <= 1'b0;
  endtask

  task automatic e_drain(int limit_cycles);
    int quiet;
    quiet = 0;
    for (int step = 0; step < limit_cycles && quiet < 40; step++) begin
      @(posedge clk);
      if (!e_copy_valid && !e_seal_valid && !e_npt_valid && !e_cpb_valid && !e_svc_valid &&
          !e_irq_valid && !e_tx_valid && !e_irq_out_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  // Engine writes held by withheld posted credits, with every other class offered in every cycle
  task automatic enclave_round(int round, int writes, int hold_cycles);
    int left_before  [4];
    int local_before;
    $display("tb_gva_tx_order: side E round %0d, %0d engine writes, credits held %0d cycles",
             round, writes, hold_cycles);
    left_before = e_left;
    local_before = e_local_out;
    e_ph_hold = 1'b1;
    fork
      e_writes(round * 64, writes);
      e_requests(writes * 2, 0);
      e_requests(writes * 2, 1);
      e_requests(writes * 2, 2);
      e_requests(writes / 2, 3);
      begin
        repeat (hold_cycles) @(posedge clk);
        e_ph_hold = 1'b0;
      end
    join
    e_drain(20000);
    check(
        e_local_out - local_before == writes, $sformatf(
        "round %0d: %0d engine writes left, %0d expected", round, e_local_out - local_before, writes
        ));
    check(
        e_left[0] - left_before[0] == writes * 2 && e_left[1] - left_before[1] == writes * 2 &&
          e_left[2] - left_before[2] == writes * 2 && e_left[3] - left_before[3] == writes / 2,
        $sformatf("round %0d: every request left", round));
    check(e_need_np.size() + e_need_cpb.size() + e_need_svc.size() + e_need_irq.size() == 0,
          $sformatf("round %0d: nothing left waiting", round));
  endtask

  // A read waits at the NP head on withheld NP credits while engine writes pass with free posted
  // credits. Every engine write behind it must pass, and the read must leave when its credits
  // return.
  task automatic enclave_held_read(int round, int leading, int trailing);
    localparam int HoldCycles = 400;
    localparam int LeaveCycles = 200;
    int stamp;
    int ahead;
    int ahead_max;
    int reads_before;
    $display("tb_gva_tx_order: side E held read %0d after %0d engine writes, %0d offered behind it",
             round, leading, trailing);
    reads_before = e_left[0];
    e_nph_hold   = 1'b1;

    // Queue the writes ahead of the read, then the read
    for (int index = 0; index < leading; index++) e_write(1'b1, 2000 + round * 64 + index);
    e_copy_valid <= 1'b0;
    e_read(round);
    e_npt_valid <= 1'b0;
    stamp = e_local_in;

    fork
      begin
        fork
          begin
            for (int index = 0; index < trailing; index++) begin
              e_write(1'b1, 2000 + round * 64 + leading + index);
            end
            e_copy_valid <= 1'b0;
          end
        join_none

        // Watch the engine writes pass the held read
        ahead_max = 0;
        repeat (HoldCycles) begin
          @(posedge clk);
          ahead = e_local_in - stamp;
          if (ahead > ahead_max) ahead_max = ahead;
        end
        check(e_left[0] == reads_before, $sformatf(
              "held read %0d left while its NP credits were withheld", round));
        check(ahead_max == trailing, $sformatf(
              "held read %0d: %0d engine writes entered behind it, %0d expected",
              round,
              ahead_max,
              trailing
              ));
        check(e_local_out == e_local_in, $sformatf(
              "held read %0d: %0d of %0d engine writes sent with posted credits free",
              round,
              e_local_out,
              e_local_in
              ));

        // Return the NP credits
        e_nph_hold = 1'b0;
        for (int step = 0; step < LeaveCycles && e_left[0] == reads_before; step++) begin
          @(posedge clk);
        end
        check(e_left[0] == reads_before + 1, $sformatf(
              "held read %0d did not leave within %0d cycles of its credits", round, LeaveCycles));

        // Let the rest of the engine writes through
        for (int step = 0; step < 4000 && e_local_out - stamp < trailing; step++) begin
          @(posedge clk);
        end
        check(e_local_out - stamp == trailing, $sformatf(
              "held read %0d: %0d of %0d engine writes behind it sent",
              round,
              e_local_out - stamp,
              trailing
              ));
        disable fork;
      end
    join
    e_copy_valid <= 1'b0;
    e_nph_hold = 1'b0;
    e_drain(2000);
    check(e_need_np.size() == 0, $sformatf("held read %0d: nothing left waiting", round));
  endtask

  task automatic enclave_test();
    $display("tb_gva_tx_order: side E engine writes under withheld posted credits");
    for (int round = 0; round < 6; round++) begin
      enclave_round(round, 4 + 4 * (round % 3), 50 + 60 * round);
    end

    // Link down flushes held engine writes, and later requests do not wait for them
    $display("tb_gva_tx_order: side E link down with engine writes held");
    e_ph_hold = 1'b1;
    fork
      e_writes(900, 6);
      e_requests(8, 0);
      e_requests(8, 2);
    join_none
    repeat (200) @(posedge clk);
    e_link_up = 1'b0;
    repeat (30) @(posedge clk);
    wait fork;
    e_need_np.delete();
    e_need_cpb.delete();
    e_need_svc.delete();
    e_need_irq.delete();
    e_local_out = e_local_in;
    e_ph_sent   = 0;
    e_nph_sent  = 0;
    e_ph_hold   = 1'b0;
    e_link_up   = 1'b1;
    repeat (10) @(posedge clk);
    for (int round = 6; round < 9; round++) begin
      enclave_round(round, 8, 40 * (round - 5));
    end

    // Reads held on NP credits while engine writes keep passing, at several stamp positions
    $display("tb_gva_tx_order: side E reads held on NP credits with engine writes passing");
    for (int round = 0; round < 4; round++) begin
      enclave_held_read(round, 3 * round, 24);
    end
  endtask

  // Sequence of tests
  initial begin
    rst_n = 1'b0;
    for (int source = 0; source < 3; source++) begin
      cpl_expect[source] = new();
    end
    restart_credits();
    repeat (5) @(posedge clk);
    check(
        !txo_seal_ready && !txo_npt_ready && !txo_cpb_ready && !txo_rxp_cpl_ready &&
          !txo_svc_cpl_ready && !txo_svc_irq_ready,
        "no ready in reset");
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Run the record test alone when asked
    if ($test$plusargs("records_only")) begin
      record_flap_test(40);
      $display("tb_gva_tx_order: %0d passed, %0d failed", passed, failed);
      if (failed != 0) begin
        $fatal(1, "tb_gva_tx_order: %0d passed, %0d failed", passed, failed);
      end
      $finish;
    end

    $display("tb_gva_tx_order: first-beat latency");
    add_posted(64'h0000_0000_8000_0000, 64, 1'b0, 1'b0);
    do @(negedge clk); while (!txo_ctl_valid);
    $display("tb_gva_tx_order: first beat taken %0d cycles after the sop", cycle - sop_fire_cycle);
    check(cycle - sop_fire_cycle <= 4, "first beat within 4 cycles");
    drain(500);
    check_empty("latency");

    $display("tb_gva_tx_order: back-to-back 256-byte writes");
    tx_sop_count = 0;
    for (int index = 0; index < 8; index++) begin
      add_posted(64'h0000_0000_9000_0000 + 64'(index * 256), 64, 1'b0, 1'b0);
    end
    drain(1000);
    $display("tb_gva_tx_order: 8 writes in %0d cycles", tx_last_eop_cycle - tx_first_sop_cycle + 1);
    check(tx_last_eop_cycle - tx_first_sop_cycle + 1 == 8 * 17, "no idle beat between writes");
    check_empty("throughput");

    credit_test("fresh counters");

    credit_infinite = 1'b0;
    ready_percent = 70;
    gap_percent = 20;
    foreach (max_payload_codes[index]) begin
      max_payload = max_payload_codes[index];
      repeat (4) @(posedge clk);
      $display("tb_gva_tx_order: splits at max payload %0d", 128 << index);
      mixed_traffic(150, 512, 1'b0);
      drain(20000);
      check_empty($sformatf("split %0d", 128 << index));
    end

    $display("tb_gva_tx_order: nullify and markers with random ready");
    ready_percent = 50;
    mixed_traffic(300, 256, 1'b1);
    drain(20000);
    check_empty("nullify");

    credit_test("wrapped counters");

    $display("tb_gva_tx_order: link down in mid-TLP");
    ready_percent = 80;
    gap_percent   = 5;
    fork
      mixed_traffic(120, 512, 1'b0);
      begin
        repeat (300) @(posedge clk);
        while (!(txo_ctl_valid && !txo_ctl_beat.sop)) begin
          @(posedge clk);
        end
        link_up = 1'b0;
        repeat (2) @(posedge clk);
        foreach (posted_expect[index]) posted_expect[index].optional = 1'b1;
        np_expect.entries.delete();
        for (int source = 0; source < 3; source++) cpl_expect[source].entries.delete();
        irq_expect_stamp.delete();
        irq_expect_vector.delete();
        repeat (200) @(posedge clk);
        restart_credits();
        link_up = 1'b1;
      end
    join
    drain(20000);
    $display("tb_gva_tx_order: %0d dropped while down, %0d counted, %0d nullified", drops_expected,
             drops_seen, nullified_seen);
    check(drops_expected > 0 && drops_expected == drops_seen, "link-down drops counted");
    check_empty("link down");
    mixed_traffic(100, 256, 1'b0);
    drain(20000);
    check_empty("after link up");

    ready_percent = 100;
    gap_percent   = 0;
    dead_same_page_test();
    cut_input_test(1'b0, "rest after link up");
    cut_input_test(1'b1, "eop while down");
    link_flap_test(20);
    own_wait_case(0, "posted");
    own_wait_case(2, "read");
    own_wait_case(4, "completion");
    held_flap_test();
    $display("tb_gva_tx_order: side H tests done at cycle %0d", cycle);
    meta_report_test();
    record_flap_test(40);
    $display("tb_gva_tx_order: metadata reports done at cycle %0d", cycle);
    enclave_test();
    $display("tb_gva_tx_order: side E tests done at cycle %0d", cycle);

    check(reports_seen > 0, "no read was reported as sent");
    $display("tb_gva_tx_order: %0d reads reported as sent", reports_seen);
    $display("tb_gva_tx_order: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_gva_tx_order: %0d passed, %0d failed", passed, failed);
    end
    $finish;
  end

endmodule
