// Bridge testbench at the formal sizes

module tb_gva_bridge_formal_sizes;
  import gva_pkg::*;
  import gva_tb_pkg::*;

  localparam int CONTEXTS = 2;
  localparam int TAGS = 4;
  localparam int HOLD_BUFFERS = 2;
  localparam int RECORD = 64;
  localparam int PRODUCT_CONTEXTS = 16;
  localparam longint DEFAULT_WATCHDOG = 200000;
  localparam int ANSWER_LIMIT = 2000;
  localparam int KEY_LIMIT = 4000;
  localparam int RELEASE_LIMIT = 4000;
  localparam bit [31:0] ID_VALUE = 32'h4756_4E42;
  localparam bit [63:0] BAR0_BASE[2] = '{64'h0000_0000_F000_0000, 64'h0000_0000_E000_0000};
  localparam bit [63:0] LUT_BASE = 64'h0000_0080_0000_0000;
  localparam int LUT_BAR = 4;
  localparam int LUT_LOG2 = 22;
  localparam int SEGMENT_LOG2 = LUT_LOG2 - 7;
  localparam int SEGMENT_RECORDS = (1 << SEGMENT_LOG2) / RECORD;
  localparam int SEALED_SEGMENT = 16;
  localparam bit [63:0] SEGMENT_TARGET = 64'h0000_0000_7000_0000;
  localparam bit [63:0] OTHER_TARGET = 64'h0000_0000_7100_0000;
  localparam bit [15:0] PARTNER_ID[2] = '{16'h0100, 16'h0200};
  localparam bit [15:0] BRIDGE_ID[2] = '{16'h0A00, 16'h0B00};
  localparam bit [31:0] SALT_SEND = 32'h5E00_0000;
  localparam int VECTOR_WORDS = 51;
  localparam int VECTORS = 6;
  localparam int CONTROL_VECTORS = 2;
  localparam string VECTOR_FILE = "dv/tests/cases/gcm_small_records.hex";

  logic clk;
  logic rst_n;
  longint cycle;
  string test_name;
  longint watchdog = DEFAULT_WATCHDOG;
  int passed;
  int failed;

  // Ports of both sides, indexed by side
  logic rx_valid[2];
  gva_beat_t rx_beat[2];
  logic [2:0] rx_bar[2];
  logic rx_ready[2];
  gva_rx_credit_t rx_credit[2];
  logic tx_valid[2];
  logic tx_ready[2];
  int tx_ready_pct[2] = '{100, 100};
  gva_beat_t tx_beat[2];
  gva_tx_credit_t tx_credit;
  gva_tx_credit_t port_credit[2];
  logic irq_valid[2];
  logic [4:0] irq_vector[2];
  gva_link_status_t status[2];

  // Finite credits of each side, driven by the credit test in place of tx_credit
  bit race_live;
  gva_tx_credit_t race_credit[2];

  logic key_valid;
  logic key_ready;
  logic [3:0] key_context;
  logic key_slot;
  logic key_zeroize;
  logic [255:0] key_data;

  gva_bridge #(
      .NUM_CONTEXTS    (CONTEXTS),
      .NUM_TAGS        (TAGS),
      .NUM_HOLD_BUFFERS(HOLD_BUFFERS),
      .RECORD_BYTES    (RECORD)
  ) u_bridge (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ectl_brg_rx_valid   (rx_valid[SIDE_E]),
      .ectl_brg_rx_beat    (rx_beat[SIDE_E]),
      .ectl_brg_rx_bar     (rx_bar[SIDE_E]),
      .brg_ectl_rx_ready   (rx_ready[SIDE_E]),
      .brg_ectl_rx_credit  (rx_credit[SIDE_E]),
      .brg_ectl_tx_valid   (tx_valid[SIDE_E]),
      .brg_ectl_tx_beat    (tx_beat[SIDE_E]),
      .ectl_brg_tx_ready   (tx_ready[SIDE_E]),
      .ectl_brg_tx_credit  (race_live ? race_credit[SIDE_E] : port_credit[SIDE_E]),
      .brg_ectl_irq_valid  (irq_valid[SIDE_E]),
      .brg_ectl_irq_vector (irq_vector[SIDE_E]),
      .ectl_brg_irq_ready  (1'b1),
      .ectl_brg_status     (status[SIDE_E]),
      .hctl_brg_rx_valid   (rx_valid[SIDE_H]),
      .hctl_brg_rx_beat    (rx_beat[SIDE_H]),
      .hctl_brg_rx_bar     (rx_bar[SIDE_H]),
      .brg_hctl_rx_ready   (rx_ready[SIDE_H]),
      .brg_hctl_rx_credit  (rx_credit[SIDE_H]),
      .brg_hctl_tx_valid   (tx_valid[SIDE_H]),
      .brg_hctl_tx_beat    (tx_beat[SIDE_H]),
      .hctl_brg_tx_ready   (tx_ready[SIDE_H]),
      .hctl_brg_tx_credit  (race_live ? race_credit[SIDE_H] : port_credit[SIDE_H]),
      .brg_hctl_irq_valid  (irq_valid[SIDE_H]),
      .brg_hctl_irq_vector (irq_vector[SIDE_H]),
      .hctl_brg_irq_ready  (1'b1),
      .hctl_brg_status     (status[SIDE_H]),
      .kmgr_brg_key_valid  (key_valid),
      .brg_kmgr_key_ready  (key_ready),
      .kmgr_brg_key_context(key_context),
      .kmgr_brg_key_slot   (key_slot),
      .kmgr_brg_key_zeroize(key_zeroize),
      .kmgr_brg_key_data   (key_data)
  );

  // Clock and a watchdog
  initial begin
    clk = 1'b0;
    forever #2 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog) begin
      $display("%s: watchdog after %0d cycles", test_name, cycle);
      $display("%s: %0d passed, %0d failed", test_name, passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // TX ready of each side, high a set percentage of cycles
  for (genvar side = 0; side < 2; side++) begin : g_tx_ready
    always @(negedge clk) tx_ready[side] <= $urandom_range(99) < tx_ready_pct[side];
  end

  // Credits of both TX ports are infinite, and the partners never send TLPs of their own
  always_comb begin
    tx_credit = '0;
    tx_credit.ph.infinite = 1'b1;
    tx_credit.pd.infinite = 1'b1;
    tx_credit.nph.infinite = 1'b1;
    tx_credit.npd.infinite = 1'b1;
    tx_credit.cplh.infinite = 1'b1;
    tx_credit.cpld.infinite = 1'b1;
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("[%0t] MISMATCH %s", $time, what);
    end
  endfunction

  function automatic void progress(string text);
    $display("[%0t] %s: %s (%0d checks passed, %0d failed)", $time, test_name, text, passed,
             failed);
  endfunction

  // TLPs taken on each TX port
  gva_tb_tlp tx_seen[2] [$];
  gva_tb_tlp tx_open[2];

  for (genvar side = 0; side < 2; side++) begin : g_tx_monitor
    always @(posedge clk) begin
      if (rst_n && tx_valid[side] && tx_ready[side]) begin
        // Check the framing
        if (tx_beat[side].sop && tx_open[side] != null)
          check(0, $sformatf("side %0d TX sop inside a TLP", side));
        if (!tx_beat[side].sop && tx_open[side] == null)
          check(0, $sformatf("side %0d TX beat outside a TLP%s", side,
                             tx_beat[side].nullify ? ", with eop and nullify" : ""));
        if (tx_beat[side].nullify && !tx_beat[side].eop)
          check(0, $sformatf("side %0d TX nullify without eop", side));
        if (tx_beat[side].sop) begin
          tx_open[side] = new();
          tx_open[side].header = tx_beat[side].data;
          tx_open[side].unpack();
          tx_open[side].sop_cycle = cycle;
        end else if (tx_open[side] != null) begin
          for (int lane = 0; lane < 4; lane++)
          tx_open[side].payload.push_back(tx_beat[side].data[32*lane+:32]);
        end
        if (tx_beat[side].eop && tx_open[side] != null) begin
          tx_open[side].eop_cycle = cycle;
          tx_open[side].nullified = tx_beat[side].nullify;
          if (!tx_beat[side].nullify) tx_seen[side].push_back(tx_open[side]);
          tx_open[side] = null;
        end
      end
    end
  end

  // RX driver of one side: every beat is held until the bridge takes it
  task automatic send(int side, gva_tb_tlp tlp);
    bit [127:0] beats[$];
    tlp.pack();
    tlp.to_beats(beats);
    foreach (beats[b]) begin
      @(negedge clk);
      rx_valid[side] = 1'b1;
      rx_beat[side].data = beats[b];
      rx_beat[side].sop = b == 0;
      rx_beat[side].eop = b == beats.size() - 1;
      rx_beat[side].nullify = 1'b0;
      rx_bar[side] = tlp.bar;
      @(posedge clk);
      while (rx_ready[side] !== 1'b1) @(posedge clk);
    end
    @(negedge clk);
    rx_valid[side] = 1'b0;
  endtask

  int next_tag[2];

  function automatic gva_tb_tlp request(int side, bit [7:0] fmt_type, int bar, bit [63:0] address,
                                        int dwords);
    gva_tb_tlp tlp = new();
    tlp.fmt_type = fmt_type;
    if (address[63:32] != 0) tlp.fmt_type[5] = 1'b1;
    tlp.length = 10'(dwords);
    tlp.requester_id = PARTNER_ID[side];
    tlp.tag = 8'(next_tag[side]);
    next_tag[side]++;
    tlp.first_be = 4'hF;
    tlp.last_be = (dwords > 1) ? 4'hF : 4'h0;
    tlp.address = address;
    tlp.bar = 3'(bar);
    return tlp;
  endfunction

  // Register write of side E, then a read that answers only after the write took effect
  task automatic reg_write(bit [13:0] offset, bit [31:0] value);
    gva_tb_tlp tlp = request(SIDE_E, FMT_TYPE_MWR32, 0, BAR0_BASE[SIDE_E] | 64'(offset), 1);
    tlp.payload.push_back(value);
    send(SIDE_E, tlp);
  endtask

  // Register read of a side; returns the value, or 1 in timed_out when no completion came
  task automatic reg_read(int side, bit [13:0] offset, output bit [31:0] value,
                          output bit timed_out);
    gva_tb_tlp tlp = request(side, FMT_TYPE_MRD32, 0, BAR0_BASE[side] | 64'(offset), 1);
    int since = tx_seen[side].size();
    int waited = 0;
    int found = -1;
    send(side, tlp);
    while (found < 0 && waited < ANSWER_LIMIT) begin
      @(posedge clk);
      waited++;
      for (int i = since; i < tx_seen[side].size() && found < 0; i++)
      if (tx_seen[side][i].classify() == TLP_CPL && tx_seen[side][i].tag == tlp.tag &&
          tx_seen[side][i].requester_id == tlp.requester_id)
        found = i;
    end
    timed_out = found < 0;
    value = '0;
    if (found >= 0) begin
      gva_tb_tlp cpl = tx_seen[side][found];
      int lane = int'(cpl.lower_addr[3:2]);
      check(cpl.status == 3'(CPL_SC) && cpl.payload.size() > lane, $sformatf(
            "side %0d register %04h read ended with status %0d and %0d DW",
            side,
            offset,
            cpl.status,
            cpl.payload.size()
            ));
      if (cpl.payload.size() > lane) value = cpl.payload[lane];
    end
  endtask

  // A register read that is never answered leaves the register path of its side stopped
  bit hung;

  task automatic expect_register(int side, bit [13:0] offset, bit [31:0] expected, string what);
    bit [31:0] value;
    bit timed_out;
    reg_read(side, offset, value, timed_out);
    if (timed_out) hung = 1;
    check(!timed_out, $sformatf(
          "side %0d register %04h (%s) not answered in %0d cycles", side, offset, what, ANSWER_LIMIT
          ));
    if (!timed_out)
      check(value == expected, $sformatf(
            "side %0d register %04h (%s) reads %08h, expected %08h",
            side,
            offset,
            what,
            value,
            expected
            ));
  endtask

  // Key port: valid is raised first and held until ready
  task automatic key_write(int context_id, int slot, bit [255:0] key);
    int waited = 0;
    @(negedge clk);
    key_valid = 1'b1;
    key_context = 4'(context_id);
    key_slot = 1'(slot);
    key_zeroize = 1'b0;
    key_data = key;
    @(posedge clk);
    while (key_ready !== 1'b1 && waited < KEY_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(waited < KEY_LIMIT, $sformatf("key port took no key write in %0d cycles", KEY_LIMIT));
    @(negedge clk);
    key_valid = 1'b0;
    key_data  = '0;
    repeat (250) @(posedge clk);
  endtask

  task automatic reset_bridge();
    rst_n = 1'b1;
    key_valid = 1'b0;
    key_context = '0;
    key_slot = 1'b0;
    key_zeroize = 1'b0;
    key_data = '0;
    for (int side = 0; side < 2; side++) begin
      rx_valid[side] = 1'b0;
      rx_beat[side] = '0;
      rx_bar[side] = '0;
      status[side].link_up = 1'b1;
      status[side].bus_master_enable = 1'b1;
      status[side].bdf = BRIDGE_ID[side];
      status[side].max_payload = SIZE_256;
      status[side].max_read_request = SIZE_512;
    end

    // Let the synchronizer fill with ones before the reset edge, and start the checkers with it
    $assertoff(0, u_bridge);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    $asserton(0, u_bridge);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (80) @(posedge clk);
  endtask

  // Register blocks of contexts at or above NUM_CONTEXTS read zero, ignore writes, and leave the
  // register path answering
  localparam bit [13:0] BLOCK_BASES[2] = '{14'h2000, 14'h2800};
  localparam string BLOCK_NAMES[2] = '{"key", "seal"};

  task automatic test_registers();
    bit [31:0] salt[CONTEXTS];
    progress("salts of the present contexts");
    for (int c = 0; c < CONTEXTS; c++) begin
      salt[c] = 32'h5A00_0000 | 32'(c + 1);
      reg_write(14'h2000 + 14'(16'h40 * c), salt[c]);
    end
    expect_register(SIDE_E, 14'h000, ID_VALUE, "ID");

    // Every register of every absent context, read, written and read again
    for (int c = CONTEXTS; c < PRODUCT_CONTEXTS && !hung; c++) begin
      progress($sformatf("key and seal blocks of absent context %0d", c));
      foreach (BLOCK_BASES[b]) begin
        for (int offset = 0; offset < 14'h20 && !hung; offset += 4) begin
          bit [13:0] address = BLOCK_BASES[b] + 14'(16'h40 * c) + 14'(offset);
          string what = $sformatf("%s block of absent context %0d", BLOCK_NAMES[b], c);
          expect_register(SIDE_E, address, 32'h0, what);
          if (hung) expect_register(SIDE_E, 14'h000, ID_VALUE, {"ID after ", what});
          if (hung) break;
          reg_write(address, 32'hFFFF_FFFF);
          expect_register(SIDE_E, address, 32'h0, {what, " after a write"});
        end
      end
      expect_register(SIDE_E, 14'h000, ID_VALUE, $sformatf("ID after context %0d", c));
    end

    // Writes to absent contexts never reach the present ones
    if (hung) return;
    for (int c = 0; c < CONTEXTS; c++)
      expect_register(SIDE_E, 14'h2000 + 14'(16'h40 * c), salt[c], $sformatf(
                      "send salt of present context %0d", c));
    expect_register(SIDE_H, 14'h000, ID_VALUE, "ID of side H");
  endtask

  // Inbound record of segment 16 at 64-byte records: its metadata goes to aperture offset 32 i,
  // where i is the record index, and belongs to segment 16 whatever segment 0 holds
  typedef struct {
    bit [255:0] key;
    bit [31:0]  salt;
    bit [63:0]  counter;
    bit [63:0]  index;
    bit [31:0]  context_id;
    bit [31:0]  epoch;
    bit [31:0]  plaintext[RECORD / 4];
    bit [31:0]  ciphertext[RECORD / 4];
    bit [127:0] tag;
  } vector_t;

  vector_t vectors[VECTORS];

  task automatic load_vectors();
    bit [31:0] words[VECTORS*VECTOR_WORDS];
    int file = $fopen(VECTOR_FILE, "r");
    if (file == 0) $fatal(1, "%s: vector file %s not found", test_name, VECTOR_FILE);
    $fclose(file);
    foreach (words[i]) words[i] = 32'hXXXX_XXXX;
    $readmemh(VECTOR_FILE, words);
    foreach (words[i])
      if ($isunknown(words[i])) $fatal(1, "%s: vector file %s is short", test_name, VECTOR_FILE);
    for (int v = 0; v < VECTORS; v++) begin
      int w = v * VECTOR_WORDS;
      for (int i = 0; i < 8; i++) vectors[v].key[255-32*i-:32] = words[w+i];
      vectors[v].salt = words[w+8];
      vectors[v].counter = {words[w+9], words[w+10]};
      vectors[v].index = {words[w+11], words[w+12]};
      vectors[v].context_id = words[w+13];
      vectors[v].epoch = words[w+14];
      for (int i = 0; i < RECORD / 4; i++) begin
        vectors[v].plaintext[i]  = words[w+15+i];
        vectors[v].ciphertext[i] = words[w+15+RECORD/4+i];
      end
      for (int i = 0; i < 4; i++) vectors[v].tag[127-32*i-:32] = words[w+15+RECORD/2+i];
    end
  endtask

  // The testbench's own GCM at 64-byte records, words in payload byte order
  function automatic void seal_record(
      bit [255:0] key, bit [31:0] salt, bit [63:0] counter, bit [63:0] index, bit [3:0] context_id,
      bit [31:0] epoch, bit [31:0] plaintext[RECORD/4], output bit [31:0] ciphertext[RECORD/4],
      output bit [127:0] tag);
    bit [127:0] round_key[15];
    bit [127:0] hash_key;
    bit [127:0] hash;
    bit [127:0] j0 = gcm_j0(salt, counter);
    gcm_expand_key(key, round_key);
    hash_key = gcm_aes_block(round_key, '0);
    hash = gcm_ghash_multiply(gcm_aad(index, context_id, epoch), hash_key);
    for (int block = 0; block < RECORD / 16; block++) begin
      bit [127:0] pad = gcm_aes_block(round_key, {j0[127:32], j0[31:0] + 32'(block + 1)});
      bit [127:0] data;
      for (int i = 0; i < 16; i++) begin
        bit [7:0] value = plaintext[4*block+i/4][8*(i%4)+:8] ^ pad[127-8*i-:8];
        ciphertext[4*block+i/4][8*(i%4)+:8] = value;
        data[127-8*i-:8] = value;
      end
      hash = gcm_ghash_multiply(hash ^ data, hash_key);
    end
    hash = gcm_ghash_multiply(hash ^ {64'd128, 64'(RECORD * 8)}, hash_key);
    tag  = hash ^ gcm_aes_block(round_key, j0);
  endfunction

  // The testbench's GCM must agree with the vectors
  function automatic void check_gcm(int v);
    bit [ 31:0] ciphertext[RECORD / 4];
    bit [127:0] tag;
    seal_record(vectors[v].key, vectors[v].salt, vectors[v].counter, vectors[v].index,
                4'(vectors[v].context_id), vectors[v].epoch, vectors[v].plaintext, ciphertext, tag);
    check(ciphertext == vectors[v].ciphertext && tag == vectors[v].tag, $sformatf(
          "testbench GCM of 64-byte record %0d disagrees with the vector file", v));
  endfunction

  function automatic gva_tb_tlp data_piece(int v);
    bit [63:0] offset = vectors[v].index * RECORD;
    gva_tb_tlp tlp = request(SIDE_H, FMT_TYPE_MWR32, LUT_BAR, LUT_BASE | offset, RECORD / 4);
    foreach (vectors[v].ciphertext[i]) tlp.payload.push_back(vectors[v].ciphertext[i]);
    return tlp;
  endfunction

  function automatic gva_tb_tlp metadata_piece(int v);
    bit [63:0] offset = (64'h1 << (LUT_LOG2 - 1)) | (64'd32 * vectors[v].index);
    gva_tb_tlp tlp = request(SIDE_H, FMT_TYPE_MWR32, LUT_BAR, LUT_BASE | offset, 8);
    tlp.payload.push_back(vectors[v].counter[31:0]);
    tlp.payload.push_back(vectors[v].counter[63:32]);
    tlp.payload.push_back(vectors[v].epoch);
    tlp.payload.push_back(32'h0);
    for (int i = 0; i < 4; i++) begin
      bit [31:0] word;
      for (int b = 0; b < 4; b++) word[8*b+:8] = vectors[v].tag[127-8*(4*i+b)-:8];
      tlp.payload.push_back(word);
    end
    return tlp;
  endfunction

  // Wait for the release of a record on E TX and compare it with the vector's plaintext
  task automatic expect_release(int v, int since, string what);
    bit [63:0] target = SEGMENT_TARGET |
        ((vectors[v].index * RECORD) & ((64'h1 << SEGMENT_LOG2) - 1));
    int waited = 0;
    int found = -1;
    while (found < 0 && waited < RELEASE_LIMIT) begin
      @(posedge clk);
      waited++;
      for (int i = since; i < tx_seen[SIDE_E].size() && found < 0; i++)
      if (tx_seen[SIDE_E][i].classify() == TLP_MWR) found = i;
    end
    check(found >= 0, $sformatf(
          "%s: record %0d not released to E TX in %0d cycles", what, vectors[v].index, RELEASE_LIMIT
          ));
    if (found < 0) return;
    begin
      gva_tb_tlp tlp = tx_seen[SIDE_E][found];
      int lane = int'(tlp.address[3:2]);
      bit same = tlp.length_dw() == RECORD / 4 && tlp.payload.size() >= lane + RECORD / 4;
      for (int i = 0; i < RECORD / 4 && same; i++)
      if (tlp.payload[lane+i] != vectors[v].plaintext[i]) same = 0;
      check(tlp.address == target, $sformatf(
            "%s: release at %h, expected %h", what, tlp.address, target));
      check(same, $sformatf(
            "%s: released payload of %0d DW differs from the plaintext", what, tlp.length_dw()));
      check(tlp.tc == 0 && tlp.attr == 0 && tlp.first_be == 4'hF && tlp.last_be == 4'hF, $sformatf(
            "%s: release header %s", what, tlp.describe()));
    end
  endtask

  task automatic set_segment_h(int n, bit [11:0] control, bit [63:0] base);
    bit [13:0] entry = 14'h1400 + 14'(16'h10 * n);
    reg_write(entry + 14'h4, base[31:0]);
    reg_write(entry + 14'h8, base[63:32]);
    reg_write(entry, 32'(control));
  endtask

  task automatic send_record(int v, string note);
    int since = tx_seen[SIDE_E].size();
    string what = $sformatf(
        "record %0d of segment %0d with its metadata %s%s",
        vectors[v].index,
        SEALED_SEGMENT,
        (v % 2 == 0) ? "after the data" : "before the data",
        note
    );
    progress(what);
    if (v % 2 == 0) begin
      send(SIDE_H, data_piece(v));
      send(SIDE_H, metadata_piece(v));
    end else begin
      send(SIDE_H, metadata_piece(v));
      send(SIDE_H, data_piece(v));
    end
    expect_release(v, since, what);
    repeat (200) @(posedge clk);
    expect_register(SIDE_E, 14'h6AC, 32'(HOLD_BUFFERS), {what, ": free hold buffers"});
  endtask

  task automatic test_meta_segment();
    bit [11:0] sealed_ctrl = 12'h00F;
    bit [31:0] before_drops;
    bit [31:0] value;
    bit timed_out;
    load_vectors();
    for (int v = 0; v < VECTORS; v++) check_gcm(v);
    progress("testbench GCM at 64-byte records checked against the vector file");

    // Side H LUT of 4 MiB, segment 16 sealed for context 0
    reg_write(14'h500 + 14'h20, 32'(LUT_LOG2) << 8 | 32'h1);
    set_segment_h(SEALED_SEGMENT, sealed_ctrl, SEGMENT_TARGET);
    reg_write(14'h2000 + 14'h00, SALT_SEND);
    reg_write(14'h2000 + 14'h04, vectors[0].salt);
    key_write(0, 0, vectors[0].key);

    // Control: with segment 0 also sealed for context 0 the records are released either way. The
    // control records come first in the file, so their counters are below those of the others
    // and leave them inside the anti-replay window.
    progress("segment 0 sealed for context 0 as well");
    set_segment_h(0, sealed_ctrl, OTHER_TARGET);
    expect_register(SIDE_E, 14'h000, ID_VALUE, "ID after setup");
    for (int v = 0; v < CONTROL_VECTORS; v++) send_record(v, ", segment 0 sealed");

    // Segment 0 plain: data first, then metadata, and the other way round
    progress("segment 0 a plain segment");
    set_segment_h(0, 12'h00D, OTHER_TARGET);
    expect_register(SIDE_E, 14'h000, ID_VALUE, "ID after the segment change");
    reg_read(SIDE_H, 14'h200 + 14'(4 * EVENT_SEALED_DROP), before_drops, timed_out);
    for (int v = CONTROL_VECTORS; v < VECTORS; v++) send_record(v, "");
    reg_read(SIDE_H, 14'h200 + 14'(4 * EVENT_SEALED_DROP), value, timed_out);
    check(!timed_out && value == before_drops, $sformatf(
          "SEALED_DROP of side H went from %0d to %0d over %0d well-formed records",
          before_drops,
          value,
          VECTORS - CONTROL_VECTORS
          ));
    expect_register(SIDE_H, 14'h200 + 14'(4 * EVENT_REPLAY), 32'h0, "REPLAY of side H");
    expect_register(SIDE_E, 14'h2800 + 14'h14, 32'h0, "CTX_TAG_FAIL_COUNT of context 0");
  endtask

  // Sealed reads at 64 records per 4 KiB page: host memory and a completer on side H

  localparam int READ_SEGMENT = 8;
  localparam bit [63:0] READ_TARGET = 64'h0000_0002_0000_0000;
  localparam bit [63:0] METADATA_BASE = 64'h0000_0003_0000_0000;
  localparam int METADATA_LOG2 = 20;
  localparam int PAGE_RECORDS = 4096 / RECORD;
  localparam bit [15:0] HOST_COMPLETER = 16'h0200;
  localparam int READ_LIMIT = 20000;

  bit [7:0] host_memory[bit [63:0]];
  int completion_delay_min = 4;
  int completion_delay_max = 60;
  int answered;
  gva_tb_tlp due_tlps[$];
  longint due_cycles[$];

  // Cycle in which the final completion of each tag index started toward H RX, and its value when
  // each host read was answered, a bound below the cycle in which the read's tag became free
  longint tag_freed[32];
  longint tag_freed_before[int];

  // Cycles in which a run of SETTLE_CYCLES cycles of H TX ready with nothing offered ended. With
  // infinite credits and no posted traffic toward the host, any read queued toward H TX at the
  // start of such a run would have been offered during it.
  localparam int SETTLE_CYCLES = 16;
  int host_idle_run;
  longint host_settled[$];

  always @(posedge clk) begin
    if (rst_n && tx_ready[SIDE_H] === 1'b1 && tx_valid[SIDE_H] === 1'b0) host_idle_run++;
    else host_idle_run = 0;
    if (host_idle_run == SETTLE_CYCLES) host_settled.push_back(cycle);
  end

  function automatic bit [31:0] host_word(bit [63:0] address);
    bit [31:0] word = '0;
    for (int b = 0; b < 4; b++)
    if (host_memory.exists(address + 64'(b))) word[8*b+:8] = host_memory[address+64'(b)];
    return word;
  endfunction

  // Completions of every host read, split at 64 bytes, each read after its own random delay
  task automatic host_completer();
    forever begin
      @(posedge clk);
      while (answered < tx_seen[SIDE_H].size()) begin
        gva_tb_tlp read = tx_seen[SIDE_H][answered];
        tag_freed_before[answered] = tag_freed[read.tag[4:0]];
        answered++;
        if (read.classify() == TLP_MRD) begin
          int remaining = read.length_dw() * 4;
          bit [63:0] current = read.address;
          longint due = cycle + longint'($urandom_range(
              completion_delay_max, completion_delay_min
          ));
          while (remaining > 0) begin
            gva_tb_tlp cpl = new();
            int chunk = 64 - int'(current[5:0]);
            if (chunk > remaining) chunk = remaining;
            cpl.fmt_type = 8'h4A;
            cpl.tc = read.tc;
            cpl.attr = read.attr;
            cpl.requester_id = read.requester_id;
            cpl.tag = read.tag;
            cpl.completer_id = HOST_COMPLETER;
            cpl.status = 3'(CPL_SC);
            cpl.byte_count = 12'(remaining);
            cpl.lower_addr = current[6:0];
            cpl.length = 10'(chunk / 4);
            for (int i = 0; i < chunk / 4; i++)
            cpl.payload.push_back(host_word(current + 64'(4 * i)));
            due_tlps.push_back(cpl);
            due_cycles.push_back(due);
            remaining -= chunk;
            current += 64'(chunk);
            due += 2;
          end
        end
      end
    end
  endtask

  // Send due completions in order of their due cycle
  task automatic host_sender();
    forever begin
      int pick = -1;
      @(posedge clk);
      foreach (due_cycles[i])
      if (due_cycles[i] <= cycle && (pick < 0 || due_cycles[i] < due_cycles[pick])) pick = i;
      if (pick >= 0) begin
        gva_tb_tlp cpl = due_tlps[pick];
        due_tlps.delete(pick);
        due_cycles.delete(pick);
        if (int'(cpl.byte_count) <= cpl.length_dw() * 4) tag_freed[cpl.tag[4:0]] = cycle;
        send(SIDE_H, cpl);
      end
    end
  endtask

  function automatic bit [63:0] read_index(int r);
    return ((64'(READ_SEGMENT) << SEGMENT_LOG2) | 64'(r * RECORD)) / RECORD;
  endfunction

  function automatic bit [63:0] read_host_address(int r);
    return READ_TARGET | 64'(r * RECORD);
  endfunction

  function automatic bit [63:0] read_metadata_address(int r);
    bit [63:0] mask = (64'h1 << METADATA_LOG2) - 1;
    return (METADATA_BASE & ~mask) | ((64'd32 * read_index(r)) & mask);
  endfunction

  bit [ 31:0] read_plaintext[int][RECORD/4];
  bit [255:0] read_key;
  bit [ 63:0] read_counter;

  // Seal record r of the read segment into host memory, with its tag changed when asked
  function automatic void place_record(int r, bit forge);
    bit [31:0] ciphertext[RECORD / 4];
    bit [127:0] tag;
    bit [7:0] metadata[32];
    bit [31:0] plaintext[RECORD / 4];
    foreach (plaintext[i]) plaintext[i] = $urandom();
    read_plaintext[r] = plaintext;
    read_counter++;
    seal_record(read_key, SALT_SEND, read_counter, read_index(r), 4'h0, 32'h0, plaintext,
                ciphertext, tag);
    gcm_metadata(read_counter, 32'h0, tag, metadata);
    if (forge) metadata[16+$urandom_range(15)] ^= 8'(1 << $urandom_range(7));
    foreach (ciphertext[i])
    for (int b = 0; b < 4; b++)
    host_memory[read_host_address(r)+64'(4*i+b)] = ciphertext[i][8*b+:8];
    foreach (metadata[i]) host_memory[read_metadata_address(r)+64'(i)] = metadata[i];
  endfunction

  // Follow one 4 KiB sealed read of a page to its final completion
  task automatic follow_read(gva_tb_tlp request, int since, int first, int fail, string what,
                             output longint final_cycle);
    int waited = 0;
    int delivered = 0;
    int finals = 0;
    int next = since;
    final_cycle = 0;
    while (finals == 0 && waited < READ_LIMIT) begin
      @(posedge clk);
      waited++;
      for (; next < tx_seen[SIDE_E].size(); next++) begin
        gva_tb_tlp cpl = tx_seen[SIDE_E][next];
        if (cpl.classify() != TLP_CPL || cpl.tag != request.tag ||
            cpl.requester_id != request.requester_id)
          continue;
        if (cpl.status != 3'(CPL_SC)) begin
          finals++;
          final_cycle = cpl.sop_cycle;
          check(fail >= 0 && cpl.status == 3'(CPL_CA), $sformatf(
                "%s: read ended with status %0d after %0d bytes", what, cpl.status, delivered));
          continue;
        end
        begin
          int lane = int'(cpl.lower_addr[3:2]);
          bit same = 1;
          for (int i = 0; i < cpl.length_dw(); i++) begin
            int byte_offset = delivered + 4 * i;
            int r = first + byte_offset / RECORD;
            if (cpl.payload.size() <= lane + i ||
                cpl.payload[lane+i] != read_plaintext[r][(byte_offset%RECORD)/4])
              same = 0;
          end
          check(same, $sformatf(
                "%s: completion at byte %0d differs from the plaintext", what, delivered));
          check(fail < 0 || delivered + cpl.length_dw() * 4 <= fail * RECORD, $sformatf(
                "%s: bytes of failing record %0d returned", what, first + fail));
          delivered += cpl.length_dw() * 4;
          if (delivered >= 4096) begin
            finals++;
            final_cycle = cpl.sop_cycle;
            check(fail < 0, $sformatf("%s: read with a changed tag passed", what));
          end
        end
      end
    end
    check(finals == 1, $sformatf("%s: no final completion in %0d cycles", what, READ_LIMIT));
  endtask

  task automatic test_sealed_read_middle_fail();
    bit [31:0] words[VECTORS*VECTOR_WORDS];
    int settled_rounds = 0;
    int after_end = 0;
    watchdog = 2000000;
    read_key = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    read_counter = 64'h20_0000;
    status[SIDE_E].max_read_request = SIZE_4096;
    repeat (4) @(posedge clk);
    fork
      host_completer();
      host_sender();
    join_none

    // Side E LUT of 4 MiB, segment 8 sealed for context 0, the metadata region and a key
    reg_write(14'h400 + 14'h20, 32'(LUT_LOG2) << 8 | 32'h1);
    reg_write(14'h1000 + 14'(16'h10 * READ_SEGMENT) + 14'h4, READ_TARGET[31:0]);
    reg_write(14'h1000 + 14'(16'h10 * READ_SEGMENT) + 14'h8, READ_TARGET[63:32]);
    reg_write(14'h1000 + 14'(16'h10 * READ_SEGMENT), 32'h00F);
    reg_write(14'h428, METADATA_BASE[31:0]);
    reg_write(14'h42C, METADATA_BASE[63:32]);
    reg_write(14'h430, 32'(METADATA_LOG2) << 8);
    reg_write(14'h2000 + 14'h00, SALT_SEND);
    reg_write(14'h2000 + 14'h04, ~SALT_SEND);
    reg_write(14'h6A4, 32'h0);
    key_write(0, 0, read_key);
    expect_register(SIDE_E, 14'h000, ID_VALUE, "ID after setup");

    for (int round = 0; round < 2 * PAGE_RECORDS; round++) begin
      int k = round % PAGE_RECORDS;
      bit beside = round >= PAGE_RECORDS;
      int first = PAGE_RECORDS * (2 * (round % 4));
      int since_e = tx_seen[SIDE_E].size();
      int since_h = tx_seen[SIDE_H].size();
      longint ended;
      longint other_end;
      longint settled;
      string what = $sformatf(
          "read of records %0d to %0d failing on record %0d%s",
          first,
          first + PAGE_RECORDS - 1,
          first + k,
          beside ? " with the next page read beside it" : ""
      );
      gva_tb_tlp request;
      gva_tb_tlp other;
      if (k % 16 == 0) progress(what);
      tx_ready_pct[SIDE_H] = $urandom_range(100, 50);
      tx_ready_pct[SIDE_E] = $urandom_range(100, 30);
      completion_delay_min = $urandom_range(30, 2);
      completion_delay_max = completion_delay_min + $urandom_range(80, 0);
      for (int r = first; r < first + 2 * PAGE_RECORDS; r++) place_record(r, r == first + k);
      request = page_read(first);
      other   = page_read(first + PAGE_RECORDS);
      fork
        begin
          send(SIDE_E, request);
          if (beside) send(SIDE_E, other);
        end
      join_none
      fork
        follow_read(request, since_e, first, k, what, ended);
        if (beside)
          follow_read(other, since_e, first + PAGE_RECORDS, -1, {what, ", second read"}, other_end);
      join

      // No host read of the ended read issued after its end. Cycle stamps of different monitors
      // can differ by one, so each comparison keeps a margin of one cycle on the safe side.
      repeat (200) @(posedge clk);
      settled = 0;
      foreach (host_settled[s])
      if (settled == 0 && host_settled[s] - SETTLE_CYCLES + 1 >= ended + 2)
        settled = host_settled[s];
      for (int i = since_h; i < tx_seen[SIDE_H].size() && ended > 0; i++) begin
        gva_tb_tlp read = tx_seen[SIDE_H][i];
        bit data = read.address >= read_host_address(
            first
        ) && read.address < read_host_address(
            first + PAGE_RECORDS
        );
        bit metadata = read.address >= read_metadata_address(
            first
        ) && read.address < read_metadata_address(
            first + PAGE_RECORDS
        );
        bit reused = tag_freed_before.exists(i) && tag_freed_before[i] >= ended + 2;
        bit late = settled > 0 && read.sop_cycle > settled + 1;
        if (read.classify() == TLP_MRD && (data || metadata) && read.sop_cycle > ended) after_end++;
        if (read.classify() == TLP_MRD && (data || metadata))
          check(!reused && !late, $sformatf(
                "%s: host read %s leaves H TX %0d cycles after the read's Completer Abort left E TX in cycle %0d, and %s",
                what,
                read.describe(),
                read.sop_cycle - ended,
                ended,
                reused ? $sformatf(
                    "its tag index was freed in cycle %0d", tag_freed_before[i]
                ) : $sformatf(
                    "H TX had settled in cycle %0d", settled
                )
                ));
      end
      if (settled > 0) settled_rounds++;
      while (due_tlps.size() > 0) @(posedge clk);
      repeat (100) @(posedge clk);
    end
    progress($sformatf(
             "H TX settled after the Completer Abort in %0d rounds, and %0d host reads of ended reads left after it",
             settled_rounds,
             after_end
             ));
    check(settled_rounds > 0,
          "H TX never settled after a Completer Abort, so the end check could not run");
    tx_ready_pct = '{100, 100};
  endtask

  function automatic gva_tb_tlp page_read(int first);
    return request(
        SIDE_E,
        FMT_TYPE_MRD32,
        LUT_BAR,
        LUT_BASE | (64'(READ_SEGMENT) << SEGMENT_LOG2) | 64'(first * RECORD),
        1024
    );
  endfunction

  // Sealed-read timeout while H TX holds a later read, at 64-byte records

  localparam int HELD_TIME_BASE = 10;
  localparam int HELD_SETTINGS_US[2] = '{86, 85};
  localparam int HELD_START = 760;
  localparam int HELD_END = 1328;
  localparam int HELD_CREDIT_LEAD = 60;
  localparam int HELD_LATEST_EXTRA = 2 * HELD_TIME_BASE + 48;
  localparam int HELD_CREDIT_MARGIN = 63;
  localparam int HELD_POSTED_WRITES = 4;
  localparam int HELD_LIMIT = 8000;
  localparam int HELD_DIRECT_LOG2 = 20;
  localparam bit [63:0] HELD_DIRECT_BASE = 64'h0000_0000_9000_0000;
  localparam bit [63:0] HELD_PLAIN_TARGET = 64'h0000_0000_4000_0000;

  typedef enum int {
    HELD_READY,
    HELD_CREDITS,
    HELD_POSTED
  } held_kind_e;

  // Completions of host reads in the silent range are dropped before they are due. The test keeps
  // the completer's shortest delay at 4 cycles, which leaves this task time to see them.
  bit [63:0] silent_low;
  bit [63:0] silent_high;
  int silent_seen;
  bit [7:0] silent_tags[$];

  task automatic host_silence();
    forever begin
      @(posedge clk);
      for (; silent_seen < tx_seen[SIDE_H].size(); silent_seen++) begin
        gva_tb_tlp read = tx_seen[SIDE_H][silent_seen];
        if (read.classify() == TLP_MRD && read.address >= silent_low && read.address < silent_high)
          silent_tags.push_back(read.tag);
      end
      for (int i = due_tlps.size() - 1; i >= 0; i--)
      if (due_tlps[i].tag inside {silent_tags}) begin
        due_tlps.delete(i);
        due_cycles.delete(i);
      end
    end
  endtask

  // Credits of every type infinite, or a header type held at the count that H TX has consumed.
  // The block that drives the credits runs once, so a round forces the whole struct instead, and
  // forces it back to infinite afterwards because a released variable keeps the forced value.
  task automatic held_credits(held_kind_e kind);
    gva_tx_credit_t credit = '0;
    int consumed = 0;
    tlp_class_e counted = (kind == HELD_POSTED) ? TLP_MWR : TLP_MRD;
    foreach (tx_seen[SIDE_H][i]) if (tx_seen[SIDE_H][i].classify() == counted) consumed++;
    credit.ph.infinite = kind != HELD_POSTED;
    credit.pd.infinite = 1'b1;
    credit.nph.infinite = kind != HELD_CREDITS;
    credit.npd.infinite = 1'b1;
    credit.cplh.infinite = 1'b1;
    credit.cpld.infinite = 1'b1;
    credit.ph.limit = 8'(consumed - HELD_CREDIT_MARGIN);
    credit.nph.limit = 8'(consumed - HELD_CREDIT_MARGIN);
    force tx_credit = credit;
  endtask

  // Wait until the cycle count reaches a value
  task automatic held_wait_until(longint when);
    while (cycle < when) @(posedge clk);
  endtask

  // First host read at an address since an index, or -1
  function automatic int held_host_read(int since, bit [63:0] address);
    for (int i = since; i < tx_seen[SIDE_H].size(); i++)
    if (tx_seen[SIDE_H][i].classify() == TLP_MRD && tx_seen[SIDE_H][i].address == address) return i;
    return -1;
  endfunction

  // Completions of an enclave read on E TX since an index: the number of final completions, the
  // cycle and status of the first, and every data byte against the expected words
  task automatic held_follow(gva_tb_tlp request, int since, bit [31:0] expected[$], int limit,
                             string what, output int finals, output longint final_cycle,
                             output bit [2:0] final_status);
    int waited = 0;
    int delivered = 0;

    // Wait for a final completion
    forever begin
      finals = 0;
      final_cycle = 0;
      final_status = 3'(CPL_SC);
      for (int i = since; i < tx_seen[SIDE_E].size(); i++) begin
        gva_tb_tlp cpl = tx_seen[SIDE_E][i];
        int bytes = cpl.length_dw() * 4 - int'(cpl.lower_addr[1:0]);
        if (cpl.classify() != TLP_CPL || cpl.tag != request.tag ||
            cpl.requester_id != request.requester_id)
          continue;
        if (cpl.status != 3'(CPL_SC) || int'(cpl.byte_count) <= bytes) begin
          if (finals == 0) begin
            final_cycle  = cpl.sop_cycle;
            final_status = cpl.status;
          end
          finals++;
        end
      end
      if (finals > 0 || waited >= limit) break;
      @(posedge clk);
      waited++;
    end

    // Compare the data
    for (int i = since; i < tx_seen[SIDE_E].size(); i++) begin
      gva_tb_tlp cpl = tx_seen[SIDE_E][i];
      int lane = int'(cpl.lower_addr[3:2]);
      if (cpl.classify() != TLP_CPL || cpl.tag != request.tag ||
          cpl.requester_id != request.requester_id || cpl.status != 3'(CPL_SC))
        continue;
      for (int w = 0; w < cpl.length_dw(); w++) begin
        int index = delivered / 4 + w;
        bit [31:0] seen = (cpl.payload.size() > lane + w) ? cpl.payload[lane+w] : 32'h0;
        bit [31:0] wanted = (index < expected.size()) ? expected[index] : 32'h0;
        check(cpl.payload.size() > lane + w && index < expected.size() && seen == wanted, $sformatf(
              "%s: DW %0d of the data is %08h, expected %08h", what, index, seen, wanted));
      end
      delivered += cpl.length_dw() * 4 - int'(cpl.lower_addr[1:0]);
    end
    check(delivered == 4 * expected.size(), $sformatf(
          "%s: %0d data bytes returned, expected %0d", what, delivered, 4 * expected.size()));
  endtask

  // Sum of CPL_TIMEOUT over both sides, read through side E
  task automatic held_timeouts(output longint sum);
    bit [31:0] own;
    bit [31:0] peer;
    bit timed_out;
    reg_read(SIDE_E, counter_reg(EVENT_CPL_TIMEOUT), own, timed_out);
    check(!timed_out, "CPL_TIMEOUT of side E not read");
    reg_read(SIDE_E, peer_counter_reg(EVENT_CPL_TIMEOUT), peer, timed_out);
    check(!timed_out, "CPL_TIMEOUT of side H not read");
    sum = longint'(own) + longint'(peer);
  endtask

  // One round: a one-record sealed read of record r whose data read the host never answers, and a
  // later read, plain or of record r + 1, that E RX takes while H TX is held from T + 760 to
  // T + 1328, where T is the cycle in which the data read left H TX
  task automatic held_round(int round, int timeout_us, held_kind_e kind, bit later_sealed);
    int r = 2 + 4 * round;
    int set_cycles = HELD_TIME_BASE * timeout_us;
    bit [63:0] plain_offset = 64'h7_0000 + 64'(round) * 64'h100;
    bit [63:0] plain_address = HELD_PLAIN_TARGET | plain_offset;
    string kinds[3] = '{"H TX ready low", "host NPH credits withheld",
                        "E-to-H posted writes ahead, host PH credits withheld"};
    string what = $sformatf(
        "round %0d: CPL_TIMEOUT %0d, record %0d silent, %s, later %s",
        round,
        timeout_us,
        r,
        kinds[kind],
        later_sealed ? $sformatf("sealed read of record %0d", r + 1) : "plain 4-DW read"
    );
    int since_e = tx_seen[SIDE_E].size();
    int since_h = tx_seen[SIDE_H].size();
    int data_index = -1;
    int later_index;
    int later_since;
    int waited = 0;
    int finals;
    int later_finals;
    longint left;
    longint after;
    longint final_cycle;
    longint later_final_cycle;
    longint timeouts_before;
    longint timeouts_after;
    bit [2:0] final_status;
    bit [2:0] later_status;
    bit [31:0] plain_words[$];
    bit [31:0] later_words[$];
    bit [31:0] none[$];
    gva_tb_tlp victim;
    gva_tb_tlp later;
    progress(what);
    held_timeouts(timeouts_before);

    // Place records r and r + 1 and the plain read's words, and silence the data of record r
    place_record(r, 0);
    place_record(r + 1, 0);
    for (int w = 0; w < 4; w++) begin
      bit [31:0] word = $urandom();
      plain_words.push_back(word);
      for (int b = 0; b < 4; b++) host_memory[plain_address+64'(4*w+b)] = word[8*b+:8];
    end
    foreach (read_plaintext[r + 1][w]) later_words.push_back(read_plaintext[r+1][w]);
    silent_tags.delete();
    silent_low  = read_host_address(r);
    silent_high = read_host_address(r) + 64'(RECORD);

    // Send the sealed read and wait for its data read
    victim = request(SIDE_E, FMT_TYPE_MRD32, LUT_BAR,
                     LUT_BASE | (64'(READ_SEGMENT) << SEGMENT_LOG2) | 64'(r * RECORD), RECORD / 4);
    send(SIDE_E, victim);
    while (data_index < 0 && waited < HELD_LIMIT) begin
      @(posedge clk);
      waited++;
      data_index = held_host_read(since_h, read_host_address(r));
    end
    check(data_index >= 0, $sformatf("%s: no data read of record %0d on H TX", what, r));
    if (data_index < 0) return;
    left = tx_seen[SIDE_H][data_index].sop_cycle;
    progress($sformatf("%s: data read left H TX in cycle %0d", what, left));

    // Hold H TX, then send the later read and any posted writes ahead of it
    if (kind != HELD_READY) begin
      held_wait_until(left + HELD_START - HELD_CREDIT_LEAD);
      held_credits(kind);
    end
    held_wait_until(left + HELD_START);
    if (kind == HELD_READY) tx_ready_pct[SIDE_H] = 0;
    if (kind == HELD_POSTED) begin
      for (int i = 0; i < HELD_POSTED_WRITES; i++) begin
        gva_tb_tlp write = request(SIDE_E, FMT_TYPE_MWR32, 1,
                                   HELD_DIRECT_BASE | (plain_offset + 64'h8_0000 + 64'(16 * i)), 4);
        for (int w = 0; w < 4; w++) write.payload.push_back($urandom());
        send(SIDE_E, write);
      end
    end
    later_since = tx_seen[SIDE_H].size();
    if (later_sealed)
      later = request(SIDE_E, FMT_TYPE_MRD32, LUT_BAR,
                      LUT_BASE | (64'(READ_SEGMENT) << SEGMENT_LOG2) | 64'((r + 1) * RECORD),
                      RECORD / 4);
    else later = request(SIDE_E, FMT_TYPE_MRD32, 1, HELD_DIRECT_BASE | plain_offset, 4);
    send(SIDE_E, later);
    check(cycle < left + set_cycles, $sformatf(
          "testbench: %s: later read sent in cycle %0d, not before the timeout", what, cycle));

    // Release H TX
    held_wait_until(left + HELD_END);
    tx_ready_pct[SIDE_H] = 100;
    if (kind != HELD_READY) held_credits(HELD_READY);
    progress($sformatf("%s: H TX released in cycle %0d", what, cycle));

    // Check the Completer Abort against the timeout bound
    held_follow(victim, since_e, none, HELD_LIMIT, what, finals, final_cycle, final_status);
    after = final_cycle - left;
    progress($sformatf(
             "%s: Completer Abort in cycle %0d, %0d cycles after the data read left H TX, allowed %0d to %0d",
             what,
             final_cycle,
             after,
             set_cycles + 1,
             set_cycles + HELD_LATEST_EXTRA
             ));
    check(finals == 1 && final_status == 3'(CPL_CA), $sformatf(
          "%s: %0d final completions for the sealed read, first with status %0d, expected one Completer Abort",
          what,
          finals,
          final_status
          ));
    check(finals == 0 || after > set_cycles, $sformatf(
          "%s: Completer Abort left E TX %0d cycles after the data read left H TX, the timeout requires more than %0d",
          what,
          after,
          set_cycles
          ));
    check(finals == 0 || after <= set_cycles + HELD_LATEST_EXTRA, $sformatf(
          "%s: Completer Abort left E TX %0d cycles after the data read left H TX, at most %0d allowed",
          what,
          after,
          set_cycles + HELD_LATEST_EXTRA
          ));

    // Check that the later read was held past the bound and then answered in full
    held_follow(later, since_e, later_sealed ? later_words : plain_words, HELD_LIMIT,
                {what, ", later read"}, later_finals, later_final_cycle, later_status);
    later_index = later_sealed ? held_host_read(later_since, read_metadata_address(r + 1)) :
        held_host_read(later_since, plain_address);
    check(later_index >= 0 && tx_seen[SIDE_H][later_index].sop_cycle >
              left + set_cycles + HELD_LATEST_EXTRA, $sformatf(
          "testbench: %s: the later read's first host read left H TX in cycle %0d, it was not held past the bound",
          what,
          (later_index >= 0) ? tx_seen[SIDE_H][later_index].sop_cycle : -1
          ));
    check(later_finals == 1 && later_status == 3'(CPL_SC), $sformatf(
          "%s: later read ended with %0d final completions, first with status %0d, expected its data",
          what,
          later_finals,
          later_status
          ));
    if (later_index >= 0)
      progress($sformatf(
               "%s: later read's first host read left H TX in cycle %0d, its final completion in cycle %0d",
               what,
               tx_seen[SIDE_H][later_index].sop_cycle,
               later_final_cycle
               ));

    // Count the sealed read's completions and the timeouts once the traffic has settled
    while (due_tlps.size() > 0) @(posedge clk);
    repeat (300) @(posedge clk);
    held_follow(victim, since_e, none, 1, what, finals, final_cycle, final_status);
    check(finals == 1, $sformatf(
          "%s: %0d final completions for the sealed read after the traffic settled", what, finals));
    held_timeouts(timeouts_after);
    check(timeouts_after - timeouts_before == 1, $sformatf(
          "%s: CPL_TIMEOUT rose by %0d over both sides, expected one",
          what,
          timeouts_after - timeouts_before
          ));
  endtask

  task automatic test_sealed_read_timeout_held();
    int round = 0;
    watchdog = 2000000;
    read_key = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    read_counter = 64'h30_0000;
    completion_delay_min = 4;
    completion_delay_max = 40;
    silent_low = '1;
    silent_high = '0;
    silent_seen = 0;
    fork
      host_completer();
      host_sender();
      host_silence();
    join_none

    // Side E LUT of 4 MiB with segment 8 sealed for context 0, the metadata region, a key, direct
    // window 0 toward the host, and the time base
    reg_write(14'h400 + 14'h20, 32'(LUT_LOG2) << 8 | 32'h1);
    reg_write(14'h1000 + 14'(16'h10 * READ_SEGMENT) + 14'h4, READ_TARGET[31:0]);
    reg_write(14'h1000 + 14'(16'h10 * READ_SEGMENT) + 14'h8, READ_TARGET[63:32]);
    reg_write(14'h1000 + 14'(16'h10 * READ_SEGMENT), 32'h00F);
    reg_write(14'h428, METADATA_BASE[31:0]);
    reg_write(14'h42C, METADATA_BASE[63:32]);
    reg_write(14'h430, 32'(METADATA_LOG2) << 8);
    reg_write(14'h2000 + 14'h00, SALT_SEND);
    reg_write(14'h2000 + 14'h04, ~SALT_SEND);
    key_write(0, 0, read_key);
    reg_write(direct_base_lo_reg(SIDE_E, 0), HELD_PLAIN_TARGET[31:0]);
    reg_write(direct_base_hi_reg(SIDE_E, 0), HELD_PLAIN_TARGET[63:32]);
    reg_write(direct_ctrl_reg(SIDE_E, 0), 32'(HELD_DIRECT_LOG2) << 8 | 32'h1);
    reg_write(REG_TIME_BASE, 32'(HELD_TIME_BASE));
    expect_register(SIDE_E, 14'h000, ID_VALUE, "ID after setup");

    for (int setting = 0; setting < 2; setting++) begin
      reg_write(REG_CPL_TIMEOUT, 32'(HELD_SETTINGS_US[setting]));
      expect_register(SIDE_E, REG_CPL_TIMEOUT, 32'(HELD_SETTINGS_US[setting]), "CPL_TIMEOUT");
      for (int kind = 0; kind < 3; kind++) begin
        for (int later_sealed = 0; later_sealed < 2; later_sealed++) begin
          held_round(round, HELD_SETTINGS_US[setting], held_kind_e'(kind), later_sealed == 1);
          round++;
        end
      end
    end
  endtask

  // TX credits shared with the controllers' own TLPs, on both sides

  localparam int RACE_ACCESSES = 240;
  localparam int RACE_OWN_PCT = 30;
  localparam int RACE_LIMIT = 100000;
  localparam int RACE_WINDOW_LOG2[2] = '{20, 24};
  localparam bit [63:0] RACE_BAR_BASE[2] = '{64'h0000_0000_9000_0000, 64'h0000_0040_0000_0000};
  localparam bit [63:0] RACE_TARGET[2][2] = '{
      '{64'h0000_0000_3000_0000, 64'h0000_0123_0000_0000},
      '{64'h0000_0000_2000_0000, 64'h0000_0456_00AB_C000}
  };
  localparam int RACE_READ_REGION = 1 << 19;
  localparam int RACE_PH_ADVERTISED = 32;
  localparam int RACE_PD_ADVERTISED = 512;
  localparam int RACE_NPH_ADVERTISED = 16;

  // Read as the requester sees it, with the translated address of its first byte
  typedef struct {
    bit [63:0] first;
    bit [63:0] target;
    int target_side;
    int total;
    int done;
  } race_read_t;

  gva_tb_tx_credit race_link[2];
  gva_tb_tlp race_seen[2][$];
  gva_tb_tlp race_requests[2][$];
  gva_tb_tlp race_completions[2][$];
  longint race_due[2][$];
  gva_tb_tlp race_writes[2][$];
  race_read_t race_reads[2][int];
  int race_reads_done;
  int race_writes_done;
  bit race_rx_counting;
  int race_ph[2];
  int race_pd[2];
  int race_nph[2];

  // Byte of the memory behind a side at an address
  function automatic bit [7:0] race_byte(int side, bit [63:0] address);
    bit [63:0] hash = (address ^ 64'(side << 61)) * 64'h9E37_79B9_7F4A_7C15;
    return hash[63:56] ^ hash[39:32];
  endfunction

  // Payload DWs of a TLP taken from TX
  function automatic void race_payload(gva_tb_tlp tlp, bit [127:0] beats[$]);
    int lane = tlp.first_lane();
    tlp.payload.delete();
    if (!tlp.has_data()) return;
    for (int b = 0; b < beats.size(); b++)
    for (int l = 0; l < 4; l++)
    if ((b > 0 || l >= lane) && tlp.payload.size() < tlp.length_dw())
      tlp.payload.push_back(beats[b][32*l+:32]);
  endfunction

  // Request of exactly the bytes from an offset of a direct window
  function automatic gva_tb_tlp race_request(int side, bit write, int window, bit [63:0] offset,
                                             int bytes);
    bit [63:0] address = RACE_BAR_BASE[window] | offset;
    bit [63:0] last_byte = address + 64'(bytes - 1);
    int dwords = int'(({last_byte[63:2], 2'b00} - {address[63:2], 2'b00}) / 4) + 1;
    gva_tb_tlp tlp = request(side, write ? FMT_TYPE_MWR32 : FMT_TYPE_MRD32, window + 1,
                             {address[63:2], 2'b00}, dwords);
    tlp.first_be = 4'hF << address[1:0];
    tlp.last_be = 4'hF >> (2'd3 - last_byte[1:0]);
    if (dwords == 1) begin
      tlp.first_be = tlp.first_be & tlp.last_be;
      tlp.last_be  = 4'h0;
    end
    if (write) for (int i = 0; i < dwords; i++) tlp.payload.push_back($urandom());
    tlp.pack();
    return tlp;
  endfunction

  // Queue a request on RX with the TLP that the other side must see, or the read to follow
  task automatic race_access(int side, bit write, int window);
    int egress = 1 - side;
    int lead = $urandom_range(3);
    int bytes = $urandom_range((write ? 256 : 512) - lead, 1);
    bit [63:0] page = 64'($urandom_range((RACE_READ_REGION >> 12) - 1)) << 12;
    bit [63:0] offset = page | 64'($urandom_range((4096 - bytes - lead) / 4) * 4 + lead);
    bit [63:0] size = 64'h1 << RACE_WINDOW_LOG2[window];
    bit [63:0] base = RACE_TARGET[side][window] & ~(size - 1);
    gva_tb_tlp tlp;
    if (!write) offset |= 64'(RACE_READ_REGION);
    tlp = race_request(side, write, window, offset, bytes);
    if (write) begin
      gva_tb_tlp expected = new();
      expected.fmt_type = FMT_TYPE_MWR32;
      expected.address = base | (tlp.address & (size - 1));
      if (expected.address[63:32] != 0) expected.fmt_type[5] = 1'b1;
      expected.length = tlp.length;
      expected.first_be = tlp.first_be;
      expected.last_be = tlp.last_be;
      expected.requester_id = BRIDGE_ID[egress];
      expected.payload = tlp.payload;
      race_writes[egress].push_back(expected);
    end else begin
      race_read_t read;
      read.first = tlp.address + 64'(tlp.first_byte_offset());
      read.target = base | (read.first & (size - 1));
      read.target_side = egress;
      read.total = tlp.request_bytes();
      read.done = 0;
      race_reads[side][int'(tlp.tag)] = read;
    end
    race_requests[side].push_back(tlp);
  endtask

  // RX of one side: completions when due, then requests within the advertised credits
  task automatic race_sender(int side);
    forever begin
      gva_tb_tlp tlp = null;
      if (race_due[side].size() > 0 && race_due[side][0] <= cycle) begin
        tlp = race_completions[side].pop_front();
        void'(race_due[side].pop_front());
      end else if (race_requests[side].size() > 0) begin
        gva_tb_tlp next = race_requests[side][0];
        int units = next.has_data() ? (next.length_dw() + 3) / 4 : 0;
        if (next.is_posted() && race_ph[side] >= 1 && race_pd[side] >= units) begin
          race_ph[side]--;
          race_pd[side] -= units;
          tlp = race_requests[side].pop_front();
        end else if (!next.is_posted() && race_nph[side] >= 1) begin
          race_nph[side]--;
          tlp = race_requests[side].pop_front();
        end
      end
      if (tlp == null) @(posedge clk);
      else send(side, tlp);
    end
  endtask

  // Completions of a read that reached a side, split at 64 bytes
  task automatic race_complete(int side, gva_tb_tlp read);
    int remaining = read.request_bytes();
    bit [63:0] current = read.address + 64'(read.first_byte_offset());
    longint due = cycle + longint'($urandom_range(60, 10));
    while (remaining > 0) begin
      gva_tb_tlp cpl = new();
      bit [63:0] chunk_end = {current[63:6] + 58'd1, 6'd0};
      bit [63:0] first_dw = {current[63:2], 2'b00};
      int dwords;
      if (chunk_end > current + 64'(remaining)) chunk_end = current + 64'(remaining);
      dwords = int'((chunk_end - first_dw + 3) / 4);
      cpl.fmt_type = 8'h4A;
      cpl.tc = read.tc;
      cpl.attr = read.attr;
      cpl.requester_id = read.requester_id;
      cpl.tag = read.tag;
      cpl.completer_id = PARTNER_ID[side];
      cpl.status = 3'(CPL_SC);
      cpl.byte_count = 12'(remaining);
      cpl.lower_addr = current[6:0];
      cpl.length = 10'(dwords);
      for (int i = 0; i < dwords; i++) begin
        bit [31:0] word;
        for (int b = 0; b < 4; b++) word[8*b+:8] = race_byte(side, first_dw + 64'(4 * i + b));
        cpl.payload.push_back(word);
      end
      cpl.pack();
      race_completions[side].push_back(cpl);
      race_due[side].push_back(due);
      remaining -= int'(chunk_end - current);
      current = chunk_end;
      due += 2;
    end
  endtask

  // Completion toward a requester against the read it ends or continues
  function automatic void race_completion(int side, gva_tb_tlp cpl);
    race_read_t read;
    bit [63:0] at;
    int count;
    int lead;
    if (!race_reads[side].exists(int'(cpl.tag))) begin
      check(0, $sformatf("side %0d TX completion of no open read: %s", side, cpl.describe()));
      return;
    end
    read = race_reads[side][int'(cpl.tag)];
    at = read.first + 64'(read.done);
    lead = int'(at[1:0]);
    count = cpl.length_dw() * 4 - lead;
    if (count > read.total - read.done) count = read.total - read.done;
    check(cpl.status == 3'(CPL_SC) && cpl.requester_id == PARTNER_ID[side] &&
          cpl.completer_id == BRIDGE_ID[side] && int'(cpl.byte_count) == read.total - read.done &&
          cpl.lower_addr == at[6:0] && cpl.length_dw() * 4 <= 256, $sformatf(
          "side %0d TX completion %s, expected byte count %0d and lower address %02h",
          side,
          cpl.describe(),
          read.total - read.done,
          at[6:0]
          ));
    for (int k = 0; k < count; k++) begin
      bit [7:0] seen = cpl.payload[(lead+k)/4][8*((lead+k)%4)+:8];
      bit [7:0] expected = race_byte(read.target_side, read.target + 64'(read.done + k));
      if (seen != expected) begin
        check(0, $sformatf("side %0d TX completion byte %0d of a read at %h is %02h, expected %02h",
                           side, read.done + k, read.first, seen, expected));
        break;
      end
    end
    read.done += count;
    if (read.done >= read.total) begin
      race_reads[side].delete(int'(cpl.tag));
      race_reads_done++;
    end else begin
      race_reads[side][int'(cpl.tag)] = read;
    end
  endfunction

  // Posted write against the next one expected on its side
  function automatic void race_write(int side, gva_tb_tlp tlp);
    gva_tb_tlp expected;
    if (race_writes[side].size() == 0) begin
      check(0, $sformatf("side %0d TX write that no request asked for: %s", side, tlp.describe()));
      return;
    end
    expected = race_writes[side].pop_front();
    check(tlp.fmt_type == expected.fmt_type && tlp.address == expected.address &&
          tlp.length == expected.length && tlp.first_be == expected.first_be &&
          tlp.last_be == expected.last_be && tlp.requester_id == expected.requester_id &&
          tlp.tag == 8'h00 && tlp.payload == expected.payload, $sformatf(
          "side %0d TX write %s, expected %s", side, tlp.describe(), expected.describe()));
    race_writes_done++;
  endfunction

  // Sort what both TX ports took
  task automatic race_follow();
    forever begin
      @(posedge clk);
      for (int side = 0; side < 2; side++) begin
        while (race_seen[side].size() > 0) begin
          gva_tb_tlp tlp = race_seen[side].pop_front();
          case (tlp.classify())
            TLP_MWR: race_write(side, tlp);
            TLP_MRD: race_complete(side, tlp);
            TLP_CPL: race_completion(side, tlp);
            default: check(0, $sformatf("side %0d TX sent %s", side, tlp.describe()));
          endcase
        end
      end
    end
  endtask

  function automatic bit race_idle();
    for (int side = 0; side < 2; side++)
    if (race_requests[side].size() > 0 || race_completions[side].size() > 0 ||
        race_writes[side].size() > 0 || race_reads[side].size() > 0)
      return 0;
    return 1;
  endfunction

  task automatic test_own_credit_race();
    int waited = 0;
    int writes = 0;
    int reads = 0;

    // Start small limits and compliant controllers on both sides with a reset
    for (int side = 0; side < 2; side++) begin
      race_link[side] = new($sformatf("side %0d", side));
      race_link[side].window = '{
          2,
          $urandom_range(32, 16),
          $urandom_range(3, 1),
          $urandom_range(4, 2),
          $urandom_range(5, 2),
          $urandom_range(32, 16)
      };
      race_link[side].own_pct = RACE_OWN_PCT;
      progress($sformatf("side %0d limits PH %0d PD %0d NPH %0d NPD %0d CPLH %0d CPLD %0d", side,
                         race_link[side].window[0], race_link[side].window[1],
                         race_link[side].window[2], race_link[side].window[3],
                         race_link[side].window[4], race_link[side].window[5]));
    end
    race_live = 1;
    reset_bridge();

    // Program both direct windows of each side
    progress("programming the direct windows");
    for (int side = 0; side < 2; side++) begin
      for (int window = 0; window < 2; window++) begin
        reg_write(direct_base_lo_reg(side, window), RACE_TARGET[side][window][31:0]);
        reg_write(direct_base_hi_reg(side, window), RACE_TARGET[side][window][63:32]);
        reg_write(direct_ctrl_reg(side, window), 32'(RACE_WINDOW_LOG2[window]) << 8 | 32'h1);
      end
    end
    expect_register(SIDE_E, 14'h000, ID_VALUE, "ID after the window setup");
    repeat (20) @(posedge clk);

    // Run reads and writes both ways under TX back-pressure
    for (int side = 0; side < 2; side++) begin
      race_ph[side] = RACE_PH_ADVERTISED;
      race_pd[side] = RACE_PD_ADVERTISED;
      race_nph[side] = RACE_NPH_ADVERTISED;
      tx_ready_pct[side] = 60;
    end
    race_rx_counting = 1;
    for (int side = 0; side < 2; side++) race_seen[side].delete();
    fork
      race_sender(SIDE_E);
      race_sender(SIDE_H);
      race_follow();
    join_none
    progress($sformatf("%0d reads and writes both ways through the direct windows", RACE_ACCESSES));
    for (int i = 0; i < RACE_ACCESSES; i++) begin
      bit write = $urandom_range(1);
      race_access($urandom_range(1), write, $urandom_range(1));
      writes += write;
      reads += !write;
      if (i % 60 == 59) begin
        while (!race_idle() && waited < RACE_LIMIT) begin
          @(posedge clk);
          waited++;
        end
        for (int side = 0; side < 2; side++)
          progress($sformatf(
                   "side %0d: own writes %0d, reads %0d, completions %0d, %0d TLPs offered within 3 cycles of an own rise",
                   side,
                   race_link[side].own_count[OWN_WRITE],
                   race_link[side].own_count[OWN_READ],
                   race_link[side].own_count[OWN_COMPLETION],
                   race_link[side].races
                   ));
      end
    end
    while (!race_idle() && waited < RACE_LIMIT) begin
      @(posedge clk);
      waited++;
    end

    // Check that every request ended, every kind of own TLP was committed, and bridge TLPs met
    // own rises
    check(race_idle(), $sformatf("%0d of %0d writes and %0d of %0d reads ended in %0d cycles",
                                 race_writes_done, writes, race_reads_done, reads, RACE_LIMIT));
    check(race_writes_done == writes && race_reads_done == reads, $sformatf(
          "%0d of %0d writes and %0d of %0d reads ended", race_writes_done, writes,
          race_reads_done, reads));
    for (int side = 0; side < 2; side++)
    for (int kind = 0; kind < 3; kind++)
      check(race_link[side].own_count[kind] > 0, $sformatf(
            "side %0d controller committed no own TLP of kind %0d", side, kind));
    check(race_link[SIDE_E].races + race_link[SIDE_H].races > 0,
          "no TLP was offered within 3 cycles of an own_consumed rise");
  endtask
  `include "gva_tb_formal_link_flap.svh"
  `include "gva_tb_formal_probe.svh"
  `include "gva_tb_formal_read_pass.svh"
  `include "gva_tb_formal_tx_falls.svh"

  initial begin
    test_name = "registers";
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("watchdog=%d", watchdog));
    $display("[0] %s: starting at %0d contexts, %0d tags, %0d hold buffers, %0d-byte records",
             test_name, CONTEXTS, TAGS, HOLD_BUFFERS, RECORD);
    reset_bridge();
    case (test_name)
      "registers": test_registers();
      "meta_segment": test_meta_segment();
      "sealed_read_middle_fail": test_sealed_read_middle_fail();
      "sealed_read_timeout_held": test_sealed_read_timeout_held();
      "own_credit_race": test_own_credit_race();
      "held_read_link_flap": test_held_read_link_flap();
      "held_completion_link_flap": test_held_completion_link_flap();
      "probe_pnum_wrap_read": test_probe_pnum_wrap_read();
      "probe_pnum_wrap_cpl": test_probe_pnum_wrap_cpl();
      "read_credit_pass": test_read_credit_pass();
      "tx_two_falls": test_tx_two_falls();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (100) @(posedge clk);
    for (int side = 0; side < 2; side++)
      if (tx_open[side] != null)
        check(0, $sformatf("side %0d TX took the sop beat of %s in cycle %0d and no eop beat after it",
                           side, tx_open[side].describe(), tx_open[side].sop_cycle));
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    if (failed > 0 || passed == 0) $fatal(1, "%s failed", test_name);
    $finish;
  end

  // The processes of the credit test come last, so that the processes above keep their random
  // seeds

  // TX credit check, bridge TLPs and own TLPs of each side's controller
  for (genvar side = 0; side < 2; side++) begin : g_race
    longint count;
    longint offer;
    bit last_valid;
    bit last_ready;
    int need[CREDIT_TYPES];
    gva_tb_tlp open;
    bit [127:0] beats[$];

    always @(posedge clk) begin
      string problem;
      if (!race_live) begin
        count = 0;
      end else if (!rst_n) begin
        race_link[side].restart();
        last_valid = 0;
        last_ready = 0;
        open = null;
      end else begin
        count++;
        race_link[side].sample(count, race_credit[side]);

        // Note the cycle in which TX first shows a sop beat
        if (tx_valid[side] === 1'b1 && !(last_valid && !last_ready) && tx_beat[side].sop)
          offer = count;

        // Check each TLP as its sop beat is taken, and give its credits back after its eop
        if (tx_valid[side] && tx_ready[side]) begin
          if (tx_beat[side].sop) begin
            gva_tb_tx_credit::need_of(tx_beat[side].data, need);
            open = new();
            open.header = tx_beat[side].data;
            open.unpack();
            open.offer_cycle = offer;
            open.sop_cycle = count;
            beats.delete();
            problem = race_link[side].check(offer, race_link[side].taken, need);
            check(problem == "", {problem, ": ", open.describe()});
            race_link[side].take(need);
          end else if (open != null) begin
            beats.push_back(tx_beat[side].data);
          end
          if (tx_beat[side].eop && open != null) begin
            if (tx_beat[side].nullify) begin
              race_link[side].untake(need);
              check(0, $sformatf("side %0d TX nullified %s", side, open.describe()));
            end else begin
              race_link[side].give_back(count, need);
              race_payload(open, beats);
              race_seen[side].push_back(open);
            end
            open = null;
          end
        end
        race_link[side].tick(count);
        last_valid = tx_valid[side];
        last_ready = tx_ready[side];
      end
    end

    // Commit own TLPs in the middle of the cycle, once TX shows that cycle's beat
    always @(negedge clk) begin
      int own_need[CREDIT_TYPES];
      int shown[CREDIT_TYPES];
      own_kind_e kind;
      if (race_live && rst_n && race_link[side].own_asked.size() > 0) begin
        foreach (shown[t]) shown[t] = 0;
        if (tx_valid[side] === 1'b1 && tx_beat[side].sop === 1'b1)
          gva_tb_tx_credit::need_of(tx_beat[side].data, shown);
        void'(race_link[side].try_asked(count + 1, shown));
      end else if (race_live && rst_n && $urandom_range(999) < race_link[side].own_pct) begin
        kind = race_link[side].pick_own(own_need);
        foreach (shown[t]) shown[t] = 0;
        if (tx_valid[side] === 1'b1 && tx_beat[side].sop === 1'b1)
          gva_tb_tx_credit::need_of(tx_beat[side].data, shown);
        void'(race_link[side].try_own(count + 1, kind, own_need, shown));
      end
      if (race_live) race_credit[side] = race_link[side].drive();
    end
  end

  // RX credits released by the bridge
  always @(posedge clk) begin
    if (race_rx_counting && rst_n) begin
      for (int side = 0; side < 2; side++) begin
        if (rx_credit[side].ph_valid) race_ph[side] += int'(rx_credit[side].ph_count);
        if (rx_credit[side].pd_valid) race_pd[side] += int'(rx_credit[side].pd_count);
        if (rx_credit[side].nph_valid) race_nph[side] += int'(rx_credit[side].nph_count);
      end
    end
  end

endmodule
