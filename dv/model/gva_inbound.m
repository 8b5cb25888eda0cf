-- Guava-NTB inbound record pipeline

const
  BUFFERS: 2;
  INDICES: 2;
  MAX_COUNTER: 3;
  -- anti-replay window, scaled down from 64
  WINDOW: 3;
  VERIFY_CYCLES: 1;
  -- host TLPs and control events the environment makes in one run
  PIECES: 4;
  CONTROLS: 2;

type
  BufferIndex: 0..BUFFERS-1;
  BufferCount: 0..BUFFERS;
  RecordIndex: 0..INDICES-1;
  Counter: 0..MAX_COUNTER;
  Slot: 0..1;
  Version: 0..1;
  -- key epoch modulo 2
  Epoch: 0..1;
  WindowBit: 0..WINDOW-2;

  BufferState: enum { BUFFER_FREE, BUFFER_OPEN, BUFFER_CLOSED, BUFFER_SCRUB };
  Content: enum { CONTENT_ZERO, CONTENT_AUTHENTIC, CONTENT_FORGED };

  HoldBuffer: record
    state: BufferState;
    index: RecordIndex;
    data: Content;
    metadata: boolean;
    counter: Counter;
    epoch: Epoch;
    verified: boolean;
  end;

  -- verify queue entry, with the metadata fields captured at close
  QueueEntry: record
    buffer: BufferIndex;
    counter: Counter;
    epoch: Epoch;
  end;

  -- record in verify, anti-replay or release
  Phase: enum { PHASE_HASH, PHASE_CHECK, PHASE_REPLAY, PHASE_DONE };
  Work: record
    valid: boolean;
    phase: Phase;
    buffer: BufferIndex;
    counter: Counter;
    slot: Slot;
    version: Version;
    pass: boolean;
    cycles: 0..VERIFY_CYCLES;
  end;

  -- anti-replay state of the context
  Window: record
    seen: boolean;
    mark: Counter;
    bitmap: array [WindowBit] of boolean;
  end;

  -- operation in the decide or write stage of the anti-replay pipeline
  ReplayStage: record
    valid: boolean;
    restore: boolean;
    value: Counter;
    snapshot: Window;
    expect: boolean;
  end;

  KeySlot: record
    valid: boolean;
    version: Version;
  end;

  -- TLP offered on H RX
  PieceKind: enum { PIECE_NONE, PIECE_DATA, PIECE_METADATA };
  Piece: record
    kind: PieceKind;
    index: RecordIndex;
    data: Content;
    counter: Counter;
    epoch: Epoch;
  end;

var
  buffers: array [BufferIndex] of HoldBuffer;
  queue: array [BufferIndex] of QueueEntry;
  queue_count: BufferCount;
  verifier: Work;
  replay: array [2..3] of ReplayStage;
  release: Work;
  window: Window;
  window_start: Window;
  -- the window that applying every operation at its entry, one at a time, gives
  reference: Window;
  restore_pending: boolean;
  restore_value: Counter;
  sweep: boolean;
  slots: array [Slot] of KeySlot;
  active: Slot;
  epoch: Epoch;
  grace: boolean;
  link_up: boolean;
  rx: Piece;

  -- environment budget
  pieces_sent: 0..PIECES;
  controls_used: 0..CONTROLS;

  -- ghost state of the observers
  accepted: array [Counter] of boolean;
  restored: boolean;
  restored_mark: Counter;

procedure clear_work(var work: Work);
begin
  undefine work;
  work.valid := false;
end;

procedure clear_stage(var stage: ReplayStage);
begin
  undefine stage;
  stage.valid := false;
end;

procedure clear_buffer(b: BufferIndex);
begin
  undefine buffers[b];
  buffers[b].state := BUFFER_FREE;
  buffers[b].data := CONTENT_ZERO;
  buffers[b].metadata := false;
  buffers[b].verified := false;
end;

procedure clear_rx();
begin
  undefine rx;
  rx.kind := PIECE_NONE;
end;

-- Slot in use by a record between verify and release
function slot_busy(s: Slot): boolean;
begin
  if verifier.valid & verifier.slot = s then return true; endif;
  if release.valid & release.slot = s then return true; endif;
  return false;
