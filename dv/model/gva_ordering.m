-- Guava-NTB ordering protocol

const
  ENCLAVE: 0;
  HOST: 1;
  OUTBOUND: 0;
  INBOUND: 1;

  -- posted TLPs taken from each RX, by source side
  ENCLAVE_POSTED: 2;
  HOST_POSTED: 3;

  -- copy engine descriptors, one record each
  DESCRIPTORS: 2;
  NO_DESCRIPTOR: 2;
  ENGINE_WRITES: 4;

  -- events charged for the engine's program, which leaves three for the rest
  PROGRAM_EVENTS: 2;

  -- numbers of a flow: its own TLPs and the engine's spill writes
  MAX_POSTED: 4;

  -- forwarded reads each side issues, through one tag per direction
  READS: 1;

  -- requests and link events the environment makes in one run
  EVENTS: 5;

  POSTED_DEPTH: 8;
  COMPLETION_DEPTH: 3;
  INTERRUPT_DEPTH: 3;
  PENDING_DEPTH: 1;
  RECORDS: 2;

type
  Side: 0..1;
  Flow: 0..1;
  PostedCount: 0..MAX_POSTED;
  PostedIndex: 0..MAX_POSTED-1;
  ReadCount: 0..READS;
  ReadIndex: 0..READS-1;
  Generation: 0..1;
  RecordIndex: 0..RECORDS-1;
  Pieces: 1..2;
  Owed: 0..4;

  DescriptorCount: 0..DESCRIPTORS;
  DescriptorIndex: 0..DESCRIPTORS-1;
  LocalCount: 0..ENGINE_WRITES;
  LocalIndex: 0..ENGINE_WRITES-1;

  PostedPointer: 0..POSTED_DEPTH;
  CompletionPointer: 0..COMPLETION_DEPTH;
  InterruptPointer: 0..INTERRUPT_DEPTH;
  PendingIndex: 0..PENDING_DEPTH-1;

  -- who made a posted entry: the flow, or the engine (no number on E TX)
  Owner: enum { OWN_FLOW, OWN_FILL, OWN_STATUS, OWN_SPILL_DATA, OWN_SPILL_META };

  -- posted path entry: a TLP or a retire marker
  PostedEntry: record
    marker: boolean;
    owner: Owner;
    number: PostedIndex;
    last: boolean;
    pieces: Pieces;
    origin: PostedIndex;
    local: LocalIndex;
    descriptor: DescriptorIndex;
  end;

  CompletionKind: enum { CPL_DATA, CPL_ABORT, CPL_REGISTER, CPL_COPY_STATUS };

  -- local is the count of engine writes in tx_order(E) P, zero on side H
  CompletionEntry: record
    kind: CompletionKind;
    read: ReadIndex;
    stamp: PostedCount;
    local: LocalCount;
    consumer: DescriptorCount;
  end;

  InterruptEntry: record
    stamp: PostedCount;
    local: LocalCount;
  end;

  TagState: enum { TAG_FREE, TAG_QUEUED, TAG_SENT };

  TagEntry: record
    state: TagState;
    generation: Generation;
    read: ReadIndex;
    stamp: PostedCount;
    local: LocalCount;
  end;

  IngressEntry: record
    read: ReadIndex;
    stamp: PostedCount;
  end;

  PendingCompletion: record
    valid: boolean;
    generation: Generation;
  end;

  ReadState: enum { READ_IDLE, READ_WAIT, READ_DONE };

  HoldRecord: record
    data: boolean;
    metadata: boolean;
  end;

  Operation: enum { OP_SPILL, OP_FILL };

  -- engine read: spill source read on E TX, or sealed fill read on H TX
  EngineRead: enum { EREAD_NONE, EREAD_QUEUED, EREAD_ANSWERED };

  -- spill write after its outcome SEALED waits for the metadata report
  EngineWrite: enum { EWRITE_NONE, EWRITE_META };

  -- the record of a descriptor: open, written, failed, or not written
  RecordResult: enum { RECORD_OPEN, RECORD_DONE, RECORD_FAILED, RECORD_DROPPED };

  DescriptorPhase: enum { DESC_FREE, DESC_POSTED, DESC_STARTED, DESC_RETIRED };

  Descriptor: record
    phase: DescriptorPhase;
    op: Operation;
    read: EngineRead;
    read_stamp: PostedCount;
    read_local: LocalCount;
    write: EngineWrite;
    result: RecordResult;
    -- ghost: read reached its completer or ended, fill write reached memory
    read_done: boolean;
    fill_sent: boolean;
    metadata_sent: boolean;
    status_written: boolean;
    status_sent: boolean;
  end;

  EngineState: enum { ENGINE_RUNNING, ENGINE_STOPPING, ENGINE_STOPPED };

