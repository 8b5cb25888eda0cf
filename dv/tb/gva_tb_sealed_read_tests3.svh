// Sealed reads in flight together: tags, link events, timeouts, aborts and load

localparam int FLIGHT_REQUESTS = 4;
localparam int FLIGHT_CONTEXTS = 8;
localparam int FLIGHT_RECORDS = 32;
localparam int FLIGHT_WAIT_LIMIT = 20000;
localparam int FLIGHT_IDLE_LIMIT = 400000;
localparam int FLIGHT_STALL_CYCLES = 600;
localparam bit [63:0] FLIGHT_PLAIN_BASE = 64'h8_0000;

// Completion timeout of the timeout steps: 50 us at 10 cycles per us, 500 to 625 cycles
localparam int FLIGHT_TIME_BASE = 10;
localparam int FLIGHT_TIMEOUT_US = 50;

// Inbound records of the combined load, and the sealed-read goal with a 1 us round trip
localparam int FLIGHT_INBOUND_RECORDS = 2000;
localparam int FLIGHT_INBOUND_CONTEXT = 10;
localparam int FLIGHT_INBOUND_SEGMENT = 52;
localparam int FLIGHT_LATENCY_READS = 32;

// Host reads that the release filter keeps back, by kind and context
bit flight_started;
bit flight_filtering;
bit flight_keep_metadata[SEAL_CONTEXTS];
bit flight_keep_data[SEAL_CONTEXTS];
bit flight_keep_plain;

// At a host max read request of 128 a record's second half leaves only after its first half
// arrived, so only second halves are kept
bit flight_keep_second_halves;
int flight_spread;
int flight_first_open;
longint flight_due[int];
int flight_plain_number;
bit [63:0] flight_inbound_counter;

