-- Home pipeline of lc_home, one domain, cycle by cycle

const
  LINES: 2;
  MAX_VERSION: 1;
  MAX_ACQUIRES: 2;
  STREAM_DEPTH: 4;
  TURNS: 2;
  TURN_CYCLES: 4;
  SNOOP_BOUND: 2;
  FORWARDING: true;

type
  LineId: scalarset(LINES);
  Version: 0..MAX_VERSION;
  Cycle: 0..TURNS * TURN_CYCLES - 1;
  SnoopTimer: 0..SNOOP_BOUND;
  SlotIndex: 0..STREAM_DEPTH - 1;
  SlotCount: 0..STREAM_DEPTH;

  CacheState: enum {CACHE_I, CACHE_S, CACHE_E, CACHE_M};
  Request: enum {REQ_NONE, READ_SHARED, READ_UNIQUE, WRITE_BACK, EVICT};
  FilterState: enum {FILTER_I, FILTER_S, FILTER_U};

  -- one filter set, one way
  FilterWay: record
    valid: boolean;
    line: LineId;
    state: FilterState;
  end;

  Operation: enum {OP_NONE, OP_LOCAL_READ, OP_PEER_READ, OP_LOCAL_WRITE_BACK,
                   OP_PEER_WRITE_BACK, OP_DIRTY_WRITE, OP_PEER_EVICT};

  Stage: record
    op: Operation;
    line: LineId;
    captured: FilterWay;
    writes: boolean;
    written: FilterWay;
    snoop_peer: boolean;
    shared: boolean;
    probe: boolean;
    victim: boolean;
    victim_line: LineId;
  end;

  Transaction: enum {TX_NONE, TX_READ, TX_BACK_INVALIDATE, TX_WRITE, TX_EVICT};

  HomeEntry: record
    kind: Transaction;
    from_peer: boolean;
    request: Request;
    denied: boolean;
    in_pipe: boolean;
    local_timer: SnoopTimer;
    local_kind: Request;
    peer_snoop: boolean;
    peer_owner: boolean;
    peer_keeps: boolean;
    dirty: boolean;
    data: Version;
    needs_write: boolean;
    write_pending: boolean;
    answered: boolean;
    response_queued: boolean;
  end;

  Packet: record
    request: Request;
    line: LineId;
    data: Version;
    snoop: boolean;
    shared: boolean;
    probe: boolean;
    miss: boolean;
    dirty: boolean;
    failed: boolean;
    grant: CacheState;
  end;

  Stream: record
    slot: array[SlotIndex] of Packet;
    count: SlotCount;
  end;

  CacheLine: record
    state: CacheState;
    data: Version;
    request: Request;
  end;

  Pending: record
    request: Request;
    denied: boolean;
    data: Version;
    in_pipe: boolean;
  end;

  Response: record
    valid: boolean;
    grant: CacheState;
    data: Version;
  end;

  MemoryWrite: record
    valid: boolean;
    data: Version;
  end;

var
  cycle: Cycle;
  s1: Stage;
  s2: Stage;
  last_write: FilterWay;
  last_write_valid: boolean;
  filter: FilterWay;
  reference: FilterWay;
  home: array[LineId] of HomeEntry;

  local_read: array[LineId] of Pending;
  local_staged: array[LineId] of Pending;
  remote_read: array[LineId] of Pending;
  remote_release: array[LineId] of Pending;
  local_response: array[LineId] of Response;

  memory: array[LineId] of Version;
  memory_write: array[LineId] of MemoryWrite;

  home_cache: array[LineId] of CacheLine;
  peer_cache: array[LineId] of CacheLine;
  last_store: array[LineId] of Version;
  acquires: 0..2 * MAX_ACQUIRES;

  to_home: Stream;
  to_peer: Stream;

-- common functions

function FilterOf(w: FilterWay; l: LineId): FilterState;
begin
  if w.valid then
    if w.line = l then
      return w.state;
    end;
  end;
  return FILTER_I;
end;

function LineFree(l: LineId): boolean;
begin
  return home[l].kind = TX_NONE & !local_staged[l].in_pipe & local_staged[l].request = REQ_NONE
    & remote_release[l].request = REQ_NONE;
end;

