const
  -- the reduced size that CI runs, set by make
  CI_SIZE: false;

  SECTORS: 2;
  LINES: 2;
  MAX_REQS: CI_SIZE ? 2 : 3;
  MAX_SNOOPS: 1;
  WAIT_DEPTH: 2;
  -- installs follow the end of a capture by at least this many cycles, a real fill takes 13 or more
  CAP_DELAY: 2;
  MULTI_SECTOR: true;
  -- the liveness check is affordable with MAX_REQS at 2 only
  CHECK_LIVENESS: false;

  -- pipe rules, each can be turned off to replay its counterexample
  RULE_ORDER_PARK: true;
  RULE_ORDER_FORWARD: true;
  RULE_WAIT_RESERVE: true;
  RULE_PARK_WINDOW: true;
  RULE_FLIGHT_WAKE: true;
  RULE_DEFERRED_PENDING: true;
  RULE_RELEASE_HOLD: true;
  RULE_SNOOP_ARRAY: true;
  RULE_VICTIM_EMPTY_FREE: true;
  RULE_SNOOP_SEND_HOLD: true;
  -- a waiting request serves the sectors that nothing blocks and parks with the rest
  SPLIT_SERVICE: true;

  -- choices of the environment in one cycle
  EV_NONE: 0;
  EV_SNOOP: 1;
  EV_INSTALL: 9;
  EV_SEND: 17;
  EV_WB_ACK: 18;
  EV_MSHR_TAKE: 19;
  EV_MSHR_FREE: 20;
  EV_LAST: 20;
  NEW_LAST: 12;

type
  Sector: 0..SECTORS-1;
  LineId: 0..LINES-1;
  Seq: 1..MAX_REQS;
  SeqCount: 0..MAX_REQS;
  Value: 0..MAX_REQS;
  WaitIdx: 0..WAIT_DEPTH-1;
  WaitCount: 0..WAIT_DEPTH;
  SnoopCount: 0..MAX_SNOOPS;
  Delay: 0..CAP_DELAY;
  EnvChoice: 0..EV_LAST;
  NewChoice: 0..NEW_LAST;

  SecState: enum { ST_I, ST_S, ST_E, ST_M };
  ReqKind: enum { RQ_NONE, RQ_SHARED, RQ_OWN, RQ_UPGRADE };
  Reason: enum { W_ORDER, W_SECTOR, W_VICTIM, W_MSHR, W_WAYS };
  OpKind: enum { K_REQ, K_PRIMARY, K_SNOOP, K_CAPTURE };
  SnoopFrom: enum { SF_NONE, SF_WAY, SF_ARRAY, SF_VICTIM, SF_TRACKER };

  Mask: array [Sector] of boolean;
  Data: array [Sector] of Value;

  Request: record
    write: boolean;
    line: LineId;
    mask: Mask;
    expect: Data;
    left: Mask;
    served: Mask;
  end;

  Way: record
    tag_valid: boolean;
    tag: LineId;
    st: array [Sector] of SecState;
    pend: Mask;
    data: Data;
  end;

  Entry: record
    valid: boolean;
    kind: array [Sector] of ReqKind;
    has_target: Mask;
    target: array [Sector] of Seq;
    deferred: Mask;
    ack_owed: Mask;
    cap_wait: boolean;
    delay: Delay;
  end;

  Victim: record
    valid: boolean;
    line: LineId;
    held: Mask;
    captured: Mask;
    data: Data;
  end;

  Tracker: record
    valid: boolean;
    line: LineId;
    mask: Mask;
  end;

  WaitEntry: record
    valid: boolean;
    seq: Seq;
    line: LineId;
    mask: Mask;
    reason: Reason;
    ready: boolean;
    flight: boolean;
    woke: boolean;
  end;

  WaitBuffer: array [WaitIdx] of WaitEntry;

  PipeOp: record
    valid: boolean;
    kind: OpKind;
    seq: Seq;
    replay: boolean;
    widx: WaitIdx;
    line: LineId;
    sector: Sector;
    inv: boolean;
    mask: Mask;
    park: boolean;
    split: boolean;
    reason: Reason;
    hit: Mask;
    req: array [Sector] of ReqKind;
    alloc: boolean;
    new_way: boolean;
    evict: Mask;
    from: SnoopFrom;
    touch: boolean;
    new_st: SecState;
  end;

  Events: record
    sector: array [LineId] of Mask;
    vfree: boolean;
    order: boolean;
    mfree: boolean;
  end;