var
  -- environment budget and link state per side
  events: 0..EVENTS;
  link_up: array [Side] of boolean;

  -- posted numbering per flow
  posted_next: array [Flow] of PostedCount;
  posted_sent: array [Flow] of PostedCount;
  posted_queue: array [Flow] of array [0..POSTED_DEPTH-1] of PostedEntry;
  posted_count: array [Flow] of PostedPointer;

  -- inbound stage record state
  hold: array [RecordIndex] of HoldRecord;

  -- forwarded reads, indexed by requester side
  reads_issued: array [Side] of ReadCount;
  ingress_queue: array [Side] of array [0..READS-1] of IngressEntry;
  ingress_count: array [Side] of ReadCount;
  tag: array [Side] of TagEntry;
  pending: array [Side] of array [PendingIndex] of PendingCompletion;

  -- TX completion and interrupt queues per side
  completion_queue: array [Side] of array [0..COMPLETION_DEPTH-1] of CompletionEntry;
  completion_count: array [Side] of CompletionPointer;
  interrupt_queue: array [Side] of array [0..INTERRUPT_DEPTH-1] of InterruptEntry;
  interrupt_count: array [Side] of InterruptPointer;

  -- ghost state of the observers at each TX
  owed: array [Flow] of array [PostedIndex] of Owed;
  wanted: array [Flow] of array [PostedIndex] of Owed;
  delivered: array [Flow] of array [PostedIndex] of Owed;
  read_state: array [Side] of array [ReadIndex] of ReadState;
  register_read: ReadState;

  -- tx_order(E) local stamp: engine writes entered and sent or flushed
  local_entered: LocalCount;
  local_sent: LocalCount;

  -- copy engine
  engine: EngineState;
  engine_cancelled: boolean;
  descriptor: array [DescriptorIndex] of Descriptor;
  descriptors_posted: DescriptorCount;
  descriptors_started: DescriptorCount;
  consumer: DescriptorCount;
  first_failure: 0..NO_DESCRIPTOR;
  enclave_posted: 0..ENCLAVE_POSTED;

  -- a run either uses records, splits and doorbells, or the engine
  records_used: boolean;

  -- ghost state of the engine's memory observers
  local_gone: array [LocalIndex] of boolean;
  copy_status_read: ReadState;

function flow_toward(side: Side): Flow;
begin
  return 1 - side;
end;

-- Check that every posted TLP taken before the stamp has fully left
procedure check_order(flow: Flow; stamp: PostedCount);
begin
  for k: PostedIndex do
    if k < stamp then
      assert owed[flow][k] = 0 "completion, read or interrupt passed an earlier posted write";
    endif;
  endfor;
end;

-- Check that every engine write taken by tx_order(E) before the stamp has left
procedure check_local(local: LocalCount);
begin
  for k: LocalIndex do
    if k < local then
      assert local_gone[k] "request, completion or interrupt passed an earlier engine write";
    endif;
  endfor;
end;

procedure push_entry(flow: Flow; entry: PostedEntry);
begin
  assert posted_count[flow] < POSTED_DEPTH "posted queue overflow";
  posted_queue[flow][posted_count[flow]] := entry;
  posted_count[flow] := posted_count[flow] + 1;
end;

procedure push_posted(flow: Flow; marker: boolean; number: PostedIndex; last: boolean; pieces: Pieces);
var entry: PostedEntry;
begin
  undefine entry;
  entry.marker := marker;
  entry.owner := OWN_FLOW;
  entry.number := number;
  entry.last := last;
  entry.pieces := pieces;
  entry.origin := number;
  push_entry(flow, entry);
  if marker then
    owed[flow][number] := owed[flow][number] + 1;
  else
    owed[flow][number] := owed[flow][number] + pieces;
    wanted[flow][number] := wanted[flow][number] + pieces;
  endif;
end;

-- Engine spill write numbered in the outbound flow: data TLP or metadata write
procedure push_spill(owner: Owner; marker: boolean; number: PostedIndex; last: boolean; d: DescriptorIndex);
begin
  push_posted(OUTBOUND, marker, number, last, 1);
  posted_queue[OUTBOUND][posted_count[OUTBOUND] - 1].owner := owner;
  posted_queue[OUTBOUND][posted_count[OUTBOUND] - 1].descriptor := d;
end;

-- Engine write into tx_order(E) P under the local stamp
procedure push_local(owner: Owner; d: DescriptorIndex);
var entry: PostedEntry;
begin
  undefine entry;
  entry.marker := false;
  entry.owner := owner;
  entry.last := true;
  entry.pieces := 1;
  entry.local := local_entered;
  entry.descriptor := d;
  push_entry(INBOUND, entry);
  local_entered := local_entered + 1;
end;

procedure pop_posted(flow: Flow);
begin
  for i: 0..POSTED_DEPTH-2 do
    if i + 1 < posted_count[flow] then
      posted_queue[flow][i] := posted_queue[flow][i + 1];
    else
      undefine posted_queue[flow][i];
    endif;
  endfor;
  undefine posted_queue[flow][POSTED_DEPTH - 1];
  posted_count[flow] := posted_count[flow] - 1;
end;

-- Local stamp of a queue entry: engine writes taken by tx_order(E)
function local_stamp(side: Side): LocalCount;
begin
  if side = ENCLAVE then
    return local_entered;
  else
    return 0;
  endif;