function SlotOf(c: Cycle): 0..TURN_CYCLES - 1;
begin
  return c % TURN_CYCLES;
end;

procedure Push(var s: Stream; p: Packet);
begin
  assert s.count < STREAM_DEPTH "link stream overflow";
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

procedure ClearEntry(l: LineId);
begin
  undefine home[l];
  home[l].kind := TX_NONE;
end;

procedure OpenEntry(l: LineId; k: Transaction);
begin
  undefine home[l];
  home[l].kind := k;
  home[l].from_peer := false;
  home[l].denied := false;
  home[l].in_pipe := true;
  home[l].local_timer := 0;
  home[l].peer_snoop := false;
  home[l].peer_owner := false;
  home[l].peer_keeps := false;
  home[l].dirty := false;
  home[l].needs_write := false;
  home[l].write_pending := false;
  home[l].answered := false;
  home[l].response_queued := false;
end;

procedure ClearStage(var s: Stage);
begin
  undefine s;
  s.op := OP_NONE;
end;

procedure SendToPeer(l: LineId; snoop: boolean; shared: boolean; probe: boolean);
var p: Packet;
begin
  undefine p;
  p.line := l;
  p.snoop := snoop;
  p.shared := shared;
  p.probe := probe;
  Push(to_peer, p);
end;

-- operations a slot may issue

function Eligible(o: Operation; l: LineId; slot: 0..TURN_CYCLES - 1): boolean;
begin
  if slot = 0 then
    return (o = OP_LOCAL_READ & local_read[l].request != REQ_NONE & !local_read[l].in_pipe & LineFree(l))
      | (o = OP_PEER_READ & remote_read[l].request != REQ_NONE & !remote_read[l].in_pipe & LineFree(l));
  elsif slot = 1 then
    return (o = OP_LOCAL_WRITE_BACK & local_staged[l].request = WRITE_BACK & !local_staged[l].in_pipe
            & home[l].kind = TX_NONE)
      | (o = OP_PEER_WRITE_BACK & remote_release[l].request = WRITE_BACK & !remote_release[l].in_pipe
         & home[l].kind = TX_NONE)
      | (o = OP_DIRTY_WRITE & home[l].kind != TX_NONE & home[l].needs_write);
  elsif slot = 2 then
    return o = OP_PEER_EVICT & remote_release[l].request = EVICT & !remote_release[l].in_pipe
      & home[l].kind = TX_NONE;
  else
    return false;
  end;
end;

function AnyEligible(slot: 0..TURN_CYCLES - 1): boolean;
begin
  return exists l: LineId do
    Eligible(OP_LOCAL_READ, l, slot) | Eligible(OP_PEER_READ, l, slot)
    | Eligible(OP_LOCAL_WRITE_BACK, l, slot) | Eligible(OP_PEER_WRITE_BACK, l, slot)
    | Eligible(OP_DIRTY_WRITE, l, slot) | Eligible(OP_PEER_EVICT, l, slot)
  end;
end;

-- stage 0, table lookup and filter read

procedure IssueOp(var s0: Stage; o: Operation; l: LineId);
begin
  undefine s0;
  s0.op := o;
  s0.line := l;
  s0.captured := filter;
  s0.writes := false;
  s0.snoop_peer := false;
  s0.shared := false;
  s0.probe := false;
  s0.victim := false;
  if o = OP_LOCAL_READ then
    OpenEntry(l, TX_READ);
    home[l].request := local_read[l].request;
    local_read[l].in_pipe := true;
  elsif o = OP_PEER_READ then
    OpenEntry(l, TX_READ);
    home[l].from_peer := true;
    home[l].request := remote_read[l].request;
    home[l].denied := remote_read[l].denied;
    remote_read[l].in_pipe := true;
  elsif o = OP_LOCAL_WRITE_BACK then
    OpenEntry(l, TX_WRITE);
    local_staged[l].in_pipe := true;
  elsif o = OP_PEER_WRITE_BACK then
    OpenEntry(l, TX_WRITE);
    remote_release[l].in_pipe := true;
  elsif o = OP_PEER_EVICT then
    OpenEntry(l, TX_EVICT);
    remote_release[l].in_pipe := true;
  else
    -- pending from issue, so nothing closes the entry before stage 2
    home[l].needs_write := false;
    home[l].write_pending := true;
  end;
