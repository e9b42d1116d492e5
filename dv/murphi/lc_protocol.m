-- Cross-die MESI protocol of lc_bridge, one domain

-- run sizes, run_models.sh overrides some for each run
const
  LINES: 2;
  TRACKERS: 2;
  WAYS: 1;
  MAX_VERSION: 2;
  STREAM_DEPTH: 4;
  STREAM_SLOTS: 5;
  SNOOP_DEPTH: 2;
  ANSWER_BUFFERS: 1;
  MAX_TAG_WRITES: 0;
  MAX_ACQUIRES: 3;
  MAX_RESETS: 0;
  MAX_OUTAGES: 0;
  TO_HOME_LOSS: false;
  TO_PEER_LOSS: false;
  READ_ONLY_TAG: true;
  RECALL_IN_RECOVERY_ONLY: false;
  HOLD_UNTIL_CONFIRMED: true;

type
  LineId: scalarset(LINES);
  TrackerId: scalarset(TRACKERS);
  Version: 0..MAX_VERSION;
  SlotIndex: 0..STREAM_SLOTS - 1;
  SlotCount: 0..STREAM_SLOTS;
  SnoopIndex: 0..SNOOP_DEPTH - 1;
  SnoopCount: 0..SNOOP_DEPTH;

  CacheState: enum {CACHE_I, CACHE_S, CACHE_E, CACHE_M};
  Request: enum {REQ_NONE, READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE, WRITE_BACK, EVICT};
  FilterState: enum {FILTER_I, FILTER_S, FILTER_U};
  Permission: enum {PERM_NONE, PERM_READ, PERM_WRITE};
  Die: enum {DIE_HOME, DIE_PEER};

  Opcode: enum {OP_REQUEST, OP_SNOOP_RESPONSE, OP_ORPHAN_WRITE, OP_RECOVERY_DONE,
                OP_GRANT, OP_ERROR, OP_DONE, OP_SNOOP, OP_ANSWER_WRITTEN, OP_ANSWER_TAKEN};
  Snoop: enum {SNOOP_SHARED, SNOOP_INVALIDATE, SNOOP_PROBE};
  SnoopAnswer: enum {ANSWER_MISS, ANSWER_CLEAN, ANSWER_DIRTY, ANSWER_PROBE};
  Grant: enum {GRANT_S, GRANT_E, GRANT_M, GRANT_UNIQUE_NO_DATA};

  Packet: record
    opcode: Opcode;
    line: LineId;
    tracker: TrackerId;
    request: Request;
    snoop: Snoop;
    answer: SnoopAnswer;
    grant: Grant;
    data: Version;
  end;

  -- go-back-N stream, [0, sent) is on the wire. Peer sends wait below
  -- STREAM_DEPTH, and the home and a resend after a reset may fill every slot.
  Stream: record
    slot: array[SlotIndex] of Packet;
    count: SlotCount;
    sent: SlotCount;
  end;

  CacheLine: record
    state: CacheState;
    data: Version;
    request: Request;
  end;

  Transaction: enum {TX_NONE, TX_LOCAL, TX_PEER, TX_BACK_INVALIDATE, TX_RECALL};

  HomeEntry: record
    kind: Transaction;
    request: Request;
    tracker: TrackerId;
    denied: boolean;
    local_snoop: boolean;
    local_kind: Snoop;
    peer_snoop: boolean;
    peer_kind: Snoop;
    peer_owner: boolean;
    peer_keeps: boolean;
    peer_had_copy: boolean;
    answer_buffer: boolean;
    dirty: boolean;
    data: Version;
    response_queued: boolean;
    discard: boolean;
    untracked: boolean;
  end;

  RemoteEntry: record
    valid: boolean;
    request: Request;
    line: LineId;
    data: Version;
  end;

  Response: record
    valid: boolean;
    failed: boolean;
    grant: Grant;
    data: Version;
  end;

  PeerTracker: record
    busy: boolean;
    request: Request;
    line: LineId;
    data: Version;
  end;

  SnoopEntry: record
    snoop: Snoop;
    line: LineId;
    wait: array[TrackerId] of boolean;
  end;

  StagedWrite: record
    valid: boolean;
    data: Version;
  end;

var
  -- clusters
  home_cache: array[LineId] of CacheLine;
  peer_cache: array[LineId] of CacheLine;
  last_write: array[LineId] of Version;

  -- home die
  memory: array[LineId] of Version;
  filter: array[LineId] of FilterState;
  way_held: array[LineId] of boolean;
  home: array[LineId] of HomeEntry;
  local_request: array[LineId] of Request;
  local_write_back: array[LineId] of StagedWrite;
  local_response: array[LineId] of Response;
  remote: array[TrackerId] of RemoteEntry;
  -- peer data taken, its confirmation not yet at the peer
  unconfirmed: array[LineId] of boolean;

  -- peer die port
  tracker: array[TrackerId] of PeerTracker;
  peer_response: array[TrackerId] of Response;
  snoop_queue: array[SnoopIndex] of SnoopEntry;
  snoop_count: SnoopCount;
  kept_answer: array[LineId] of StagedWrite;

  -- link, one domain each way
  to_home: Stream;
  to_peer: Stream;
  link_down: boolean;
  outages: 0..MAX_OUTAGES;

  -- page label and recall
  permission: array[Die] of Permission;
  next_permission: array[Die] of Permission;
  recall: boolean;
  recalled: array[LineId] of boolean;
  tag_writes: 0..MAX_TAG_WRITES;

  -- read budget per cluster
  acquires: array[Die] of 0..MAX_ACQUIRES;

  -- die resets and recovery
  resets: 0..MAX_RESETS;
  home_recovery: boolean;
  peer_cleaning: boolean;
  orphan: array[LineId] of StagedWrite;

-- common functions

function Allows(d: Die; r: Request): boolean;
begin
  if r = READ_SHARED then
    return permission[d] != PERM_NONE;
  else
    return permission[d] = PERM_WRITE;
  end;
end;

function IsCoherentRead(r: Request): boolean;
begin
  return r = READ_SHARED | r = READ_UNIQUE | r = CLEAN_UNIQUE;
end;

function IsRelease(r: Request): boolean;
begin
  return r = WRITE_BACK | r = EVICT;
end;

function PeerReleasePending(l: LineId): boolean;
begin
  return exists t: TrackerId do
    remote[t].valid & IsRelease(remote[t].request) & remote[t].line = l
  end;
end;

function PeerWriteBackHeld(l: LineId): boolean;
begin
  return exists t: TrackerId do
    remote[t].valid & remote[t].request = WRITE_BACK & remote[t].line = l
  end;
end;

function LineFree(l: LineId): boolean;
begin
  return home[l].kind = TX_NONE & !local_write_back[l].valid & !orphan[l].valid
    & !PeerReleasePending(l) & !unconfirmed[l];
end;