var
  way: Way;
  entry: Entry;
  victim: Victim;
  tracker: Tracker;
  wbuf: WaitBuffer;
  t1: PipeOp;
  t2: PipeOp;
  t3: PipeOp;
  mshr_avail: boolean;
  mem: array [LineId] of Data;
  dir_held: array [LineId] of Mask;
  ops: array [Seq] of Request;
  picked: SeqCount;
  completed: SeqCount;
  last_write: array [LineId] of Data;
  newest: array [LineId] of Data;
  snoops: SnoopCount;
  ev: Events;
  ev_prev: Events;

  -- true for two lines with eviction and a snoop, false for one line with a varying mshr supply
  victim_run: boolean;

-- mask helpers

function overlap(a: Mask; b: Mask): boolean;
begin
  return exists s: Sector do a[s] & b[s] end;
end;

function empty(a: Mask): boolean;
begin
  return forall s: Sector do !a[s] end;
end;

function subset(a: Mask; b: Mask): boolean;
begin
  return forall s: Sector do a[s] -> b[s] end;
end;

procedure clear_events(var e: Events);
begin
  for l: LineId do
    for s: Sector do
      e.sector[l][s] := false;
    end;
  end;
  e.vfree := false;
  e.order := false;
  e.mfree := false;
end;

procedure clear_op(var p: PipeOp);
begin
  undefine p;
  p.valid := false;
end;

-- request completion and the data ghosts

procedure finish_sector(q: Seq; s: Sector);
begin
  ops[q].left[s] := false;
  if empty(ops[q].left) then
    undefine ops[q];
    completed := completed + 1;
  end;
end;

procedure perform(q: Seq; s: Sector);
var l: LineId;
begin
  l := ops[q].line;
  if ops[q].write then
    if newest[l][s] >= q then
      error "same-sector writes of a port take effect out of order";
    end;
    way.data[s] := q;
    newest[l][s] := q;
    way.st[s] := ST_M;
  else
    if isundefined(way.data[s]) then
      error "read returns undefined data";
    end;
    if way.data[s] != ops[q].expect[s] then
      error "read does not return the last write of its port";
    end;
  end;
  finish_sector(q, s);
end;

-- mshr entry of the line in the way

function entry_idle(): boolean;
begin
  return forall s: Sector do entry.kind[s] = RQ_NONE & !entry.deferred[s] end;
end;

procedure release_entry();
begin
  undefine entry;
  entry.valid := false;
  ev.mfree := true;
end;

procedure victim_check();
begin
  if victim.valid & empty(victim.held) & RULE_VICTIM_EMPTY_FREE then
    undefine victim;
    victim.valid := false;
    ev.vfree := true;
  end;
  if entry.valid & entry.cap_wait then
    if !victim.valid | subset(victim.held, victim.captured) then
      entry.cap_wait := false;
      entry.delay := CAP_DELAY;
    end;
  end;
end;

-- wait buffer