end;

-- stage 1, forwarding and decision

procedure DecideStage1();
var view: FilterWay;
var l: LineId;
var x: FilterState;
var cancel: boolean;
begin
  l := s1.line;
  view := s1.captured;
  if FORWARDING then
    -- captured read misses last cycle's write and the stage 2 write
    if last_write_valid then
      view := last_write;
    end;
    if s2.op != OP_NONE then
      if s2.writes then
        view := s2.written;
      end;
    end;
  end;
  assert view = reference "filter read misses an earlier operation's write";
  x := FilterOf(view, l);
  cancel := false;

  if s1.op = OP_LOCAL_READ then
    home[l].peer_keeps := x != FILTER_I & home[l].request = READ_SHARED;
    home[l].peer_owner := x = FILTER_U;
    if x = FILTER_U & home[l].request = READ_SHARED then
      -- downgrade the peer
      s1.writes := true;
      s1.written := view;
      s1.written.state := FILTER_S;
      s1.snoop_peer := true;
      s1.shared := true;
    elsif x != FILTER_I & home[l].request = READ_UNIQUE then
      s1.writes := true;
      undefine s1.written;
      s1.written.valid := false;
      s1.snoop_peer := true;
    end;

  elsif s1.op = OP_PEER_READ then
    -- S may remain after a snoop-shared met the peer's release
    assert x != FILTER_U "peer read of a line the filter shows it owning";
    if view.valid & x = FILTER_I then
      -- full set, victim must be idle
      if !LineFree(view.line) then
        cancel := true;
      elsif home[l].denied then
        s1.probe := true;
      else
        s1.victim := true;
        s1.victim_line := view.line;
        OpenEntry(view.line, TX_BACK_INVALIDATE);
        home[view.line].peer_owner := view.state = FILTER_U;
      end;
    end;
    if !cancel & !home[l].denied then
      s1.writes := true;
      s1.written.valid := true;
      s1.written.line := l;
      if home[l].request = READ_SHARED then
        s1.written.state := FILTER_S;
      else
        s1.written.state := FILTER_U;
      end;
    end;

  elsif s1.op = OP_PEER_WRITE_BACK then
    assert x = FILTER_U "write-back from a peer the filter does not show as owner";
    s1.writes := true;
    undefine s1.written;
    s1.written.valid := false;

  elsif s1.op = OP_PEER_EVICT then
    assert x != FILTER_I "evict from a peer the filter does not show as holder";
    s1.writes := true;
    undefine s1.written;
    s1.written.valid := false;
  end;

  if cancel then
    -- cancel, retry in a later turn
    ClearEntry(l);
    remote_read[l].in_pipe := false;
    ClearStage(s1);
  elsif s1.writes then
    reference := s1.written;
  end;
end;

-- stage 2, filter write, memory and snoop issue

procedure ExecuteStage2();
var l: LineId;
begin
  l := s2.line;
  last_write_valid := s2.writes;
  if s2.writes then
    filter := s2.written;
    last_write := s2.written;
  else
    undefine last_write;
  end;

  if s2.op = OP_LOCAL_READ | s2.op = OP_PEER_READ then
    assert !memory_write[l].valid "read issued while a write of the line waits for B";
    home[l].data := memory[l];
    home[l].in_pipe := false;
    if s2.op = OP_LOCAL_READ then
      undefine local_read[l];
      local_read[l].request := REQ_NONE;
      local_read[l].in_pipe := false;
      if s2.snoop_peer then
        home[l].peer_snoop := true;
        SendToPeer(l, true, s2.shared, false);
      end;
    else
      remote_read[l].in_pipe := false;
      if s2.probe then
        home[l].peer_snoop := true;
        SendToPeer(l, false, false, true);
      end;
      if !home[l].denied then
        home[l].local_timer := SNOOP_BOUND;
        home[l].local_kind := home[l].request;
      end;
      if s2.victim then
        home[s2.victim_line].in_pipe := false;
        home[s2.victim_line].peer_snoop := true;
        SendToPeer(s2.victim_line, true, false, false);
      end;
    end;

  elsif s2.op = OP_LOCAL_WRITE_BACK then
    memory_write[l].valid := true;
    memory_write[l].data := local_staged[l].data;
    undefine local_staged[l];
    local_staged[l].request := REQ_NONE;
    local_staged[l].in_pipe := false;
    home[l].in_pipe := false;
    home[l].write_pending := true;

  elsif s2.op = OP_PEER_WRITE_BACK then
    memory_write[l].valid := true;
    memory_write[l].data := remote_release[l].data;
    undefine remote_release[l];
    remote_release[l].request := REQ_NONE;
    remote_release[l].in_pipe := false;
    home[l].in_pipe := false;
    home[l].write_pending := true;

  elsif s2.op = OP_DIRTY_WRITE then
    memory_write[l].valid := true;
    memory_write[l].data := home[l].data;
    home[l].write_pending := true;

  elsif s2.op = OP_PEER_EVICT then
    undefine remote_release[l];
    remote_release[l].request := REQ_NONE;
    remote_release[l].in_pipe := false;
    ClearEntry(l);
  end;