function WaysInUse(): 0..LINES;
var n: 0..LINES;
begin
  n := 0;
  for l: LineId do
    if way_held[l] then n := n + 1; end;
  end;
  return n;
end;

procedure Push(var s: Stream; p: Packet);
begin
  assert s.count < STREAM_SLOTS "link stream overflow";
  s.slot[s.count] := p;
  s.count := s.count + 1;
end;

procedure PopFront(var s: Stream);
begin
  for i: SlotIndex do
    if i + 1 < s.count then
      s.slot[i] := s.slot[i + 1];
    end;
  end;
  undefine s.slot[s.count - 1];
  s.count := s.count - 1;
end;

procedure SendGrant(l: LineId; t: TrackerId; g: Grant; d: Version);
var p: Packet;
begin
  undefine p;
  p.opcode := OP_GRANT;
  p.line := l;
  p.tracker := t;
  p.grant := g;
  if g != GRANT_UNIQUE_NO_DATA then
    p.data := d;
  end;
  Push(to_peer, p);
end;

procedure SendError(l: LineId; t: TrackerId);
var p: Packet;
begin
  undefine p;
  p.opcode := OP_ERROR;
  p.line := l;
  p.tracker := t;
  Push(to_peer, p);
end;

procedure SendDone(t: TrackerId);
var p: Packet;
begin
  undefine p;
  p.opcode := OP_DONE;
  p.tracker := t;
  Push(to_peer, p);
end;

procedure SendSnoop(l: LineId; k: Snoop);
var p: Packet;
begin
  undefine p;
  p.opcode := OP_SNOOP;
  p.line := l;
  p.snoop := k;
  Push(to_peer, p);
end;

procedure SendAnswerWritten(l: LineId);
var p: Packet;
begin
  undefine p;
  p.opcode := OP_ANSWER_WRITTEN;
  p.line := l;
  Push(to_peer, p);
end;

procedure SendAnswerTaken(l: LineId);
var p: Packet;
begin
  undefine p;
  p.opcode := OP_ANSWER_TAKEN;
  p.line := l;
  Push(to_peer, p);
end;

-- The peer resends data after a home die reset until it has the
-- confirmation, so the line stays closed until then. Delivery stands for the
-- link ack of the confirmation's slot.
procedure AwaitConfirmation(l: LineId);
begin
  if HOLD_UNTIL_CONFIRMED then
    assert !unconfirmed[l] "second confirmation outstanding for one line";
    unconfirmed[l] := true;
  end;
end;

procedure ClearEntry(l: LineId);
begin
  undefine home[l];
  home[l].kind := TX_NONE;
end;

procedure OpenEntry(l: LineId; k: Transaction; r: Request);
begin
  undefine home[l];
  home[l].kind := k;
  home[l].request := r;
  home[l].denied := false;
  home[l].local_snoop := false;
  home[l].peer_snoop := false;
  home[l].peer_keeps := false;
  home[l].peer_had_copy := false;
  home[l].answer_buffer := false;
  home[l].dirty := false;
  home[l].response_queued := false;
  home[l].discard := false;
  home[l].untracked := home_recovery;
end;

procedure IssueLocalSnoop(l: LineId; k: Snoop);
begin
  home[l].local_snoop := true;
  home[l].local_kind := k;
end;

procedure IssuePeerSnoop(l: LineId; k: Snoop);
begin
  home[l].peer_snoop := true;
  home[l].peer_kind := k;
  home[l].peer_owner := filter[l] = FILTER_U;
  SendSnoop(l, k);
end;

-- peer answer buffers promised to snoop-shared answers
function AnswerBuffersInUse(): 0..LINES;
var n: 0..LINES;
begin
  n := 0;
  for l: LineId do
    if home[l].kind != TX_NONE then
      if home[l].answer_buffer then n := n + 1; end;
    end;
  end;
  return n;
end;

function KeptAnswers(): 0..LINES;
var n: 0..LINES;
begin
  n := 0;
  for l: LineId do
    if kept_answer[l].valid then n := n + 1; end;
  end;
  return n;
end;

procedure ReleaseWay(l: LineId);
begin
  filter[l] := FILTER_I;
  way_held[l] := false;
end;

-- peer release crossing a home snoop
procedure MergePeerRelease(l: LineId; took_orphan: boolean);
var found: boolean;
begin
  found := took_orphan;
  for t: TrackerId do
    if remote[t].valid & IsRelease(remote[t].request) & remote[t].line = l then
      if remote[t].request = WRITE_BACK then
        home[l].dirty := true;
        home[l].data := remote[t].data;
        AwaitConfirmation(l);
      end;
      undefine remote[t];
      remote[t].valid := false;
      SendDone(t);
      found := true;
    end;
  end;
  -- an S entry may outlive the copy, so only an owner's miss needs a release
  assert found | home[l].untracked | !home[l].peer_owner
    "peer owner missed and no write-back or evict is on its way";
end;

-- peer port receive
procedure PeerReceive(p: Packet);
begin
  if p.opcode = OP_GRANT | p.opcode = OP_ERROR then
    assert tracker[p.tracker].busy & IsCoherentRead(tracker[p.tracker].request)
      "response for a tracker without a read";
    assert !peer_response[p.tracker].valid "second response for one tracker";
    peer_response[p.tracker].valid := true;
    peer_response[p.tracker].failed := p.opcode = OP_ERROR;
    if p.opcode = OP_GRANT then
      peer_response[p.tracker].grant := p.grant;
      if p.grant != GRANT_UNIQUE_NO_DATA then
        peer_response[p.tracker].data := p.data;
      end;
    end;
  elsif p.opcode = OP_DONE then
    assert tracker[p.tracker].busy & IsRelease(tracker[p.tracker].request)
      "done for a tracker without a release";
    if tracker[p.tracker].request = WRITE_BACK then
      unconfirmed[tracker[p.tracker].line] := false;
    end;
    undefine tracker[p.tracker];
    tracker[p.tracker].busy := false;
  elsif p.opcode = OP_SNOOP then
    assert snoop_count < SNOOP_DEPTH "peer snoop queue overflow";
    snoop_queue[snoop_count].snoop := p.snoop;
    snoop_queue[snoop_count].line := p.line;
    for t: TrackerId do
      snoop_queue[snoop_count].wait[t] := peer_response[t].valid;
    end;
    snoop_count := snoop_count + 1;
  elsif p.opcode = OP_ANSWER_WRITTEN then
    assert kept_answer[p.line].valid "answer written for no kept answer";
    undefine kept_answer[p.line];
    kept_answer[p.line].valid := false;
    unconfirmed[p.line] := false;
  elsif p.opcode = OP_ANSWER_TAKEN then
    unconfirmed[p.line] := false;
  else
    error "unexpected packet at the peer";
  end;
end;