end;

procedure push_completion(side: Side; kind: CompletionKind; read: ReadIndex; stamp: PostedCount);
var slot: CompletionPointer;
begin
  assert completion_count[side] < COMPLETION_DEPTH "completion queue overflow";
  slot := completion_count[side];
  completion_queue[side][slot].kind := kind;
  completion_queue[side][slot].read := read;
  completion_queue[side][slot].stamp := stamp;
  completion_queue[side][slot].local := local_stamp(side);
  completion_count[side] := completion_count[side] + 1;
end;

procedure pop_completion(side: Side);
begin
  for i: 0..COMPLETION_DEPTH-2 do
    if i + 1 < completion_count[side] then
      completion_queue[side][i] := completion_queue[side][i + 1];
    else
      undefine completion_queue[side][i];
    endif;
  endfor;
  undefine completion_queue[side][COMPLETION_DEPTH - 1];
  completion_count[side] := completion_count[side] - 1;
end;

procedure push_interrupt(side: Side; stamp: PostedCount);
begin
  assert interrupt_count[side] < INTERRUPT_DEPTH "interrupt queue overflow";
  interrupt_queue[side][interrupt_count[side]].stamp := stamp;
  interrupt_queue[side][interrupt_count[side]].local := local_stamp(side);
  interrupt_count[side] := interrupt_count[side] + 1;
end;

procedure pop_interrupt(side: Side);
begin
  for i: 0..INTERRUPT_DEPTH-2 do
    if i + 1 < interrupt_count[side] then
      interrupt_queue[side][i] := interrupt_queue[side][i + 1];
    else
      undefine interrupt_queue[side][i];
    endif;
  endfor;
  undefine interrupt_queue[side][INTERRUPT_DEPTH - 1];
  interrupt_count[side] := interrupt_count[side] - 1;
end;

procedure free_tag(requester: Side);
begin
  tag[requester].state := TAG_FREE;
  tag[requester].generation := 1 - tag[requester].generation;
  undefine tag[requester].read;
  undefine tag[requester].stamp;
  undefine tag[requester].local;
end;

-- Answer a forwarded read with Completer Abort unless its requester is gone
procedure abort_read(requester: Side; read: ReadIndex);
begin
  if link_up[requester] then
    push_completion(requester, CPL_ABORT, read, posted_next[flow_toward(requester)]);
  endif;
end;

-- Turn queued writes toward a side whose link went down into markers
procedure flush_posted(flow: Flow);
begin
  for i: 0..POSTED_DEPTH-1 do
    if i < posted_count[flow] then
      if posted_queue[flow][i].owner = OWN_FILL | posted_queue[flow][i].owner = OWN_STATUS then
        posted_queue[flow][i].marker := true;
      elsif !posted_queue[flow][i].marker then
        owed[flow][posted_queue[flow][i].origin] := owed[flow][posted_queue[flow][i].origin] - posted_queue[flow][i].pieces + 1;
        wanted[flow][posted_queue[flow][i].origin] := wanted[flow][posted_queue[flow][i].origin] - posted_queue[flow][i].pieces;
        posted_queue[flow][i].marker := true;
        posted_queue[flow][i].pieces := 1;
      endif;
    endif;
  endfor;
end;

-- Engine error: the first failure in ring order decides, and nothing new starts
procedure note_failure(d: DescriptorIndex);
begin
  if first_failure = NO_DESCRIPTOR | d < first_failure then
    first_failure := d;
  endif;
  if engine = ENGINE_RUNNING then
    engine := ENGINE_STOPPING;
  endif;
end;

-- A descriptor after the first failure, or any after enclave link down
function cancelled(d: DescriptorIndex): boolean;
begin
  return engine_cancelled | (first_failure != NO_DESCRIPTOR & first_failure < d);
end;

-- Every earlier fill descriptor wrote its record to enclave memory or failed
function earlier_fills_in_memory(d: DescriptorIndex): boolean;
begin
  for e: DescriptorIndex do
    if e < d & descriptor[e].op = OP_FILL & !descriptor[e].fill_sent &
       (descriptor[e].result = RECORD_OPEN | descriptor[e].result = RECORD_DONE) then
      return false;
    endif;
  endfor;
  return true;
end;

-- Every earlier descriptor of operation op has its read done
function earlier_reads_done(d: DescriptorIndex; op: Operation): boolean;
begin
  for e: DescriptorIndex do
    if e < d & descriptor[e].op = op & !descriptor[e].read_done then
      return false;
    endif;
  endfor;
  return true;
end;

-- Engine write leaves E TX: a fill record or a status word reaches enclave memory
procedure engine_write_sent(owner: Owner; d: DescriptorIndex);
begin
  switch owner
  case OWN_FILL:
    assert earlier_reads_done(d, OP_SPILL) "fill write passed an earlier spill read";
    descriptor[d].fill_sent := true;
  case OWN_STATUS:
    assert !descriptor[d].status_sent "status word sent twice";
    descriptor[d].status_sent := true;
  else
    error "engine write of unknown kind";
  endswitch;