end;

function replay_busy(): boolean;
begin
  return replay[2].valid | replay[3].valid | restore_pending;
end;

-- Decide a counter against a window snapshot
function window_accepts(w: Window; c: Counter): boolean;
begin
  if !w.seen | c > w.mark then
    return true;
  endif;
  if c = w.mark | w.mark - c >= WINDOW then
    return false;
  endif;
  return !w.bitmap[w.mark - c - 1];
end;

-- Update a window snapshot with an accepted counter
function window_update(w: Window; c: Counter): Window;
var next: Window;
var shift: 0..MAX_COUNTER + 1;
begin
  next := w;
  if !w.seen then
    next.seen := true;
    next.mark := c;
    for i: WindowBit do next.bitmap[i] := false; endfor;
  elsif c > w.mark then
    shift := c - w.mark;
    for i: WindowBit do
      if i = shift - 1 then
        next.bitmap[i] := true;
      elsif i >= shift then
        next.bitmap[i] := w.bitmap[i - shift];
      else
        next.bitmap[i] := false;
      endif;
    endfor;
    next.mark := c;
  else
    next.bitmap[w.mark - c - 1] := true;
  endif;
  return next;
end;

-- Merge a restored mark: the larger mark, with every counter up to the restored one seen
function window_restore(w: Window; c: Counter): Window;
var next: Window;
begin
  next := w;
  if !w.seen | c >= w.mark then
    next.seen := true;
    next.mark := c;
    for i: WindowBit do next.bitmap[i] := true; endfor;
  else
    for i: WindowBit do
      if w.mark - c <= i + 1 then next.bitmap[i] := true; endif;
    endfor;
  endif;
  return next;
end;

function window_equal(a: Window; b: Window): boolean;
begin
  if a.seen != b.seen then return false; endif;
  if !a.seen then return true; endif;
  if a.mark != b.mark then return false; endif;
  for i: WindowBit do
    if a.bitmap[i] != b.bitmap[i] then return false; endif;
  endfor;
  return true;
end;

-- Scrub every buffer and drop records in flight
procedure zeroize_records();
var held: boolean;
begin
  held := verifier.valid & verifier.phase = PHASE_REPLAY;
  for b: BufferIndex do
    if buffers[b].state != BUFFER_FREE & !(held & verifier.buffer = b) then
      buffers[b].state := BUFFER_SCRUB;
      buffers[b].verified := false;
    endif;
  endfor;
  for i: BufferIndex do undefine queue[i]; endfor;
  queue_count := 0;
  clear_work(release);
  -- let a record in anti-replay finish its window update, then drop it
  if held then
    verifier.pass := false;
    buffers[verifier.buffer].verified := false;
  else
    clear_work(verifier);
  endif;
end;

