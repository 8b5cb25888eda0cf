// Sealed reads under link events, key changes, mixed traffic and load

localparam int FETCH_TAGS = 32;
localparam int FETCH_WAIT_LIMIT = 4000;
localparam int FETCH_LATENCY_LIMIT = 32;
localparam int FETCH_ROUND_TRIP = 533;
localparam real FETCH_GOAL_GBPS = 45.0;
localparam int FETCH_TOGETHER = 4;
localparam int FETCH_TOGETHER_ROUNDS = 8;
localparam bit [63:0] FETCH_COUNTER_BASE = 64'h0000_0001_0000_0000;

// Completion seen on E TX, with the cycles of its first beat and first data beat
class fetch_completion;
  gva_tb_tlp tlp;
  longint sop_cycle;
  longint data_cycle;
  longint eop_cycle;
  bit [7:0] bytes[$];
  bit last;
endclass

// Enclave request followed to its final completion
class fetch_track;
  gva_tb_tlp request;
  string label;
  int completions;
  int finals;
  int data_bytes;
  bit [2:0] final_status;
  longint first_data_cycle;
  longint last_data_cycle;
  longint final_cycle;
  longint final_eop_cycle;
  bit replaced;
  bit [7:0] data[$];
  bit [31:0] words[$];
endclass

// Read that the bridge sent to the host
class fetch_host_read;
  bit [63:0] address;
  int bytes;
  bit [7:0] tag;
  longint cycle;
  longint offer_cycle;
  bit metadata;
  bit released;
endclass

// Completion taken on H RX
class fetch_host_completion;
  bit [7:0] tag;
  longint eop_cycle;
  bit last;
endclass

bit fetch_watching;
fetch_track fetch_tracked[$];
fetch_completion fetch_enclave_completions[$];
fetch_host_read fetch_host_reads[$];
fetch_host_completion fetch_host_completions[$];

// Plaintext of every placed record, by enclave address, and counters of placed records
bit [7:0] fetch_plaintext[bit [63:0]];
bit [63:0] fetch_counter[SEAL_CONTEXTS];

// Monitor state
bit fetch_e_in_tlp;
gva_tb_tlp fetch_e_tlp;
fetch_completion fetch_e_cpl;
bit [127:0] fetch_e_beats[$];
bit fetch_h_in_cpl;
gva_tb_tlp fetch_h_tlp;
bit fetch_h_held;
longint fetch_h_offer_cycle;