function free_entries(b: WaitBuffer): WaitCount;
var n: WaitCount;
begin
  n := 0;
  for i: WaitIdx do
    if !b[i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function mshr_waiter(b: WaitBuffer): boolean;
begin
  return exists i: WaitIdx do b[i].valid & b[i].reason = W_MSHR end;
end;

function wake_match(w: WaitEntry; e: Events): boolean;
begin
  switch w.reason
  case W_SECTOR:
    return overlap(e.sector[w.line], w.mask);
  case W_VICTIM:
    return e.vfree;
  case W_ORDER:
    return e.order;
  else
    return e.mfree;
  end;
end;

-- replay candidate: oldest ready entry with no older entry on its sectors
function replay_pick(b: WaitBuffer): WaitCount;
var best: WaitCount;
    blocked: boolean;
begin
  best := WAIT_DEPTH;
  for i: WaitIdx do
    if b[i].valid & b[i].ready & !b[i].flight then
      blocked := false;
      for j: WaitIdx do
        if b[j].valid & b[j].seq < b[i].seq & b[j].line = b[i].line &
           overlap(b[j].mask, b[i].mask) then
          blocked := true;
        end;
      end;
      if !blocked then
        if best = WAIT_DEPTH then
          best := i;
        elsif b[i].seq < b[best].seq then
          best := i;
        end;
      end;
    end;
  end;
  return best;
end;

function primary_in_pipe(s: Sector): boolean;
begin
  return (t1.valid & t1.kind = K_PRIMARY & t1.sector = s) |
         (t2.valid & t2.kind = K_PRIMARY & t2.sector = s) |
         (t3.valid & t3.kind = K_PRIMARY & t3.sector = s);
end;

function primary_pick(): WaitCount;
begin
  if entry.valid then
    for s: Sector do
      if entry.deferred[s] & !primary_in_pipe(s) then
        return s;
      end;
    end;
  end;
  return SECTORS;
end;

function new_in_pipe(): WaitCount;
var n: WaitCount;
begin
  n := 0;
  if t1.valid & t1.kind = K_REQ & !t1.replay then n := n + 1; end;
  if t2.valid & t2.kind = K_REQ & !t2.replay then n := n + 1; end;
  if t3.valid & t3.kind = K_REQ & !t3.replay & n < WAIT_DEPTH then n := n + 1; end;
  return n;
end;

function capture_in_pipe(): boolean;
begin
  return (t1.valid & t1.kind = K_CAPTURE) | (t2.valid & t2.kind = K_CAPTURE) |
         (t3.valid & t3.kind = K_CAPTURE);
end;

function snoop_in_pipe(): boolean;
begin
  return (t1.valid & t1.kind = K_SNOOP) | (t2.valid & t2.kind = K_SNOOP) |
         (t3.valid & t3.kind = K_SNOOP);
end;

function capture_wanted(): boolean;
begin
  return victim.valid & !capture_in_pipe() &
         exists s: Sector do victim.held[s] & !victim.captured[s] end;
end;

function new_allowed(): boolean;
begin
  if picked = MAX_REQS then
    return false;
  end;
  if RULE_WAIT_RESERVE then
    return free_entries(wbuf) > new_in_pipe();
  end;
  return free_entries(wbuf) > 0;
end;

-- T2 decision of a request

function open_mask(q: Seq): Mask;
var m: Mask;
begin
  for s: Sector do
    m[s] := ops[q].mask[s] & !ops[q].served[s];
  end;
  return m;
end;

procedure decide_req(var p: PipeOp; vb: Victim; tr: Tracker; wb: WaitBuffer; avail: boolean);
var l: LineId;
    m: Mask;
    present: boolean;
    need: boolean;
    order: boolean;
    pend: boolean;
    held: boolean;
    dirty: boolean;
    blocked: Mask;
begin
  l := ops[p.seq].line;
  m := open_mask(p.seq);
  p.park := false;
  p.split := false;
  p.alloc := false;
  p.new_way := false;
  for s: Sector do
    p.hit[s] := false;
    p.req[s] := RQ_NONE;
    p.evict[s] := false;
  end;

  order := false;
  if RULE_ORDER_PARK then
    for i: WaitIdx do
      if wb[i].valid & wb[i].seq < p.seq & wb[i].line = l & overlap(wb[i].mask, m) then
        order := true;
      end;
    end;
    if RULE_ORDER_FORWARD & t3.valid & t3.kind = K_REQ & t3.park & t3.seq < p.seq &
       ops[t3.seq].line = l & overlap(open_mask(t3.seq), m) then
      order := true;
    end;
  end;
  if order then
    p.park := true;
    p.reason := W_ORDER;
    return;
  end;

  present := way.tag_valid & way.tag = l;
  pend := present & overlap(way.pend, m);
  held := (vb.valid & vb.line = l & overlap(vb.held, m)) | (tr.valid & tr.line = l & overlap(tr.mask, m));
  for s: Sector do
    blocked[s] := m[s] & ((present & way.pend[s]) | (vb.valid & vb.line = l & vb.held[s]) |
                          (tr.valid & tr.line = l & tr.mask[s]));
  end;
  if pend | held then
    p.park := true;
    p.reason := pend ? W_SECTOR : W_VICTIM;
    if SPLIT_SERVICE & present then
      for s: Sector do
        if m[s] & !blocked[s] then
          if way.st[s] = ST_M | way.st[s] = ST_E | (way.st[s] = ST_S & !ops[p.seq].write) then
            p.hit[s] := true;
            p.split := true;
          elsif entry.valid then
            p.req[s] := way.st[s] = ST_S ? RQ_UPGRADE : (ops[p.seq].write ? RQ_OWN : RQ_SHARED);
            p.split := true;
          end;
        end;
      end;
    end;
    return;
  end;

  need := false;
  for s: Sector do
    if m[s] then
      if !present then
        p.req[s] := ops[p.seq].write ? RQ_OWN : RQ_SHARED;
      elsif way.st[s] = ST_I then
        p.req[s] := ops[p.seq].write ? RQ_OWN : RQ_SHARED;
      elsif way.st[s] = ST_S & ops[p.seq].write then
        p.req[s] := RQ_UPGRADE;
      else
        p.hit[s] := true;
      end;
      if p.req[s] != RQ_NONE then
        need := true;
      end;
    end;
  end;
  if !need | (present & entry.valid) then
    return;
  end;

  if !(avail & (p.replay | !mshr_waiter(wb))) then
    p.park := true;
    p.reason := W_MSHR;
    p.split := SPLIT_SERVICE & present & exists s: Sector do p.hit[s] end;
    if !p.split then
      for s: Sector do
        p.hit[s] := false;
      end;
    end;
    for s: Sector do
      p.req[s] := RQ_NONE;
    end;
    return;
  end;

  if !present & entry.valid then
    p.park := true;
    p.reason := W_WAYS;
    return;
  end;

  p.alloc := true;
  if !present then
    p.new_way := true;
    dirty := false;
    if way.tag_valid then
      for s: Sector do
        p.evict[s] := way.st[s] = ST_M;
        if p.evict[s] then
          dirty := true;
        end;
      end;
    end;
    if dirty & vb.valid then
      p.park := true;
      p.reason := W_VICTIM;
      return;
    end;
  end;
end;

-- T2 decision of a snoop

procedure decide_snoop(var p: PipeOp; vb: Victim; tr: Tracker);
var s: Sector;
begin
  s := p.sector;
  p.touch := false;
  p.from := SF_NONE;
  if way.tag_valid & way.tag = p.line & way.st[s] != ST_I then
    p.touch := true;
    p.new_st := p.inv ? ST_I : ST_S;
    if way.st[s] = ST_M then
      p.from := SF_WAY;
    end;
  elsif vb.valid & vb.line = p.line & vb.held[s] then
    if vb.captured[s] | !RULE_SNOOP_ARRAY then
      p.from := SF_VICTIM;
    else
      p.from := SF_ARRAY;
    end;
  elsif tr.valid & tr.line = p.line & tr.mask[s] then
    p.from := SF_TRACKER;
  end;
end;

-- T3 effects

procedure insert_park(var p: PipeOp; var fresh: array [WaitIdx] of boolean);
var i: WaitCount;
begin
  if p.replay then
    wbuf[p.widx].mask := open_mask(p.seq);
    wbuf[p.widx].reason := p.reason;
    wbuf[p.widx].ready := RULE_FLIGHT_WAKE & wbuf[p.widx].woke;
    wbuf[p.widx].flight := false;
    wbuf[p.widx].woke := false;
    fresh[p.widx] := true;
    return;
  end;
  i := WAIT_DEPTH;
  for j: WaitIdx do
    if !wbuf[j].valid & i = WAIT_DEPTH then
      i := j;
    end;
  end;
  if i = WAIT_DEPTH then
    error "wait buffer overflow";
  end;
  wbuf[i].valid := true;
  wbuf[i].seq := p.seq;
  wbuf[i].line := ops[p.seq].line;
  wbuf[i].mask := open_mask(p.seq);
  wbuf[i].reason := p.reason;
  wbuf[i].ready := false;
  wbuf[i].flight := false;
  wbuf[i].woke := false;
  fresh[i] := true;
end;

procedure run_req(var p: PipeOp);
var l: LineId;
begin
  l := ops[p.seq].line;

  for s: Sector do
    if p.hit[s] then
      if way.st[s] = ST_I | way.pend[s] then
        error "hit sector changed between T2 and T3";
      end;
      perform(p.seq, s);
    end;
  end;

  if p.alloc then
    if p.new_way then
      if !empty(p.evict) then
        if victim.valid then
          error "victim allocation finds the victim entry busy";
        end;
        victim.valid := true;
        victim.line := way.tag;
        for s: Sector do
          victim.held[s] := p.evict[s];
          victim.captured[s] := false;
        end;
      end;
      way.tag_valid := true;
      way.tag := l;
      for s: Sector do
        way.st[s] := ST_I;
        way.pend[s] := false;
      end;
    end;
    if entry.valid then
      error "new mshr entry for a line that has one";
    end;
    entry.valid := true;
    entry.cap_wait := !empty(p.evict);
    entry.delay := 0;
    for s: Sector do
      entry.kind[s] := RQ_NONE;
      entry.has_target[s] := false;
      entry.deferred[s] := false;
      entry.ack_owed[s] := false;
    end;
  end;

  for s: Sector do
    if p.req[s] != RQ_NONE then
      if !entry.valid then
        error "miss adds sectors to a released mshr entry";
      end;
      entry.kind[s] := p.req[s];
      entry.has_target[s] := true;
      entry.target[s] := p.seq;
      way.pend[s] := true;
    end;
  end;

  if p.replay then
    undefine wbuf[p.widx];
    wbuf[p.widx].valid := false;
    ev.order := true;
  end;
end;

procedure run_split(var p: PipeOp);
begin
  for s: Sector do
    if p.hit[s] then
      if way.st[s] = ST_I | way.pend[s] then
        error "hit sector changed between T2 and T3";
      end;
      ops[p.seq].served[s] := true;
      perform(p.seq, s);
    end;
  end;
  for s: Sector do
    if p.req[s] != RQ_NONE then
      if !entry.valid then
        error "miss adds sectors to a released mshr entry";
      end;
      entry.kind[s] := p.req[s];
      entry.has_target[s] := true;
      entry.target[s] := p.seq;
      way.pend[s] := true;
      ops[p.seq].served[s] := true;
    end;
  end;
end;

procedure run_primary(var p: PipeOp);
var s: Sector;
begin
  s := p.sector;
  if !entry.valid | !entry.deferred[s] then
    error "deferred primary without its entry";
  end;
  if way.st[s] = ST_I then
    error "deferred primary misses";
  end;
  perform(entry.target[s], s);
  entry.deferred[s] := false;
  entry.has_target[s] := false;
  undefine entry.target[s];
  entry.ack_owed[s] := false;
  if RULE_DEFERRED_PENDING then
    way.pend[s] := false;
    ev.sector[way.tag][s] := true;
  end;
  if entry_idle() then
    release_entry();
  end;
end;

procedure run_snoop(var p: PipeOp);
var s: Sector;
    l: LineId;
begin
  s := p.sector;
  l := p.line;
  if p.touch then
    if way.tag != l | !way.tag_valid then
      error "snoop finds its line replaced";
    end;
    if p.from = SF_WAY then
      mem[l][s] := way.data[s];
    end;
    way.st[s] := p.new_st;
  end;
  if p.from = SF_ARRAY | p.from = SF_VICTIM then
    if !victim.valid | victim.line != l | !victim.held[s] then
      error "snoop takes a victim sector that already left";
    end;
    if p.from = SF_ARRAY then
      mem[l][s] := way.data[s];
    else
      if !victim.captured[s] then
        error "snoop returns an uncaptured victim sector";
      end;
      mem[l][s] := victim.data[s];
    end;
    victim.held[s] := false;
    undefine victim.data[s];
    dir_held[l][s] := false;
    victim_check();
  end;
  if p.inv then
    dir_held[l][s] := false;
  end;
end;

procedure run_capture(var p: PipeOp);
begin
  if victim.valid then
    for s: Sector do
      if p.mask[s] & victim.held[s] & !victim.captured[s] then
        victim.data[s] := way.data[s];
        victim.captured[s] := true;
      end;
    end;
  end;
  victim_check();
end;

-- environment events

function install_ok(c: EnvChoice): boolean;
var x: 0..7;
    s: Sector;
    excl: boolean;
    done: boolean;
begin
  x := c - EV_INSTALL;
  s := x / 4;
  excl := (x / 2) % 2 = 1;
  done := x % 2 = 1;
  if !entry.valid then return false; end;
  if entry.kind[s] = RQ_NONE | entry.cap_wait | entry.delay != 0 then return false; end;
  if entry.kind[s] != RQ_SHARED & !excl then return false; end;
  if !entry.has_target[s] & !done then return false; end;
  if snoop_in_pipe() then return false; end;
  return true;
end;

procedure install(c: EnvChoice);
var x: 0..7;
    s: Sector;
    l: LineId;
    excl: boolean;
    done: boolean;
    data: boolean;
begin
  x := c - EV_INSTALL;
  s := x / 4;
  excl := (x / 2) % 2 = 1;
  done := x % 2 = 1;
  l := way.tag;

  data := entry.kind[s] != RQ_UPGRADE | !dir_held[l][s];
  if data then
    way.data[s] := mem[l][s];
  end;
  way.st[s] := (entry.kind[s] = RQ_SHARED & !excl) ? ST_S : ST_E;
  dir_held[l][s] := true;
  entry.kind[s] := RQ_NONE;

  if entry.has_target[s] & !done then
    entry.deferred[s] := true;
    entry.ack_owed[s] := true;
  else
    if entry.has_target[s] then
      perform(entry.target[s], s);
      entry.has_target[s] := false;
      undefine entry.target[s];
    end;
  end;

  if !entry.deferred[s] | !RULE_DEFERRED_PENDING then
    way.pend[s] := false;
    ev.sector[l][s] := true;
  end;

  if entry_idle() then
    if !(RULE_RELEASE_HOLD & t3.valid & t3.kind = K_REQ & !t3.alloc &
         exists k: Sector do t3.req[k] != RQ_NONE end) then
      release_entry();
    end;
  end;
end;

function send_ok(): boolean;
begin
  if !victim.valid | tracker.valid | empty(victim.held) then return false; end;
  if !subset(victim.held, victim.captured) then return false; end;
  if RULE_SNOOP_SEND_HOLD & snoop_in_pipe() then return false; end;
  return true;
end;

procedure send_victim();
begin
  for s: Sector do
    if victim.held[s] then
      mem[victim.line][s] := victim.data[s];
      dir_held[victim.line][s] := false;
    end;
  end;
  tracker.valid := true;
  tracker.line := victim.line;
  tracker.mask := victim.held;
  undefine victim;
  victim.valid := false;
  ev.vfree := true;
end;

function snoop_ok(c: EnvChoice): boolean;
var x: 0..7;
    l: LineId;
    s: Sector;
begin
  x := c - EV_SNOOP;
  l := x / 4;
  s := (x / 2) % 2;
  if snoops = MAX_SNOOPS | snoop_in_pipe() then return false; end;
  if entry.valid & way.tag = l & entry.ack_owed[s] then return false; end;

  -- a snoop to a sector held nowhere changes nothing
  return (way.tag_valid & way.tag = l & way.st[s] != ST_I) |
         (victim.valid & victim.line = l & victim.held[s]) |
         (tracker.valid & tracker.line = l & tracker.mask[s]);
end;

function env_ok(c: EnvChoice): boolean;
begin
  if c = EV_NONE then return true; end;
  if c < EV_INSTALL then return victim_run & snoop_ok(c); end;
  if c < EV_SEND then return install_ok(c); end;
  if c = EV_SEND then return send_ok(); end;
  if c = EV_WB_ACK then return tracker.valid; end;
  if c = EV_MSHR_TAKE then return !victim_run & mshr_avail; end;
  return !mshr_avail;
end;

-- arbitration classes
function replay_ready(): boolean;
begin
  return replay_pick(wbuf) != WAIT_DEPTH | primary_pick() != SECTORS;
end;

function pick_ok(c: EnvChoice; n: NewChoice; primary_first: boolean): boolean;
var x: 0..NEW_LAST;
begin
  if n != 0 then
    if primary_first | picked = MAX_REQS | (c != EV_NONE & c < EV_INSTALL) then
      return false;
    end;

    -- the first request goes to line 0 and sector 0, which breaks the symmetry
    x := n - 1;
    if (picked = 0 & (x % 6 >= 3 | x % 3 = 1)) | (!MULTI_SECTOR & x % 3 = 2) |
       (!victim_run & x % 6 >= 3) then
      return false;
    end;

    -- writes of both sectors run in the one-line run only, which keeps the victim run short
    if victim_run & x >= 6 & x % 3 = 2 then
      return false;
    end;
    return new_allowed() & !capture_wanted() & !replay_ready();
  end;
  if primary_first then
    return !(c != EV_NONE & c < EV_INSTALL) & replay_pick(wbuf) != WAIT_DEPTH &
           primary_pick() != SECTORS & !capture_wanted();
  end;
  return true;
end;

procedure reset_all();
begin
  undefine way;
  way.tag_valid := false;
  for s: Sector do
    way.st[s] := ST_I;
    way.pend[s] := false;
  end;
  undefine entry;
  entry.valid := false;
  undefine victim;
  victim.valid := false;
  undefine tracker;
  tracker.valid := false;
  for i: WaitIdx do
    undefine wbuf[i];
    wbuf[i].valid := false;
  end;
  mshr_avail := true;
  for l: LineId do
    for s: Sector do
      mem[l][s] := 0;
      dir_held[l][s] := false;
      last_write[l][s] := 0;
      newest[l][s] := 0;
    end;
  end;
  undefine ops;
  picked := 0;
  completed := 0;
  snoops := 0;
  clear_events(ev);
  clear_events(ev_prev);
end;

ruleset run: boolean do
startstate
begin
  victim_run := run;
  clear_op(t1);
  clear_op(t2);
  clear_op(t3);
  reset_all();
end;
end;

ruleset c: EnvChoice; n: NewChoice; primary_first: boolean do
rule "cycle"
  pick_ok(c, n, primary_first) & env_ok(c)
==>
var vb0: Victim;
    tr0: Tracker;
    wb0: WaitBuffer;
    avail0: boolean;
    fresh: array [WaitIdx] of boolean;
    pick: PipeOp;
    x: 0..12;
    i: WaitCount;
    q: Seq;
    l: LineId;
    now: boolean;
    before: boolean;
    cap_start: boolean;
    rep_start: WaitCount;
    prim_start: WaitCount;
    need_start: Mask;
begin
  cap_start := capture_wanted();
  rep_start := replay_pick(wbuf);
  prim_start := primary_pick();
  for s: Sector do
    need_start[s] := victim.valid & victim.held[s] & !victim.captured[s];
  end;
  vb0 := victim;
  tr0 := tracker;
  wb0 := wbuf;
  avail0 := mshr_avail;
  for j: WaitIdx do
    fresh[j] := false;
  end;
  clear_events(ev);

  -- environment
  if c >= EV_INSTALL & c < EV_SEND then
    install(c);
  elsif c = EV_SEND then
    send_victim();
  elsif c = EV_WB_ACK then
    undefine tracker;
    tracker.valid := false;
    ev.vfree := true;
  elsif c = EV_MSHR_TAKE then
    mshr_avail := false;
  elsif c = EV_MSHR_FREE then
    mshr_avail := true;
    ev.mfree := true;
  end;

  -- T3
  if t3.valid then
    switch t3.kind
    case K_REQ:
      if t3.park then
        if t3.split then
          run_split(t3);
        end;
        insert_park(t3, fresh);
      else
        run_req(t3);
      end;
    case K_PRIMARY:
      run_primary(t3);
    case K_SNOOP:
      run_snoop(t3);
    case K_CAPTURE:
      run_capture(t3);
    end;
  end;
  victim_check();

  -- T2, with the victim allocation of the op in T3 forwarded
  if t3.valid & t3.kind = K_REQ & !t3.park & t3.alloc & t3.new_way & !empty(t3.evict) then
    vb0 := victim;
  end;
  if t2.valid then
    if t2.kind = K_REQ then
      decide_req(t2, vb0, tr0, wb0, avail0);
      if t2.park then
        for s: Sector do
          if !t2.split then
            t2.hit[s] := false;
            t2.req[s] := RQ_NONE;
          end;
          t2.evict[s] := false;
        end;
        t2.alloc := false;
        t2.new_way := false;
      end;
    elsif t2.kind = K_SNOOP then
      decide_snoop(t2, vb0, tr0);
    end;
  end;

  -- arbitration
  clear_op(pick);
  if c != EV_NONE & c < EV_INSTALL then
    x := c - EV_SNOOP;
    pick.valid := true;
    pick.kind := K_SNOOP;
    pick.line := x / 4;
    pick.sector := (x / 2) % 2;
    pick.inv := x % 2 = 1;
    snoops := snoops + 1;
  elsif cap_start then
    pick.valid := true;
    pick.kind := K_CAPTURE;
    pick.mask := need_start;
  elsif rep_start != WAIT_DEPTH | prim_start != SECTORS then
    i := rep_start;
    if primary_first | i = WAIT_DEPTH then
      pick.valid := true;
      pick.kind := K_PRIMARY;
      pick.sector := prim_start;
    else
      pick.valid := true;
      pick.kind := K_REQ;
      pick.replay := true;
      pick.widx := i;
      pick.seq := wbuf[i].seq;
      wbuf[i].flight := true;
      wbuf[i].ready := false;
      wbuf[i].woke := false;
    end;
  elsif n != 0 then
    x := n - 1;
    picked := picked + 1;
    q := picked;
    l := (x / 3) % LINES;
    ops[q].write := x >= 6;
    ops[q].line := l;
    for s: Sector do
      ops[q].mask[s] := (x % 3 = s) | (x % 3 = 2);
      ops[q].left[s] := ops[q].mask[s];
      ops[q].served[s] := false;
      if ops[q].mask[s] & !ops[q].write then
        ops[q].expect[s] := last_write[l][s];
      end;
      if ops[q].mask[s] & ops[q].write then
        last_write[l][s] := q;
      end;
    end;
    pick.valid := true;
    pick.kind := K_REQ;
    pick.replay := false;
    pick.seq := q;
  end;

  -- wake-ups
  for j: WaitIdx do
    if wbuf[j].valid then
      now := wake_match(wbuf[j], ev);
      before := wake_match(wbuf[j], ev_prev);
      if fresh[j] then
        if RULE_PARK_WINDOW & (now | before) then
          wbuf[j].ready := true;
        end;
      elsif now then
        if wbuf[j].flight & RULE_FLIGHT_WAKE then
          wbuf[j].woke := true;
        else
          wbuf[j].ready := true;
        end;
      end;
    end;
  end;

  -- advance
  t3 := t2;
  t2 := t1;
  t1 := pick;

  if RULE_PARK_WINDOW then
    ev_prev := ev;
  end;
  clear_events(ev);

  -- idle data
  if entry.valid & entry.delay > 0 then
    entry.delay := entry.delay - 1;
  end;
  for s: Sector do
    if way.st[s] = ST_I & !(victim.valid & victim.held[s]) &
       !(entry.valid & entry.kind[s] = RQ_UPGRADE) then
      undefine way.data[s];
    end;
  end;
end;
end;

-- start over once every request has completed, so the end is not a deadlock
rule "restart"
  picked = MAX_REQS & completed = MAX_REQS & !t1.valid & !t2.valid & !t3.valid
==>
begin
  reset_all();
end;

-- properties

invariant "one dirty copy per sector"
  forall l: LineId do forall s: Sector do
    !(way.tag_valid & way.tag = l & way.st[s] != ST_I & victim.valid & victim.line = l &
      victim.held[s])
  end end;

invariant "present copies hold the newest data"
  forall s: Sector do
    (way.tag_valid & way.st[s] != ST_I) ->
      (!isundefined(way.data[s]) & way.data[s] = newest[way.tag][s])
  end;

invariant "clean copies match memory"
  forall s: Sector do
    (way.tag_valid & (way.st[s] = ST_S | way.st[s] = ST_E)) -> mem[way.tag][s] = newest[way.tag][s]
  end;

invariant "victim sectors hold the newest data"
  forall s: Sector do
    (victim.valid & victim.held[s]) ->
      (victim.captured[s] ? victim.data[s] = newest[victim.line][s]
                          : (!isundefined(way.data[s]) & way.data[s] = newest[victim.line][s]))
  end;

invariant "memory is newest when no dirty copy is held"
  forall l: LineId do forall s: Sector do
    (!(way.tag_valid & way.tag = l & way.st[s] = ST_M) &
     !(victim.valid & victim.line = l & victim.held[s])) -> mem[l][s] = newest[l][s]
  end end;

invariant "pending sectors belong to the mshr entry"
  forall s: Sector do
    way.pend[s] -> (entry.valid & (entry.kind[s] != RQ_NONE | entry.deferred[s]))
  end;

-- nothing is left that could wake a parked request
invariant "no lost wake-up"
  (exists i: WaitIdx do wbuf[i].valid end) ->
    ((exists i: WaitIdx do wbuf[i].valid & (wbuf[i].ready | wbuf[i].flight) end) |
     t1.valid | t2.valid | t3.valid | !mshr_avail | tracker.valid |
     (victim.valid & !empty(victim.held)) |
     (entry.valid & exists s: Sector do entry.kind[s] != RQ_NONE | entry.deferred[s] end));

liveness "every request completes"
  !CHECK_LIVENESS | (picked = MAX_REQS & completed = MAX_REQS);