end;

-- tx_order(H) reports a spill record's metadata write sent or flushed
procedure metadata_report(d: DescriptorIndex; flushed: boolean);
begin
  assert descriptor[d].phase = DESC_STARTED & descriptor[d].write = EWRITE_META "unexpected metadata report";
  descriptor[d].write := EWRITE_NONE;
  if flushed then
    descriptor[d].result := RECORD_FAILED;
    note_failure(d);
  else
    descriptor[d].metadata_sent := true;
    descriptor[d].result := RECORD_DONE;
  endif;
end;

-- Every request of the descriptors before d has ended
function drained(d: DescriptorCount): boolean;
begin
  for e: DescriptorIndex do
    if e < d & (descriptor[e].read != EREAD_NONE | descriptor[e].write != EWRITE_NONE) then
      return false;
    endif;
  endfor;
  return true;
end;

-- A descriptor may start: same operation as the one before, or a drained engine
function may_start(d: DescriptorIndex): boolean;
begin
  if d = 0 then
    return true;
  elsif descriptor[d].op = descriptor[d - 1].op then
    return true;
  else
    return drained(d);
  endif;
end;

-- gva_copy: take the final completion of a read and write its record
procedure take_completion(d: DescriptorIndex; ok: boolean);
var number: PostedIndex;
begin
  descriptor[d].read := EREAD_NONE;
  undefine descriptor[d].read_stamp;
  undefine descriptor[d].read_local;
  if !ok then
    descriptor[d].result := RECORD_FAILED;
    note_failure(d);
  elsif descriptor[d].op = OP_FILL & !link_up[ENCLAVE] then
    -- fill data that arrives while the enclave link is down is dropped
    descriptor[d].result := RECORD_DROPPED;
  elsif descriptor[d].op = OP_SPILL then
    -- spill write numbered in the outbound flow, sealed or dropped
    number := posted_next[OUTBOUND];
    posted_next[OUTBOUND] := posted_next[OUTBOUND] + 1;
    if link_up[HOST] then
      push_spill(OWN_SPILL_DATA, false, number, false, d);
      push_spill(OWN_SPILL_META, false, number, true, d);
      descriptor[d].write := EWRITE_META;
    else
      push_posted(OUTBOUND, true, number, true, 1);
      descriptor[d].result := RECORD_FAILED;
      note_failure(d);
    endif;
  else
    -- fill write into tx_order(E) P ends the record
    push_local(OWN_FILL, d);
    descriptor[d].result := RECORD_DONE;
  endif;
end;

-- Take a host posted TLP into the inbound stage
procedure inbound_posted(number: PostedIndex; kind: 0..3; split: boolean);
var completed: 0..RECORDS;
var first: boolean;
begin
  switch kind
  case 0:
    -- plain write
    if split then push_posted(INBOUND, false, number, true, 2);
    else push_posted(INBOUND, false, number, true, 1); endif;
  case 1, 2:
    -- data piece of record 0 or 1
    if hold[kind - 1].metadata then
      push_posted(INBOUND, false, number, true, 1);
      hold[kind - 1].data := false;
      hold[kind - 1].metadata := false;
    else
      hold[kind - 1].data := true;
      push_posted(INBOUND, true, number, true, 1);
    endif;
  case 3:
    -- one metadata TLP for records 0 and 1
    completed := 0;
    for r: RecordIndex do
      if hold[r].data then completed := completed + 1; endif;
    endfor;
    if completed = 0 then
      push_posted(INBOUND, true, number, true, 1);
    endif;
    first := true;
    for r: RecordIndex do
      if hold[r].data then
        push_posted(INBOUND, false, number, !(first & completed = 2), 1);
        first := false;
        hold[r].data := false;
        hold[r].metadata := false;
      else
        hold[r].metadata := true;
      endif;
    endfor;
  endswitch;
end;

-- Take an enclave posted TLP into the outbound stage
procedure outbound_posted(number: PostedIndex; kind: 0..2; split: boolean);
var pieces: Pieces;
begin
  if split then pieces := 2; else pieces := 1; endif;
  switch kind
  case 0:
    -- plain write
    push_posted(OUTBOUND, false, number, true, pieces);
  case 1:
    -- sealed record, last data TLP followed by its metadata write
    push_posted(OUTBOUND, false, number, false, pieces);
    push_posted(OUTBOUND, false, number, true, 1);
  case 2:
    -- register write rings a host doorbell
    push_posted(OUTBOUND, true, number, true, 1);
    push_interrupt(HOST, number + 1);
  endswitch;
end;

-- Environment: host posted TLPs
ruleset kind: 0..3; split: boolean do
  rule "host posted TLP"
    events < EVENTS & link_up[HOST] & posted_next[INBOUND] < HOST_POSTED & (kind = 0 | !split) &
    ((kind = 0 & !split) | descriptors_posted = 0)
  ==>
  var number: PostedIndex;
  begin
    events := events + 1;
    if kind != 0 | split then
      records_used := true;
    endif;
    number := posted_next[INBOUND];
    posted_next[INBOUND] := posted_next[INBOUND] + 1;
    if link_up[ENCLAVE] then
      inbound_posted(number, kind, split);
    else
      push_posted(INBOUND, true, number, true, 1);
    endif;
  end;
