-- Guava-NTB inbound record pipeline

const
  BUFFERS: 2;
  INDICES: 2;
  MAX_COUNTER: 3;
  -- anti-replay window, scaled down from 64
  WINDOW: 3;
  VERIFY_CYCLES: 1;
  -- host TLPs and control events the environment makes in one run
  PIECES: 5;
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
  Work: record
    valid: boolean;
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

  ReplayStage: record
    work: Work;
    snapshot: Window;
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
  replay: array [1..3] of ReplayStage;
  release: Work;
  window: Window;
  window_start: Window;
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
  stage.work.valid := false;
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
  for i: 1..3 do
    if replay[i].work.valid & replay[i].work.slot = s then return true; endif;
  endfor;
  if release.valid & release.slot = s then return true; endif;
  return false;
end;

function replay_busy(): boolean;
begin
  return replay[1].work.valid | replay[2].work.valid | replay[3].work.valid;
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

-- Scrub every buffer and drop records in flight
procedure zeroize_records();
var held: boolean;
begin
  for b: BufferIndex do
    held := false;
    for i: 1..3 do
      if replay[i].work.valid & replay[i].work.buffer = b then held := true; endif;
    endfor;
    if buffers[b].state != BUFFER_FREE & !held then
      buffers[b].state := BUFFER_SCRUB;
      buffers[b].verified := false;
    endif;
  endfor;
  for i: BufferIndex do undefine queue[i]; endfor;
  queue_count := 0;
  clear_work(verifier);
  clear_work(release);
  -- let a record in anti-replay finish its window update, then drop it
  for i: 1..3 do
    if replay[i].work.valid then
      replay[i].work.pass := false;
      buffers[replay[i].work.buffer].verified := false;
    endif;
  endfor;
end;

-- One clock cycle with the host's TLP choice and the enclave's posted credit
procedure cycle(credit: boolean);
var b: BufferIndex;
var found: boolean;
var stall: boolean;
var written: boolean;
var entry: QueueEntry;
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

  -- advance the anti-replay pipeline: read, compare, write
  if replay[3].work.valid & !release.valid then
    release := replay[3].work;
    clear_stage(replay[3]);
  endif;
  if replay[2].work.valid & !replay[3].work.valid then
    replay[3] := replay[2];
    if replay[3].work.pass then
      replay[3].work.pass := window_accepts(replay[3].snapshot, replay[3].work.counter);
    endif;
    if window_accepts(replay[3].snapshot, replay[3].work.counter) then
      assert !accepted[replay[3].work.counter] "counter accepted twice";
      assert !(replay[3].snapshot.seen & replay[3].work.counter + WINDOW = replay[3].snapshot.mark)
        "counter exactly one window behind the mark accepted";
      accepted[replay[3].work.counter] := true;
      window := window_update(replay[3].snapshot, replay[3].work.counter);
    else
      assert accepted[replay[3].work.counter] |
             (replay[3].snapshot.seen & replay[3].work.counter + WINDOW <= replay[3].snapshot.mark) |
             (restored & replay[3].work.counter <= restored_mark)
        "fresh counter refused";
    endif;
    clear_stage(replay[2]);
  endif;
  if replay[1].work.valid & !replay[2].work.valid then
    replay[2] := replay[1];
    replay[2].snapshot := window_start;
    clear_stage(replay[1]);
  endif;

  -- finish verify, start anti-replay only when its pipeline is empty
  if verifier.valid & verifier.cycles > 0 then
    verifier.cycles := verifier.cycles - 1;
  elsif verifier.valid then
    if !verifier.pass then
      buffers[verifier.buffer].state := BUFFER_SCRUB;
      clear_work(verifier);
    elsif !replay_busy() then
      buffers[verifier.buffer].verified := true;
      replay[1].work := verifier;
      undefine replay[1].snapshot;
      clear_work(verifier);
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
  for i: 1..3 do clear_stage(replay[i]); endfor;
  clear_work(release);
  clear_rx();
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
    restored := true;
    restored_mark := highest;
  endif;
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
  for i: 1..3 do clear_stage(replay[i]); endfor;
  clear_work(release);
  undefine window;
  window.seen := false;
  for i: WindowBit do window.bitmap[i] := false; endfor;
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

invariant "anti-replay holds one record at a time"
  (replay[1].work.valid ? 1 : 0) + (replay[2].work.valid ? 1 : 0) + (replay[3].work.valid ? 1 : 0) <= 1;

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