-- One clock cycle with the host's TLP choice and the enclave's posted credit
procedure cycle(credit: boolean);
var b: BufferIndex;
var found: boolean;
var stall: boolean;
var written: boolean;
var entry: QueueEntry;
var can_enter: boolean;
var in_flight: boolean;
begin
  written := false;
  window_start := window;

  -- release or drop the record leaving anti-replay
  if release.valid then
    b := release.buffer;
    if !release.pass then
      buffers[b].state := BUFFER_SCRUB;
      buffers[b].verified := false;
      clear_work(release);
    elsif credit & link_up then
      assert buffers[b].state = BUFFER_CLOSED "release from a buffer that is not closed";
      assert buffers[b].verified & buffers[b].data = CONTENT_AUTHENTIC "plaintext released before its tag passed";
      assert slots[release.slot].valid & slots[release.slot].version = release.version "release keystream from a different key";
      buffers[b].state := BUFFER_SCRUB;
      buffers[b].verified := false;
      clear_work(release);
    endif;
  endif;

  -- an operation enters only while no operation of the context is in the decide or write stage
  in_flight := replay[2].valid | replay[3].valid;
  can_enter := !in_flight & !sweep;

  -- write stage: decide against the entry read at entry and write it back
  if replay[3].valid then
    if replay[3].restore then
      window := window_restore(replay[3].snapshot, replay[3].value);
    else
      assert verifier.valid & verifier.phase = PHASE_REPLAY "check result without its record";
      if window_accepts(replay[3].snapshot, replay[3].value) then
        assert replay[3].expect "check accepted against the order of entry";
        assert !accepted[replay[3].value] "counter accepted twice";
        assert !(replay[3].snapshot.seen & replay[3].value + WINDOW = replay[3].snapshot.mark)
          "counter exactly one window behind the mark accepted";
        accepted[replay[3].value] := true;
        window := window_update(replay[3].snapshot, replay[3].value);
      else
        assert !replay[3].expect "check refused against the order of entry";
        assert accepted[replay[3].value] |
               (replay[3].snapshot.seen & replay[3].value + WINDOW <= replay[3].snapshot.mark) |
               (restored & replay[3].value <= restored_mark)
          "fresh counter refused";
        verifier.pass := false;
      endif;
      verifier.phase := PHASE_DONE;
    endif;
  endif;

  -- hand a decided record to release, or drop it
  if verifier.valid & verifier.phase = PHASE_DONE then
    if !verifier.pass then
      buffers[verifier.buffer].state := BUFFER_SCRUB;
      buffers[verifier.buffer].verified := false;
      clear_work(verifier);
    elsif !release.valid then
      release := verifier;
      undefine release.phase;
      clear_work(verifier);
    endif;
  endif;

  -- the pipeline has drained: the window must be what the operations give in order of entry
  if replay[3].valid & !replay[2].valid then
    assert window_equal(window, reference) "window differs from its operations in order of entry";
  endif;

  -- enter the read stage, a held restore first; the entry is read at the end of this cycle
  replay[3] := replay[2];
  clear_stage(replay[2]);
  if !in_flight then
    undefine reference;
    if (can_enter & restore_pending) | (can_enter & verifier.valid & verifier.phase = PHASE_CHECK) then
      reference := window;
    endif;
  endif;
  if can_enter & restore_pending then
    replay[2].valid := true;
    replay[2].restore := true;
    replay[2].value := restore_value;
    replay[2].snapshot := window_start;
    replay[2].expect := false;
    reference := window_restore(reference, restore_value);
    if !restored then
      restored := true;
      restored_mark := restore_value;
    elsif restore_value > restored_mark then
      restored_mark := restore_value;
    endif;
    restore_pending := false;
    undefine restore_value;
  elsif can_enter & verifier.valid & verifier.phase = PHASE_CHECK then
    replay[2].valid := true;
    replay[2].restore := false;
    replay[2].value := verifier.counter;
    replay[2].snapshot := window_start;
    replay[2].expect := window_accepts(reference, verifier.counter);
    if replay[2].expect then
      reference := window_update(reference, verifier.counter);
    endif;
    verifier.phase := PHASE_REPLAY;
  endif;

  -- finish verify
  if verifier.valid & verifier.phase = PHASE_HASH then
    if verifier.cycles > 0 then
      verifier.cycles := verifier.cycles - 1;
    elsif !verifier.pass then
      buffers[verifier.buffer].state := BUFFER_SCRUB;
      clear_work(verifier);
    else
      buffers[verifier.buffer].verified := true;
      verifier.phase := PHASE_CHECK;
      undefine verifier.cycles;
    endif;
  endif;

  -- start verify of the oldest closed record
  if !verifier.valid & queue_count > 0 then
    entry := queue[0];
    for i: BufferIndex do
      if i + 1 < queue_count then
        queue[i] := queue[i + 1];
      else
        undefine queue[i];
      endif;
    endfor;
    queue_count := queue_count - 1;
    verifier.valid := true;
    verifier.phase := PHASE_HASH;
    verifier.buffer := entry.buffer;
    verifier.counter := entry.counter;
    verifier.cycles := VERIFY_CYCLES - 1;
    if entry.epoch = epoch then
      verifier.slot := active;
    else
      verifier.slot := 1 - active;
    endif;
    verifier.version := slots[verifier.slot].version;
    verifier.pass := slots[verifier.slot].valid & (entry.epoch = epoch | grace) &
                     buffers[entry.buffer].data = CONTENT_AUTHENTIC;
  endif;

  -- take the offered piece into a hold buffer
  if rx.kind != PIECE_NONE then
    if !link_up then
      clear_rx();
    else
      found := false;
      for i: BufferIndex do
        if !found & buffers[i].state = BUFFER_OPEN & buffers[i].index = rx.index then
          found := true;
          b := i;
        endif;
      endfor;
      stall := false;
      if !found then
        for i: BufferIndex do
          if !found & buffers[i].state = BUFFER_FREE then
            found := true;
            b := i;
          endif;
        endfor;
        if found then
          assert buffers[b].data = CONTENT_ZERO & !buffers[b].metadata "buffer reused before scrub";
          buffers[b].state := BUFFER_OPEN;
          buffers[b].index := rx.index;
        else
          for i: BufferIndex do
            if buffers[i].state = BUFFER_CLOSED | buffers[i].state = BUFFER_SCRUB then
              stall := true;
            endif;
          endfor;
        endif;
      endif;
      if found then
        assert buffers[b].state = BUFFER_OPEN "write to a closed buffer";
        written := true;
        if rx.kind = PIECE_DATA then
          buffers[b].data := rx.data;
        else
          buffers[b].metadata := true;
          buffers[b].counter := rx.counter;
          buffers[b].epoch := rx.epoch;
        endif;
        if buffers[b].data != CONTENT_ZERO & buffers[b].metadata then
          buffers[b].state := BUFFER_CLOSED;
          queue[queue_count].buffer := b;
          queue[queue_count].counter := buffers[b].counter;
          queue[queue_count].epoch := buffers[b].epoch;
          queue_count := queue_count + 1;
        endif;
        clear_rx();
      elsif !stall then
        -- every buffer open, drop and count
        clear_rx();
      endif;
    endif;
  endif;

  -- scrub one buffer a cycle, behind the write port
  if !written then
    found := false;
    for i: BufferIndex do
      if !found & buffers[i].state = BUFFER_SCRUB then
        found := true;
        clear_buffer(i);
      endif;
    endfor;
  endif;