endruleset;

-- Environment: enclave posted TLPs
ruleset kind: 0..2; split: boolean do
  rule "enclave posted TLP"
    events < EVENTS & link_up[ENCLAVE] & enclave_posted < ENCLAVE_POSTED & (kind = 0 | !split) &
    ((kind = 0 & !split) | descriptors_posted = 0)
  ==>
  var number: PostedIndex;
  begin
    events := events + 1;
    if kind != 0 | split then
      records_used := true;
    endif;
    enclave_posted := enclave_posted + 1;
    number := posted_next[OUTBOUND];
    posted_next[OUTBOUND] := posted_next[OUTBOUND] + 1;
    if link_up[HOST] then
      outbound_posted(number, kind, split);
    else
      push_posted(OUTBOUND, true, number, true, 1);
    endif;
  end;
endruleset;

-- Environment: forwarded read requests
ruleset requester: Side do
  rule "read request"
    events < EVENTS & link_up[requester] & reads_issued[requester] < READS
  ==>
  var read: ReadIndex;
  begin
    events := events + 1;
    read := reads_issued[requester];
    reads_issued[requester] := reads_issued[requester] + 1;
    read_state[requester][read] := READ_WAIT;
    ingress_queue[requester][ingress_count[requester]].read := read;
    ingress_queue[requester][ingress_count[requester]].stamp := posted_next[requester];
    ingress_count[requester] := ingress_count[requester] + 1;
  end;
endruleset;

-- Environment: host reads doorbell status in BAR0
rule "host register read"
  events < EVENTS & link_up[HOST] & register_read = READ_IDLE & descriptors_posted = 0
==>
begin
  events := events + 1;
  records_used := true;
  register_read := READ_WAIT;
  push_completion(HOST, CPL_REGISTER, 0, posted_next[OUTBOUND]);
end;

-- np_track: give the oldest waiting read a tag
ruleset requester: Side do
  rule "allocate tag"
    ingress_count[requester] > 0 & tag[requester].state = TAG_FREE
  ==>
  var entry: IngressEntry;
  begin
    entry := ingress_queue[requester][0];
    for i: 0..READS-1 do
      if i + 1 < ingress_count[requester] then
        ingress_queue[requester][i] := ingress_queue[requester][i + 1];
      else
        undefine ingress_queue[requester][i];
      endif;
    endfor;
    ingress_count[requester] := ingress_count[requester] - 1;
    if link_up[1 - requester] then
      tag[requester].state := TAG_QUEUED;
      tag[requester].read := entry.read;
      tag[requester].stamp := entry.stamp;
      tag[requester].local := local_stamp(1 - requester);
    else
      abort_read(requester, entry.read);
    endif;
  end;
endruleset;

-- tx_order: send or retire the head of the posted queue
ruleset side: Side do
  rule "send posted"
    posted_count[flow_toward(side)] > 0 &
    (posted_queue[flow_toward(side)][0].marker | link_up[side])
  ==>
  var flow: Flow;
  var head: PostedEntry;
  begin
    flow := flow_toward(side);
    head := posted_queue[flow][0];
    if head.owner = OWN_FILL | head.owner = OWN_STATUS then
      -- engine write under the local stamp, sent or flushed
      assert !local_gone[head.local] "engine write sent twice";
      local_gone[head.local] := true;
      local_sent := local_sent + 1;
      if !head.marker then
        engine_write_sent(head.owner, head.descriptor);
      endif;
      pop_posted(flow);
    else
      assert head.number = posted_sent[flow] "posted entry out of number order";
      assert owed[flow][head.origin] > 0 "posted entry sent twice";
      owed[flow][head.origin] := owed[flow][head.origin] - 1;
      if !head.marker then
        delivered[flow][head.origin] := delivered[flow][head.origin] + 1;
        assert delivered[flow][head.origin] <= wanted[flow][head.origin] "posted TLP duplicated";
      endif;
      if head.owner = OWN_SPILL_DATA & !head.marker then
        assert earlier_reads_done(head.descriptor, OP_FILL) "spill write passed an earlier fill read";
      endif;
      if head.owner = OWN_SPILL_META then
        metadata_report(head.descriptor, head.marker);
      endif;
      if head.pieces = 2 then
        posted_queue[flow][0].pieces := 1;
      else
        if head.last then
          posted_sent[flow] := head.number + 1;
        endif;
        pop_posted(flow);
      endif;
    endif;
  end;
endruleset;