end;

-- snoop timers and memory responses

procedure Timers();
begin
  for l: LineId do
    if home[l].kind = TX_READ & home[l].local_timer > 0 then
      home[l].local_timer := home[l].local_timer - 1;
      if home[l].local_timer = 0 then
        if home_cache[l].state = CACHE_M then
          home[l].dirty := true;
          home[l].data := home_cache[l].data;
        elsif home_cache[l].state = CACHE_I & local_staged[l].request = WRITE_BACK then
          -- late staged write-back is the snoop data
          assert !local_staged[l].in_pipe "staged write-back already in the pipeline";
          home[l].dirty := true;
          home[l].data := local_staged[l].data;
          undefine local_staged[l];
          local_staged[l].request := REQ_NONE;
          local_staged[l].in_pipe := false;
        end;
        if home[l].local_kind = READ_UNIQUE then
          home_cache[l].state := CACHE_I;
          undefine home_cache[l].data;
        elsif home_cache[l].state != CACHE_I then
          home_cache[l].state := CACHE_S;
        end;
        home[l].answered := true;
        undefine home[l].local_kind;
      end;
    end;
    if memory_write[l].valid & home[l].write_pending then
      memory[l] := memory_write[l].data;
      undefine memory_write[l];
      memory_write[l].valid := false;
      home[l].write_pending := false;
      if home[l].kind = TX_WRITE | home[l].kind = TX_BACK_INVALIDATE
         | (home[l].kind = TX_READ & home[l].answered) then
        ClearEntry(l);
      end;
    end;
  end;
end;

function Quiet(): boolean;
begin
  return s1.op = OP_NONE & s2.op = OP_NONE & to_home.count = 0 & to_peer.count = 0
    & (forall l: LineId do
         home[l].kind = TX_NONE & local_read[l].request = REQ_NONE
         & local_staged[l].request = REQ_NONE & remote_read[l].request = REQ_NONE
         & remote_release[l].request = REQ_NONE & !local_response[l].valid
         & home_cache[l].request = REQ_NONE & peer_cache[l].request = REQ_NONE
         & !memory_write[l].valid
       end);
end;

startstate
begin
  cycle := 0;
  ClearStage(s1);
  ClearStage(s2);
  undefine last_write;
  last_write_valid := false;
  undefine filter;
  filter.valid := false;
  undefine reference;
  reference.valid := false;
  for l: LineId do
    ClearEntry(l);
    undefine local_read[l];
    local_read[l].request := REQ_NONE;
    local_read[l].in_pipe := false;
    undefine local_staged[l];
    local_staged[l].request := REQ_NONE;
    local_staged[l].in_pipe := false;
    undefine remote_read[l];
    remote_read[l].request := REQ_NONE;
    remote_read[l].in_pipe := false;
    undefine remote_release[l];
    remote_release[l].request := REQ_NONE;
    remote_release[l].in_pipe := false;
    undefine local_response[l];
    local_response[l].valid := false;
    memory[l] := 0;
    undefine memory_write[l];
    memory_write[l].valid := false;
    undefine home_cache[l];
    home_cache[l].state := CACHE_I;
    home_cache[l].request := REQ_NONE;
    undefine peer_cache[l];
    peer_cache[l].state := CACHE_I;
    peer_cache[l].request := REQ_NONE;
    last_store[l] := 0;
  end;
  acquires := 0;
  undefine to_home;
  to_home.count := 0;
  undefine to_peer;
  to_peer.count := 0;