-- home receive
procedure HomeReceive(p: Packet);
var l: LineId;
var took_orphan: boolean;
begin
  if p.opcode = OP_REQUEST then
    assert !remote[p.tracker].valid "remote entry still in use when its tracker number arrives again";
    remote[p.tracker].valid := true;
    remote[p.tracker].request := p.request;
    remote[p.tracker].line := p.line;
    if p.request = WRITE_BACK then
      remote[p.tracker].data := p.data;
    end;
  elsif p.opcode = OP_ORPHAN_WRITE then
    assert home_recovery & !orphan[p.line].valid "orphaned write-back outside recovery";
    orphan[p.line].valid := true;
    orphan[p.line].data := p.data;
  elsif p.opcode = OP_RECOVERY_DONE then
    assert home_recovery "recovery done outside recovery";
    home_recovery := false;
  elsif p.opcode = OP_SNOOP_RESPONSE then
    l := p.line;
    assert home[l].kind != TX_NONE & home[l].peer_snoop "unexpected snoop response";
    if home[l].peer_kind = SNOOP_PROBE then
      assert p.answer = ANSWER_PROBE "probe answered by the cluster";
    else
      assert p.answer != ANSWER_PROBE "snoop answered as a probe";

      -- A held orphaned write-back is newer than memory, so the transaction
      -- takes it whatever the answer. A clean answer can come from a shared
      -- copy whose dirty answer the reset home never wrote.
      took_orphan := orphan[l].valid;
      if took_orphan then
        home[l].dirty := true;
        home[l].data := orphan[l].data;
        undefine orphan[l];
        orphan[l].valid := false;
      end;

      if p.answer = ANSWER_DIRTY then
        home[l].dirty := true;
        home[l].data := p.data;
        AwaitConfirmation(l);
        -- a kept snoop-shared answer is confirmed by answer written instead
        if HOLD_UNTIL_CONFIRMED & home[l].peer_kind != SNOOP_SHARED then
          SendAnswerTaken(l);
        end;
      else
        if p.answer = ANSWER_MISS then
          MergePeerRelease(l, took_orphan);
        end;
        -- the peer freed its answer buffer when it answered
        home[l].answer_buffer := false;
      end;
    end;
    home[l].peer_snoop := false;
    undefine home[l].peer_kind;
    undefine home[l].peer_owner;
    if home[l].kind = TX_PEER & home[l].response_queued then
      -- a denied request's victim probe, its response has already gone
      ClearEntry(l);
    end;
  else
    error "unexpected packet at the home";
  end;
end;

function Quiet(): boolean;
begin
  return to_home.count = 0 & to_peer.count = 0 & snoop_count = 0 & !recall & !link_down
    & !home_recovery & !peer_cleaning
    & (forall l: LineId do
         home[l].kind = TX_NONE & local_request[l] = REQ_NONE & !local_write_back[l].valid
         & !orphan[l].valid & !kept_answer[l].valid & !unconfirmed[l]
         & !local_response[l].valid & home_cache[l].request = REQ_NONE
         & peer_cache[l].request = REQ_NONE
       end)
    & (forall t: TrackerId do !tracker[t].busy & !remote[t].valid & !peer_response[t].valid end);
end;

function DirtyInFlight(s: Stream; l: LineId): boolean;
begin
  return exists i: SlotIndex do
    i < s.count & s.slot[i].opcode != OP_DONE & s.slot[i].opcode != OP_RECOVERY_DONE
    & s.slot[i].line = l &
    ((s.slot[i].opcode = OP_REQUEST & s.slot[i].request = WRITE_BACK)
     | (s.slot[i].opcode = OP_SNOOP_RESPONSE & s.slot[i].answer = ANSWER_DIRTY)
     | s.slot[i].opcode = OP_ORPHAN_WRITE
     | (s.slot[i].opcode = OP_GRANT & s.slot[i].grant = GRANT_M))
  end;
end;

function DirtyAnywhere(l: LineId): boolean;
begin
  return home_cache[l].state = CACHE_M | peer_cache[l].state = CACHE_M
    | local_write_back[l].valid | orphan[l].valid
    | (home[l].kind != TX_NONE & home[l].dirty)
    | (local_response[l].valid & !local_response[l].failed & local_response[l].grant = GRANT_M)
    | (exists t: TrackerId do
         (remote[t].valid & remote[t].request = WRITE_BACK & remote[t].line = l)
         | (peer_response[t].valid & !peer_response[t].failed & tracker[t].line = l
            & peer_response[t].grant = GRANT_M)
       end)
    | DirtyInFlight(to_home, l) | DirtyInFlight(to_peer, l);
end;

startstate
begin
  for l: LineId do
    home_cache[l].state := CACHE_I;
    undefine home_cache[l].data;
    home_cache[l].request := REQ_NONE;
    peer_cache[l].state := CACHE_I;
    undefine peer_cache[l].data;
    peer_cache[l].request := REQ_NONE;
    last_write[l] := 0;
    memory[l] := 0;
    filter[l] := FILTER_I;
    way_held[l] := false;
    ClearEntry(l);
    local_request[l] := REQ_NONE;
    undefine local_write_back[l];
    local_write_back[l].valid := false;
    undefine local_response[l];
    local_response[l].valid := false;
    unconfirmed[l] := false;
    recalled[l] := false;
    undefine orphan[l];
    orphan[l].valid := false;
    undefine kept_answer[l];
    kept_answer[l].valid := false;
  end;
  for t: TrackerId do
    undefine remote[t];
    remote[t].valid := false;
    undefine tracker[t];
    tracker[t].busy := false;
    undefine peer_response[t];
    peer_response[t].valid := false;
  end;
  undefine snoop_queue;
  snoop_count := 0;
  undefine to_home;
  to_home.count := 0;
  to_home.sent := 0;
  undefine to_peer;
  to_peer.count := 0;
  to_peer.sent := 0;
  link_down := false;
  outages := 0;
  permission[DIE_HOME] := PERM_WRITE;
  permission[DIE_PEER] := PERM_WRITE;
  undefine next_permission;
  recall := false;
  tag_writes := 0;
  acquires[DIE_HOME] := 0;
  acquires[DIE_PEER] := 0;
  resets := 0;
  home_recovery := false;
  peer_cleaning := false;
end;

-- peer cluster