end;

-- Host TLP offered on H RX, and the cycle it is offered in
ruleset index: RecordIndex; forged: boolean; credit: boolean do
  rule "data piece"
    rx.kind = PIECE_NONE & pieces_sent < PIECES
  ==>
  begin
    pieces_sent := pieces_sent + 1;
    rx.kind := PIECE_DATA;
    rx.index := index;
    if forged then rx.data := CONTENT_FORGED; else rx.data := CONTENT_AUTHENTIC; endif;
    cycle(credit);
  end;
endruleset;

ruleset index: RecordIndex; counter: Counter; record_epoch: Epoch; credit: boolean do
  rule "metadata piece"
    rx.kind = PIECE_NONE & pieces_sent < PIECES
  ==>
  begin
    pieces_sent := pieces_sent + 1;
    rx.kind := PIECE_METADATA;
    rx.index := index;
    rx.counter := counter;
    rx.epoch := record_epoch;
    cycle(credit);
  end;
endruleset;

-- Cycle without a new TLP
ruleset credit: boolean do
  rule "cycle"
    true
  ==>
  begin
    cycle(credit);
  end;
endruleset;

-- Hold timeout of an open buffer
ruleset b: BufferIndex do
  rule "hold timeout"
    buffers[b].state = BUFFER_OPEN & controls_used < CONTROLS
  ==>
  begin
    controls_used := controls_used + 1;
    buffers[b].state := BUFFER_SCRUB;
    cycle(false);
  end;
endruleset;

-- Key manager writes the next key into a slot
ruleset s: Slot do
  rule "key write"
    controls_used < CONTROLS &
    !(s = active & slots[s].valid) & !(s != active & grace) & !slot_busy(s)
  ==>
  begin
    controls_used := controls_used + 1;
    slots[s].valid := true;
    slots[s].version := 1 - slots[s].version;
    cycle(false);
  end;
endruleset;