end;

-- Stage 0 allocates before stage 1 decides, so the victim check sees the
-- new entry. The filter is read before the stage 2 write of the same cycle.

procedure Clock(o: Operation; l: LineId);
var s0: Stage;
begin
  ClearStage(s0);
  if o != OP_NONE then
    IssueOp(s0, o, l);
  end;
  if s1.op != OP_NONE then
    DecideStage1();
  end;
  Timers();
  if s2.op != OP_NONE then
    ExecuteStage2();
  else
    last_write_valid := false;
    undefine last_write;
  end;
  s2 := s1;
  s1 := s0;
  cycle := (cycle + 1) % (TURNS * TURN_CYCLES);
end;

ruleset o: Operation; l: LineId do
  rule "cycle with an operation issued"
    o != OP_NONE & Eligible(o, l, SlotOf(cycle))
  ==>
  begin
    Clock(o, l);
  end;
end;

rule "cycle without an operation"
  !Quiet() & !AnyEligible(SlotOf(cycle))
==>
var l: LineId;
begin
  undefine l;
  Clock(OP_NONE, l);
end;

-- table flops, outside the turn cycles

ruleset l: LineId do
  rule "home answers a local read"
    home[l].kind = TX_READ & !home[l].from_peer & !home[l].in_pipe & !home[l].peer_snoop
    & !home[l].response_queued
  ==>
  var g: CacheState;
  begin
    if home[l].dirty & home[l].peer_keeps then
      -- both dies keep S, memory takes the dirty answer
      g := CACHE_S;
      home[l].needs_write := true;
    elsif home[l].dirty then
      g := CACHE_M;
    elsif home[l].peer_keeps then
      g := CACHE_S;
    else
      g := CACHE_E;
    end;
    local_response[l].valid := true;
    local_response[l].grant := g;
    local_response[l].data := home[l].data;
    home[l].response_queued := true;
  end;

  rule "home answers a peer read"
    home[l].kind = TX_READ & home[l].from_peer & !home[l].in_pipe
    & (home[l].answered | home[l].denied) & !home[l].response_queued & !home[l].needs_write
    & !home[l].write_pending & to_peer.count < STREAM_DEPTH
  ==>
  var p: Packet;
  begin
    undefine p;
    p.line := l;
    p.snoop := false;
    p.probe := false;
    if home[l].denied then
      p.failed := true;
    else
      p.failed := false;
      p.data := home[l].data;
      if home[l].request = READ_SHARED then
        p.grant := CACHE_S;
      else
        p.grant := CACHE_E;
      end;
    end;
    Push(to_peer, p);
    undefine remote_read[l];
    remote_read[l].request := REQ_NONE;
    remote_read[l].in_pipe := false;
    if home[l].dirty & !home[l].denied then
      -- dirty data never crosses the link in a grant, memory takes it
      home[l].needs_write := true;
      home[l].response_queued := true;
    elsif home[l].peer_snoop then
      home[l].response_queued := true;
    else
      ClearEntry(l);
    end;
  end;

  rule "home finishes a back-invalidation"
    home[l].kind = TX_BACK_INVALIDATE & !home[l].in_pipe & !home[l].peer_snoop
    & !home[l].needs_write & !home[l].write_pending
  ==>
  begin
    if home[l].dirty then
      home[l].needs_write := true;
    else
      ClearEntry(l);
    end;
  end;

  rule "home port delivers a local response"
    local_response[l].valid
  ==>
  begin
    assert home[l].kind = TX_READ & home[l].response_queued "local response outside its transaction";
    assert local_response[l].data = last_store[l] "read does not return the last write";
    home_cache[l].state := local_response[l].grant;
    home_cache[l].data := local_response[l].data;
    home_cache[l].request := REQ_NONE;
    undefine local_response[l];
    local_response[l].valid := false;
    if home[l].needs_write | home[l].write_pending then
      -- entry stays open for the memory write
      home[l].answered := true;
    else
      ClearEntry(l);
    end;
  end;
end;

-- home die cluster