ruleset l: LineId; t: TrackerId do
  rule "peer cluster read-shared"
    peer_cache[l].state = CACHE_I & peer_cache[l].request = REQ_NONE & !tracker[t].busy
    & acquires[DIE_PEER] < MAX_ACQUIRES & !peer_cleaning
    & to_home.count < STREAM_DEPTH
  ==>
  var p: Packet;
  begin
    acquires[DIE_PEER] := acquires[DIE_PEER] + 1;
    peer_cache[l].request := READ_SHARED;
    tracker[t].busy := true;
    tracker[t].request := READ_SHARED;
    tracker[t].line := l;
    undefine p;
    p.opcode := OP_REQUEST;
    p.request := READ_SHARED;
    p.line := l;
    p.tracker := t;
    Push(to_home, p);
  end;

  rule "peer cluster read-unique"
    peer_cache[l].state = CACHE_I & peer_cache[l].request = REQ_NONE & !tracker[t].busy
    & acquires[DIE_PEER] < MAX_ACQUIRES & !peer_cleaning
    & to_home.count < STREAM_DEPTH
  ==>
  var p: Packet;
  begin
    acquires[DIE_PEER] := acquires[DIE_PEER] + 1;
    peer_cache[l].request := READ_UNIQUE;
    tracker[t].busy := true;
    tracker[t].request := READ_UNIQUE;
    tracker[t].line := l;
    undefine p;
    p.opcode := OP_REQUEST;
    p.request := READ_UNIQUE;
    p.line := l;
    p.tracker := t;
    Push(to_home, p);
  end;

  rule "peer cluster clean-unique"
    peer_cache[l].state = CACHE_S & peer_cache[l].request = REQ_NONE & !tracker[t].busy
    & acquires[DIE_PEER] < MAX_ACQUIRES & !peer_cleaning
    & to_home.count < STREAM_DEPTH
  ==>
  var p: Packet;
  begin
    acquires[DIE_PEER] := acquires[DIE_PEER] + 1;
    peer_cache[l].request := CLEAN_UNIQUE;
    tracker[t].busy := true;
    tracker[t].request := CLEAN_UNIQUE;
    tracker[t].line := l;
    undefine p;
    p.opcode := OP_REQUEST;
    p.request := CLEAN_UNIQUE;
    p.line := l;
    p.tracker := t;
    Push(to_home, p);
  end;

  rule "peer cluster evict"
    (peer_cache[l].state = CACHE_S | peer_cache[l].state = CACHE_E)
    & peer_cache[l].request = REQ_NONE & !tracker[t].busy
    & to_home.count < STREAM_DEPTH
  ==>
  var p: Packet;
  begin
    peer_cache[l].request := EVICT;
    peer_cache[l].state := CACHE_I;
    undefine peer_cache[l].data;
    tracker[t].busy := true;
    tracker[t].request := EVICT;
    tracker[t].line := l;
    undefine p;
    p.opcode := OP_REQUEST;
    p.request := EVICT;
    p.line := l;
    p.tracker := t;
    Push(to_home, p);
  end;

  rule "peer cluster write-back"
    peer_cache[l].state = CACHE_M & peer_cache[l].request = REQ_NONE & !tracker[t].busy
    & to_home.count < STREAM_DEPTH
  ==>
  var p: Packet;
  begin
    undefine p;
    p.opcode := OP_REQUEST;
    p.request := WRITE_BACK;
    p.line := l;
    p.tracker := t;
    p.data := peer_cache[l].data;
    peer_cache[l].request := WRITE_BACK;
    peer_cache[l].state := CACHE_I;
    undefine peer_cache[l].data;
    tracker[t].busy := true;
    tracker[t].request := WRITE_BACK;
    tracker[t].line := l;
    tracker[t].data := p.data;
    Push(to_home, p);
  end;
end;

ruleset l: LineId do
  rule "peer cluster store"
    (peer_cache[l].state = CACHE_E | peer_cache[l].state = CACHE_M)
    & last_write[l] < MAX_VERSION
  ==>
  begin
    last_write[l] := last_write[l] + 1;
    peer_cache[l].data := last_write[l];
    peer_cache[l].state := CACHE_M;
  end;
end;

-- peer port

ruleset t: TrackerId do
  rule "peer port delivers a response"
    peer_response[t].valid
  ==>
  var l: LineId;
  begin
    l := tracker[t].line;
    assert peer_cache[l].request = tracker[t].request "response for a request the cluster is not waiting on";
    if peer_response[t].failed then
      -- a denied clean-unique leaves the shared copy as it is
      assert peer_cache[l].state = CACHE_I | peer_cache[l].state = CACHE_S "error response to an owner";
    elsif peer_response[t].grant = GRANT_UNIQUE_NO_DATA then
      assert tracker[t].request = CLEAN_UNIQUE "unique without data for a read";
      assert peer_cache[l].state = CACHE_S "unique without data to a cluster that lost its copy";
      peer_cache[l].state := CACHE_E;
    else
      assert peer_response[t].data = last_write[l] "read does not return the last write";
      assert tracker[t].request != READ_UNIQUE | peer_response[t].grant != GRANT_S "shared grant for read-unique";
      assert tracker[t].request != CLEAN_UNIQUE | peer_response[t].grant != GRANT_S "shared grant for clean-unique";
      if peer_cache[l].state = CACHE_S then
        assert peer_cache[l].data = peer_response[t].data "clean-unique data differs from the shared copy";
      end;
      peer_cache[l].data := peer_response[t].data;
      if peer_response[t].grant = GRANT_S then
        peer_cache[l].state := CACHE_S;
      elsif peer_response[t].grant = GRANT_E then
        peer_cache[l].state := CACHE_E;
      else
        peer_cache[l].state := CACHE_M;
      end;
    end;
    peer_cache[l].request := REQ_NONE;
    undefine peer_response[t];
    peer_response[t].valid := false;
    undefine tracker[t];
    tracker[t].busy := false;
    for i: SnoopIndex do
      if i < snoop_count then
        snoop_queue[i].wait[t] := false;
      end;
    end;
  end;
end;

rule "peer port issues a snoop"
  snoop_count > 0 & (forall t: TrackerId do !snoop_queue[0].wait[t] end)
  & to_home.count < STREAM_DEPTH
==>
var p: Packet;
var l: LineId;
begin
  l := snoop_queue[0].line;
  undefine p;
  p.opcode := OP_SNOOP_RESPONSE;
  p.line := l;
  if snoop_queue[0].snoop = SNOOP_PROBE then
    -- port answers probes itself
    p.answer := ANSWER_PROBE;
  elsif peer_cache[l].state = CACHE_I then
    p.answer := ANSWER_MISS;
  elsif peer_cache[l].state = CACHE_M then
    p.answer := ANSWER_DIRTY;
    p.data := peer_cache[l].data;
  else
    p.answer := ANSWER_CLEAN;
  end;
  if snoop_queue[0].snoop = SNOOP_INVALIDATE then
    peer_cache[l].state := CACHE_I;
    undefine peer_cache[l].data;
  elsif snoop_queue[0].snoop = SNOOP_SHARED & peer_cache[l].state != CACHE_I then
    if p.answer = ANSWER_DIRTY then
      -- kept until the home has written it, for a home die reset
      assert KeptAnswers() < ANSWER_BUFFERS "no answer buffer for a snoop-shared";
      kept_answer[l].valid := true;
      kept_answer[l].data := p.data;
    end;
    peer_cache[l].state := CACHE_S;
  end;
  for i: SnoopIndex do
    if i + 1 < snoop_count then
      snoop_queue[i] := snoop_queue[i + 1];
    end;
  end;
  undefine snoop_queue[snoop_count - 1];
  snoop_count := snoop_count - 1;
  Push(to_home, p);