-- Rollover at a record boundary, then the end of grace
rule "rollover"
  controls_used < CONTROLS & !grace & slots[1 - active].valid
==>
begin
  controls_used := controls_used + 1;
  active := 1 - active;
  epoch := 1 - epoch;
  grace := true;
  cycle(false);
end;

rule "grace end"
  grace
==>
begin
  grace := false;
  cycle(false);
end;

-- Enclave restores the anti-replay mark
ruleset value: 1..MAX_COUNTER - 1 do
  rule "mark restore"
    controls_used < CONTROLS & !restore_pending
  ==>
  begin
    controls_used := controls_used + 1;
    restore_pending := true;
    restore_value := value;
    cycle(false);
  end;
endruleset;

-- Post-reset sweep of the anti-replay entries ends
rule "sweep end"
  sweep
==>
begin
  sweep := false;
  cycle(false);
end;

-- Zeroize of the context
rule "zeroize"
  controls_used < CONTROLS
==>
begin
  controls_used := controls_used + 1;
  for s: Slot do slots[s].valid := false; endfor;
  grace := false;
  zeroize_records();
  cycle(false);
end;

-- Enclave link down and up
rule "enclave link down"
  controls_used < CONTROLS & link_up
==>
begin
  controls_used := controls_used + 1;
  link_up := false;
  for s: Slot do slots[s].valid := false; endfor;
  grace := false;
  zeroize_records();
  cycle(false);
end;

-- Bridge reset, then the enclave restores the anti-replay mark before any key load
rule "bridge reset"
  controls_used < CONTROLS
==>
var highest: Counter;
var any: boolean;
begin
  controls_used := controls_used + 1;
  for b: BufferIndex do clear_buffer(b); endfor;
  for i: BufferIndex do undefine queue[i]; endfor;
  queue_count := 0;
  clear_work(verifier);
  for i: 2..3 do clear_stage(replay[i]); endfor;
  clear_work(release);
  clear_rx();
  restore_pending := false;
  undefine restore_value;
  sweep := true;
  for s: Slot do slots[s].valid := false; endfor;
  grace := false;
  link_up := true;
  any := false;
  highest := 0;
  for c: Counter do
    if accepted[c] then any := true; highest := c; endif;
  endfor;
  undefine window;
  window.seen := any;
  for i: WindowBit do window.bitmap[i] := any; endfor;
  if any then
    window.mark := highest;
    if !restored | highest > restored_mark then
      restored := true;
      restored_mark := highest;
    endif;
  endif;
  undefine reference;
end;

rule "enclave link up"
  !link_up
==>
begin
  link_up := true;
  cycle(false);
end;

startstate
begin
  for b: BufferIndex do clear_buffer(b); endfor;
  for i: BufferIndex do undefine queue[i]; endfor;
  queue_count := 0;
  clear_work(verifier);
  for i: 2..3 do clear_stage(replay[i]); endfor;
  clear_work(release);
  undefine window;
  window.seen := false;
  for i: WindowBit do window.bitmap[i] := false; endfor;
  undefine reference;
  restore_pending := false;
  undefine restore_value;
  sweep := false;
  slots[0].valid := true;
  slots[0].version := 0;
  slots[1].valid := true;
  slots[1].version := 0;
  active := 0;
  epoch := 0;
  grace := false;
  link_up := true;
  clear_rx();
  pieces_sent := 0;
  controls_used := 0;
  for c: Counter do accepted[c] := false; endfor;
  restored := false;
  undefine restored_mark;
end;

invariant "closed buffer is outside the match set and unchanged"
  forall b: BufferIndex do
    buffers[b].verified -> (buffers[b].state = BUFFER_CLOSED & buffers[b].data = CONTENT_AUTHENTIC)
  endforall;


function drained(): boolean;
begin
  if rx.kind != PIECE_NONE | queue_count != 0 | verifier.valid | replay_busy() | release.valid then
    return false;
  endif;
  for b: BufferIndex do
    if buffers[b].state = BUFFER_CLOSED | buffers[b].state = BUFFER_SCRUB then
      return false;
    endif;
  endfor;
  return true;
end;

liveness "closed records drain" drained();