ruleset l: LineId do
  rule "home cluster read"
    home_cache[l].state = CACHE_I & home_cache[l].request = REQ_NONE & acquires < 2 * MAX_ACQUIRES
  ==>
  begin
    acquires := acquires + 1;
    home_cache[l].request := READ_SHARED;
    local_read[l].request := READ_SHARED;
  end;

  rule "home cluster read-unique"
    home_cache[l].state = CACHE_I & home_cache[l].request = REQ_NONE & acquires < 2 * MAX_ACQUIRES
  ==>
  begin
    acquires := acquires + 1;
    home_cache[l].request := READ_UNIQUE;
    local_read[l].request := READ_UNIQUE;
  end;

  rule "home cluster write-back"
    home_cache[l].state = CACHE_M & local_staged[l].request = REQ_NONE
  ==>
  begin
    local_staged[l].request := WRITE_BACK;
    local_staged[l].data := home_cache[l].data;
    undefine home_cache[l].data;
    home_cache[l].state := CACHE_I;
  end;

  rule "home cluster drops a clean line"
    home_cache[l].state = CACHE_S | home_cache[l].state = CACHE_E
  ==>
  begin
    undefine home_cache[l].data;
    home_cache[l].state := CACHE_I;
  end;

  rule "home cluster store"
    (home_cache[l].state = CACHE_E | home_cache[l].state = CACHE_M) & last_store[l] < MAX_VERSION
  ==>
  begin
    last_store[l] := last_store[l] + 1;
    home_cache[l].data := last_store[l];
    home_cache[l].state := CACHE_M;
  end;
end;

-- peer die cluster and link

ruleset l: LineId do
  rule "peer cluster read"
    peer_cache[l].state = CACHE_I & peer_cache[l].request = REQ_NONE & acquires < 2 * MAX_ACQUIRES
    & to_home.count < STREAM_DEPTH
  ==>
  var p: Packet;
  begin
    acquires := acquires + 1;
    peer_cache[l].request := READ_SHARED;
    undefine p;
    p.request := READ_SHARED;
    p.line := l;
    p.snoop := false;
    Push(to_home, p);
  end;

  rule "peer cluster read-unique"
    peer_cache[l].state = CACHE_I & peer_cache[l].request = REQ_NONE & acquires < 2 * MAX_ACQUIRES
    & to_home.count < STREAM_DEPTH
  ==>
  var p: Packet;
  begin
    acquires := acquires + 1;
    peer_cache[l].request := READ_UNIQUE;
    undefine p;
    p.request := READ_UNIQUE;
    p.line := l;
    p.snoop := false;
    Push(to_home, p);
  end;

  rule "peer cluster write-back"
    peer_cache[l].state = CACHE_M & peer_cache[l].request = REQ_NONE & to_home.count < STREAM_DEPTH
  ==>
  var p: Packet;
  begin
    peer_cache[l].request := WRITE_BACK;
    undefine p;
    p.request := WRITE_BACK;
    p.line := l;
    p.data := peer_cache[l].data;
    p.snoop := false;
    Push(to_home, p);
    undefine peer_cache[l].data;
    peer_cache[l].state := CACHE_I;
  end;

  rule "peer cluster evict"
    (peer_cache[l].state = CACHE_S | peer_cache[l].state = CACHE_E)
    & peer_cache[l].request = REQ_NONE & to_home.count < STREAM_DEPTH
  ==>
  var p: Packet;
  begin
    peer_cache[l].request := EVICT;
    undefine p;
    p.request := EVICT;
    p.line := l;
    p.snoop := false;
    Push(to_home, p);
    undefine peer_cache[l].data;
    peer_cache[l].state := CACHE_I;
  end;

  rule "peer cluster store"
    (peer_cache[l].state = CACHE_E | peer_cache[l].state = CACHE_M) & last_store[l] < MAX_VERSION
  ==>
  begin
    last_store[l] := last_store[l] + 1;
    peer_cache[l].data := last_store[l];
    peer_cache[l].state := CACHE_M;
  end;
end;