end;

-- link

-- A loss only delays the stream in order, which the free delivery order
-- already covers, so only the outage run loses slots and the others save the
-- sent count
rule "to-home slot sent"
  TO_HOME_LOSS & !link_down & to_home.sent < to_home.count
==>
begin
  to_home.sent := to_home.sent + 1;
end;

rule "to-home slot lost to a CRC error"
  TO_HOME_LOSS & !link_down & to_home.sent > 0
==>
begin
  -- go-back-N rewind on nak or timeout
  to_home.sent := 0;
end;

rule "to-home slot delivered and acknowledged"
  !link_down & ((TO_HOME_LOSS & to_home.sent > 0) | (!TO_HOME_LOSS & to_home.count > 0))
==>
var p: Packet;
begin
  p := to_home.slot[0];
  PopFront(to_home);
  if TO_HOME_LOSS then
    to_home.sent := to_home.sent - 1;
  end;
  if p.opcode = OP_REQUEST & IsRelease(p.request) then
    -- Releases complete on link ack. One resent after a home die reset may
    -- have completed before the reset.
    if peer_cache[p.line].request = p.request then
      peer_cache[p.line].request := REQ_NONE;
    else
      assert peer_cleaning "ack for a release the cluster is not waiting on";
    end;
  end;
  HomeReceive(p);
end;

-- Without to-peer loss a slot is delivered straight from the queue, which
-- saves the sent count
rule "to-peer slot sent"
  TO_PEER_LOSS & !link_down & to_peer.sent < to_peer.count
==>
begin
  to_peer.sent := to_peer.sent + 1;
end;

rule "to-peer slot lost to a CRC error"
  TO_PEER_LOSS & !link_down & to_peer.sent > 0
==>
begin
  to_peer.sent := 0;
end;

rule "to-peer slot delivered"
  !link_down & ((TO_PEER_LOSS & to_peer.sent > 0) | (!TO_PEER_LOSS & to_peer.count > 0))
==>
var p: Packet;
begin
  p := to_peer.slot[0];
  PopFront(to_peer);
  if TO_PEER_LOSS then
    to_peer.sent := to_peer.sent - 1;
  end;
  PeerReceive(p);
end;

-- An outage of any length, the link-down timeout included, resumes the
-- session. Slots on the wire are lost, both sides replay from their oldest
-- unacknowledged slot, and coherent messages never time out.
rule "link goes down"
  !link_down & outages < MAX_OUTAGES
==>
begin
  link_down := true;
  outages := outages + 1;
  to_home.sent := 0;
  to_peer.sent := 0;
end;

rule "link comes back and resumes the session"
  link_down
==>
begin
  link_down := false;
end;

-- home die cluster

ruleset l: LineId do
  rule "home cluster read-shared"
    home_cache[l].state = CACHE_I & home_cache[l].request = REQ_NONE
    & acquires[DIE_HOME] < MAX_ACQUIRES
  ==>
  begin
    acquires[DIE_HOME] := acquires[DIE_HOME] + 1;
    home_cache[l].request := READ_SHARED;
    local_request[l] := READ_SHARED;
  end;

  rule "home cluster read-unique"
    home_cache[l].state = CACHE_I & home_cache[l].request = REQ_NONE
    & acquires[DIE_HOME] < MAX_ACQUIRES
  ==>
  begin
    acquires[DIE_HOME] := acquires[DIE_HOME] + 1;
    home_cache[l].request := READ_UNIQUE;
    local_request[l] := READ_UNIQUE;
  end;

  rule "home cluster clean-unique"
    home_cache[l].state = CACHE_S & home_cache[l].request = REQ_NONE
    & acquires[DIE_HOME] < MAX_ACQUIRES
  ==>
  begin
    acquires[DIE_HOME] := acquires[DIE_HOME] + 1;
    home_cache[l].request := CLEAN_UNIQUE;
    local_request[l] := CLEAN_UNIQUE;
  end;

  rule "home cluster evict"
    (home_cache[l].state = CACHE_S | home_cache[l].state = CACHE_E)
    & home_cache[l].request = REQ_NONE
  ==>
  begin
    -- untracked, so the evict ends at the port
    home_cache[l].state := CACHE_I;
    undefine home_cache[l].data;
  end;

  rule "home cluster write-back"
    home_cache[l].state = CACHE_M & home_cache[l].request = REQ_NONE
  ==>
  begin
    assert !local_write_back[l].valid "second staged write-back of one line";
    local_write_back[l].valid := true;
    local_write_back[l].data := home_cache[l].data;
    home_cache[l].state := CACHE_I;
    undefine home_cache[l].data;
  end;

  rule "home cluster store"
    (home_cache[l].state = CACHE_E | home_cache[l].state = CACHE_M)
    & last_write[l] < MAX_VERSION
  ==>
  begin
    last_write[l] := last_write[l] + 1;
    home_cache[l].data := last_write[l];
    home_cache[l].state := CACHE_M;
  end;

  rule "home port delivers a local response"
    local_response[l].valid
  ==>
  begin
    assert home[l].kind = TX_LOCAL & home[l].response_queued "local response outside its transaction";
    if local_response[l].failed then
      assert home_cache[l].state = CACHE_I | home_cache[l].state = CACHE_S "error response to an owner";
    else
      assert local_response[l].data = last_write[l] "read does not return the last write";
      if home_cache[l].state = CACHE_S then
        assert home_cache[l].data = local_response[l].data "clean-unique data differs from the shared copy";
      end;
      home_cache[l].data := local_response[l].data;
      if local_response[l].grant = GRANT_S then
        home_cache[l].state := CACHE_S;
      elsif local_response[l].grant = GRANT_E then
        home_cache[l].state := CACHE_E;
      else
        home_cache[l].state := CACHE_M;
      end;
    end;
    home_cache[l].request := REQ_NONE;
    undefine local_response[l];
    local_response[l].valid := false;
    -- entry stays open until delivery
    ClearEntry(l);
  end;
end;

-- starting transactions, the only filter access