function automatic bit fetch_is_metadata(bit [63:0] address);
  bit [63:0] mask = (64'h1 << METADATA_LOG2) - 1;
  return (address & ~mask) == (METADATA_HIGH_BASE & ~mask);
endfunction

// Byte count of a completion, where 0 stands for 4,096
function automatic int fetch_byte_count(gva_tb_tlp tlp);
  return (tlp.byte_count == 0) ? 4096 : int'(tlp.byte_count);
endfunction

// Bytes that one completion carries, from its length, lower address and byte count
function automatic int fetch_completion_bytes(gva_tb_tlp tlp);
  int count = tlp.length_dw() * 4 - int'(tlp.lower_addr[1:0]);
  if (!tlp.has_data()) return 0;
  if (count > int'(tlp.byte_count) && tlp.byte_count != 0) count = int'(tlp.byte_count);
  return count;
endfunction

// Attach a completion on E TX to the newest request with its tag that no later request replaced
function automatic void fetch_attach(fetch_completion cpl);
  fetch_track track = null;
  gva_tb_tlp tlp = cpl.tlp;
  for (int i = fetch_tracked.size() - 1; i >= 0 && track == null; i--)
  if (fetch_tracked[i].request.tag == tlp.tag && !fetch_tracked[i].replaced &&
      fetch_tracked[i].request.eop_cycle != 0 && fetch_tracked[i].request.eop_cycle < cpl.sop_cycle)
    track = fetch_tracked[i];
  if (track == null) return;
  track.completions++;
  if (tlp.status != 3'(CPL_SC)) begin
    track.finals++;
    track.final_status = tlp.status;
    track.final_cycle = cpl.sop_cycle;
    return;
  end
  if (track.data_bytes == 0 && cpl.bytes.size() > 0) track.first_data_cycle = cpl.data_cycle;
  if (cpl.bytes.size() > 0) track.last_data_cycle = cpl.data_cycle;
  track.data_bytes += cpl.bytes.size();
  foreach (cpl.bytes[i]) track.data.push_back(cpl.bytes[i]);
  foreach (tlp.payload[i]) track.words.push_back(tlp.payload[i]);
  if (cpl.last) begin
    track.finals++;
    track.final_status = tlp.status;
    track.final_cycle = cpl.sop_cycle;
    track.final_eop_cycle = cpl.eop_cycle;
  end
endfunction

// An enclave request taken on RX replaces every followed request that has its tag
function automatic void fetch_watch_enclave_rx(bit [127:0] header);
  gva_tb_tlp tlp = new();
  tlp.header = header;
  tlp.unpack();
  if (!tlp.is_np_request()) return;
  foreach (fetch_tracked[i])
  if (fetch_tracked[i].request.tag == tlp.tag && fetch_tracked[i].request.header != header)
    fetch_tracked[i].replaced = 1;
endfunction

// One beat taken on E TX
function automatic void fetch_watch_enclave_tx(gva_beat_t beat);
  if (beat.sop) begin
    fetch_e_tlp = new();
    fetch_e_tlp.header = beat.data;
    fetch_e_tlp.unpack();
    fetch_e_cpl = new();
    fetch_e_cpl.tlp = fetch_e_tlp;
    fetch_e_cpl.sop_cycle = cycle;
    fetch_e_cpl.data_cycle = 0;
    fetch_e_beats.delete();
    fetch_e_in_tlp = 1;
  end else if (fetch_e_in_tlp) begin
    if (fetch_e_beats.size() == 0) fetch_e_cpl.data_cycle = cycle;
    fetch_e_beats.push_back(beat.data);
  end
  if (!beat.eop || !fetch_e_in_tlp) return;
  fetch_e_in_tlp = 0;
  fetch_e_cpl.eop_cycle = cycle;
  if (beat.nullify || fetch_e_tlp.classify() != TLP_CPL ||
      fetch_e_tlp.requester_id != PARTNER_ID[SIDE_E])
    return;
  begin
    int first = int'(fetch_e_tlp.lower_addr[3:0]);
    int count = fetch_completion_bytes(fetch_e_tlp);
    int lane = int'(fetch_e_tlp.lower_addr[3:2]);
    for (int b = 0; b < fetch_e_beats.size(); b++)
    for (int l = 0; l < 4; l++)
    if (b > 0 || l >= lane) fetch_e_tlp.payload.push_back(fetch_e_beats[b][32*l+:32]);
    for (int k = 0; k < count; k++) begin
      int position = first + k;
      if (position / 16 < fetch_e_beats.size())
        fetch_e_cpl.bytes.push_back(fetch_e_beats[position/16][8*(position%16)+:8]);
    end
    fetch_e_cpl.last = fetch_e_tlp.status == 3'(CPL_SC) && fetch_byte_count(fetch_e_tlp) <= count;
  end
  fetch_enclave_completions.push_back(fetch_e_cpl);
  fetch_attach(fetch_e_cpl);
endfunction

// A first beat taken on H TX: keep the reads
function automatic void fetch_watch_host_tx(bit [127:0] header);
  gva_tb_tlp tlp = new();
  fetch_host_read read;
  tlp.header = header;
  tlp.unpack();
  if (tlp.classify() != TLP_MRD) return;
  read = new();
  read.address = tlp.address;
  read.bytes = tlp.length_dw() * 4;
  read.tag = tlp.tag;
  read.cycle = cycle;
  read.offer_cycle = fetch_h_offer_cycle;
  read.metadata = fetch_is_metadata(tlp.address);
  fetch_host_reads.push_back(read);
endfunction

// One beat taken on H RX: keep the last beat of each completion
function automatic void fetch_watch_host_rx(gva_beat_t beat);
  fetch_host_completion cpl;
  if (beat.sop) begin
    fetch_h_tlp = new();
    fetch_h_tlp.header = beat.data;
    fetch_h_tlp.unpack();
    fetch_h_in_cpl = fetch_h_tlp.classify() == TLP_CPL;
  end
  if (!beat.eop || !fetch_h_in_cpl) return;
  cpl = new();
  cpl.tag = fetch_h_tlp.tag;
  cpl.eop_cycle = cycle;
  cpl.last = fetch_h_tlp.status != 3'(CPL_SC) ||
      fetch_byte_count(fetch_h_tlp) <= fetch_completion_bytes(fetch_h_tlp);
  fetch_host_completions.push_back(cpl);
  fetch_h_in_cpl = 0;
endfunction

function void fetch_sample();
  if (!rst_n || !fetch_watching) begin
    fetch_e_in_tlp = 0;
    fetch_h_in_cpl = 0;
    fetch_h_held = 0;
  end else begin
    // A beat on H TX stays offered from its first offer until it is taken
    if (brg_hctl_tx_valid === 1'b1 && !fetch_h_held) fetch_h_offer_cycle = cycle;
    fetch_h_held = brg_hctl_tx_valid === 1'b1 && hctl_brg_tx_ready !== 1'b1;
    if (ectl_brg_rx_valid === 1'b1 && brg_ectl_rx_ready === 1'b1 && ectl_brg_rx_beat.sop)
      fetch_watch_enclave_rx(ectl_brg_rx_beat.data);
    if (brg_ectl_tx_valid === 1'b1 && ectl_brg_tx_ready === 1'b1)
      fetch_watch_enclave_tx(brg_ectl_tx_beat);
    if (brg_hctl_tx_valid === 1'b1 && hctl_brg_tx_ready === 1'b1 && brg_hctl_tx_beat.sop &&
        !brg_hctl_tx_beat.nullify)
      fetch_watch_host_tx(brg_hctl_tx_beat.data);
    if (hctl_brg_rx_valid === 1'b1 && brg_hctl_rx_ready === 1'b1) fetch_watch_host_rx(hctl_brg_rx_beat);
  end
endfunction

// Start the monitors and forget what earlier steps saw
task automatic fetch_clear();
  fetch_watching = 1;
  fetch_tracked.delete();
  fetch_enclave_completions.delete();
  fetch_host_reads.delete();
  fetch_host_completions.delete();
endtask

// Enclave address of a byte of a record, and host addresses of its data and metadata
function automatic bit [63:0] fetch_record_index(int c, int r);
  return ((64'(sealed_segment(c)) << SEGMENT_LOG2) | 64'(r * 256)) >> 8;
endfunction

function automatic bit [63:0] fetch_host_address(int c, int r);
  bit [63:0] segment_mask = (64'h1 << SEGMENT_LOG2) - 1;
  return (segment_base(SIDE_E, sealed_segment(c)) & ~segment_mask) | 64'(r * 256);
endfunction

function automatic bit [63:0] fetch_metadata_address(int c, int r);
  bit [63:0] mask = (64'h1 << METADATA_LOG2) - 1;
  return (METADATA_HIGH_BASE & ~mask) | ((64'd32 * fetch_record_index(c, r)) & mask);
endfunction

// Seal a record of context c with a slot's key and an epoch, and place it in host memory
function automatic void fetch_place(int c, int r, int slot, bit [31:0] epoch);
  logic [7:0] plaintext[SR_RECORD_BYTES];
  gva_tb_sealed_record record;
  for (int i = 0; i < SR_RECORD_BYTES; i++) plaintext[i] = 8'($urandom());
  record = env.model.sealed_read.seal_record(c, fetch_record_index(c, r), plaintext,
                                             context_key[c][slot], env.model.seal.ctx[c].salt_send,
                                             FETCH_COUNTER_BASE + fetch_counter[c], epoch);
  fetch_counter[c]++;
  env.model.sealed_read.place(record);
  env.scoreboard.check(record.data_address == fetch_host_address(c, r) &&
                           record.metadata_address == fetch_metadata_address(c, r), $sformatf(
                       "testbench: context %0d record %0d placed at %h and %h, expected %h and %h",
                       c,
                       r,
                       record.data_address,
                       record.metadata_address,
                       fetch_host_address(c, r),
                       fetch_metadata_address(c, r)
                       ));
  for (int i = 0; i < SR_RECORD_BYTES; i++) fetch_plaintext[record_address(c, r, i)] = plaintext[i];
endfunction

function automatic void fetch_place_range(int c, int first, int count, int slot, bit [31:0] epoch);
  for (int r = first; r < first + count; r++) fetch_place(c, r, slot, epoch);
endfunction

// Follow an enclave request and send it
task automatic fetch_send(gva_tb_tlp tlp, string label, output fetch_track track);
  track = new();
  track.request = tlp;
  track.label = label;
  fetch_tracked.push_back(track);
  send(SIDE_E, tlp);
endtask

// Sealed read of bytes from a record offset of context c
task automatic fetch_read(int c, int r, int offset, int bytes, output fetch_track track);
  int dwords = (bytes + 3) / 4;
  gva_tb_tlp tlp = new_request(SIDE_E, FMT_TYPE_MRD32, 4, record_address(c, r, offset), dwords,
                               4'hF, (dwords > 1) ? 4'hF : 4'h0);
  fetch_send(tlp, $sformatf("sealed read of context %0d record %0d +%0d, %0d bytes", c, r, offset,
                            bytes), track);
endtask

// Plain read of bytes through direct window 0
task automatic fetch_plain_read(bit [63:0] offset, int bytes, output fetch_track track);
  gva_tb_tlp tlp = new_request(SIDE_E, FMT_TYPE_MRD32, 1, window_address(1, offset), bytes / 4,
                               4'hF, 4'hF);
  fetch_send(tlp, $sformatf("plain read at %h, %0d bytes", offset, bytes), track);
endtask

// Register of side E read through the monitor, which returns its value
task automatic fetch_register(bit [13:0] offset, output bit [31:0] value);
  fetch_track track;
  int waited = 0;
  gva_tb_tlp tlp = new_request(
      SIDE_E, FMT_TYPE_MRD32, 0, BAR0_BASE[SIDE_E] | 64'(offset), 1, 4'hF, 4'h0
  );
  fetch_send(tlp, $sformatf("register %04h", offset), track);
  while (track.finals == 0 && waited < READ_BACK_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  value = (track.words.size() > 0) ? track.words[0] : 32'hDEAD_DEAD;
  env.scoreboard.check(track.finals == 1 && track.final_status == 3'(CPL_SC), $sformatf(
                       "register %04h of side E not read", offset));
endtask

// Wait for the final completion of a request
task automatic fetch_wait_final(fetch_track track, int limit = 20000);
  int waited = 0;
  while (track.finals == 0 && waited < limit) begin
    @(posedge clk);
    waited++;
  end
endtask

// The model's sealed read for a followed request
function automatic gva_tb_sr_request fetch_model_request(fetch_track track);
  foreach (env.model.sealed_read.requests[i])
  if (env.model.sealed_read.requests[i].request == track.request)
    return env.model.sealed_read.requests[i];
  env.scoreboard.check(0, $sformatf("testbench: the model holds no sealed read for %s", track.label));
  return null;
endfunction

// A record whose key state changed after the request fails its tag check
function automatic void fetch_model_fail(fetch_track track, int record, event_e event_id);
  gva_tb_sr_request sr = fetch_model_request(track);
  if (sr != null) env.model.sealed_read.fail(sr, record, event_id);
endfunction

// A zeroize before a record's data read leaves its key lookup at the data read with no valid slot
function automatic void fetch_model_no_key(fetch_track track, int record);
  gva_tb_sr_request sr = fetch_model_request(track);
  if (sr == null) return;
  sr.records[record].slot = -1;
  env.model.sealed_read.fail(sr, record, EVENT_TAG_FAIL);
endfunction

// A read whose host read is held past the completion timeout ends with one Completer Abort, and
// its late completions match nothing
function automatic void fetch_model_timeout(fetch_track track);
  gva_tb_sr_request sr = fetch_model_request(track);
  if (sr == null) return;
  env.model.sealed_read.fail(sr, 0, EVENT_CPL_TIMEOUT);
  foreach (sr.host_reads[k]) begin
    if (!sr.host_reads[k].issued || sr.host_reads[k].finished) continue;
    sr.host_reads[k].finished = 1;
    env.model.sealed_read.release_tag(sr.host_reads[k]);
  end
endfunction

// Reads seen on H TX since an index, of one kind, for one address range
function automatic int fetch_find_read(int since, bit metadata, bit [63:0] low, bit [63:0] high);
  for (int i = since; i < fetch_host_reads.size(); i++)
  if (fetch_host_reads[i].metadata == metadata && fetch_host_reads[i].address >= low &&
      fetch_host_reads[i].address < high)
    return i;
  return -1;
endfunction

// Wait for the host read of a record's metadata or data, and return its index in the list
task automatic fetch_wait_read(int since, bit metadata, int c, int r, output int index,
                               input int limit = FETCH_WAIT_LIMIT);
  bit [63:0] low;
  bit [63:0] high;
  int waited = 0;
  if (metadata) begin
    // A group read starts at the first record of the request in its group
    low  = fetch_metadata_address(c, r) & ~64'hFF;
    high = fetch_metadata_address(c, r) + 64'd32;
  end else begin
    low  = fetch_host_address(c, r);
    high = low + 64'd256;
  end
  index = fetch_find_read(since, metadata, low, high);
  while (index < 0 && waited < limit) begin
    @(posedge clk);
    waited++;
    index = fetch_find_read(since, metadata, low, high);
  end
  env.scoreboard.check(index >= 0, $sformatf("no %s read of context %0d record %0d on H TX",
                                             metadata ? "metadata" : "data", c, r));
endtask

// Wait for the host read of a plain read at a direct window 0 offset
task automatic fetch_wait_plain(int since, bit [63:0] offset, int limit, output int index);
  bit [63:0] base = 64'h0000_0000_4001_2345 & ~((64'h1 << DIRECT0_LOG2) - 1);
  bit [63:0] address = base | offset;
  int waited = 0;
  index = fetch_find_read(since, 0, address, address + 64'd4);
  while (index < 0 && waited < limit) begin
    @(posedge clk);
    waited++;
    index = fetch_find_read(since, 0, address, address + 64'd4);
  end
endtask

// Send the held completions of one host read ahead of the rest, and wait until H RX took them
task automatic fetch_release(int index, int bytes = 4096);
  int waited = 0;
  if (index < 0) return;
  fetch_host_reads[index].released = 1;
  void'(env.release_held(SIDE_H, fetch_host_reads[index].tag, bytes));
  while ((env.cfg[SIDE_H].completions.size() > 0 || env.rx_busy[SIDE_H] != 0) &&
         waited < FETCH_WAIT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
endtask

// Metadata and then data of a one-record read, with the data left held
task automatic fetch_to_data(int since, int c, int r, output int data_index);
  int meta_index;
  fetch_wait_read(since, 1, c, r, meta_index);
  fetch_release(meta_index);
  fetch_wait_read(since, 0, c, r, data_index);
endtask

// Send every held completion and wait until H RX took them
task automatic fetch_release_all();
  int waited = 0;
  while (env.cfg[SIDE_H].held.size() > 0) begin
    gva_tb_tlp cpl = env.cfg[SIDE_H].held[0];
    void'(env.release_held(SIDE_H, cpl.tag, 1 << 20));
  end
  foreach (fetch_host_reads[i]) fetch_host_reads[i].released = 1;
  while ((env.cfg[SIDE_H].completions.size() > 0 || env.rx_busy[SIDE_H] != 0) &&
         waited < FETCH_WAIT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
endtask

// Exactly one final completion with the expected status, and the bytes that passed
function automatic void fetch_expect(fetch_track track, bit abort, int pass_bytes = -1);
  int bytes = (pass_bytes >= 0) ? pass_bytes : track.request.request_bytes();
  if (abort) bytes = (pass_bytes >= 0) ? pass_bytes : 0;
  env.scoreboard.check(track.finals == 1, $sformatf("%s: %0d final completions, expected one",
                                                    track.label, track.finals));
  env.scoreboard.check(
      track.final_status == (abort ? 3'(CPL_CA) : 3'(CPL_SC)), $sformatf(
      "%s: final status %0d, expected %s", track.label, track.final_status, abort ? "CA" : "SC"));
  env.scoreboard.check(track.data_bytes == bytes, $sformatf(
                       "%s: %0d bytes of data completions, expected %0d",
                       track.label,
                       track.data_bytes,
                       bytes
                       ));
  fetch_check_plaintext(track);
endfunction

// Data of a sealed read against the plaintext of its placed records
function automatic void fetch_check_plaintext(fetch_track track);
  bit [63:0] start = track.request.address + 64'(track.request.first_byte_offset());
  if (track.request.bar != 4) return;
  foreach (track.data[i]) begin
    bit [63:0] address = start + 64'(i);
    if (!fetch_plaintext.exists(address) || fetch_plaintext[address] != track.data[i]) begin
      env.scoreboard.check(0, $sformatf("%s: byte at %h is %02h, plaintext %02h", track.label,
                                        address, track.data[i],
                                        fetch_plaintext.exists(address) ? fetch_plaintext[address] : 8'h00
                                        ));
      return;
    end
  end
endfunction

// Last completion beat of a data read on H RX, or 0
function automatic longint fetch_last_beat(int index);
  longint last = 0;
  if (index < 0) return 0;
  foreach (fetch_host_completions[i])
  if (fetch_host_completions[i].tag == fetch_host_reads[index].tag &&
      fetch_host_completions[i].eop_cycle > fetch_host_reads[index].cycle &&
      fetch_host_completions[i].last && last == 0)
    last = fetch_host_completions[i].eop_cycle;
  return last;
endfunction

// Host reads not yet answered, and whether their tag indices are distinct
function automatic int fetch_unreleased(int since, output bit distinct);
  bit [31:0] seen = '0;
  int count = 0;
  distinct = 1;
  for (int i = since; i < fetch_host_reads.size(); i++) begin
    if (fetch_host_reads[i].released) continue;
    count++;
    if (seen[fetch_host_reads[i].tag[4:0]]) distinct = 0;
    seen[fetch_host_reads[i].tag[4:0]] = 1;
  end
  return count;
endfunction

task automatic fetch_setup();
  sealed_setup();
  set_sizes(SIDE_E, SIZE_512, SIZE_4096);
  fetch_clear();
endtask

// Link down with every outbound tag in use, and completion timeouts
task automatic test_sealed_read_link();
  fetch_track whole;
  fetch_track single;
  fetch_track partial;
  fetch_track pair;
  fetch_track plain[$];
  fetch_track queued[$];
  fetch_track after[$];
  fetch_track track;
  int index;
  int since;
  int seen_reads;
  bit stalled;
  int outstanding;
  int meta_released;
  bit distinct;
  longint down_cycle;
  bit [31:0] unexpected_before;
  bit [31:0] unexpected_after;
  bit [31:0] timeouts_before[2];
  bit [31:0] timeouts_after[2];
  int released_completions;
  fetch_setup();
  set_noise(10, 80, 100);
  fetch_place_range(0, 0, 16, 0, 0);
  for (int c = 1; c < 6; c++) fetch_place_range(c, 0, 2, 0, 0);

  progress("sealed reads before the link event");
  fetch_read(1, 0, 0, 256, track);
  after.push_back(track);
  fetch_read(2, 1, 64, 64, track);
  after.push_back(track);
  wait_idle();
  foreach (after[i]) fetch_expect(after[i], 0);
  after.delete();

  // A 4 KiB sealed read whose first eight records return
  progress("4 KiB sealed read, half of its records returned");
  env.cfg[SIDE_H].hold_completions = 1;
  since = fetch_host_reads.size();
  fetch_read(0, 0, 0, 4096, whole);
  fetch_wait_read(since, 1, 0, 0, index);
  fetch_release(index);
  for (int r = 0; r < 8; r++) begin
    fetch_wait_read(since, 0, 0, r, index);
    fetch_release(index);
  end
  for (int i = 0; i < FETCH_WAIT_LIMIT && whole.data_bytes < 2048; i++) @(posedge clk);
  env.scoreboard.check(whole.data_bytes == 2048 && whole.finals == 0, $sformatf(
                       "4 KiB sealed read delivered %0d bytes before the link event, expected 2048",
                       whole.data_bytes));

  // The second group's metadata, so that the other half's data reads wait at the host and the
  // read leaves the head of the NP queue
  fetch_wait_read(since, 1, 0, 8, index);
  fetch_release(index);
  fetch_wait_read(since, 0, 0, 15, index);

  // A sealed read waiting for its data
  progress("sealed read waiting for its data, plain reads until the tags run out");
  fetch_read(1, 0, 0, 256, single);
  fetch_to_data(since, 1, 0, index);

  // Plain reads of one sub-request each, until one finds no tag
  stalled = 0;
  while (!stalled && plain.size() < 2 * FETCH_TAGS) begin
    bit [63:0] offset = 64'h6_0000 + 64'(plain.size() * 512);
    fetch_plain_read(offset, 256, track);
    plain.push_back(track);
    fetch_wait_plain(since, offset, 400, index);
    stalled = index < 0;
  end
  env.scoreboard.check(stalled, $sformatf("%0d plain reads all reached the host", plain.size()));

  // Two plain reads complete, one tag goes to the waiting plain read and one stays free
  fetch_wait_plain(since, 64'h6_0000, 1, index);
  fetch_release(index);
  fetch_wait_plain(since, 64'h6_0200, 1, index);
  fetch_release(index);
  fetch_wait_final(plain[0]);
  fetch_wait_final(plain[1]);
  fetch_wait_plain(since, 64'h6_0000 + 64'((plain.size() - 1) * 512), FETCH_WAIT_LIMIT, index);
  env.scoreboard.check(index >= 0, "the waiting plain read found no tag after two reads completed");

  // A sealed read whose metadata the host keeps takes the last tag, and later reads wait behind it
  progress("sealed read waiting for its metadata takes the last tag");
  fetch_read(2, 0, 64, 64, partial);
  fetch_wait_read(since, 1, 2, 0, index);
  fetch_read(3, 0, 0, 512, pair);
  fetch_plain_read(64'h7_0000, 256, track);
  queued.push_back(track);
  fetch_plain_read(64'h7_0400, 512, track);
  queued.push_back(track);
  seen_reads = fetch_host_reads.size();
  wait_cycles(1000);
  env.scoreboard.check(fetch_host_reads.size() == seen_reads, $sformatf(
                       "%0d reads left on H TX with every tag in use",
                       fetch_host_reads.size() - seen_reads));
  outstanding = fetch_unreleased(since, distinct);
  meta_released = 0;
  for (int i = since; i < fetch_host_reads.size(); i++)
  if (fetch_host_reads[i].metadata && fetch_host_reads[i].released) meta_released++;
  progress($sformatf("%0d host reads unanswered, %0d answered metadata reads, %0d plain reads",
                     outstanding, meta_released, plain.size()));
  env.scoreboard.check(distinct, "two unanswered host reads share a tag index");
  env.scoreboard.check(outstanding <= FETCH_TAGS && outstanding + meta_released >= FETCH_TAGS,
                       $sformatf(
                       "%0d unanswered host reads and %0d answered metadata reads, expected all %0d tags in use",
                       outstanding,
                       meta_released,
                       FETCH_TAGS
                       ));

  // Host link down
  progress("host link down with every tag in use");
  env.cfg[SIDE_H].requests.delete();
  while (env.rx_busy[SIDE_H] != 0) @(posedge clk);
  down_cycle = cycle;
  env.set_link(SIDE_H, 0);
  wait_idle(40000);
  fetch_expect(whole, 1, 2048);
  fetch_expect(single, 1);
  fetch_expect(partial, 1);
  fetch_expect(pair, 1);
  foreach (plain[i]) fetch_expect(plain[i], i >= 2);
  foreach (queued[i]) fetch_expect(queued[i], 1);
  foreach (fetch_tracked[i])
  if (fetch_tracked[i].request.bar != 0 && fetch_tracked[i].last_data_cycle > down_cycle)
    env.scoreboard.check(0, $sformatf("%s: data left after the host link went down",
                                      fetch_tracked[i].label));
  for (int i = since; i < fetch_host_reads.size(); i++)
  env.scoreboard.check(
      fetch_host_reads[i].offer_cycle <= env.cfg[SIDE_H].port_fall_cycle + 1, $sformatf(
      "read of %h offered on H TX %0d cycles after the host link fell",
      fetch_host_reads[i].address,
      fetch_host_reads[i].offer_cycle - env.cfg[SIDE_H].port_fall_cycle
      ));
  reg_read(SIDE_E, REG_LINK_STATUS);
  wait_idle();

  // Link up, and sealed reads work again
  progress("host link up");
  env.cfg[SIDE_H].hold_completions = 0;
  env.set_link(SIDE_H, 1);
  wait_cycles(50);
  plain.delete();
  fetch_read(0, 0, 0, 4096, track);
  after.push_back(track);
  fetch_read(1, 0, 0, 256, track);
  after.push_back(track);
  fetch_read(3, 0, 128, 384, track);
  after.push_back(track);
  wait_idle(40000);
  foreach (after[i]) fetch_expect(after[i], 0);
  after.delete();

  // Completion timeout of a metadata read and of a data read
  progress("completion timeout of a metadata read");
  fetch_register(peer_counter_reg(EVENT_UNEXPECTED_CPL), unexpected_before);
  fetch_register(counter_reg(EVENT_CPL_TIMEOUT), timeouts_before[SIDE_E]);
  fetch_register(peer_counter_reg(EVENT_CPL_TIMEOUT), timeouts_before[SIDE_H]);
  reg_write(SIDE_E, REG_TIME_BASE, 32'd2);
  reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'd50);
  read_back();
  wait_idle();
  env.cfg[SIDE_H].hold_completions = 1;
  released_completions = 0;
  since = fetch_host_reads.size();
  fetch_read(4, 0, 0, 256, single);
  fetch_wait_read(since, 1, 4, 0, index);
  wait_cycles(2);
  fetch_model_timeout(single);
  fetch_wait_final(single, 4000);
  fetch_expect(single, 1);
  released_completions += env.cfg[SIDE_H].held.size();
  fetch_release(index);

  progress("completion timeout of a data read");
  since = fetch_host_reads.size();
  fetch_read(5, 1, 0, 256, single);
  fetch_to_data(since, 5, 1, index);
  wait_cycles(2);
  fetch_model_timeout(single);
  fetch_wait_final(single, 4000);
  fetch_expect(single, 1);
  released_completions += env.cfg[SIDE_H].held.size();
  fetch_release(index);
  wait_cycles(200);
  env.cfg[SIDE_H].hold_completions = 0;
  reg_write(SIDE_E, REG_TIME_BASE, 32'd533);
  reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'd50000);
  read_back();
  wait_idle();
  fetch_register(peer_counter_reg(EVENT_UNEXPECTED_CPL), unexpected_after);
  fetch_register(counter_reg(EVENT_CPL_TIMEOUT), timeouts_after[SIDE_E]);
  fetch_register(peer_counter_reg(EVENT_CPL_TIMEOUT), timeouts_after[SIDE_H]);
  progress($sformatf("%0d late completions sent, side H counted %0d unexpected", released_completions,
                     unexpected_after - unexpected_before));
  env.scoreboard.check(unexpected_after - unexpected_before == 32'(released_completions), $sformatf(
                       "side H counted %0d unexpected completions for %0d late ones",
                       unexpected_after - unexpected_before,
                       released_completions
                       ));
  env.scoreboard.check(
      (timeouts_after[SIDE_E] - timeouts_before[SIDE_E]) +
      (timeouts_after[SIDE_H] - timeouts_before[SIDE_H]) == 2, $sformatf(
      "%0d and %0d completion timeouts counted on sides E and H, expected two in all",
      timeouts_after[SIDE_E] - timeouts_before[SIDE_E],
      timeouts_after[SIDE_H] - timeouts_before[SIDE_H]
      ));

  progress("sealed reads after the timeouts");
  fetch_read(4, 0, 0, 256, track);
  after.push_back(track);
  fetch_read(5, 0, 0, 512, track);
  after.push_back(track);
  wait_idle();
  foreach (after[i]) fetch_expect(after[i], 0);
  read_seal_state();
endtask

// Refused key write while a record is verified, zeroize and rollover during sealed reads
task automatic test_sealed_read_keys();
  fetch_track track;
  fetch_track passes[$];
  int c = 6;
  int index;
  int since;
  bit [31:0] value;
  bit [31:0] tag_fails_before;
  bit [31:0] tag_fails_after;
  logic [255:0] key;
  fetch_setup();
  set_noise(10, 80, 100);
  fetch_register(counter_reg(EVENT_TAG_FAIL), tag_fails_before);

  // Slot 0 held by a record whose data the host keeps back
  progress("key write refused while a sealed read's record holds its slot");
  fetch_place_range(c, 0, 4, 0, 0);
  reg_write(SIDE_E, SEAL_GRACE, 32'd3);
  load_key(c, 1);
  read_back();
  env.cfg[SIDE_H].hold_completions = 1;
  since = fetch_host_reads.size();
  fetch_read(c, 0, 0, 256, track);
  fetch_to_data(since, c, 0, index);
  wait_cycles(SR_CHECK_MARGIN + 20);
  fetch_register(ctx_key_reg(c, CTX_HOLDS), value);
  env.scoreboard.check(value[5:0] != 0, $sformatf(
                       "CTX_HOLDS of context %0d is %08h while its slot 0 verifies a record", c,
                       value));

  // Move to slot 1 and let the grace period end, so that only the hold refuses. The wait covers
  // 1.5 times the grace period plus 2 us, the latest end that the models accept.
  reg_write(SIDE_E, ctx_key_reg(c, CTX_CONTROL), 32'h1);
  read_back();
  wait_cycles(3 * 533 * 3 / 2 + 2 * 533 + 1000);
  reg_write(SIDE_E, KEY_REFUSAL, 32'h8000_0000);
  reg_write(SIDE_E, SEAL_EVENT, 32'h1);
  read_back();
  key = random_key();
  key_write(c, 0, key);
  wait_key_ready();
  fetch_register(KEY_REFUSAL, value);
  env.scoreboard.check(value[31] && value[19:16] == 4'(c) && value[8] == 1'b0 && value[1:0] == 2'd3,
                       $sformatf("KEY_REFUSAL %08h, expected context %0d slot 0 reason 3", value, c
                       ));
  fetch_register(ctx_key_reg(c, CTX_HOLDS), value);
  env.scoreboard.check(value[5:0] != 0, $sformatf(
                       "CTX_HOLDS of context %0d is %08h at the refused key write", c, value));
  reg_read(SIDE_E, SEAL_EVENT);
  reg_read(SIDE_E, ctx_key_reg(c, CTX_KEY_STATUS));

  // The record passes, because its key was looked up when its data read was issued
  fetch_release(index);
  fetch_wait_final(track);
  fetch_expect(track, 0);
  wait_cycles(SR_CHECK_MARGIN + 20);
  fetch_register(ctx_key_reg(c, CTX_HOLDS), value);
  env.scoreboard.check(value[5:0] == 0, $sformatf(
                       "CTX_HOLDS of context %0d is %08h after its sealed read ended", c, value));
  reg_write(SIDE_E, KEY_REFUSAL, 32'h8000_0000);
  read_back();
  progress("key write to the slot after the read has finished");
  load_key(c, 0);
  fetch_register(KEY_REFUSAL, value);
  env.scoreboard.check(!value[31], $sformatf("key write after the read refused: KEY_REFUSAL %08h",
                                             value));
  reg_read(SIDE_E, ctx_key_reg(c, CTX_KEY_STATUS));
  reg_read(SIDE_E, ctx_seal_reg(c, CTX_TAG_FAIL_COUNT));
  reg_read(SIDE_E, ctx_seal_reg(c, CTX_QUARANTINE_FAILS));
  wait_idle();

  // Zeroize while the data of a read is held, while its metadata is held, and mid-record
  c = 7;
  fetch_place_range(c, 0, 8, 0, 0);
  env.cfg[SIDE_H].rcb = 64;
  progress("zeroize while a sealed read's data is held");
  since = fetch_host_reads.size();
  fetch_read(c, 0, 0, 256, track);
  fetch_to_data(since, c, 0, index);
  key_zeroize(c);
  wait_key_ready();
  fetch_model_fail(track, 0, EVENT_TAG_FAIL);
  fetch_release(index);
  fetch_wait_final(track);
  fetch_expect(track, 1);
  fetch_rekey(c, 0);

  progress("zeroize while a sealed read's metadata is held");
  since = fetch_host_reads.size();
  fetch_read(c, 1, 0, 256, track);
  fetch_wait_read(since, 1, c, 1, index);
  key_zeroize(c);
  wait_key_ready();
  fetch_model_no_key(track, 0);
  fetch_release(index);
  wait_cycles(300);
  fetch_release_all();
  fetch_wait_final(track);
  fetch_expect(track, 1);
  fetch_rekey(c, 0);

  progress("zeroize between two completions of a record");
  since = fetch_host_reads.size();
  fetch_read(c, 2, 0, 256, track);
  fetch_to_data(since, c, 2, index);
  fetch_release(index, 128);
  key_zeroize(c);
  wait_key_ready();
  fetch_model_fail(track, 0, EVENT_TAG_FAIL);
  fetch_release(index);
  fetch_wait_final(track);
  fetch_expect(track, 1);
  fetch_rekey(c, 0);

  progress("sealed reads pass after the key is loaded again");
  env.cfg[SIDE_H].hold_completions = 0;
  fetch_read(c, 3, 0, 256, track);
  passes.push_back(track);
  fetch_read(c, 4, 0, 1024, track);
  passes.push_back(track);
  wait_idle();
  foreach (passes[i]) fetch_expect(passes[i], 0);
  passes.delete();
  reg_read(SIDE_E, ctx_seal_reg(c, CTX_TAG_FAIL_COUNT));
  reg_read(SIDE_E, ctx_seal_reg(c, CTX_QUARANTINE_FAILS));

  // Rollover: reads of both epochs pass during grace, the previous one fails after it
  c = 8;
  progress("rollover with sealed reads under both epochs");
  fetch_place_range(c, 0, 2, 0, 0);
  reg_write(SIDE_E, SEAL_GRACE, 32'd20);
  load_key(c, 1);
  reg_write(SIDE_E, ctx_key_reg(c, CTX_CONTROL), 32'h1);
  read_back();
  reg_read(SIDE_E, ctx_key_reg(c, CTX_EPOCH));
  reg_read(SIDE_E, ctx_key_reg(c, CTX_KEY_STATUS));
  fetch_place_range(c, 2, 2, 1, 1);
  fetch_read(c, 0, 0, 256, track);
  passes.push_back(track);
  fetch_read(c, 2, 0, 256, track);
  passes.push_back(track);
  fetch_read(c, 0, 0, 1024, track);
  passes.push_back(track);
  fetch_read(c, 1, 32, 320, track);
  passes.push_back(track);
  wait_idle();
  foreach (passes[i]) fetch_expect(passes[i], 0);
  passes.delete();

  progress("previous epoch after the grace period");
  wait_cycles(20 * 533 * 3 / 2 + 2 * 533 + 1000);
  fetch_read(c, 1, 0, 256, track);
  fetch_wait_final(track);
  fetch_expect(track, 1);
  fetch_read(c, 3, 0, 256, track);
  fetch_wait_final(track);
  fetch_expect(track, 0);
  wait_idle();
  fetch_register(ctx_seal_reg(c, CTX_TAG_FAIL_COUNT), value);
  env.scoreboard.check(value == 1, $sformatf(
                       "CTX_TAG_FAIL_COUNT of context %0d is %0d, expected one", c, value));
  fetch_register(ctx_seal_reg(c, CTX_QUARANTINE_FAILS), value);
  env.scoreboard.check(value == 1, $sformatf(
                       "CTX_QUARANTINE_FAILS of context %0d is %0d, expected one", c, value));

  // Tag failures of side E: three zeroizes and one past grace
  fetch_register(counter_reg(EVENT_TAG_FAIL), tag_fails_after);
  env.scoreboard.check(tag_fails_after - tag_fails_before == 4, $sformatf(
                       "side E counted %0d tag failures, expected 4",
                       tag_fails_after - tag_fails_before));
  read_seal_state();
endtask

// Load a context's slot again with the key that its placed records use
task automatic fetch_rekey(int c, int slot);
  wait_cycles(SR_CHECK_MARGIN + 20);
  key_write(c, slot, context_key[c][slot]);
  wait_key_ready();
  read_back();
endtask

// A sealed read whose two completions have an inbound record and plain writes between them
task automatic test_sealed_read_mix();
  fetch_track track;
  fetch_track other;
  int segment = 52;
  int inbound_context = 10;
  int index;
  int other_index;
  int since;
  fetch_setup();
  set_noise(10, 80, 100);
  set_segment(SIDE_H, segment, {4'(inbound_context), 8'h0F}, segment_base(SIDE_H, segment));
  for (int c = 9; c < 11; c++) fetch_place_range(c, 0, 8, 0, 0);
  env.cfg[SIDE_H].rcb = 128;
  env.cfg[SIDE_H].hold_completions = 1;
  for (int round = 0; round < 6; round++) begin
    int c = (round % 2 == 0) ? 9 : inbound_context;
    progress($sformatf("round %0d: sealed read of context %0d around an inbound record of context %0d",
                       round, c, inbound_context));
    since = fetch_host_reads.size();
    fetch_read(c, round, 0, 256, track);
    fetch_to_data(since, c, round, index);

    // A second sealed read interleaved with the first in the later rounds
    other_index = -1;
    if (round >= 4) begin
      since = fetch_host_reads.size();
      fetch_read(9 + (round % 2), 7, 0, 256, other);
      fetch_to_data(since, 9 + (round % 2), 7, other_index);
      fetch_release(other_index, 128);
    end
    fetch_release(index, 128);

    // Inbound record and plain posted writes from the host
    inbound_record(inbound_context, segment, round, 0, 64'(100 + round),
                   env.model.seal.ctx[inbound_context].epoch);
    for (int i = 0; i < 3; i++)
    write_dw(SIDE_H, 1, window_address(1, 64'h3_0000 + 64'(round * 1024 + i * 256)), 64, 4'hF,
             4'hF);
    for (int i = 0; i < FETCH_WAIT_LIMIT && (env.cfg[SIDE_H].requests.size() > 0 ||
                                             env.rx_busy[SIDE_H] != 0); i++)
    @(posedge clk);
    wait_cycles(round * 20);

    // Second completions
    fetch_release(index);
    if (other_index >= 0) fetch_release(other_index);
    fetch_wait_final(track);
    if (other_index >= 0) fetch_wait_final(other);
    wait_idle();
    fetch_expect(track, 0);
    if (other_index >= 0) fetch_expect(other, 0);
    env.scoreboard.check(env.model.inbound.records_released == round + 1, $sformatf(
                         "%0d inbound records released after round %0d",
                         env.model.inbound.records_released,
                         round
                         ));
  end
  env.cfg[SIDE_H].hold_completions = 0;
  env.cfg[SIDE_H].rcb = 64;
  wait_idle();
  read_seal_state();
  env.model.inbound.check_memory(env.memory[SIDE_E]);
endtask

// Outbound sealed records kept coming while a flag is set
bit fetch_outbound_on;
int fetch_outbound_records;

task automatic fetch_outbound_stream();
  int number = 0;
  while (fetch_outbound_on) begin
    if (env.cfg[SIDE_E].requests.size() < 3) begin
      sealed_write(12 + number % 4, 64 + (number / 4) % 64, 0, 256);
      number++;
      fetch_outbound_records++;
    end
    @(posedge clk);
  end
endtask

// Latency of single-record reads, one at a time; return the worst and how many were measured
task automatic fetch_latency(string label, int c, int first, output longint worst,
                             output int measured);
  fetch_track track;
  int since;
  int index;
  longint latency;
  worst = 0;
  measured = 0;
  for (int r = first; r < first + 16; r++) begin
    since = fetch_host_reads.size();
    fetch_read(c, r, 0, 256, track);
    fetch_wait_final(track);
    index = fetch_find_read(since, 0, fetch_host_address(c, r), fetch_host_address(c, r) + 256);
    fetch_expect(track, 0);
    if (index < 0 || fetch_last_beat(index) == 0 || track.first_data_cycle == 0) begin
      env.scoreboard.check(0, $sformatf("%s: record %0d has no data read or completion", label, r));
      continue;
    end
    latency = track.first_data_cycle - fetch_last_beat(index);
    measured++;
    if (latency > worst) worst = latency;
    env.scoreboard.check(latency <= FETCH_LATENCY_LIMIT, $sformatf(
                         "%s: record %0d latency %0d cycles, over %0d",
                         label,
                         r,
                         latency,
                         FETCH_LATENCY_LIMIT
                         ));
  end
endtask

// Latency of one-record reads of several contexts verified together, from the last completion
// beat and from the later of that beat and the end of the previous TLP on E TX
task automatic fetch_latency_together(string label, int round, inout longint lowest,
                                      inout longint highest, inout longint free_highest,
                                      inout int measured);
  fetch_track tracks[FETCH_TOGETHER];
  int indexes[FETCH_TOGETHER];
  int since;
  longint last_beat;
  longint free_from;
  longint latency;
  since = fetch_host_reads.size();
  for (int c = 0; c < FETCH_TOGETHER; c++) fetch_read(c, 32 + round, 0, 256, tracks[c]);

  // Hold every data read, then send all of their completions back to back
  for (int c = 0; c < FETCH_TOGETHER; c++) fetch_to_data(since, c, 32 + round, indexes[c]);
  fetch_release_all();
  for (int c = 0; c < FETCH_TOGETHER; c++) fetch_wait_final(tracks[c]);
  for (int c = 0; c < FETCH_TOGETHER; c++) begin
    fetch_expect(tracks[c], 0);
    last_beat = fetch_last_beat(indexes[c]);
    if (indexes[c] < 0 || last_beat == 0 || tracks[c].first_data_cycle == 0) begin
      env.scoreboard.check(0, $sformatf("%s: context %0d record %0d has no data read or completion",
                                        label, c, 32 + round));
      continue;
    end
    latency = tracks[c].first_data_cycle - last_beat;
    if (measured == 0 || latency < lowest) lowest = latency;
    if (measured == 0 || latency > highest) highest = latency;

    // Find the TLP that left E TX just before the record's first completion
    free_from = last_beat;
    foreach (fetch_enclave_completions[i])
    if (i > 0 && fetch_enclave_completions[i].data_cycle == tracks[c].first_data_cycle &&
        fetch_enclave_completions[i-1].eop_cycle > free_from)
      free_from = fetch_enclave_completions[i-1].eop_cycle;
    if (tracks[c].first_data_cycle - free_from > free_highest)
      free_highest = tracks[c].first_data_cycle - free_from;
    measured++;
  end
endtask

// Latency of reads verified together beside outbound sealing, with no bound
task automatic test_sealed_read_together();
  longint lowest = 0;
  longint highest = 0;
  longint free_highest = 0;
  int measured = 0;
  fetch_setup();
  set_noise(0, 100, 100);
  for (int t = 0; t < 6; t++) env.cfg[SIDE_H].infinite[t] = 1;
  env.cfg[SIDE_E].infinite[4] = 1;
  env.cfg[SIDE_E].infinite[5] = 1;
  for (int c = 0; c < FETCH_TOGETHER; c++) fetch_place_range(c, 32, FETCH_TOGETHER_ROUNDS, 0, 0);
  env.cfg[SIDE_H].hold_completions = 1;
  fetch_outbound_on = 1;
  fork
    fetch_outbound_stream();
  join_none
  wait_cycles(200);
  for (int round = 0; round < FETCH_TOGETHER_ROUNDS; round++) begin
    progress($sformatf("round %0d: %0d one-record reads verified together beside outbound sealing",
                       round, FETCH_TOGETHER));
    fetch_latency_together("together with outbound sealing", round, lowest, highest, free_highest,
                           measured);
  end
  fetch_outbound_on = 0;
  env.cfg[SIDE_H].hold_completions = 0;
  $display("sealed read latency of %0d reads verified together with outbound sealing: %0d to %0d cycles (%0d records)",
           FETCH_TOGETHER, lowest, highest, measured);
  $display("sealed read latency of %0d reads verified together with outbound sealing, E TX free: at most %0d cycles",
           FETCH_TOGETHER, free_highest);
  progress($sformatf("%0d outbound records sealed beside the reads", fetch_outbound_records));
  env.scoreboard.check(measured == FETCH_TOGETHER * FETCH_TOGETHER_ROUNDS, $sformatf(
                       "%0d of %0d records measured", measured,
                       FETCH_TOGETHER * FETCH_TOGETHER_ROUNDS));
  wait_idle(60000);
endtask

// Latency alone and beside outbound sealing, and throughput with a 1 us host round trip
task automatic test_sealed_read_perf();
  fetch_track reads[$];
  fetch_track track;
  longint alone;
  longint beside;
  int measured;
  longint first_cycle = 0;
  longint last_cycle = 0;
  longint bytes = 0;
  int records = 0;
  real gbps;
  if ($test$plusargs("reads_together")) begin
    test_sealed_read_together();
    return;
  end
  fetch_setup();
  set_noise(0, 100, 100);
  for (int t = 0; t < 6; t++) env.cfg[SIDE_H].infinite[t] = 1;
  env.cfg[SIDE_E].infinite[4] = 1;
  env.cfg[SIDE_E].infinite[5] = 1;
  for (int c = 0; c < 4; c++) fetch_place_range(c, 0, 64, 0, 0);

  progress("latency of single-record sealed reads");
  fetch_latency("alone", 0, 0, alone, measured);
  $display("sealed read latency alone: %0d cycles (worst of %0d records)", alone, measured);

  progress("latency while the outbound direction seals at full rate");
  fetch_outbound_on = 1;
  fork
    fetch_outbound_stream();
  join_none
  wait_cycles(200);
  fetch_latency("with outbound sealing", 1, 0, beside, measured);
  fetch_outbound_on = 0;
  $display("sealed read latency with outbound sealing: %0d cycles (worst of %0d records)", beside,
           measured);
  progress($sformatf("%0d outbound records sealed beside the reads", fetch_outbound_records));
  wait_idle(60000);

  // Throughput over 4 KiB reads
  progress("throughput with a 1 us host round trip");
  env.cfg[SIDE_H].completion_delay_min = FETCH_ROUND_TRIP - 17;
  env.cfg[SIDE_H].completion_delay_max = FETCH_ROUND_TRIP - 17;
  env.cfg[SIDE_H].rcb = 256;
  for (int i = 0; i < 16; i++) begin
    fetch_read(i % 4, 16 * (i / 4), 0, 4096, track);
    reads.push_back(track);
    records += 16;
  end
  wait_idle(200000);
  foreach (reads[i]) begin
    fetch_expect(reads[i], 0);
    bytes += reads[i].data_bytes;
    if (first_cycle == 0 || reads[i].first_data_cycle < first_cycle)
      first_cycle = reads[i].first_data_cycle;
    if (reads[i].final_eop_cycle > last_cycle) last_cycle = reads[i].final_eop_cycle;
  end
  if (last_cycle > first_cycle) begin
    gbps = real'(bytes) * 8.0 * 0.533 / real'(last_cycle - first_cycle + 1);
    $display("sealed read throughput with a 1 us host round trip: %0.2f Gb/s over %0d records",
             gbps, records);
    env.scoreboard.check(gbps >= FETCH_GOAL_GBPS, $sformatf(
                         "sealed-read throughput %0.2f Gb/s with a 1 us round trip, goal %0.1f",
                         gbps, FETCH_GOAL_GBPS));
    progress($sformatf("%0d bytes from cycle %0d to %0d, %0.2f Gb/s counted from the first request",
                       bytes, first_cycle, last_cycle, real'(bytes) * 8.0 * 0.533 /
                       real'(last_cycle - reads[0].request.eop_cycle + 1)));
  end else begin
    env.scoreboard.check(0, "no sealed-read data for the throughput figure");
  end
  env.cfg[SIDE_H].completion_delay_min = 4;
  env.cfg[SIDE_H].completion_delay_max = 30;
  env.cfg[SIDE_H].rcb = 64;
endtask

function automatic bit is_sealed_read_test2(string name);
  return name inside {"sealed_read_link", "sealed_read_keys", "sealed_read_mix", "sealed_read_perf"};
endfunction

task automatic run_sealed_read_test2(string name);
  case (name)
    "sealed_read_link": test_sealed_read_link();
    "sealed_read_keys": test_sealed_read_keys();
    "sealed_read_mix": test_sealed_read_mix();
    "sealed_read_perf": test_sealed_read_perf();
    default: $fatal(1, "unknown sealed-read test %s", name);
  endcase
endtask
