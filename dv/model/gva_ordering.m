-- Guava-NTB ordering protocol

const
  ENCLAVE: 0;
  HOST: 1;
  OUTBOUND: 0;
  INBOUND: 1;

  -- posted TLPs taken from each RX, by source side
  ENCLAVE_POSTED: 2;
  HOST_POSTED: 3;
  MAX_POSTED: 3;

  -- forwarded reads each side issues, through one tag per direction
  READS: 1;

  -- requests and link events the environment makes in one run
  EVENTS: 5;

  POSTED_DEPTH: 4;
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

  PostedPointer: 0..POSTED_DEPTH;
  CompletionPointer: 0..COMPLETION_DEPTH;
  InterruptPointer: 0..INTERRUPT_DEPTH;
  PendingIndex: 0..PENDING_DEPTH-1;

  -- posted path entry: a TLP or a retire marker
  PostedEntry: record
    marker: boolean;
    number: PostedIndex;
    last: boolean;
    pieces: Pieces;
    origin: PostedIndex;
  end;

  CompletionKind: enum { CPL_DATA, CPL_ABORT, CPL_REGISTER };

  CompletionEntry: record
    kind: CompletionKind;
    read: ReadIndex;
    stamp: PostedCount;
  end;

  TagState: enum { TAG_FREE, TAG_QUEUED, TAG_SENT };

  TagEntry: record
    state: TagState;
    generation: Generation;
    read: ReadIndex;
    stamp: PostedCount;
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
  interrupt_queue: array [Side] of array [0..INTERRUPT_DEPTH-1] of PostedCount;
  interrupt_count: array [Side] of InterruptPointer;

  -- ghost state of the observers at each TX
  owed: array [Flow] of array [PostedIndex] of Owed;
  wanted: array [Flow] of array [PostedIndex] of Owed;
  delivered: array [Flow] of array [PostedIndex] of Owed;
  read_state: array [Side] of array [ReadIndex] of ReadState;
  register_read: ReadState;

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

procedure push_posted(flow: Flow; marker: boolean; number: PostedIndex; last: boolean; pieces: Pieces);
var slot: PostedPointer;
begin
  assert posted_count[flow] < POSTED_DEPTH "posted queue overflow";
  slot := posted_count[flow];
  posted_queue[flow][slot].marker := marker;
  posted_queue[flow][slot].number := number;
  posted_queue[flow][slot].last := last;
  posted_queue[flow][slot].pieces := pieces;
  posted_queue[flow][slot].origin := number;
  posted_count[flow] := posted_count[flow] + 1;
  if marker then
    owed[flow][number] := owed[flow][number] + 1;
  else
    owed[flow][number] := owed[flow][number] + pieces;
    wanted[flow][number] := wanted[flow][number] + pieces;
  endif;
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

procedure push_completion(side: Side; kind: CompletionKind; read: ReadIndex; stamp: PostedCount);
var slot: CompletionPointer;
begin
  assert completion_count[side] < COMPLETION_DEPTH "completion queue overflow";
  slot := completion_count[side];
  completion_queue[side][slot].kind := kind;
  completion_queue[side][slot].read := read;
  completion_queue[side][slot].stamp := stamp;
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
  interrupt_queue[side][interrupt_count[side]] := stamp;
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
      if !posted_queue[flow][i].marker then
        owed[flow][posted_queue[flow][i].origin] := owed[flow][posted_queue[flow][i].origin] - posted_queue[flow][i].pieces + 1;
        wanted[flow][posted_queue[flow][i].origin] := wanted[flow][posted_queue[flow][i].origin] - posted_queue[flow][i].pieces;
        posted_queue[flow][i].marker := true;
        posted_queue[flow][i].pieces := 1;
      endif;
    endif;
  endfor;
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
    events < EVENTS & link_up[HOST] & posted_next[INBOUND] < HOST_POSTED & (kind = 0 | !split)
  ==>
  var number: PostedIndex;
  begin
    events := events + 1;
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
    events < EVENTS & link_up[ENCLAVE] & posted_next[OUTBOUND] < ENCLAVE_POSTED & (kind = 0 | !split)
  ==>
  var number: PostedIndex;
  begin
    events := events + 1;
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
  events < EVENTS & link_up[HOST] & register_read = READ_IDLE
==>
begin
  events := events + 1;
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
    assert head.number = posted_sent[flow] "posted entry out of number order";
    assert owed[flow][head.origin] > 0 "posted entry sent twice";
    owed[flow][head.origin] := owed[flow][head.origin] - 1;
    if !head.marker then
      delivered[flow][head.origin] := delivered[flow][head.origin] + 1;
      assert delivered[flow][head.origin] <= wanted[flow][head.origin] "posted TLP duplicated";
    endif;
    if head.pieces = 2 then
      posted_queue[flow][0].pieces := 1;
    else
      if head.last then
        posted_sent[flow] := head.number + 1;
      endif;
      pop_posted(flow);
    endif;
  end;
endruleset;

-- tx_order: send a forwarded read toward the completer
ruleset requester: Side do
  rule "send read"
    tag[requester].state = TAG_QUEUED & link_up[1 - requester] &
    posted_sent[requester] >= tag[requester].stamp
  ==>
  var slot: PendingIndex;
  var found: boolean;
  begin
    check_order(requester, tag[requester].stamp);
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
    posted_sent[flow_toward(side)] >= completion_queue[side][0].stamp
  ==>
  var head: CompletionEntry;
  begin
    head := completion_queue[side][0];
    check_order(flow_toward(side), head.stamp);
    switch head.kind
    case CPL_REGISTER:
      assert side = HOST & register_read = READ_WAIT "unexpected register completion";
      register_read := READ_DONE;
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
    posted_sent[flow_toward(side)] >= interrupt_queue[side][0]
  ==>
  begin
    check_order(flow_toward(side), interrupt_queue[side][0]);
    pop_interrupt(side);
  end;
endruleset;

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