// Context of a host read: the owner of a metadata or record address, or -1 for a plain read
function automatic int flight_context(fetch_host_read read);
  bit [63:0] segment_mask = (64'h1 << SEGMENT_LOG2) - 1;
  bit [63:0] metadata_mask = (64'h1 << METADATA_LOG2) - 1;
  if (read.metadata)
    return int'(((read.address & metadata_mask) / 32) >> (SEGMENT_LOG2 - 8)) - SEALED_FIRST_SEGMENT;
  for (int c = 0; c < SEAL_CONTEXTS; c++)
  if ((read.address & ~segment_mask) == fetch_host_address(c, 0)) return c;
  return -1;
endfunction

function automatic bit flight_kept(fetch_host_read read);
  int c = flight_context(read);
  if (read.metadata) return c >= 0 && c < SEAL_CONTEXTS && flight_keep_metadata[c];
  if (c >= 0 && flight_keep_second_halves && read.bytes < SR_RECORD_BYTES && !read.address[7])
    return 0;
  if (c >= 0) return flight_keep_data[c];
  return flight_keep_plain;
endfunction

function automatic int flight_held(bit [7:0] tag);
  int count = 0;
  foreach (env.cfg[SIDE_H].held[i]) if (env.cfg[SIDE_H].held[i].tag == tag) count++;
  return count;
endfunction

// Release the held completions of every host read that is not kept, each after a random delay
task automatic flight_filter();
  forever begin
    @(posedge clk);
    if (!flight_filtering) continue;
    while (flight_first_open < fetch_host_reads.size() && fetch_host_reads[flight_first_open].released)
      flight_first_open++;
    for (int i = flight_first_open; i < fetch_host_reads.size(); i++) begin
      fetch_host_read read = fetch_host_reads[i];
      if (read.released || flight_kept(read)) continue;
      if (!flight_due.exists(i)) flight_due[i] = cycle + longint'($urandom_range(flight_spread));
      if (cycle < flight_due[i] || flight_held(read.tag) == 0) continue;
      read.released = 1;
      void'(env.release_held(SIDE_H, read.tag, 1 << 20));
    end
  end
endtask

task automatic flight_keep(bit metadata, bit data, bit plain);
  for (int c = 0; c < SEAL_CONTEXTS; c++) begin
    flight_keep_metadata[c] = metadata;
    flight_keep_data[c] = data;
  end
  flight_keep_plain = plain;
endtask

// Take every host read seen so far as answered, so that a later read with the same tag is
// never released on behalf of an old one
task automatic flight_forget();
  foreach (fetch_host_reads[i]) fetch_host_reads[i].released = 1;
  flight_due.delete();
  flight_first_open = fetch_host_reads.size();
endtask

task automatic flight_clear();
  fetch_clear();
  flight_due.delete();
  flight_first_open = 0;
endtask

// Held host completions, released by the filter, and records placed for contexts 0 to 7
task automatic flight_setup();
  sr_model_self_check();
  fetch_setup();
  flight_clear();
  reg_write(SIDE_E, QUARANTINE_THRESHOLD, 32'd0);
  read_back();
  for (int c = 0; c < FLIGHT_CONTEXTS; c++) fetch_place_range(c, 0, FLIGHT_RECORDS, 0, 0);
  if (!flight_started) begin
    flight_started = 1;
    fork
      flight_filter();
    join_none
  end
  flight_keep(0, 0, 0);
  flight_spread = 0;
  env.cfg[SIDE_H].hold_completions = 1;
  flight_filtering = 1;
  wait_idle();
endtask

// Plain read of one sub-request at a fresh direct window 0 offset
task automatic flight_plain(int bytes, output fetch_track track);
  fetch_plain_read(FLIGHT_PLAIN_BASE + 64'(flight_plain_number % 256) * 64'd4096, bytes, track);
  flight_plain_number++;
endtask

// Sealed read of context c inside one 4 KiB page of its placed records
task automatic flight_sealed(int c, int bytes, output fetch_track track);
  int page = $urandom_range(FLIGHT_RECORDS / 16 - 1);
  int start;
  if (bytes >= 4096) begin
    fetch_read(c, 16 * page, 0, 4096, track);
    return;
  end
  start = $urandom_range(4096 - bytes);
  start -= start % 4;
  fetch_read(c, 16 * page + start / 256, start % 256, bytes, track);
endtask

// Wait until no host read has left for a while; return 1 when none left after the request
task automatic flight_quiet(int seen, output bit stalled);
  int quiet = 0;
  int waited = 0;
  int last = fetch_host_reads.size();
  while (quiet < FLIGHT_STALL_CYCLES && waited < FLIGHT_WAIT_LIMIT) begin
    @(posedge clk);
    waited++;
    if (fetch_host_reads.size() != last) begin
      last  = fetch_host_reads.size();
      quiet = 0;
    end else begin
      quiet++;
    end
  end
  stalled = fetch_host_reads.size() == seen;
endtask

// Wait for the H RX stream to take every completion that has been released
task automatic flight_drain();
  int waited = 0;
  while ((env.cfg[SIDE_H].completions.size() > 0 || env.rx_busy[SIDE_H] != 0) &&
         waited < FLIGHT_WAIT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
endtask

// One final completion each; a sealed read passes in full or ends with a Completer Abort after
// a correct prefix, and a plain read either completes or is aborted
function automatic void flight_expect_either(fetch_track track);
  env.scoreboard.check(track.finals == 1, $sformatf("%s: %0d final completions, expected one",
                                                    track.label, track.finals));
  if (track.final_status == 3'(CPL_SC))
    env.scoreboard.check(track.data_bytes == track.request.request_bytes(), $sformatf(
                         "%s: passed with %0d of %0d bytes",
                         track.label,
                         track.data_bytes,
                         track.request.request_bytes()
                         ));
  else
    env.scoreboard.check(track.final_status == 3'(CPL_CA), $sformatf(
                         "%s: final status %0d, expected SC or CA", track.label, track.final_status));
  fetch_check_plaintext(track);
endfunction

// A full load of sealed and plain reads that must all complete, completions in random order
task automatic flight_load(string label);
  fetch_track tracks[$];
  fetch_track track;
  int sizes[4] = '{4096, 1024, 256, 96};
  progress(label);
  flight_keep(0, 0, 0);
  flight_spread = 300;
  for (int i = 0; i < 8; i++) begin
    flight_sealed(i % FLIGHT_CONTEXTS, sizes[i%4], track);
    tracks.push_back(track);
    flight_plain(512, track);
    tracks.push_back(track);
  end
  for (int i = 0; i < FLIGHT_WAIT_LIMIT && !env.idle(); i++) @(posedge clk);

  // Say where a load that has not finished stands before waiting longer
  if (!env.idle()) begin
    int taken = 0;
    foreach (tracks[i]) if (tracks[i].request.eop_cycle != 0) taken++;
    progress($sformatf(
             "load open after %0d cycles: %0d of %0d requests taken on E RX, E NPH credits %0d, last host read at cycle %0d, %0d completions held",
             FLIGHT_WAIT_LIMIT,
             taken,
             tracks.size(),
             env.nph_available[SIDE_E],
             (fetch_host_reads.size() > 0) ? fetch_host_reads[$].cycle : 0,
             env.cfg[SIDE_H].held.size()
             ));
  end
  wait_idle(FLIGHT_IDLE_LIMIT);
  foreach (tracks[i]) fetch_expect(tracks[i], 0);
  flight_spread = 0;
endtask

// Four sealed reads and plain reads with completions in random order and back-pressure
task automatic test_sealed_read_pipeline();
  size_code_e host_sizes[5] = '{SIZE_512, SIZE_512, SIZE_256, SIZE_128, SIZE_128};
  int rcbs[5] = '{64, 128, 64, 64, 128};
  int merges[5] = '{0, 30, 50, 0, 30};
  int ready[3] = '{90, 50, 25};
  sr_setup();
  for (int c = 0; c < FLIGHT_CONTEXTS; c++) sr_fill(c, 0, FLIGHT_RECORDS);
  wait_idle();
  foreach (host_sizes[k]) begin
    set_sizes(SIDE_H, SIZE_256, host_sizes[k]);
    env.cfg[SIDE_H].rcb = rcbs[k];
    set_noise(10, ready[k%3], 100);
    env.cfg[SIDE_E].tx_ready_pct = ready[(k+1)%3];
    env.model.sealed_read.set_order(SR_ORDER_RANDOM, 3, 1500, merges[k]);
    progress($sformatf(
             "host max read request %0d, RCB %0d, TX ready %0d/%0d percent, completions in random order",
             env.cfg[SIDE_H].mrrs_bytes(),
             rcbs[k],
             env.cfg[SIDE_E].tx_ready_pct,
             env.cfg[SIDE_H].tx_ready_pct
             ));
    for (int i = 0; i < 12; i++) begin
      int c = (k + i) % FLIGHT_CONTEXTS;
      case (i % 4)
        0: sr_read(c, 16 * $urandom_range(1), 0, 4096);
        1: sr_random_read(c, FLIGHT_RECORDS, 2048);
        2: sr_read(c, $urandom_range(FLIGHT_RECORDS - 1), 0, SR_RECORD_BYTES);
        default: sr_random_read(c, FLIGHT_RECORDS, 300);
      endcase
      sr_plain_read($urandom_range(1024, 4));
    end
    wait_idle(FLIGHT_IDLE_LIMIT);
  end
  progress($sformatf("at most %0d sealed reads had host reads out together, %0d host reads",
                     env.model.sealed_read.most_requests_open,
                     env.model.sealed_read.most_outstanding));
  env.scoreboard.check(env.model.sealed_read.most_requests_open >= FLIGHT_REQUESTS, $sformatf(
                       "at most %0d sealed reads were in flight together, expected %0d",
                       env.model.sealed_read.most_requests_open,
                       FLIGHT_REQUESTS
                       ));
  env.scoreboard.check(env.model.sealed_read.completions_reordered > 0,
                       "no host completion was returned out of order");
  env.model.sealed_read.set_order(SR_ORDER_ARRIVAL);
  set_noise(10, 80, 100);
  sr_finish();
endtask

// Every outbound tag in use by sealed and plain reads, then every read completes
task automatic test_sealed_read_tags();
  size_code_e host_sizes[2] = '{SIZE_512, SIZE_128};
  fetch_track tracks[$];
  fetch_track track;
  flight_setup();
  set_noise(10, 80, 100);
  foreach (host_sizes[k]) begin
    int since;
    int requests = 0;
    int outstanding;
    int metadata_answered = 0;
    int sealed_out = 0;
    int plain_out = 0;
    bit stalled = 0;
    bit distinct;
    set_sizes(SIDE_H, SIZE_256, host_sizes[k]);
    progress($sformatf("sealed and plain reads until every tag is in use, host max read request %0d",
                       env.cfg[SIDE_H].mrrs_bytes()));
    tracks.delete();
    since = fetch_host_reads.size();
    flight_keep(0, 1, 1);
    flight_keep_second_halves = env.cfg[SIDE_H].mrrs_bytes() < SR_RECORD_BYTES;
    while (!stalled && requests < 64) begin
      int seen = fetch_host_reads.size();
      if (requests % 3 == 2) flight_plain(256, track);
      else flight_sealed(requests % FLIGHT_CONTEXTS, (requests % 2 == 0) ? 1024 : 512, track);
      tracks.push_back(track);
      requests++;
      flight_quiet(seen, stalled);
    end
    env.scoreboard.check(stalled, $sformatf("%0d reads all reached the host", requests));
    outstanding = fetch_unreleased(since, distinct);
    for (int i = since; i < fetch_host_reads.size(); i++) begin
      if (fetch_host_reads[i].metadata && fetch_host_reads[i].released) metadata_answered++;
      if (!fetch_host_reads[i].released && flight_context(fetch_host_reads[i]) >= 0) sealed_out++;
      if (!fetch_host_reads[i].released && flight_context(fetch_host_reads[i]) < 0) plain_out++;
    end
    progress($sformatf("%0d host reads unanswered (%0d sealed data, %0d plain), %0d metadata reads answered",
                       outstanding, sealed_out, plain_out, metadata_answered));
    env.scoreboard.check(distinct, "two unanswered host reads share a tag index");
    env.scoreboard.check(outstanding <= FETCH_TAGS && outstanding + metadata_answered >= FETCH_TAGS,
                         $sformatf(
                         "%0d unanswered host reads and %0d answered metadata reads, expected all %0d tags in use",
                         outstanding,
                         metadata_answered,
                         FETCH_TAGS
                         ));
    env.scoreboard.check(sealed_out > 0 && plain_out > 0, $sformatf(
                         "tags held by %0d sealed and %0d plain reads, expected both kinds",
                         sealed_out, plain_out));

    // More reads queue behind the full tag table, then everything is answered in random order
    for (int i = 0; i < 4; i++) begin
      if (i % 2 == 0) flight_sealed((requests + i) % FLIGHT_CONTEXTS, 4096, track);
      else flight_plain(512, track);
      tracks.push_back(track);
    end
    wait_cycles(300);
    progress("answering every host read in random order");
    flight_spread = 400;
    flight_keep(0, 0, 0);
    flight_keep_second_halves = 0;
    wait_idle(FLIGHT_IDLE_LIMIT);
    foreach (tracks[i]) fetch_expect(tracks[i], 0);
    flight_spread = 0;
    flight_load("load after every tag was in use");
  end
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  sr_finish();
endtask

// Four sealed reads of two records with a plain read after each, taken to a stage before the
// host link goes down: 0 metadata out, 1 data out, 2 verifying, 3 sending
task automatic flight_link_stage(int stage);
  string names[4] = '{"metadata out", "data out", "verifying", "sending"};
  fetch_track sealed[$];
  fetch_track plain[$];
  fetch_track track;
  int since = fetch_host_reads.size();
  int index;
  progress($sformatf("host link down with four sealed reads at stage %s", names[stage]));
  flight_keep(stage == 0, 1, 1);
  for (int k = 0; k < FLIGHT_REQUESTS; k++) begin
    fetch_read(k, 4 * k + 2 * stage, 0, 512, track);
    sealed.push_back(track);
    flight_plain(256, track);
    plain.push_back(track);
  end
  if (stage == 0) begin
    fetch_wait_read(since, 1, 0, 2 * stage, index);
    wait_cycles(200);
  end else begin
    for (int k = 0; k < FLIGHT_REQUESTS; k++) fetch_wait_read(since, 0, k, 4 * k + 2 * stage, index);
    wait_cycles(100);
  end
  if (stage == 2) begin
    flight_keep(0, 0, 1);
    wait_cycles(2);
    flight_drain();
    wait_cycles($urandom_range(8));
  end
  if (stage == 3) begin
    env.cfg[SIDE_E].tx_ready_pct = 15;
    flight_keep(0, 0, 1);
    for (int i = 0; i < FLIGHT_WAIT_LIMIT && sealed[0].first_data_cycle == 0 &&
         sealed[1].first_data_cycle == 0; i++)
    @(posedge clk);
    wait_cycles($urandom_range(20));
  end
  env.cfg[SIDE_H].requests.delete();
  while (env.rx_busy[SIDE_H] != 0) @(posedge clk);
  env.set_link(SIDE_H, 0);
  wait_idle(40000);
  env.cfg[SIDE_E].tx_ready_pct = 80;
  foreach (sealed[k]) begin
    if (stage < 2) fetch_expect(sealed[k], 1);
    else flight_expect_either(sealed[k]);
  end
  foreach (plain[k]) begin
    if (stage < 2) fetch_expect(plain[k], 1);
    else flight_expect_either(plain[k]);
  end
  for (int i = since; i < fetch_host_reads.size(); i++)
  env.scoreboard.check(
      fetch_host_reads[i].offer_cycle <= env.cfg[SIDE_H].port_fall_cycle + 1, $sformatf(
      "read of %h offered on H TX %0d cycles after the host link fell",
      fetch_host_reads[i].address,
      fetch_host_reads[i].offer_cycle - env.cfg[SIDE_H].port_fall_cycle
      ));
  flight_forget();
  progress("host link up");
  env.set_link(SIDE_H, 1);
  wait_cycles(50);
  flight_load($sformatf("load after link down at stage %s", names[stage]));
endtask

// A run can start at a later stage with +first_stage=N, to reproduce one stage alone
task automatic test_sealed_read_link_stages();
  int first_stage = 0;
  void'($value$plusargs("first_stage=%d", first_stage));
  flight_setup();
  set_noise(10, 80, 100);
  for (int round = 0; round < 2; round++)
  for (int stage = (round == 0) ? first_stage : 0; stage < 4; stage++) flight_link_stage(stage);
  sr_finish();
endtask

// Model's view of a read whose host read stays silent past the completion timeout
task automatic flight_timeout_victim(int since, bit metadata, int c, int r, fetch_track track);
  int index;
  fetch_wait_read(since, metadata, c, r, index, 4 * FETCH_WAIT_LIMIT);
  wait_cycles(1);
  fetch_model_timeout(track);
endtask

// Completion timeout with four sealed reads in flight: at stages 0 and 1 all four wait for their
// metadata or data; at stages 2 and 3 one waits for its data while a stream of sealed reads keeps
// three more verifying or sending
task automatic flight_timeout_stage(int stage);
  string names[4] = '{"metadata out", "data out", "verifying", "sending"};
  fetch_track victims[$];
  fetch_track others[$];
  fetch_track track;
  int since = fetch_host_reads.size();
  int late;
  bit [31:0] unexpected_before;
  bit [31:0] unexpected_after;
  bit [31:0] timeouts_before[2];
  bit [31:0] timeouts_after[2];
  progress($sformatf("completion timeout with four sealed reads at stage %s", names[stage]));
  fetch_register(peer_counter_reg(EVENT_UNEXPECTED_CPL), unexpected_before);
  fetch_register(counter_reg(EVENT_CPL_TIMEOUT), timeouts_before[SIDE_E]);
  fetch_register(peer_counter_reg(EVENT_CPL_TIMEOUT), timeouts_before[SIDE_H]);
  reg_write(SIDE_E, REG_TIME_BASE, 32'(FLIGHT_TIME_BASE));
  reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'(FLIGHT_TIMEOUT_US));
  read_back();
  wait_idle();
  flight_keep(0, 0, 0);
  for (int k = 4; k < 8; k++) begin
    flight_keep_metadata[k] = stage == 0;
    flight_keep_data[k] = stage != 0;
  end
  if (stage < 2) begin
    for (int k = 4; k < 8; k++) begin
      fetch_read(k, 2 * stage + 1, 0, 256, track);
      victims.push_back(track);
      flight_plain(256, track);
      others.push_back(track);
    end
    foreach (victims[k]) flight_timeout_victim(since, stage == 0, 4 + k, 2 * stage + 1, victims[k]);
  end else begin
    fetch_read(4, 2 * stage + 1, 0, 256, track);
    victims.push_back(track);
    flight_timeout_victim(since, 0, 4, 2 * stage + 1, track);
    if (stage == 3) env.cfg[SIDE_E].tx_ready_pct = 15;
    flight_spread = 40;
    while (victims[0].finals == 0 && others.size() < 200) begin
      int open = 0;
      foreach (others[i]) if (others[i].finals == 0) open++;
      if (open < 3) begin
        flight_sealed(others.size() % 4, (stage == 3) ? 1024 : 512, track);
        others.push_back(track);
        if (others.size() % 4 == 0) begin
          flight_plain(256, track);
          others.push_back(track);
        end
      end
      @(posedge clk);
    end
    flight_spread = 0;
  end
  wait_idle(FLIGHT_IDLE_LIMIT);
  env.cfg[SIDE_E].tx_ready_pct = 80;
  foreach (victims[k]) fetch_expect(victims[k], 1);
  foreach (others[k]) fetch_expect(others[k], 0);
  progress($sformatf("%0d reads timed out, %0d others completed", victims.size(), others.size()));

  // Late completions of the timed-out reads match nothing
  wait_cycles(FLIGHT_TIME_BASE * FLIGHT_TIMEOUT_US * 2);
  late = env.cfg[SIDE_H].held.size();
  flight_keep(0, 0, 0);
  fetch_release_all();
  flight_forget();
  reg_write(SIDE_E, REG_TIME_BASE, 32'd533);
  reg_write(SIDE_E, REG_CPL_TIMEOUT, 32'd50000);
  read_back();
  wait_idle();
  fetch_register(peer_counter_reg(EVENT_UNEXPECTED_CPL), unexpected_after);
  fetch_register(counter_reg(EVENT_CPL_TIMEOUT), timeouts_after[SIDE_E]);
  fetch_register(peer_counter_reg(EVENT_CPL_TIMEOUT), timeouts_after[SIDE_H]);
  env.scoreboard.check(unexpected_after - unexpected_before == 32'(late), $sformatf(
                       "side H counted %0d unexpected completions for %0d late ones",
                       unexpected_after - unexpected_before,
                       late
                       ));
  env.scoreboard.check(
      (timeouts_after[SIDE_E] - timeouts_before[SIDE_E]) +
      (timeouts_after[SIDE_H] - timeouts_before[SIDE_H]) == 32'(victims.size()), $sformatf(
      "%0d and %0d completion timeouts counted on sides E and H, expected %0d in all",
      timeouts_after[SIDE_E] - timeouts_before[SIDE_E],
      timeouts_after[SIDE_H] - timeouts_before[SIDE_H],
      victims.size()
      ));
  flight_load($sformatf("load after a timeout at stage %s", names[stage]));
endtask

task automatic test_sealed_read_timeout_stages();
  flight_setup();
  set_noise(10, 80, 100);
  for (int stage = 0; stage < 4; stage++) flight_timeout_stage(stage);
  sr_finish();
endtask

// Place a record of context c whose last ciphertext byte, tag or counter was changed after
// sealing; its plaintext is forgotten, so any byte of it that leaves is a mismatch
function automatic void flight_place_forged(int c, int r, int kind);
  logic [7:0] plaintext[SR_RECORD_BYTES];
  gva_tb_sealed_record record;
  for (int i = 0; i < SR_RECORD_BYTES; i++) plaintext[i] = 8'($urandom());
  record = env.model.sealed_read.seal_record(c, fetch_record_index(c, r), plaintext,
                                             context_key[c][0], env.model.seal.ctx[c].salt_send,
                                             FETCH_COUNTER_BASE + fetch_counter[c], 0);
  fetch_counter[c]++;
  case (kind)
    0: record.ciphertext[SR_RECORD_BYTES-1] ^= 8'h01;
    1: record.metadata[31] ^= 8'h80;
    default: record.metadata[0] ^= 8'h01;
  endcase
  env.model.sealed_read.place(record);
  for (int i = 0; i < SR_RECORD_BYTES; i++)
  if (fetch_plaintext.exists(record_address(c, r, i)))
    fetch_plaintext.delete(record_address(c, r, i));
endfunction

// A forged record whose last completion arrives after every other host completion, with E TX
// idle, so that its first plaintext beat could have been made before the verdict
task automatic test_sealed_read_forge_last();
  string kinds[3] = '{"last ciphertext byte", "tag", "counter"};
  fetch_track good[$];
  fetch_track forged;
  fetch_track track;
  flight_setup();
  set_noise(0, 100, 100);
  for (int round = 0; round < 12; round++) begin
    int kind = round % 3;
    int c = round % 4;
    int records = 1 + round % 4;
    int forged_record = (round / 3) % records;
    int first = 16 + 4 * (round % 3);
    int offset = (round % 2 == 0) ? 0 : 64;
    int bytes = records * SR_RECORD_BYTES - offset;
    int since = fetch_host_reads.size();
    int index;
    int limit;
    if (round >= 8) bytes = (round % 2 == 0) ? 4 : 64;
    if (round >= 8) forged_record = 0;
    progress($sformatf("round %0d: forged %s in record %0d of %0d, read of %0d bytes",
                       round, kinds[kind], forged_record, records, bytes));
    flight_place_forged(c, first + forged_record, kind);
    flight_keep(0, 0, 0);
    flight_keep_data[c] = 1;
    good.delete();
    for (int k = 0; k < FLIGHT_REQUESTS - 1; k++) begin
      fetch_read(4 + k, first + k, 0, 512, track);
      good.push_back(track);
      flight_plain(256, track);
      good.push_back(track);
    end
    fetch_read(c, first, offset, bytes, forged);
    for (int r = 0; r < records && (round < 8 || r == 0); r++)
    fetch_wait_read(since, 0, c, first + r, index, 4 * FETCH_WAIT_LIMIT);
    for (int i = 0; i < FLIGHT_WAIT_LIMIT && env.cfg[SIDE_H].held.size() > 0; i++) begin
      bit others = 0;
      foreach (good[k]) if (good[k].finals == 0) others = 1;
      if (!others) break;
      @(posedge clk);
    end

    // Records before the forged one, then the forged record with its last line held back
    for (int r = 0; r < forged_record; r++) begin
      fetch_wait_read(since, 0, c, first + r, index);
      fetch_release(index);
    end
    fetch_wait_read(since, 0, c, first + forged_record, index);
    if (index >= 0) begin
      void'(env.release_held(SIDE_H, fetch_host_reads[index].tag, SR_RECORD_BYTES - 64));
      flight_drain();
      wait_cycles(60);
      fetch_release(index);
    end
    for (int r = forged_record + 1; r < records && round < 8; r++) begin
      fetch_wait_read(since, 0, c, first + r, index, 500);
      if (index >= 0) fetch_release(index);
    end
    flight_keep(0, 0, 0);
    fetch_wait_final(forged);
    wait_idle(FLIGHT_IDLE_LIMIT);
    limit = forged_record * SR_RECORD_BYTES - offset;
    if (limit < 0) limit = 0;
    env.scoreboard.check(forged.finals == 1 && forged.final_status == 3'(CPL_CA), $sformatf(
                         "%s: %0d final completions with status %0d, expected one Completer Abort",
                         forged.label,
                         forged.finals,
                         forged.final_status
                         ));
    env.scoreboard.check(forged.data_bytes <= limit, $sformatf(
                         "%s: %0d bytes left, at most %0d come before the forged record",
                         forged.label, forged.data_bytes, limit));
    fetch_check_plaintext(forged);
    foreach (good[k]) fetch_expect(good[k], 0);

    // Put the authentic record back for the next rounds
    flight_forget();
    fetch_place(c, first + forged_record, 0, 0);
  end
  flight_load("load after the forged records");
  sr_finish();
endtask

// Zeroize or enclave link down in the cycles around a record's last completion beat on H RX
task automatic flight_last_beat_event(bit link, int c, int r, int lead, output longint offset);
  fetch_track track;
  int since = fetch_host_reads.size();
  int index;
  longint event_cycle;
  longint last_beat;
  flight_keep(0, 0, 0);
  flight_keep_data[c] = 1;
  fetch_read(c, r, 0, 256, track);
  fetch_wait_read(since, 0, c, r, index);
  wait_cycles(40);
  if (index < 0) return;
  void'(env.release_held(SIDE_H, fetch_host_reads[index].tag, SR_RECORD_BYTES - 64));
  flight_drain();
  wait_cycles(20);

  // The last 64 bytes take five beats on H RX; the event is offered lead cycles after release
  fetch_host_reads[index].released = 1;
  void'(env.release_held(SIDE_H, fetch_host_reads[index].tag, 1 << 20));
  if (lead > 0) wait_cycles(lead);
  if (link) begin
    event_cycle = cycle;
    env.set_link(SIDE_E, 0);
    for (int s = 0; s < SEAL_CONTEXTS; s++) env.model.sealed_read.zeroize(s);
  end else begin
    key_zeroize(c);
    event_cycle = cycle;
    env.model.sealed_read.zeroize(c);
  end
  flight_drain();
  last_beat = fetch_last_beat(index);
  offset = event_cycle - last_beat;
  if (link) begin
    wait_cycles(300);
    env.scoreboard.check(track.finals <= 1, $sformatf("%s: %0d final completions", track.label,
                                                      track.finals));
    if (track.finals == 1) flight_expect_either(track);
    env.set_link(SIDE_E, 1);
    wait_cycles(100);
    flight_forget();
    for (int s = 0; s < FLIGHT_CONTEXTS; s++) fetch_rekey(s, 0);
  end else begin
    wait_key_ready();
    fetch_wait_final(track);
    wait_idle();
    flight_expect_either(track);
    flight_forget();
    fetch_rekey(c, 0);
  end
  wait_idle();
endtask

task automatic test_sealed_read_zeroize_edge();
  longint offset;
  int earliest = 1000;
  int latest = -1000;
  int zeroize_rounds = 16;
  flight_setup();
  set_noise(0, 100, 100);

  void'($value$plusargs("zeroize_rounds=%d", zeroize_rounds));
  for (int round = 0; round < zeroize_rounds; round++) begin
    int c = round % FLIGHT_CONTEXTS;
    progress($sformatf("round %0d: zeroize of context %0d offered %0d cycles after the last line",
                       round, c, round % 12));
    flight_last_beat_event(0, c, round, round % 12, offset);
    progress($sformatf("zeroize taken %0d cycles from the record's last completion beat", offset));
    if (offset < earliest) earliest = int'(offset);
    if (offset > latest) latest = int'(offset);
  end
  progress($sformatf("zeroize taken from %0d to %0d cycles after the last completion beat",
                     earliest, latest));
  flight_load("load after the zeroizes");
  earliest = 1000;
  latest = -1000;
  for (int round = 0; round < 6; round++) begin
    int lead = round + 2;
    void'($value$plusargs("link_lead=%d", lead));
    progress($sformatf("round %0d: enclave link down %0d cycles after the last line is released",
                       round, lead));
    flight_last_beat_event(1, round % FLIGHT_CONTEXTS, 20 + round, lead, offset);
    progress($sformatf("enclave link down %0d cycles from the record's last completion beat",
                       offset));
    if (offset < earliest) earliest = int'(offset);
    if (offset > latest) latest = int'(offset);
    flight_load("load after the enclave link returned");
  end
  progress($sformatf("enclave link down from %0d to %0d cycles after the last completion beat",
                     earliest, latest));
  sr_finish();
endtask

// A tag failure, a poisoned completion and a zeroize among four sealed reads in flight
task automatic test_sealed_read_abort_load();
  gva_tb_sealed_record record;
  sr_setup();
  set_noise(10, 70, 100);
  reg_write(SIDE_E, QUARANTINE_THRESHOLD, 32'd0);
  read_back();
  for (int c = 0; c < FLIGHT_CONTEXTS; c++) sr_fill(c, 0, FLIGHT_RECORDS);
  wait_idle();
  for (int round = 0; round < 4; round++) begin
    int base = 16 * (round % 2);
    int forged = base + 1 + round % 3;
    int poisoned = base + 2;
    bit waiting = 1;
    set_sizes(SIDE_H, SIZE_256, (round == 3) ? SIZE_128 : SIZE_512);
    env.cfg[SIDE_H].rcb = (round % 2 == 0) ? 64 : 128;
    env.model.sealed_read.set_order(SR_ORDER_RANDOM, 4, 1000, 20 * round);
    progress($sformatf("round %0d: forged, poisoned, zeroized and good sealed reads in flight",
                       round));
    record = sr_make(0, forged, 0);
    record.ciphertext[7 + 50 * round] ^= 8'h10;
    env.model.sealed_read.place(record);
    env.model.sealed_read.add_fault(0, sr_index(1, poisoned), SR_FAULT_POISON);
    sr_read(0, base, 0, 4 * SR_RECORD_BYTES);
    sr_plain_read(512);
    sr_read(1, base, 0, 4 * SR_RECORD_BYTES);
    sr_plain_read(256);
    sr_read(2, base, 0, 4 * SR_RECORD_BYTES);
    sr_plain_read(1024);
    sr_read(3, base, 0, 4 * SR_RECORD_BYTES);

    // Zeroize context 2 once its read has a data read out
    for (int i = 0; i < FLIGHT_WAIT_LIMIT && waiting; i++) begin
      @(posedge clk);
      foreach (env.model.sealed_read.requests[q]) begin
        gva_tb_sr_request sr = env.model.sealed_read.requests[q];
        if (sr.context_id != 2 || sr.read.done) continue;
        foreach (sr.host_reads[h]) if (!sr.host_reads[h].metadata && sr.host_reads[h].issued) waiting = 0;
      end
    end
    env.scoreboard.check(!waiting, "the read of context 2 issued no data read");
    key_zeroize(2);
    env.model.sealed_read.zeroize(2);
    wait_key_ready();
    wait_idle(FLIGHT_IDLE_LIMIT);
    wait_cycles(SR_CHECK_MARGIN + 20);
    key_write(2, 0, context_key[2][0]);
    wait_key_ready();
    read_back();
    sr_make(0, forged);

    // A full load that must pass
    progress("load after the aborted reads");
    for (int i = 0; i < 16; i++) begin
      int c = i % FLIGHT_CONTEXTS;
      if (i % 4 == 0) sr_read(c, 16 * $urandom_range(1), 0, 4096);
      else sr_random_read(c, FLIGHT_RECORDS, 1500);
      if (i % 2 == 0) sr_plain_read($urandom_range(1024, 4));
    end
    wait_idle(FLIGHT_IDLE_LIMIT);
  end
  env.model.sealed_read.set_order(SR_ORDER_ARRIVAL);
  sr_finish();
endtask

// Inbound record of the inbound context at a record number, with its own counter
task automatic flight_inbound(int r, output gva_tb_tlp data, output gva_tb_tlp meta);
  int c = FLIGHT_INBOUND_CONTEXT;
  bit [63:0] lower = (64'(FLIGHT_INBOUND_SEGMENT) << SEGMENT_LOG2) | 64'(r * 256);
  bit [63:0] index = lower >> 8;
  logic [7:0] plaintext[256];
  logic [7:0] ciphertext[256];
  logic [7:0] metadata[32];
  logic [127:0] tag;
  for (int i = 0; i < 256; i++) plaintext[i] = 8'($urandom());
  flight_inbound_counter++;
  gcm_seal_record(context_key[c][0], env.model.seal.ctx[c].salt_receive, flight_inbound_counter,
                  index, 4'(c), env.model.seal.ctx[c].epoch, plaintext, ciphertext, tag);
  gcm_metadata(flight_inbound_counter, env.model.seal.ctx[c].epoch, tag, metadata);
  data = new_request(SIDE_H, FMT_TYPE_MWR32, 4, BAR_BASE[4] | lower, 64, 4'hF, 4'hF);
  for (int i = 0; i < 64; i++)
  data.payload.push_back({ciphertext[4*i+3], ciphertext[4*i+2], ciphertext[4*i+1], ciphertext[4*i]});
  meta = new_request(SIDE_H, FMT_TYPE_MWR32, 4, BAR_BASE[4] | (64'h1 << (LUT_LOG2 - 1)) |
                     (64'd32 * index), 8, 4'hF, 4'hF);
  for (int i = 0; i < 8; i++)
  meta.payload.push_back({metadata[4*i+3], metadata[4*i+2], metadata[4*i+1], metadata[4*i]});
  data.pack();
  meta.pack();
endtask

// Metadata of consecutive inbound records as one TLP, handed to the model at its first beat
function automatic gva_tb_tlp flight_inbound_group(gva_tb_tlp metas[$]);
  gva_tb_tlp tlp = new_request(SIDE_H, FMT_TYPE_MWR32, 4, metas[0].address, 8 * metas.size(), 4'hF,
                               4'hF);
  foreach (metas[k]) foreach (metas[k].payload[i]) tlp.payload.push_back(metas[k].payload[i]);
  return tlp;
endfunction

task automatic flight_inbound_setup();
  if (!in_watching) begin
    in_watching = 1;
    fork
      in_watch_metadata();
    join_none
  end
  set_segment(SIDE_H, FLIGHT_INBOUND_SEGMENT, {4'(FLIGHT_INBOUND_CONTEXT), 8'h0F},
              segment_base(SIDE_H, FLIGHT_INBOUND_SEGMENT));
endtask

// R7 with four sealed reads in flight: a record arrives as two completions with inbound records
// and plain host writes taken between them, while three more sealed reads hold their data
task automatic test_sealed_read_split_wait();
  fetch_track main;
  fetch_track others[$];
  fetch_track track;
  gva_tb_tlp data;
  gva_tb_tlp meta;
  gva_tb_tlp metas[$];
  int next_record = 0;
  flight_setup();
  flight_inbound_setup();
  set_noise(10, 80, 100);
  env.cfg[SIDE_H].rcb = 128;
  for (int round = 0; round < 8; round++) begin
    int since = fetch_host_reads.size();
    int index;
    int burst = (round % 2 == 0) ? 1 : 16;
    bit halves = round >= 6;
    set_sizes(SIDE_H, (burst > 1) ? SIZE_512 : SIZE_256, (round >= 6) ? SIZE_128 : SIZE_512);
    progress($sformatf("round %0d: a sealed read split around %0d inbound records, three more in flight",
                       round, burst));
    flight_keep(0, 1, 0);
    flight_keep_second_halves = halves;
    others.delete();
    for (int k = 1; k < FLIGHT_REQUESTS; k++) begin
      fetch_read(k, 8 + round, 0, 256, track);
      others.push_back(track);
    end
    fetch_read(0, round, 0, 256, main);
    for (int k = 1; k < FLIGHT_REQUESTS; k++) fetch_wait_read(since, 0, k, 8 + round, index);
    fetch_wait_read(since, 0, 0, round, index);

    // At a host max read request of 128 the record's second half is its own host read
    if (halves) begin
      bit [63:0] second = fetch_host_address(0, round) + 64'd128;
      index = fetch_find_read(since, 0, second, second + 64'd4);
      for (int i = 0; i < FETCH_WAIT_LIMIT && index < 0; i++) begin
        @(posedge clk);
        index = fetch_find_read(since, 0, second, second + 64'd4);
      end
      env.scoreboard.check(index >= 0, "no second-half read of the split record on H TX");
    end
    wait_cycles(40);

    // First completion of the record, then inbound records and plain writes, then the second
    if (!halves) fetch_release(index, 128);
    metas.delete();
    if (next_record % 16 + burst > 16) next_record += 16 - next_record % 16;
    for (int i = 0; i < burst; i++) begin
      flight_inbound((next_record + i) % IN_RECORDS_PER_SEGMENT, data, meta);
      send(SIDE_H, data);
      if (burst == 1) send(SIDE_H, meta);
      else metas.push_back(meta);
    end
    if (burst > 1) send(SIDE_H, flight_inbound_group(metas));
    next_record = (next_record + burst) % IN_RECORDS_PER_SEGMENT;
    for (int i = 0; i < 3; i++)
    write_dw(SIDE_H, 1, window_address(1, 64'h3_0000 + 64'(round * 1024 + i * 256)), 64, 4'hF,
             4'hF);
    if (round % 4 == 3) wait_cycles(5);
    else in_wait_host_sent();
    fetch_host_reads[index].released = 1;
    void'(env.release_held(SIDE_H, fetch_host_reads[index].tag, 1 << 20));
    wait_cycles(round * 10);
    flight_keep(0, 0, 0);
    flight_keep_second_halves = 0;
    wait_idle(FLIGHT_IDLE_LIMIT);
    flight_forget();
    fetch_expect(main, 0);
    foreach (others[k]) fetch_expect(others[k], 0);
  end
  progress($sformatf("%0d inbound records released", env.model.inbound.records_released));
  env.cfg[SIDE_H].rcb = 64;
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  flight_load("load after the split reads");
  sr_finish();
  env.model.inbound.check_memory(env.memory[SIDE_E]);
endtask

// 4 KiB sealed reads kept coming, at most four at a time, while a flag is set
bit flight_reads_on;
fetch_track flight_stream[$];

task automatic flight_read_stream();
  fetch_track track;
  int number = 0;
  while (flight_reads_on) begin
    int open = 0;
    foreach (flight_stream[i]) if (flight_stream[i].finals == 0) open++;
    if (open < FLIGHT_REQUESTS) begin
      fetch_read(number % 4, 16 * ((number / 4) % 2), 0, 4096, track);
      flight_stream.push_back(track);
      number++;
    end
    @(posedge clk);
  end
endtask

// Inbound record of the latency step: the TLP that completes it, its offset in the segment and
// the last E TX beat of its release
class flight_release;
  gva_tb_tlp meta;
  int offset;
  int bytes_seen;
  longint eop_cycle;
endclass

bit flight_releases_on;
bit flight_release_watch;
flight_release flight_releases[$];
int flight_release_next;
bit flight_release_in_write;
gva_tb_tlp flight_release_tlp;

// Send fresh inbound records of the inbound context, four TLPs deep in the host queue
task automatic flight_release_stream(int first_record);
  int r = first_record;
  while (flight_releases_on) begin
    if (env.cfg[SIDE_H].requests.size() < 4) begin
      flight_release record = new();
      gva_tb_tlp data;
      gva_tb_tlp meta;
      flight_inbound(r % IN_RECORDS_PER_SEGMENT, data, meta);
      record.meta = meta;
      record.offset = (r % IN_RECORDS_PER_SEGMENT) * 256;
      flight_releases.push_back(record);
      send(SIDE_H, data);
      send(SIDE_H, meta);
      r++;
    end
    @(posedge clk);
  end
endtask

// Match a write on E TX to the oldest record whose release has not ended
function automatic void flight_release_taken(gva_tb_tlp tlp);
  bit [63:0] mask = (64'h1 << SEGMENT_LOG2) - 1;
  flight_release record;
  if (flight_release_next >= flight_releases.size()) begin
    env.scoreboard.check(0, $sformatf("E TX write %s with no inbound record open", tlp.describe()));
    return;
  end
  record = flight_releases[flight_release_next];
  env.scoreboard.check(int'(tlp.address & mask) == record.offset + record.bytes_seen, $sformatf(
                       "E TX write %s, expected the release of offset %0h", tlp.describe(),
                       record.offset + record.bytes_seen));
  record.bytes_seen += tlp.length_dw() * 4;
  if (record.bytes_seen >= 256) begin
    record.eop_cycle = cycle;
    flight_release_next++;
  end
endfunction

// Follow the writes on E TX during the latency step
function void flight_release_sample();
  if (!rst_n || !flight_release_watch) begin
    flight_release_in_write = 0;
  end else if (brg_ectl_tx_valid === 1'b1 && ectl_brg_tx_ready === 1'b1) begin
    if (brg_ectl_tx_beat.sop) begin
      flight_release_tlp = new();
      flight_release_tlp.header = brg_ectl_tx_beat.data;
      flight_release_tlp.unpack();
      flight_release_in_write = flight_release_tlp.classify() == TLP_MWR;
    end
    if (brg_ectl_tx_beat.eop && flight_release_in_write) begin
      flight_release_in_write = 0;
      if (!brg_ectl_tx_beat.nullify) flight_release_taken(flight_release_tlp);
    end
  end
endfunction

// Start of a read's latency bound: its last completion beat, or the last E TX beat of the
// releases of records that host writes taken before that beat completed, if later. A data TLP
// whose metadata came after the beat completes no record and retires on arrival, so it is not
// waited for.
function automatic longint flight_bound_start(longint last_beat, output int earlier);
  earlier = -1;
  foreach (flight_releases[k])
  if (flight_releases[k].meta.sop_cycle != 0 && flight_releases[k].meta.sop_cycle < last_beat)
    earlier = k;
  if (earlier < 0 || flight_releases[earlier].eop_cycle <= last_beat) return last_beat;
  return flight_releases[earlier].eop_cycle;
endfunction

// Inbound records and sealed reads together: inbound cycles per record and sealed-read
// throughput, then sealed-read latency while inbound records are released
task automatic test_sealed_read_inbound_perf();
  gva_tb_tlp tlps[$];
  gva_tb_tlp data;
  gva_tb_tlp meta;
  gva_tb_tlp metas[$];
  fetch_track track;
  longint first;
  longint last;
  longint bytes = 0;
  longint read_first = 0;
  longint read_last = 0;
  real inbound;
  real gbps;
  longint worst = 0;
  longint best = -1;
  longint bound_worst = 0;
  int measured = 0;
  int waited = 0;
  int over = 0;
  watchdog_limit = 6000000;
  flight_setup();
  flight_inbound_setup();
  flight_keep(0, 0, 0);
  env.cfg[SIDE_H].hold_completions = 0;
  flight_filtering = 0;
  set_noise(0, 100, 100);
  for (int s = 0; s < 2; s++) for (int t = 0; t < 6; t++) env.cfg[s].infinite[t] = 1;
  set_sizes(SIDE_E, SIZE_256, SIZE_4096);
  set_sizes(SIDE_H, SIZE_256, SIZE_512);
  env.cfg[SIDE_H].completion_delay_min = FETCH_ROUND_TRIP - 17;
  env.cfg[SIDE_H].completion_delay_max = FETCH_ROUND_TRIP - 17;
  env.cfg[SIDE_H].rcb = 256;

  // Inbound records in groups of eight with one metadata TLP each
  progress($sformatf("%0d inbound records while 4 KiB sealed reads run", FLIGHT_INBOUND_RECORDS));
  for (int r = 0; r < FLIGHT_INBOUND_RECORDS; r += 8) begin
    metas.delete();
    for (int j = 0; j < 8; j++) begin
      flight_inbound((r + j) % IN_RECORDS_PER_SEGMENT, data, meta);
      tlps.push_back(data);
      metas.push_back(meta);
    end
    tlps.push_back(flight_inbound_group(metas));
  end
  flight_reads_on = 1;
  fork
    flight_read_stream();
  join_none
  wait_cycles(3000);
  foreach (tlps[i]) send(SIDE_H, tlps[i]);
  for (int i = 0; i < 4 * FLIGHT_WAIT_LIMIT && (env.cfg[SIDE_H].requests.size() > 0 ||
                                                env.rx_busy[SIDE_H] != 0); i++)
  @(posedge clk);
  for (int i = 0; i < 4 * FLIGHT_WAIT_LIMIT &&
       (env.model.inbound.records_released < FLIGHT_INBOUND_RECORDS ||
        env.scoreboard.posted[SIDE_E].size() > 0); i++)
  @(posedge clk);
  last = cycle;
  flight_reads_on = 0;
  first = tlps[0].sop_cycle;
  wait_idle(FLIGHT_IDLE_LIMIT);
  env.scoreboard.check(env.model.inbound.records_released >= FLIGHT_INBOUND_RECORDS, $sformatf(
                       "%0d of %0d inbound records released", env.model.inbound.records_released,
                       FLIGHT_INBOUND_RECORDS));
  inbound = real'(last - first + 1) / FLIGHT_INBOUND_RECORDS;
  foreach (flight_stream[i]) begin
    fetch_expect(flight_stream[i], 0);
    if (flight_stream[i].first_data_cycle >= first && flight_stream[i].final_eop_cycle <= last) begin
      bytes += flight_stream[i].data_bytes;
      if (read_first == 0 || flight_stream[i].first_data_cycle < read_first)
        read_first = flight_stream[i].first_data_cycle;
      if (flight_stream[i].final_eop_cycle > read_last) read_last = flight_stream[i].final_eop_cycle;
    end
  end
  $display("sealed_read_inbound_perf: inbound %0.2f cycles per record while 4 KiB sealed reads run",
           inbound);
  if (read_last > read_first) begin
    gbps = real'(bytes) * 8.0 * 0.533 / real'(read_last - read_first + 1);
    $display("sealed_read_inbound_perf: sealed-read throughput %0.2f Gb/s while inbound records arrive at full rate (1 us round trip, %0d bytes)",
             gbps, bytes);
  end else begin
    env.scoreboard.check(0, "no sealed read finished while the inbound records arrived");
  end

  // Measure the latency while fresh inbound records arrive at full rate and are released
  progress("sealed-read latency while inbound records are released");
  env.cfg[SIDE_H].completion_delay_min = 4;
  env.cfg[SIDE_H].completion_delay_max = 30;
  env.cfg[SIDE_H].rcb = 64;
  flight_releases.delete();
  flight_release_next = 0;
  flight_release_watch = 1;
  flight_releases_on = 1;
  fork
    flight_release_stream(FLIGHT_INBOUND_RECORDS);
  join_none
  wait_cycles(300);
  for (int i = 0; i < FLIGHT_LATENCY_READS; i++) begin
    int c = i % 4;
    int r = 2 + i / 4;
    int since = fetch_host_reads.size();
    int index;
    int earlier;
    longint last_beat;
    longint start;
    longint latency;
    longint bound;
    fetch_read(c, r, 0, 256, track);
    fetch_wait_final(track);
    index = fetch_find_read(since, 0, fetch_host_address(c, r), fetch_host_address(c, r) + 256);
    last_beat = fetch_last_beat(index);
    if (index < 0 || last_beat == 0 || track.first_data_cycle == 0) begin
      env.scoreboard.check(0, $sformatf("latency read %0d has no data read or completion", i));
      continue;
    end

    // Check that no earlier release is passed, then measure from both starts
    start = flight_bound_start(last_beat, earlier);
    if (earlier >= 0 && (flight_releases[earlier].eop_cycle == 0 ||
                         flight_releases[earlier].eop_cycle >= track.first_data_cycle)) begin
      env.scoreboard.check(0, $sformatf(
                           "record %0d of context %0d: first plaintext beat at %0d before the release of inbound record %0d ended (%0d)",
                           r, c, track.first_data_cycle, earlier,
                           flight_releases[earlier].eop_cycle));
      continue;
    end
    latency = track.first_data_cycle - last_beat;
    bound = track.first_data_cycle - start;
    measured++;
    if (start > last_beat) waited++;
    if (latency > worst) worst = latency;
    if (best < 0 || latency < best) best = latency;
    if (bound > bound_worst) bound_worst = bound;
    progress($sformatf("record %0d of context %0d: %0d cycles from the last completion beat, %0d from E TX free (earlier releases ended %0d cycles after the beat)",
                       r, c, latency, bound, start - last_beat));
    if (bound > FETCH_LATENCY_LIMIT) begin
      over++;
      env.scoreboard.check(0, $sformatf(
                           "record %0d of context %0d: %0d cycles after the earlier releases ended, over %0d",
                           r, c, bound, FETCH_LATENCY_LIMIT));
    end
  end
  flight_releases_on = 0;
  wait_idle(FLIGHT_IDLE_LIMIT);
  flight_release_watch = 0;
  env.scoreboard.check(flight_release_next == flight_releases.size(), $sformatf(
                       "%0d of %0d inbound records of the latency step released on E TX",
                       flight_release_next, flight_releases.size()));
  $display("sealed_read_inbound_perf: sealed-read latency from the last completion beat %0d to %0d cycles over %0d reads while inbound records are released (%0d records, no limit)",
           best, worst, measured, flight_releases.size());
  $display("sealed_read_inbound_perf: sealed-read latency with E TX free %0d cycles worst of %0d reads, %0d of them after earlier releases (limit %0d)",
           bound_worst, measured, waited, FETCH_LATENCY_LIMIT);
  env.scoreboard.check(over == 0 && measured == FLIGHT_LATENCY_READS, $sformatf(
                       "%0d of %0d sealed reads over %0d cycles with E TX free, worst %0d",
                       over, measured, FETCH_LATENCY_LIMIT, bound_worst));
  env.cfg[SIDE_H].rcb = 64;
  sr_finish();
  env.model.inbound.check_memory(env.memory[SIDE_E]);
endtask

function automatic bit is_sealed_read_test3(string name);
  return name inside {"sealed_read_pipeline", "sealed_read_tags", "sealed_read_link_stages",
                      "sealed_read_timeout_stages", "sealed_read_forge_last",
                      "sealed_read_zeroize_edge", "sealed_read_abort_load",
                      "sealed_read_split_wait", "sealed_read_inbound_perf"};
endfunction

task automatic run_sealed_read_test3(string name);
  case (name)
    "sealed_read_pipeline": test_sealed_read_pipeline();
    "sealed_read_tags": test_sealed_read_tags();
    "sealed_read_link_stages": test_sealed_read_link_stages();
    "sealed_read_timeout_stages": test_sealed_read_timeout_stages();
    "sealed_read_forge_last": test_sealed_read_forge_last();
    "sealed_read_zeroize_edge": test_sealed_read_zeroize_edge();
    "sealed_read_abort_load": test_sealed_read_abort_load();
    "sealed_read_split_wait": test_sealed_read_split_wait();
    "sealed_read_inbound_perf": test_sealed_read_inbound_perf();
    default: $fatal(1, "unknown sealed-read test %s", name);
  endcase
endtask