ruleset l: LineId do
  rule "home starts a local request"
    local_request[l] != REQ_NONE & LineFree(l) & !recall
  ==>
  var r: Request;
  var snoop_needed: boolean;
  begin
    r := local_request[l];
    local_request[l] := REQ_NONE;
    OpenEntry(l, TX_LOCAL, r);
    home[l].denied := !Allows(DIE_HOME, r);
    if home_recovery then
      -- the filter was lost with the reset, so the peer may hold any line
      snoop_needed := true;
    elsif r = READ_SHARED then
      snoop_needed := filter[l] = FILTER_U;
      home[l].peer_keeps := filter[l] != FILTER_I;
    else
      snoop_needed := filter[l] != FILTER_I;
    end;
    if snoop_needed then
      if home[l].denied then
        IssuePeerSnoop(l, SNOOP_PROBE);
      elsif home[l].peer_keeps & AnswerBuffersInUse() < ANSWER_BUFFERS then
        IssuePeerSnoop(l, SNOOP_SHARED);
        home[l].answer_buffer := true;
        filter[l] := FILTER_S;
      else
        -- no answer buffer free, take the line from the peer
        home[l].peer_keeps := false;
        IssuePeerSnoop(l, SNOOP_INVALIDATE);
        ReleaseWay(l);
      end;
    end;
  end;
end;

ruleset t: TrackerId do
  rule "home starts a peer request"
    remote[t].valid & IsCoherentRead(remote[t].request) & LineFree(remote[t].line) & !recall
    & (way_held[remote[t].line] | WaysInUse() < WAYS
       | (exists v: LineId do way_held[v] & v != remote[t].line & LineFree(v) end))
  ==>
  var l: LineId;
  var r: Request;
  begin
    l := remote[t].line;
    r := remote[t].request;
    -- S may remain after a snoop-shared met the peer's release
    assert filter[l] != FILTER_U "peer read of a line the filter shows it owning";
    OpenEntry(l, TX_PEER, r);
    home[l].tracker := t;
    home[l].denied := !Allows(DIE_PEER, r);
    home[l].peer_had_copy := filter[l] != FILTER_I;
    if !way_held[l] & WaysInUse() = WAYS then
      -- The victim's way moves to this line at once, and the victim is
      -- back-invalidated under its own transaction.
      for v: LineId do
        if way_held[v] & v != l & LineFree(v) & !home[l].peer_snoop then
          if home[l].denied then
            IssuePeerSnoop(l, SNOOP_PROBE);
          else
            OpenEntry(v, TX_BACK_INVALIDATE, REQ_NONE);
            IssuePeerSnoop(v, SNOOP_INVALIDATE);
            ReleaseWay(v);
          end;
        end;
      end;
    end;
    if !home[l].denied then
      way_held[l] := true;
      if r = READ_SHARED then
        filter[l] := FILTER_S;
        IssueLocalSnoop(l, SNOOP_SHARED);
      else
        filter[l] := FILTER_U;
        IssueLocalSnoop(l, SNOOP_INVALIDATE);
      end;
    end;
  end;

  rule "home takes a peer write-back or evict"
    remote[t].valid & IsRelease(remote[t].request) & home[remote[t].line].kind = TX_NONE
    & !unconfirmed[remote[t].line]
  ==>
  var l: LineId;
  begin
    l := remote[t].line;
    if remote[t].request = WRITE_BACK then
      assert filter[l] = FILTER_U | home_recovery "write-back from a peer the filter does not show as owner";
      assert permission[DIE_PEER] = PERM_WRITE "write-back denied, dirty data lost";
      memory[l] := remote[t].data;
      AwaitConfirmation(l);
    else
      assert filter[l] != FILTER_I | home_recovery "evict from a peer the filter does not show as holder";
    end;
    ReleaseWay(l);
    undefine remote[t];
    remote[t].valid := false;
    SendDone(t);
  end;
end;

ruleset l: LineId do
  rule "home writes a local write-back"
    local_write_back[l].valid & home[l].kind = TX_NONE & !unconfirmed[l]
    & (!HOLD_UNTIL_CONFIRMED | !PeerWriteBackHeld(l))
  ==>
  begin
    assert permission[DIE_HOME] = PERM_WRITE "write-back denied, dirty data lost";
    memory[l] := local_write_back[l].data;
    undefine local_write_back[l];
    local_write_back[l].valid := false;
  end;

  rule "local snoop answered at the bound"
    home[l].kind != TX_NONE & home[l].local_snoop
  ==>
  begin
    assert !local_response[l].valid "local snoop overtakes the local response";
    if home_cache[l].state = CACHE_I then
      if local_write_back[l].valid then
        -- the cluster gave the line to write staging before the snoop reached it
        home[l].dirty := true;
        home[l].data := local_write_back[l].data;
        undefine local_write_back[l];
        local_write_back[l].valid := false;
      end;
    elsif home_cache[l].state = CACHE_M then
      home[l].dirty := true;
      home[l].data := home_cache[l].data;
    end;
    if home[l].local_kind = SNOOP_INVALIDATE then
      home_cache[l].state := CACHE_I;
      undefine home_cache[l].data;
    elsif home_cache[l].state != CACHE_I then
      home_cache[l].state := CACHE_S;
    end;
    home[l].local_snoop := false;
    undefine home[l].local_kind;
  end;

  -- finishing transactions

  rule "home finishes a transaction"
    home[l].kind != TX_NONE & !home[l].local_snoop & !home[l].response_queued
    & (!home[l].peer_snoop | home[l].kind = TX_PEER)
  ==>
  var d: Version;
  var g: Grant;
  begin
    if home[l].dirty then
      d := home[l].data;
    else
      d := memory[l];
    end;

    if home[l].kind = TX_LOCAL then
      if home[l].denied then
        local_response[l].valid := true;
        local_response[l].failed := true;
      else
        if home[l].request = READ_SHARED & home[l].dirty
           & (home[l].peer_keeps | permission[DIE_HOME] != PERM_WRITE) then
          -- dirty data under two shared copies, or a reader without write
          -- permission, goes to memory
          memory[l] := d;
          g := GRANT_S;
          if home[l].answer_buffer then
            SendAnswerWritten(l);
            home[l].answer_buffer := false;
          end;
        elsif home[l].request = READ_SHARED & !home[l].dirty then
          if home[l].peer_keeps | permission[DIE_HOME] != PERM_WRITE then
            g := GRANT_S;
          else
            g := GRANT_E;
          end;
        elsif home[l].dirty then
          g := GRANT_M;
        else
          g := GRANT_E;
        end;
        local_response[l].valid := true;
        local_response[l].failed := false;
        local_response[l].grant := g;
        local_response[l].data := d;
      end;
      home[l].response_queued := true;

    elsif home[l].kind = TX_PEER & home[l].discard then
      -- requester was reset, finish the memory side and drop the response
      if home[l].dirty then
        memory[l] := d;
      end;
      ClearEntry(l);

    elsif home[l].kind = TX_PEER then
      if home[l].denied then
        SendError(l, home[l].tracker);
      else
        if home[l].request = READ_SHARED then
          if home[l].dirty then
            memory[l] := d;
          end;
          g := GRANT_S;
        elsif home[l].request = CLEAN_UNIQUE & home[l].peer_had_copy then
          assert !home[l].dirty "dirty data under a shared peer copy";
          g := GRANT_UNIQUE_NO_DATA;
        else
          -- read-unique, or clean-unique from a peer that lost its copy. Dirty
          -- data never crosses the link in a grant, so a reset loses no grant
          if home[l].dirty then
            memory[l] := d;
          end;
          g := GRANT_E;
        end;
        SendGrant(l, home[l].tracker, g, d);
      end;
      undefine remote[home[l].tracker];
      remote[home[l].tracker].valid := false;
      if home[l].peer_snoop then
        home[l].response_queued := true;
      else
        ClearEntry(l);
      end;

    else
      -- back-invalidation or recall
      if home[l].dirty then
        memory[l] := d;
      end;
      if home[l].kind = TX_RECALL then
        recalled[l] := true;
      end;
      ClearEntry(l);
    end;
  end;