-- tx_order: send a forwarded read toward the completer
ruleset requester: Side do
  rule "send read"
    tag[requester].state = TAG_QUEUED & link_up[1 - requester] &
    posted_sent[requester] >= tag[requester].stamp & local_sent >= tag[requester].local
  ==>
  var slot: PendingIndex;
  var found: boolean;
  begin
    check_order(requester, tag[requester].stamp);
    check_local(tag[requester].local);
    tag[requester].state := TAG_SENT;
    found := false;
    for i: PendingIndex do
      if !found & !pending[requester][i].valid then
        pending[requester][i].valid := true;
        pending[requester][i].generation := tag[requester].generation;
        found := true;
      endif;
    endfor;
    assert found "completer has no room for a read";
  end;
endruleset;

-- Environment: completer answers a read it received
ruleset requester: Side; i: PendingIndex do
  rule "completion from completer"
    pending[requester][i].valid & link_up[1 - requester]
  ==>
  var generation: Generation;
  begin
    generation := pending[requester][i].generation;
    undefine pending[requester][i];
    pending[requester][i].valid := false;
    switch tag[requester].state
    case TAG_SENT:
      if tag[requester].generation = generation then
        if link_up[requester] then
          push_completion(requester, CPL_DATA, tag[requester].read, posted_next[1 - requester]);
        endif;
        free_tag(requester);
      endif;
    case TAG_FREE, TAG_QUEUED:
      -- late completion of a timed-out tag, dropped and counted
    else
      error "completion in unexpected tag state";
    endswitch;
  end;
endruleset;

-- np_track: completion timeout
ruleset requester: Side do
  rule "completion timeout"
    tag[requester].state = TAG_SENT
  ==>
  begin
    abort_read(requester, tag[requester].read);
    free_tag(requester);
  end;
endruleset;

-- tx_order: send the head of the completion queue
ruleset side: Side do
  rule "send completion"
    completion_count[side] > 0 & link_up[side] &
    posted_sent[flow_toward(side)] >= completion_queue[side][0].stamp &
    local_sent >= completion_queue[side][0].local
  ==>
  var head: CompletionEntry;
  begin
    head := completion_queue[side][0];
    check_order(flow_toward(side), head.stamp);
    check_local(head.local);
    switch head.kind
    case CPL_REGISTER:
      assert side = HOST & register_read = READ_WAIT "unexpected register completion";
      register_read := READ_DONE;
    case CPL_COPY_STATUS:
      assert side = ENCLAVE & copy_status_read = READ_WAIT "unexpected engine status completion";
      copy_status_read := READ_DONE;
      for d: DescriptorIndex do
        if d < head.consumer then
          assert descriptor[d].status_sent "engine progress read before its status write";
        endif;
      endfor;
    case CPL_DATA, CPL_ABORT:
      assert read_state[side][head.read] = READ_WAIT "second final completion for one read";
      read_state[side][head.read] := READ_DONE;
    endswitch;
    pop_completion(side);
  end;
endruleset;

-- gva_svc: send the head of the interrupt queue
ruleset side: Side do
  rule "send interrupt"
    interrupt_count[side] > 0 & link_up[side] &
    posted_sent[flow_toward(side)] >= interrupt_queue[side][0].stamp &
    local_sent >= interrupt_queue[side][0].local
  ==>
  begin
    check_order(flow_toward(side), interrupt_queue[side][0].stamp);
    check_local(interrupt_queue[side][0].local);
    pop_interrupt(side);
  end;
endruleset;

-- gva_copy: start descriptor d with its read
procedure start_descriptor(d: DescriptorIndex);
begin
  descriptors_started := descriptors_started + 1;
  descriptor[d].phase := DESC_STARTED;
  descriptor[d].write := EWRITE_NONE;
  descriptor[d].result := RECORD_OPEN;
  descriptor[d].read_done := false;
  descriptor[d].fill_sent := false;
  descriptor[d].metadata_sent := false;
  descriptor[d].status_written := false;
  descriptor[d].status_sent := false;
  if descriptor[d].op = OP_SPILL then
    -- spill source read into tx_order(E) NP
    descriptor[d].read := EREAD_QUEUED;
    descriptor[d].read_stamp := posted_next[INBOUND];
    descriptor[d].read_local := local_entered;
  else
    -- sealed fill read through rx_parse(E), answered at once while H is down
    descriptor[d].read_stamp := posted_next[OUTBOUND];
    descriptor[d].read_local := 0;
    if link_up[HOST] then
      descriptor[d].read := EREAD_QUEUED;
    else
      descriptor[d].read := EREAD_ANSWERED;
      descriptor[d].read_done := true;
    endif;
  endif;
end;

-- Environment: enclave software posts one or two descriptors and writes COPY_PRODUCER
ruleset first: Operation; second: Operation; count: 1..DESCRIPTORS do
  rule "enclave posts descriptors"
    events + PROGRAM_EVENTS <= EVENTS & link_up[ENCLAVE] & descriptors_posted = 0 & !records_used &
    (count = 2 | second = OP_SPILL)
  ==>
  begin
    events := events + PROGRAM_EVENTS;
    descriptor[0].phase := DESC_POSTED;
    descriptor[0].op := first;
    if count = 2 then
      descriptor[1].phase := DESC_POSTED;
      descriptor[1].op := second;
    endif;
    descriptors_posted := count;

    -- the engine is idle, so the first descriptor starts at once
    start_descriptor(0);
  end;