ruleset denied: boolean do
  rule "to-home packet delivered"
    to_home.count > 0
    & (!denied | (!to_home.slot[0].snoop & to_home.slot[0].request = READ_UNIQUE))
  ==>
  var p: Packet;
  var l: LineId;
  var found: boolean;
  begin
    p := to_home.slot[0];
    PopFront(to_home);
    l := p.line;
    if p.snoop then
      assert home[l].kind != TX_NONE & home[l].peer_snoop "unexpected snoop response";
      if p.dirty then
        home[l].dirty := true;
        home[l].data := p.data;
      elsif p.miss then
        -- crossing release carries the line
        found := remote_release[l].request != REQ_NONE & !remote_release[l].in_pipe;
        -- an S entry may outlive the copy, so only an owner's miss needs a release
        assert found | !home[l].peer_owner "peer owner missed and no write-back or evict is on its way";
        if remote_release[l].request = WRITE_BACK then
          home[l].dirty := true;
          home[l].data := remote_release[l].data;
        end;
        if found then
          undefine remote_release[l];
          remote_release[l].request := REQ_NONE;
          remote_release[l].in_pipe := false;
        end;
      end;
      home[l].peer_snoop := false;
      if home[l].kind = TX_READ & home[l].from_peer & home[l].response_queued
         & !home[l].needs_write & !home[l].write_pending then
        ClearEntry(l);
      end;
    elsif p.request = READ_SHARED | p.request = READ_UNIQUE then
      assert remote_read[l].request = REQ_NONE "second peer read of one line";
      remote_read[l].request := p.request;
      remote_read[l].denied := denied;
      remote_read[l].in_pipe := false;
    else
      -- releases complete on link ack
      assert remote_release[l].request = REQ_NONE "second peer release of one line";
      remote_release[l].request := p.request;
      if p.request = WRITE_BACK then
        remote_release[l].data := p.data;
      end;
      remote_release[l].in_pipe := false;
      peer_cache[l].request := REQ_NONE;
    end;
  end;
end;

rule "to-peer packet delivered"
  to_peer.count > 0 & (!to_peer.slot[0].snoop | to_home.count < STREAM_DEPTH)
==>
var p: Packet;
var a: Packet;
var l: LineId;
begin
  p := to_peer.slot[0];
  PopFront(to_peer);
  l := p.line;
  if p.snoop | p.probe then
    undefine a;
    a.line := l;
    a.snoop := true;
    a.dirty := false;
    a.miss := false;
    if p.snoop then
      if peer_cache[l].state = CACHE_M then
        a.dirty := true;
        a.data := peer_cache[l].data;
      elsif peer_cache[l].state = CACHE_I then
        a.miss := true;
      end;
      if !p.shared then
        undefine peer_cache[l].data;
        peer_cache[l].state := CACHE_I;
      elsif peer_cache[l].state != CACHE_I then
        peer_cache[l].state := CACHE_S;
      end;
    end;
    Push(to_home, a);
  else
    assert peer_cache[l].request = READ_SHARED | peer_cache[l].request = READ_UNIQUE
      "response the peer is not waiting on";
    if !p.failed then
      assert p.data = last_store[l] "read does not return the last write";
      peer_cache[l].state := p.grant;
      peer_cache[l].data := p.data;
    end;
    peer_cache[l].request := REQ_NONE;
  end;
end;

rule "quiet"
  Quiet()
==>
begin
end;

-- properties

liveness "every transaction drains"
  Quiet();

invariant "single writer or several readers"
  forall l: LineId do
    !((home_cache[l].state = CACHE_E | home_cache[l].state = CACHE_M) & peer_cache[l].state != CACHE_I)
    & !((peer_cache[l].state = CACHE_E | peer_cache[l].state = CACHE_M) & home_cache[l].state != CACHE_I)
  end;

invariant "every valid copy holds the last write"
  forall l: LineId do
    (home_cache[l].state = CACHE_I | home_cache[l].data = last_store[l])
    & (peer_cache[l].state = CACHE_I | peer_cache[l].data = last_store[l])
  end;

invariant "peer copy is tracked by the filter"
  forall l: LineId do
    peer_cache[l].state = CACHE_I | FilterOf(reference, l) != FILTER_I
    | (home[l].kind != TX_NONE & (home[l].peer_snoop | home[l].in_pipe))
  end;

invariant "filter holds every decided write once the pipeline drains"
  s1.op != OP_NONE | s2.op != OP_NONE | filter = reference;