end;

-- page tag write and recall

ruleset p: Permission do
  rule "page tag write starts a recall"
    !recall & tag_writes < MAX_TAG_WRITES & p != PERM_WRITE & (p = PERM_NONE | READ_ONLY_TAG)
    & (home_recovery | !RECALL_IN_RECOVERY_ONLY)
  ==>
  begin
    -- the new tag takes write permission, or all access, from both dies
    recall := true;
    tag_writes := tag_writes + 1;
    next_permission[DIE_HOME] := p;
    next_permission[DIE_PEER] := p;
    for l: LineId do
      recalled[l] := false;
    end;
  end;
end;

ruleset l: LineId do
  rule "home recalls a line of the page"
    recall & !recalled[l] & LineFree(l)
  ==>
  begin
    OpenEntry(l, TX_RECALL, REQ_NONE);
    IssueLocalSnoop(l, SNOOP_INVALIDATE);
    if filter[l] != FILTER_I | home_recovery then
      IssuePeerSnoop(l, SNOOP_INVALIDATE);
      ReleaseWay(l);
    end;
  end;
end;

rule "new page tag applies"
  recall & (forall l: LineId do recalled[l] end)
==>
begin
  permission := next_permission;
  undefine next_permission;
  recall := false;
  for l: LineId do
    recalled[l] := false;
  end;
end;

ruleset l: LineId do
  rule "home writes an orphaned write-back"
    orphan[l].valid & home[l].kind = TX_NONE
  ==>
  begin
    memory[l] := orphan[l].data;
    undefine orphan[l];
    orphan[l].valid := false;
  end;
end;

-- die resets

-- Dirty data on each die. It is sampled before a reset to tell an allowed
-- loss from a protocol one.

function HomeDieDirty(l: LineId): boolean;
begin
  return home_cache[l].state = CACHE_M | local_write_back[l].valid | orphan[l].valid
    | (home[l].kind != TX_NONE & home[l].dirty)
    | (local_response[l].valid & !local_response[l].failed & local_response[l].grant = GRANT_M)
    | (exists t: TrackerId do
         remote[t].valid & remote[t].request = WRITE_BACK & remote[t].line = l
       end)
    | DirtyInFlight(to_peer, l);
end;

function PeerDieDirty(l: LineId): boolean;
begin
  return peer_cache[l].state = CACHE_M | DirtyInFlight(to_home, l)
    | (exists t: TrackerId do
         peer_response[t].valid & !peer_response[t].failed & tracker[t].line = l
         & peer_response[t].grant = GRANT_M
       end);
end;

function NewestInStream(s: Stream; l: LineId; v: Version): Version;
var n: Version;
begin
  n := v;
  for i: SlotIndex do
    if i < s.count & s.slot[i].opcode != OP_DONE & s.slot[i].opcode != OP_RECOVERY_DONE then
      if s.slot[i].line = l
         & ((s.slot[i].opcode = OP_REQUEST & s.slot[i].request = WRITE_BACK)
            | (s.slot[i].opcode = OP_SNOOP_RESPONSE & s.slot[i].answer = ANSWER_DIRTY)
            | s.slot[i].opcode = OP_ORPHAN_WRITE
            | (s.slot[i].opcode = OP_GRANT & s.slot[i].grant != GRANT_UNIQUE_NO_DATA)) then
        if s.slot[i].data > n then n := s.slot[i].data; end;
      end;
    end;
  end;
  return n;
end;

-- newest version of a line left anywhere, memory included
function NewestLeft(l: LineId): Version;
var n: Version;
begin
  n := NewestInStream(to_peer, l, NewestInStream(to_home, l, memory[l]));
  if home_cache[l].state != CACHE_I then
    if home_cache[l].data > n then n := home_cache[l].data; end;
  end;
  if peer_cache[l].state != CACHE_I then
    if peer_cache[l].data > n then n := peer_cache[l].data; end;
  end;
  if local_write_back[l].valid then
    if local_write_back[l].data > n then n := local_write_back[l].data; end;
  end;
  if orphan[l].valid then
    if orphan[l].data > n then n := orphan[l].data; end;
  end;
  if kept_answer[l].valid then
    if kept_answer[l].data > n then n := kept_answer[l].data; end;
  end;
  if home[l].kind != TX_NONE then
    if home[l].dirty then
      if home[l].data > n then n := home[l].data; end;
    end;
  end;
  if local_response[l].valid then
    if !local_response[l].failed then
      if local_response[l].data > n then n := local_response[l].data; end;
    end;
  end;
  for t: TrackerId do
    if remote[t].valid then
      if remote[t].request = WRITE_BACK & remote[t].line = l then
        if remote[t].data > n then n := remote[t].data; end;
      end;
    end;
    if peer_response[t].valid then
      if !peer_response[t].failed & tracker[t].line = l
         & peer_response[t].grant != GRANT_UNIQUE_NO_DATA then
        if peer_response[t].data > n then n := peer_response[t].data; end;
      end;
    end;
  end;
  return n;
end;

-- Only dirty data held by the reset die may be lost. The last write then
-- falls back to the newest version left, which a resend from the survivor
-- may carry, so a resend older than a write that reached memory still fails.
procedure SettleLastWrite(lost: array[LineId] of boolean);
begin
  for l: LineId do
    if lost[l] then
      last_write[l] := NewestLeft(l);
    end;
  end;
end;

procedure ClearStream(var s: Stream);
begin
  undefine s;
  s.count := 0;
  s.sent := 0;
end;

rule "peer die resets"
  resets < MAX_RESETS