endruleset;

-- gva_copy: start the next descriptor after the drain at a change of operation
rule "engine starts descriptor"
  engine = ENGINE_RUNNING & !engine_cancelled & link_up[ENCLAVE] &
  descriptors_started < descriptors_posted & may_start(descriptors_started)
==>
begin
  start_descriptor(descriptors_started);
end;

-- tx_order(E): send a spill source read, which enclave memory answers
ruleset d: DescriptorIndex do
  rule "send engine read"
    descriptor[d].phase = DESC_STARTED & descriptor[d].op = OP_SPILL &
    descriptor[d].read = EREAD_QUEUED & link_up[ENCLAVE] &
    posted_sent[INBOUND] >= descriptor[d].read_stamp & local_sent >= descriptor[d].read_local
  ==>
  begin
    check_order(INBOUND, descriptor[d].read_stamp);
    check_local(descriptor[d].read_local);
    assert earlier_fills_in_memory(d) "spill read passed an earlier fill write";
    descriptor[d].read_done := true;
    take_completion(d, true);
  end;
endruleset;

-- tx_order(H): send a fill read, which the host answers with the record or a failure
ruleset d: DescriptorIndex do
  rule "send fill read"
    descriptor[d].phase = DESC_STARTED & descriptor[d].op = OP_FILL &
    descriptor[d].read = EREAD_QUEUED & link_up[HOST] &
    posted_sent[OUTBOUND] >= descriptor[d].read_stamp
  ==>
  begin
    check_order(OUTBOUND, descriptor[d].read_stamp);
    descriptor[d].read_done := true;
    take_completion(d, true);
  end;
endruleset;

-- gva_copy: take a Completer Abort made by a read tracker
ruleset d: DescriptorIndex do
  rule "engine takes abort"
    descriptor[d].phase = DESC_STARTED & descriptor[d].read = EREAD_ANSWERED
  ==>
  begin
    take_completion(d, false);
  end;
endruleset;

-- gva_copy: retire the descriptor at COPY_CONSUMER
rule "engine retires descriptor"
  !engine_cancelled & consumer < descriptors_started &
  descriptor[consumer].result != RECORD_OPEN
==>
var d: DescriptorIndex;
var success: boolean;
begin
  d := consumer;
  assert descriptor[d].read = EREAD_NONE & descriptor[d].write = EWRITE_NONE "descriptor retired with a request open";
  success := descriptor[d].result = RECORD_DONE & !cancelled(d);
  if success & descriptor[d].op = OP_SPILL then
    assert descriptor[d].metadata_sent "spill record done before its metadata write was sent";
  endif;
  assert !descriptor[d].status_written "second status write for a descriptor";
  descriptor[d].status_written := true;
  descriptor[d].phase := DESC_RETIRED;

  -- status write, then COPY_CONSUMER, then the interrupt
  push_local(OWN_STATUS, d);
  consumer := consumer + 1;
  if engine = ENGINE_STOPPING & consumer = descriptors_started then
    engine := ENGINE_STOPPED;
    push_interrupt(ENCLAVE, posted_next[INBOUND]);
  elsif consumer = descriptors_posted then
    -- only the last descriptor carries the interrupt flag
    push_interrupt(ENCLAVE, posted_next[INBOUND]);
  endif;
end;

-- gva_copy: stop after enclave link down once every request has ended
rule "engine stops after link down"
  engine_cancelled & engine != ENGINE_STOPPED & drained(DESCRIPTORS)
==>
begin
  engine := ENGINE_STOPPED;
end;

-- Environment: enclave reads COPY_CONSUMER
rule "enclave reads engine progress"
  events < EVENTS & link_up[ENCLAVE] & copy_status_read = READ_IDLE & descriptors_posted != 0
==>
begin
  events := events + 1;
  copy_status_read := READ_WAIT;
  push_completion(ENCLAVE, CPL_COPY_STATUS, 0, posted_next[INBOUND]);
  completion_queue[ENCLAVE][completion_count[ENCLAVE] - 1].consumer := consumer;
end;

-- Link down of one side
ruleset side: Side do
  rule "link down"
    events < EVENTS & link_up[side]
  ==>
  begin
    events := events + 1;
    link_up[side] := false;

    -- drop writes toward the side and keep their numbers as markers
    flush_posted(flow_toward(side));

    -- answer reads forwarded toward the side once
    if tag[1 - side].state = TAG_QUEUED | tag[1 - side].state = TAG_SENT then
      abort_read(1 - side, tag[1 - side].read);
      free_tag(1 - side);
    endif;

    -- answer engine reads toward the side with Completer Abort
    for d: DescriptorIndex do
      if descriptor[d].phase = DESC_STARTED & descriptor[d].read = EREAD_QUEUED &
         ((side = ENCLAVE & descriptor[d].op = OP_SPILL) | (side = HOST & descriptor[d].op = OP_FILL)) then
        descriptor[d].read := EREAD_ANSWERED;
        descriptor[d].read_done := true;
      endif;
    endfor;

    -- enclave link down cancels every descriptor in flight
    if side = ENCLAVE then
      engine_cancelled := true;
    endif;

    -- forget completions the side still owed
    for i: PendingIndex do
      undefine pending[1 - side][i];
      pending[1 - side][i].valid := false;
    endfor;

    -- flush completions and interrupts toward the side
    for i: 0..COMPLETION_DEPTH-1 do undefine completion_queue[side][i]; endfor;
    completion_count[side] := 0;
    for i: 0..INTERRUPT_DEPTH-1 do undefine interrupt_queue[side][i]; endfor;
    interrupt_count[side] := 0;

    -- scrub open hold buffers
    for r: RecordIndex do
      hold[r].data := false;
      hold[r].metadata := false;
    endfor;
  end;
endruleset;

startstate
begin
  events := 0;
  for side: Side do
    link_up[side] := true;
    reads_issued[side] := 0;
    ingress_count[side] := 0;
    for i: 0..READS-1 do undefine ingress_queue[side][i]; endfor;
    tag[side].state := TAG_FREE;
    tag[side].generation := 0;
    undefine tag[side].read;
    undefine tag[side].stamp;
    for i: PendingIndex do
      undefine pending[side][i];
      pending[side][i].valid := false;
    endfor;
    completion_count[side] := 0;
    for i: 0..COMPLETION_DEPTH-1 do undefine completion_queue[side][i]; endfor;
    interrupt_count[side] := 0;
    for i: 0..INTERRUPT_DEPTH-1 do undefine interrupt_queue[side][i]; endfor;
    for read: ReadIndex do read_state[side][read] := READ_IDLE; endfor;
  endfor;
  for flow: Flow do
    posted_next[flow] := 0;
    posted_sent[flow] := 0;
    posted_count[flow] := 0;
    for i: 0..POSTED_DEPTH-1 do undefine posted_queue[flow][i]; endfor;
    for k: PostedIndex do
      owed[flow][k] := 0;
      wanted[flow][k] := 0;
      delivered[flow][k] := 0;
    endfor;
  endfor;
  for r: RecordIndex do
    hold[r].data := false;
    hold[r].metadata := false;
  endfor;
  register_read := READ_IDLE;
  enclave_posted := 0;
  records_used := false;
  local_entered := 0;
  local_sent := 0;
  engine := ENGINE_RUNNING;
  engine_cancelled := false;
  for d: DescriptorIndex do
    undefine descriptor[d];
    descriptor[d].phase := DESC_FREE;
    descriptor[d].read := EREAD_NONE;
    descriptor[d].write := EWRITE_NONE;
  endfor;
  descriptors_posted := 0;
  descriptors_started := 0;
  consumer := 0;
  first_failure := NO_DESCRIPTOR;
  for k: LocalIndex do local_gone[k] := false; endfor;
  copy_status_read := READ_IDLE;
end;

-- Quiescence: nothing queued, tracked or waiting at a completer
function quiescent(): boolean;
begin
  for side: Side do
    if completion_count[side] != 0 | interrupt_count[side] != 0 |
       ingress_count[side] != 0 | tag[side].state != TAG_FREE then
      return false;
    endif;
    for i: PendingIndex do
      if pending[side][i].valid then return false; endif;
    endfor;
  endfor;
  for flow: Flow do
    if posted_count[flow] != 0 then return false; endif;
  endfor;
  for d: DescriptorIndex do
    if descriptor[d].read != EREAD_NONE | descriptor[d].write != EWRITE_NONE then
      return false;
    endif;
  endfor;
  if engine = ENGINE_STOPPING | (engine_cancelled & engine != ENGINE_STOPPED) then
    return false;
  endif;
  if engine = ENGINE_RUNNING & consumer != descriptors_posted then
    return false;
  endif;
  return true;
end;

liveness "work always drains" quiescent();

invariant "every forwarded read gets one final completion"
  quiescent() ->
  forall side: Side do
    forall read: ReadIndex do
      read_state[side][read] != READ_WAIT | !link_up[side]
    endforall
  endforall;

invariant "register read completes"
  quiescent() -> (register_read != READ_WAIT | !link_up[HOST]);

invariant "no posted write lost"
  quiescent() ->
  forall flow: Flow do
    forall k: PostedIndex do
      delivered[flow][k] = wanted[flow][k] & owed[flow][k] = 0
    endforall
  endforall;

invariant "every started descriptor gets one status write or is cancelled by enclave link down"
  quiescent() ->
  forall d: DescriptorIndex do
    descriptor[d].phase != DESC_STARTED | engine_cancelled
  endforall;

invariant "status written exactly for retired descriptors"
  forall d: DescriptorIndex do
    descriptor[d].phase = DESC_FREE | descriptor[d].phase = DESC_POSTED |
    descriptor[d].status_written = (descriptor[d].phase = DESC_RETIRED)
  endforall;

invariant "engine progress read completes"
  quiescent() -> (copy_status_read != READ_WAIT | !link_up[ENCLAVE]);