==>
var l: LineId;
var lost: array[LineId] of boolean;
begin
  resets := resets + 1;
  for m: LineId do
    lost[m] := PeerDieDirty(m);
  end;

  -- peer die state
  for m: LineId do
    undefine peer_cache[m];
    peer_cache[m].state := CACHE_I;
    peer_cache[m].request := REQ_NONE;
    undefine kept_answer[m];
    kept_answer[m].valid := false;
  end;
  for t: TrackerId do
    undefine tracker[t];
    tracker[t].busy := false;
    undefine peer_response[t];
    peer_response[t].valid := false;
  end;
  undefine snoop_queue;
  snoop_count := 0;
  ClearStream(to_home);
  ClearStream(to_peer);

  -- drop peer reads, take held write-backs
  for t: TrackerId do
    if remote[t].valid then
      l := remote[t].line;
      if IsCoherentRead(remote[t].request) then
        if home[l].kind = TX_PEER then
          if home[l].tracker = t then
            home[l].discard := true;
          end;
        end;
      elsif home[l].kind != TX_NONE & home[l].peer_snoop then
        if remote[t].request = WRITE_BACK then
          home[l].dirty := true;
          home[l].data := remote[t].data;
        end;
      elsif remote[t].request = WRITE_BACK then
        memory[l] := remote[t].data;
      end;
      undefine remote[t];
      remote[t].valid := false;
    end;
  end;

  -- answer peer snoops and probes as misses, drop answer buffers and open
  -- lines waiting for a confirmation
  for m: LineId do
    unconfirmed[m] := false;
    if home[m].kind != TX_NONE then
      home[m].answer_buffer := false;
    end;
    if home[m].kind != TX_NONE & home[m].peer_snoop then
      home[m].peer_snoop := false;
      undefine home[m].peer_kind;
      undefine home[m].peer_owner;
      if home[m].kind = TX_PEER & home[m].response_queued then
        ClearEntry(m);
      end;
    end;
    ReleaseWay(m);
  end;
  SettleLastWrite(lost);
end;

rule "home die resets"
  resets < MAX_RESETS & !recall
==>
var old: Stream;
var p: Packet;
var queued: boolean;
var lost: array[LineId] of boolean;
begin
  resets := resets + 1;
  for m: LineId do
    lost[m] := HomeDieDirty(m);
  end;

  -- home die state, memory survives
  for l: LineId do
    undefine home_cache[l];
    home_cache[l].state := CACHE_I;
    home_cache[l].request := REQ_NONE;
    local_request[l] := REQ_NONE;
    undefine local_write_back[l];
    local_write_back[l].valid := false;
    undefine local_response[l];
    local_response[l].valid := false;
    ClearEntry(l);
    unconfirmed[l] := false;
    filter[l] := FILTER_I;
    way_held[l] := false;
    undefine orphan[l];
    orphan[l].valid := false;
  end;
  for t: TrackerId do
    undefine remote[t];
    remote[t].valid := false;
  end;
  ClearStream(to_peer);
  home_recovery := true;

  -- peer drops old snoops and fails unanswered reads
  undefine snoop_queue;
  snoop_count := 0;
  old := to_home;
  ClearStream(to_home);
  for t: TrackerId do
    if tracker[t].busy & IsCoherentRead(tracker[t].request) & !peer_response[t].valid then
      peer_cache[tracker[t].line].request := REQ_NONE;
      undefine tracker[t];
      tracker[t].busy := false;
    end;
  end;

  -- releases the home received but has not confirmed
  for t: TrackerId do
    if tracker[t].busy & IsRelease(tracker[t].request) then
      queued := exists i: SlotIndex do
        i < old.count & old.slot[i].opcode = OP_REQUEST & old.slot[i].tracker = t
      end;
      if !queued then
        undefine p;
        p.opcode := OP_REQUEST;
        p.request := tracker[t].request;
        p.line := tracker[t].line;
        p.tracker := t;
        if p.request = WRITE_BACK then
          p.data := tracker[t].data;
        end;
        Push(to_home, p);
      end;
    end;
  end;

  -- unreceived releases and dirty answers
  for i: SlotIndex do
    if i < old.count then
      p := old.slot[i];
      if p.opcode = OP_REQUEST & IsRelease(p.request) then
        Push(to_home, p);
      elsif p.opcode = OP_SNOOP_RESPONSE & p.answer = ANSWER_DIRTY & !kept_answer[p.line].valid then
        undefine p.answer;
        p.opcode := OP_ORPHAN_WRITE;
        Push(to_home, p);
      end;
    end;
  end;

  -- kept snoop-shared answers, received or not
  for l: LineId do
    if kept_answer[l].valid then
      undefine p;
      p.opcode := OP_ORPHAN_WRITE;
      p.line := l;
      p.data := kept_answer[l].data;
      Push(to_home, p);
      undefine kept_answer[l];
      kept_answer[l].valid := false;
    end;
  end;
  peer_cleaning := true;
  SettleLastWrite(lost);
end;

rule "peer software finishes cleaning"
  peer_cleaning & to_home.count < STREAM_DEPTH
  & (forall l: LineId do peer_cache[l].state = CACHE_I & peer_cache[l].request = REQ_NONE end)
  & (forall t: TrackerId do !tracker[t].busy end)
==>
var p: Packet;
begin
  undefine p;
  p.opcode := OP_RECOVERY_DONE;
  Push(to_home, p);
  peer_cleaning := false;
end;

-- properties

invariant "single writer or several readers"
  forall l: LineId do
    !((home_cache[l].state = CACHE_E | home_cache[l].state = CACHE_M) & peer_cache[l].state != CACHE_I)
    & !((peer_cache[l].state = CACHE_E | peer_cache[l].state = CACHE_M) & home_cache[l].state != CACHE_I)
  end;

invariant "every valid copy holds the last write"
  forall l: LineId do
    (home_cache[l].state = CACHE_I | home_cache[l].data = last_write[l])
    & (peer_cache[l].state = CACHE_I | peer_cache[l].data = last_write[l])
  end;

invariant "memory holds the last write unless a dirty copy exists"
  forall l: LineId do
    memory[l] = last_write[l] | DirtyAnywhere(l)
  end;

-- the filter entry is cleared when the invalidating snoop is sent
function BeingInvalidated(l: LineId): boolean;
begin
  return home[l].kind != TX_NONE & home[l].peer_snoop & home[l].peer_kind = SNOOP_INVALIDATE;
end;

-- and set to S when the snoop-shared is sent, ahead of the downgrade
function BeingDowngraded(l: LineId): boolean;
begin
  return home[l].kind != TX_NONE & home[l].peer_snoop & home[l].peer_kind = SNOOP_SHARED;
end;

invariant "peer copy is tracked by the filter outside recovery"
  home_recovery | (forall l: LineId do
    peer_cache[l].state = CACHE_I | filter[l] != FILTER_I | BeingInvalidated(l)
  end);

invariant "peer owner is shown unique by the filter outside recovery"
  home_recovery | (forall l: LineId do
    (peer_cache[l].state != CACHE_E & peer_cache[l].state != CACHE_M) | filter[l] = FILTER_U
    | BeingInvalidated(l) | BeingDowngraded(l)
  end);

invariant "filter ways within the domain's share"
  WaysInUse() <= WAYS;

-- runs are finite, so a dead end must be quiet
rule "quiet"
  Quiet()
==>
begin
end;
