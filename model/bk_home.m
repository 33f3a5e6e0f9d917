const
  -- the reduced size that CI runs, set by make
  CI_SIZE: false;

  NUM_AGENTS: CI_SIZE ? 2 : 3;
  NUM_LINES: 2;
  NUM_SECTORS: 1;
  CHAN_DEPTH: 1;
  -- agents with a request or write-back open at once; the others hold data and answer snoops
  MAX_BUSY_AGENTS: 2;
  -- an agent caches one line at a time
  AGENT_ONE_LINE: true;
  -- requests and write-backs an agent may have open at once, flips aside
  AGENT_REQS: 1;
  WAIT_DEPTH: NUM_AGENTS;
  WAY_DEPTH: NUM_AGENTS * NUM_LINES;

  -- agents that take part in the flip run
  FLIP_AGENTS: 2;
  -- two agents may flip the page at once, which software must not do
  FLIP_RACE: false;

  -- home rules, each can be turned off to replay its counterexample
  RULE_WB_HOLDS: true;
  RULE_WRITE_ORDER: true;
  RULE_DIRTY_TO_MEMORY: true;
  RULE_WBPEND_WAIT: true;
  RULE_FLIP_WAITS_WRITES: true;
  RULE_UPGRADE_DATA: true;
  RULE_ERROR_GRANT: true;
  RULE_WAKE_NEXT: true;

type
  Agent: scalarset(NUM_AGENTS);
  Line: scalarset(NUM_LINES);
  Sector: 0..NUM_SECTORS-1;

  -- the start state picks one run, evictions and write-backs, or flips
  Mode: enum { MODE_EVICT, MODE_FLIP };

  State: enum { ST_I, ST_S, ST_E, ST_M };
  Pend: enum { PD_NONE, PD_RD_SHARED, PD_RD_OWN, PD_UPGRADE, PD_NODATA };
  Bias: enum { BI_HOST, BI_TO_DEVICE, BI_DEVICE, BI_TO_HOST };
  FlipLine: enum { FL_NONE, FL_ASKED, FL_GRANTED, FL_FAILED, FL_RELEASING };
  Op: enum { OP_RD_SHARED, OP_RD_OWN, OP_UPGRADE, OP_NODATA, OP_WRITEBACK, OP_RELEASE };
  Holder: enum { H_NONE, H_SHARED, H_EXCL };
  Kind: enum { K_NONE, K_TXN, K_EVICT, K_WB };
  SnpOp: enum { SN_NONE, SN_INV, SN_SHARED };

  -- a data copy is tracked by whether it still holds the last written value
  Mask: array [Sector] of boolean;
  Data: array [Sector] of boolean;

  ReqMsg: record
    op: Op;
    line: Line;
    mask: Mask;
    data: Data;
  end;

  -- a grant answers one sector; ack is a write-back or release acknowledge of a line
  RspMsg: record
    ack: boolean;
    release: boolean;
    line: Line;
    sector: Sector;
    excl: boolean;
    has_data: boolean;
    data: boolean;
    err: boolean;
  end;

  SnpMsg: record
    op: SnpOp;
    line: Line;
    mask: Mask;
  end;

  -- a snoop response, or with compack set a completion acknowledge of mask
  SrspMsg: record
    compack: boolean;
    line: Line;
    mask: Mask;
    kept: Mask;
    has_data: Mask;
    data: Data;
    wbpend: Mask;
  end;

  ReqChan: record
    count: 0..CHAN_DEPTH;
    msg: array [0..CHAN_DEPTH-1] of ReqMsg;
  end;
  RspChan: record
    count: 0..CHAN_DEPTH;
    msg: array [0..CHAN_DEPTH-1] of RspMsg;
  end;
  SnpChan: record
    count: 0..CHAN_DEPTH;
    msg: array [0..CHAN_DEPTH-1] of SnpMsg;
  end;
  SrspChan: record
    count: 0..CHAN_DEPTH;
    msg: array [0..CHAN_DEPTH-1] of SrspMsg;
  end;

  AgentSector: record
    st: State;
    data: boolean;
    pend: Pend;
    ack_due: boolean;
    tracker: boolean;
    axi: boolean;
    axi_data: boolean;
  end;

  AgentState: record
    sec: array [Line] of array [Sector] of AgentSector;
    wb_out: array [Line] of boolean;
    flip: array [Line] of FlipLine;
    bias: Bias;
  end;

  -- one set of one way, so every new line evicts the old one
  Filter: record
    valid: boolean;
    tag: Line;
    hold: array [Sector] of array [Agent] of Holder;
  end;

  -- the entry that holds a sector: a transaction, an eviction or a write-back
  HomeSector: record
    kind: Kind;
    req: Agent;
    op: Op;
    err: boolean;
    excl: boolean;
    need_data: boolean;
    have_data: boolean;
    data: boolean;
    mem_after: boolean;
    rd_busy: boolean;
    granted: boolean;
    acked: boolean;
    snoop_wait: array [Agent] of boolean;
    wb_wait: array [Agent] of boolean;
    wb_got: array [Agent] of boolean;
  end;

  Waiter: record
    agent: Agent;
    op: Op;
  end;

  WaitList: record
    count: 0..WAIT_DEPTH;
    entry: array [0..WAIT_DEPTH-1] of Waiter;
  end;

  WayWaiter: record
    agent: Agent;
    op: Op;
    line: Line;
    mask: Mask;
  end;

  WayList: record
    count: 0..WAY_DEPTH;
    entry: array [0..WAY_DEPTH-1] of WayWaiter;
  end;

  -- slot 0 holds the older of two writes of a sector
  MemWrite: record
    valid: boolean;
    data: boolean;
    wb: boolean;
    wb_agent: Agent;
  end;

  QueuedWrite: record
    valid: boolean;
    data: boolean;
    wb: boolean;
    wb_agent: Agent;
  end;

var
  mode: Mode;
  active: array [Agent] of boolean;
  agent: array [Agent] of AgentState;
  req_chan: array [Agent] of ReqChan;
  rsp_chan: array [Agent] of RspChan;
  snp_chan: array [Agent] of SnpChan;
  srsp_chan: array [Agent] of SrspChan;

  filter: Filter;
  home: array [Line] of array [Sector] of HomeSector;
  wait: array [Line] of array [Sector] of WaitList;
  way_wait: WayList;
  snp_pend: array [Agent] of array [Line] of array [Sector] of SnpOp;
  snp_out: array [Agent] of array [Line] of array [Sector] of boolean;
  wb_busy: array [Agent] of array [Line] of array [Sector] of boolean;
  wb_ack_due: array [Agent] of array [Line] of boolean;
  rel_ack_due: array [Agent] of array [Line] of boolean;

  page_device: boolean;
  page_owner: Agent;
  record_active: array [Agent] of boolean;
  record_to_host: array [Agent] of boolean;
  record_lines: array [Agent] of array [Line] of boolean;

  memory: array [Line] of Data;
  writes: array [Line] of array [Sector] of array [0..1] of MemWrite;
  write_queue: array [Line] of array [Sector] of QueuedWrite;

-- channels

procedure push_req(a: Agent; m: ReqMsg);
begin
  assert req_chan[a].count < CHAN_DEPTH "request channel overflow";
  req_chan[a].msg[req_chan[a].count] := m;
  req_chan[a].count := req_chan[a].count + 1;
end;

procedure pop_req(a: Agent);
begin
  for i: 0..CHAN_DEPTH-1 do
    if i < CHAN_DEPTH - 1 then
      req_chan[a].msg[i] := req_chan[a].msg[i + 1];
    end;
  end;
  undefine req_chan[a].msg[CHAN_DEPTH - 1];
  req_chan[a].count := req_chan[a].count - 1;
end;

procedure push_rsp(a: Agent; m: RspMsg);
begin
  assert rsp_chan[a].count < CHAN_DEPTH "response channel overflow";
  rsp_chan[a].msg[rsp_chan[a].count] := m;
  rsp_chan[a].count := rsp_chan[a].count + 1;
end;

procedure pop_rsp(a: Agent);
begin
  for i: 0..CHAN_DEPTH-1 do
    if i < CHAN_DEPTH - 1 then
      rsp_chan[a].msg[i] := rsp_chan[a].msg[i + 1];
    end;
  end;
  undefine rsp_chan[a].msg[CHAN_DEPTH - 1];
  rsp_chan[a].count := rsp_chan[a].count - 1;
end;

procedure push_snp(a: Agent; m: SnpMsg);
begin
  assert snp_chan[a].count < CHAN_DEPTH "snoop channel overflow";
  snp_chan[a].msg[snp_chan[a].count] := m;
  snp_chan[a].count := snp_chan[a].count + 1;
end;

procedure pop_snp(a: Agent);
begin
  for i: 0..CHAN_DEPTH-1 do
    if i < CHAN_DEPTH - 1 then
      snp_chan[a].msg[i] := snp_chan[a].msg[i + 1];
    end;
  end;
  undefine snp_chan[a].msg[CHAN_DEPTH - 1];
  snp_chan[a].count := snp_chan[a].count - 1;
end;

procedure push_srsp(a: Agent; m: SrspMsg);
begin
  assert srsp_chan[a].count < CHAN_DEPTH "snoop response channel overflow";
  srsp_chan[a].msg[srsp_chan[a].count] := m;
  srsp_chan[a].count := srsp_chan[a].count + 1;
end;

procedure pop_srsp(a: Agent);
begin
  for i: 0..CHAN_DEPTH-1 do
    if i < CHAN_DEPTH - 1 then
      srsp_chan[a].msg[i] := srsp_chan[a].msg[i + 1];
    end;
  end;
  undefine srsp_chan[a].msg[CHAN_DEPTH - 1];
  srsp_chan[a].count := srsp_chan[a].count - 1;
end;

function req_room(a: Agent): boolean;
begin
  return req_chan[a].count < CHAN_DEPTH;
end;

function rsp_room(a: Agent): boolean;
begin
  return rsp_chan[a].count < CHAN_DEPTH;
end;

function snp_room(a: Agent): boolean;
begin
  return snp_chan[a].count < CHAN_DEPTH;
end;

function srsp_room(a: Agent): boolean;
begin
  return srsp_chan[a].count < CHAN_DEPTH;
end;

-- data

-- every other copy of the sector, in caches, memory, messages and the home, becomes stale
procedure write_sector(l: Line; s: Sector);
begin
  memory[l][s] := false;
  for b: Agent do
    if agent[b].sec[l][s].st != ST_I then agent[b].sec[l][s].data := false; end;
    if agent[b].sec[l][s].axi then agent[b].sec[l][s].axi_data := false; end;
    for i: 0..CHAN_DEPTH-1 do
      if i < req_chan[b].count then
        if req_chan[b].msg[i].op = OP_WRITEBACK & req_chan[b].msg[i].line = l then
          if req_chan[b].msg[i].mask[s] then req_chan[b].msg[i].data[s] := false; end;
        end;
      end;
      if i < rsp_chan[b].count then
        if !rsp_chan[b].msg[i].ack & rsp_chan[b].msg[i].line = l & rsp_chan[b].msg[i].sector = s then
          if rsp_chan[b].msg[i].has_data then rsp_chan[b].msg[i].data := false; end;
        end;
      end;
      if i < srsp_chan[b].count then
        if !srsp_chan[b].msg[i].compack & srsp_chan[b].msg[i].line = l then
          if srsp_chan[b].msg[i].has_data[s] then srsp_chan[b].msg[i].data[s] := false; end;
        end;
      end;
    end;
  end;
  if home[l][s].kind = K_TXN then
    if home[l][s].have_data then home[l][s].data := false; end;
  end;
  for i: 0..1 do
    if writes[l][s][i].valid then writes[l][s][i].data := false; end;
  end;
  if write_queue[l][s].valid then write_queue[l][s].data := false; end;
end;

-- page ownership at the home: the page entry and the flip records

function owns(a: Agent; l: Line): boolean;
begin
  if record_active[a] then
    if record_to_host[a] then
      return page_device & page_owner = a & !record_lines[a][l];
    else
      return record_lines[a][l];
    end;
  end;
  return page_device & page_owner = a;
end;

function owned(l: Line): boolean;
begin
  return exists b: Agent do owns(b, l) end;
end;

-- home: memory writes

function writes_out(l: Line; s: Sector): boolean;
begin
  return writes[l][s][0].valid;
end;

procedure issue_write(l: Line; s: Sector; d: boolean; wb: boolean; wb_agent: Agent);
var i: 0..1;
begin
  if RULE_WRITE_ORDER & writes_out(l, s) then
    assert !write_queue[l][s].valid "two memory writes of one sector queued";
    write_queue[l][s].valid := true;
    write_queue[l][s].data := d;
    write_queue[l][s].wb := wb;
    if wb then write_queue[l][s].wb_agent := wb_agent; end;
  else
    if writes[l][s][0].valid then
      assert !writes[l][s][1].valid "memory write table overflow";
      i := 1;
    else
      i := 0;
    end;
    writes[l][s][i].valid := true;
    writes[l][s][i].data := d;
    writes[l][s][i].wb := wb;
    if wb then writes[l][s][i].wb_agent := wb_agent; end;
  end;
end;

-- home: the directory's decision for one request

function line_open(l: Line): boolean;
begin
  return exists s: Sector do
    home[l][s].kind != K_NONE | wait[l][s].count > 0
  end;
end;

function in_filter(l: Line): boolean;
begin
  return filter.valid & filter.tag = l;
end;

procedure join_wait(a: Agent; op: Op; l: Line; s: Sector);
begin
  assert wait[l][s].count < WAIT_DEPTH "sector wait list overflow";
  wait[l][s].entry[wait[l][s].count].agent := a;
  wait[l][s].entry[wait[l][s].count].op := op;
  wait[l][s].count := wait[l][s].count + 1;
end;

procedure join_way(a: Agent; op: Op; l: Line; m: Mask);
begin
  assert way_wait.count < WAY_DEPTH "way wait list overflow";
  way_wait.entry[way_wait.count].agent := a;
  way_wait.entry[way_wait.count].op := op;
  way_wait.entry[way_wait.count].line := l;
  way_wait.entry[way_wait.count].mask := m;
  way_wait.count := way_wait.count + 1;
end;

procedure clear_sector(l: Line; s: Sector);
begin
  undefine home[l][s];
  home[l][s].kind := K_NONE;
end;

procedure open_entry(l: Line; s: Sector; k: Kind);
begin
  undefine home[l][s];
  home[l][s].kind := k;
  for b: Agent do
    home[l][s].snoop_wait[b] := false;
    home[l][s].wb_wait[b] := false;
    home[l][s].wb_got[b] := false;
  end;
end;

procedure queue_snoop(b: Agent; l: Line; s: Sector; op: SnpOp);
begin
  assert snp_pend[b][l][s] = SN_NONE & !snp_out[b][l][s] "second snoop of a sector to one agent";
  snp_pend[b][l][s] := op;
  home[l][s].snoop_wait[b] := true;
end;

-- the old line moves into an eviction entry with its holders
procedure evict_line(v: Line);
begin
  for s: Sector do
    if exists b: Agent do filter.hold[s][b] != H_NONE end then
      open_entry(v, s, K_EVICT);
      for b: Agent do
        if filter.hold[s][b] != H_NONE then
          queue_snoop(b, v, s, SN_INV);
        end;
      end;
    end;
  end;
end;

procedure install_line(l: Line);
begin
  filter.valid := true;
  filter.tag := l;
  for s: Sector do
    for b: Agent do
      filter.hold[s][b] := H_NONE;
    end;
  end;
end;

procedure serve(a: Agent; op: Op; l: Line; s: Sector);
var exclusive_other: boolean;
    others: boolean;
    listed: boolean;
begin
  open_entry(l, s, K_TXN);
  home[l][s].req := a;
  home[l][s].op := op;
  home[l][s].err := false;
  home[l][s].granted := false;
  home[l][s].acked := false;
  home[l][s].have_data := false;
  home[l][s].mem_after := false;
  home[l][s].rd_busy := false;

  if op = OP_NODATA then
    home[l][s].excl := true;
    home[l][s].need_data := false;
    if in_filter(l) then
      for b: Agent do
        if b != a & filter.hold[s][b] != H_NONE then
          queue_snoop(b, l, s, SN_INV);
        end;
        filter.hold[s][b] := H_NONE;
      end;
    end;
    return;
  end;

  exclusive_other := exists b: Agent do b != a & filter.hold[s][b] = H_EXCL end;
  others := exists b: Agent do b != a & filter.hold[s][b] != H_NONE end;
  listed := filter.hold[s][a] != H_NONE;

  switch op
  case OP_RD_SHARED:
    home[l][s].need_data := true;
    home[l][s].excl := !others;
    for b: Agent do
      if b != a & filter.hold[s][b] = H_EXCL then
        queue_snoop(b, l, s, SN_SHARED);
      end;
    end;
    if others then
      filter.hold[s][a] := H_SHARED;
    else
      filter.hold[s][a] := H_EXCL;
    end;
  case OP_RD_OWN, OP_UPGRADE:
    home[l][s].excl := true;
    home[l][s].need_data := op = OP_RD_OWN | (RULE_UPGRADE_DATA & !listed);
    for b: Agent do
      if b != a & filter.hold[s][b] != H_NONE then
        queue_snoop(b, l, s, SN_INV);
      end;
    end;
    filter.hold[s][a] := H_EXCL;
  end;

  if home[l][s].need_data then
    if exclusive_other then
      home[l][s].mem_after := true;
    else
      home[l][s].rd_busy := true;
    end;
  end;
end;

-- an error grant is a transaction of its own, held until its acknowledge
procedure serve_error(a: Agent; op: Op; l: Line; s: Sector);
begin
  open_entry(l, s, K_TXN);
  home[l][s].req := a;
  home[l][s].op := op;
  home[l][s].err := true;
  home[l][s].excl := false;
  home[l][s].need_data := false;
  home[l][s].have_data := false;
  home[l][s].mem_after := false;
  home[l][s].rd_busy := false;
  home[l][s].granted := false;
  home[l][s].acked := false;
end;

-- fresh is a request taken from its channel, from_way one woken from the way waiters
procedure decide(a: Agent; op: Op; l: Line; m: Mask; fresh: boolean; from_way: boolean);
var free: Mask;
    any_free: boolean;
begin
  -- new requests queue behind the way waiters of the set
  if fresh & way_wait.count > 0 then
    join_way(a, op, l, m);
    return;
  end;

  -- held sectors wait their turn, also those that will get an error grant
  any_free := false;
  for s: Sector do
    free[s] := m[s] & home[l][s].kind = K_NONE;
    if m[s] & !free[s] then
      join_wait(a, op, l, s);
    end;
    any_free := any_free | free[s];
  end;
  if !any_free then return; end;

  -- lines owned in device bias
  if op = OP_NODATA & owned(l) & !(owns(a, l) & !fresh)
     | op != OP_NODATA & RULE_ERROR_GRANT & owned(l) then
    for s: Sector do
      if free[s] then serve_error(a, op, l, s); end;
    end;
    return;
  end;

  -- a line missing from the filter takes the way, evicting the old line
  if op != OP_NODATA & !in_filter(l) then
    if filter.valid then
      if line_open(filter.tag) | (way_wait.count > 0 & !from_way) then
        join_way(a, op, l, free);
        return;
      end;
      evict_line(filter.tag);
    end;
    install_line(l);
  end;

  -- the flip record takes the line at the first served sector, unless the page entry or
  -- the record already has it
  if op = OP_NODATA & !owns(a, l) then
    record_active[a] := true;
    record_to_host[a] := false;
    record_lines[a][l] := true;
  end;

  for s: Sector do
    if free[s] then serve(a, op, l, s); end;
  end;

  -- all lines of the page taken: the page entry records the owner
  if op = OP_NODATA & record_active[a] & !record_to_host[a]
     & forall k: Line do record_lines[a][k] end then
    page_device := true;
    page_owner := a;
    record_active[a] := false;
    for k: Line do record_lines[a][k] := false; end;
    undefine record_to_host[a];
  end;
end;

-- the oldest way waiters take the way while it is free
procedure wake_way();
var go: boolean;
    w: WayWaiter;
begin
  go := true;
  for n: 0..WAY_DEPTH-1 do
    if go & way_wait.count > 0 then
      w := way_wait.entry[0];
      if in_filter(w.line) | !filter.valid | !line_open(filter.tag) then
        for i: 0..WAY_DEPTH-2 do
          way_wait.entry[i] := way_wait.entry[i + 1];
        end;
        undefine way_wait.entry[WAY_DEPTH - 1];
        way_wait.count := way_wait.count - 1;
        decide(w.agent, w.op, w.line, w.mask, false, true);
      else
        go := false;
      end;
    end;
  end;
end;

-- a sector whose entry is done is handed to its oldest waiter
procedure try_end(l: Line; s: Sector);
var done: boolean;
    w: Waiter;
    m: Mask;
    go: boolean;
begin
  switch home[l][s].kind
  case K_NONE:
    done := false;
  case K_TXN:
    done := home[l][s].granted & home[l][s].acked
            & !writes_out(l, s) & !write_queue[l][s].valid;
  case K_EVICT:
    done := (forall b: Agent do !home[l][s].snoop_wait[b] & !home[l][s].wb_wait[b] end)
            & !writes_out(l, s) & !write_queue[l][s].valid;
  case K_WB:
    done := !RULE_WB_HOLDS | (!writes_out(l, s) & !write_queue[l][s].valid);
  end;
  if !done then return; end;

  clear_sector(l, s);
  go := true;
  for n: 0..WAIT_DEPTH-1 do
    if go & wait[l][s].count > 0 & home[l][s].kind = K_NONE then
      w := wait[l][s].entry[0];
      for i: 0..WAIT_DEPTH-2 do
        wait[l][s].entry[i] := wait[l][s].entry[i + 1];
      end;
      undefine wait[l][s].entry[WAIT_DEPTH - 1];
      wait[l][s].count := wait[l][s].count - 1;
      for k: Sector do m[k] := k = s; end;
      decide(w.agent, w.op, l, m, false, false);
      go := RULE_WAKE_NEXT;
    end;
  end;
  wake_way();
end;

-- agents

function host_bias(a: Agent): boolean;
begin
  return agent[a].bias = BI_HOST;
end;

function device_line(a: Agent; l: Line): boolean;
begin
  switch agent[a].bias
  case BI_DEVICE:
    return true;
  case BI_TO_DEVICE:
    return agent[a].flip[l] = FL_GRANTED;
  case BI_TO_HOST:
    return agent[a].flip[l] = FL_GRANTED | agent[a].flip[l] = FL_RELEASING;
  else
    return false;
  end;
end;

function line_idle(a: Agent; l: Line): boolean;
begin
  return forall s: Sector do agent[a].sec[l][s].pend = PD_NONE end;
end;

function requests_open(a: Agent): 0..NUM_LINES * (NUM_SECTORS + 1);
var n: 0..NUM_LINES * (NUM_SECTORS + 1);
begin
  n := 0;
  for l: Line do
    if agent[a].wb_out[l] then n := n + 1; end;
    for s: Sector do
      if agent[a].sec[l][s].pend != PD_NONE then n := n + 1; end;
    end;
  end;
  return n;
end;

function holds_other(a: Agent; l: Line): boolean;
begin
  return exists k: Line do
    k != l & exists s: Sector do
      agent[a].sec[k][s].st != ST_I | agent[a].sec[k][s].pend != PD_NONE
    end
  end;
end;

function busy_agents(): 0..NUM_AGENTS;
var n: 0..NUM_AGENTS;
begin
  n := 0;
  for b: Agent do
    if requests_open(b) > 0 then n := n + 1; end;
  end;
  return n;
end;

function may_open(a: Agent): boolean;
begin
  return requests_open(a) < AGENT_REQS
       & (requests_open(a) > 0 | busy_agents() < MAX_BUSY_AGENTS);
end;

function active_agents(): 0..NUM_AGENTS;
var n: 0..NUM_AGENTS;
begin
  n := 0;
  for b: Agent do
    if active[b] then n := n + 1; end;
  end;
  return n;
end;

-- the flip run lets FLIP_AGENTS agents act, and the others stay idle
function may_act(a: Agent): boolean;
begin
  return mode != MODE_FLIP | active[a] | active_agents() < FLIP_AGENTS;
end;

function may_request(a: Agent; l: Line; s: Sector): boolean;
begin
  return host_bias(a)
       & may_act(a)
       & may_open(a)
       & (!AGENT_ONE_LINE | !holds_other(a, l))
       & agent[a].sec[l][s].pend = PD_NONE
       & !agent[a].sec[l][s].ack_due
       & !agent[a].sec[l][s].tracker
       & req_room(a);
end;

procedure send_request(a: Agent; op: Op; l: Line; s: Sector);
var m: ReqMsg;
begin
  if mode = MODE_FLIP then active[a] := true; end;
  undefine m;
  m.op := op;
  m.line := l;
  for k: Sector do m.mask[k] := k = s; end;
  push_req(a, m);
end;

procedure store(a: Agent; l: Line; s: Sector);
begin
  write_sector(l, s);
  agent[a].sec[l][s].st := ST_M;
  agent[a].sec[l][s].data := true;
end;

ruleset a: Agent; l: Line; s: Sector do

  rule "read miss"
    agent[a].sec[l][s].st = ST_I & may_request(a, l, s)
  ==>
  begin
    agent[a].sec[l][s].pend := PD_RD_SHARED;
    send_request(a, OP_RD_SHARED, l, s);
  end;

  rule "store miss"
    agent[a].sec[l][s].st = ST_I & may_request(a, l, s)
  ==>
  begin
    agent[a].sec[l][s].pend := PD_RD_OWN;
    send_request(a, OP_RD_OWN, l, s);
  end;

  rule "store to shared"
    agent[a].sec[l][s].st = ST_S & may_request(a, l, s)
  ==>
  begin
    agent[a].sec[l][s].pend := PD_UPGRADE;
    send_request(a, OP_UPGRADE, l, s);
  end;

  -- a store to an M sector changes nothing the model tracks
  rule "store hit"
    agent[a].sec[l][s].st = ST_E & agent[a].sec[l][s].pend = PD_NONE
  ==>
  begin
    store(a, l, s);
  end;

  rule "send completion acknowledge"
    agent[a].sec[l][s].ack_due & srsp_room(a)
  ==>
  var m: SrspMsg;
  begin
    undefine m;
    m.compack := true;
    m.line := l;
    for k: Sector do m.mask[k] := k = s; end;
    push_srsp(a, m);
    agent[a].sec[l][s].ack_due := false;
  end;

  rule "device store"
    agent[a].bias = BI_DEVICE & !agent[a].sec[l][s].axi
  ==>
  begin
    write_sector(l, s);
    agent[a].sec[l][s].axi := true;
    agent[a].sec[l][s].axi_data := true;
  end;

  rule "device write response"
    agent[a].sec[l][s].axi
  ==>
  begin
    memory[l][s] := agent[a].sec[l][s].axi_data;
    agent[a].sec[l][s].axi := false;
    undefine agent[a].sec[l][s].axi_data;
  end;

  -- a device-bias miss reads memory, which must hold the last written value
  rule "device read"
    agent[a].bias = BI_DEVICE & !agent[a].sec[l][s].axi
  ==>
  begin
    assert memory[l][s] "device read returns stale data";
  end;

endruleset;

ruleset a: Agent; l: Line do

  -- clean sectors are dropped silently, dirty ones leave in one write-back
  rule "evict line"
    host_bias(a)
    & line_idle(a, l)
    & (exists s: Sector do agent[a].sec[l][s].st != ST_I end)
    & (!(exists s: Sector do agent[a].sec[l][s].st = ST_M end)
       | !agent[a].wb_out[l] & req_room(a) & may_open(a))
  ==>
  var m: ReqMsg;
  begin
    undefine m;
    m.op := OP_WRITEBACK;
    m.line := l;
    for s: Sector do
      m.mask[s] := agent[a].sec[l][s].st = ST_M;
      if m.mask[s] then
        m.data[s] := agent[a].sec[l][s].data;
        agent[a].sec[l][s].tracker := true;
      end;
      agent[a].sec[l][s].st := ST_I;
      undefine agent[a].sec[l][s].data;
    end;
    if exists s: Sector do m.mask[s] end then
      agent[a].wb_out[l] := true;
      push_req(a, m);
    end;
  end;

  rule "send no-data upgrade"
    agent[a].bias = BI_TO_DEVICE & agent[a].flip[l] = FL_NONE & req_room(a)
  ==>
  var m: ReqMsg;
  begin
    undefine m;
    m.op := OP_NODATA;
    m.line := l;
    for s: Sector do
      m.mask[s] := true;
      agent[a].sec[l][s].pend := PD_NODATA;
    end;
    push_req(a, m);
    agent[a].flip[l] := FL_ASKED;
  end;

  -- the release leaves after every AXI write of the line has its response
  rule "send release"
    agent[a].bias = BI_TO_HOST & agent[a].flip[l] = FL_GRANTED
    & (forall s: Sector do !agent[a].sec[l][s].axi end)
    & req_room(a)
  ==>
  var m: ReqMsg;
  begin
    undefine m;
    m.op := OP_RELEASE;
    m.line := l;
    for s: Sector do m.mask[s] := true; end;
    push_req(a, m);
    agent[a].flip[l] := FL_RELEASING;
  end;

endruleset;

ruleset a: Agent do

  -- software never flips the page on two agents at once unless FLIP_RACE
  rule "flip to device"
    mode = MODE_FLIP
    & may_act(a)
    & host_bias(a)
    & (forall l: Line do
         !agent[a].wb_out[l]
         & forall s: Sector do
             agent[a].sec[l][s].st = ST_I & agent[a].sec[l][s].pend = PD_NONE
             & !agent[a].sec[l][s].ack_due
           end
       end)
    & (forall b: Agent do
         b = a | agent[b].bias = BI_HOST | FLIP_RACE & agent[b].bias = BI_TO_DEVICE
       end)
  ==>
  begin
    active[a] := true;
    agent[a].bias := BI_TO_DEVICE;
  end;

  rule "flip to host"
    agent[a].bias = BI_DEVICE
  ==>
  begin
    agent[a].bias := BI_TO_HOST;
  end;

  rule "receive write-back acknowledge"
    rsp_chan[a].count > 0 & rsp_chan[a].msg[0].ack
  ==>
  var m: RspMsg;
  begin
    m := rsp_chan[a].msg[0];
    pop_rsp(a);
    if m.release then
      assert agent[a].flip[m.line] = FL_RELEASING "release acknowledge with no release outstanding";
      agent[a].flip[m.line] := FL_NONE;
      if forall l: Line do agent[a].flip[l] = FL_NONE | agent[a].flip[l] = FL_FAILED end then
        agent[a].bias := BI_HOST;
        for l: Line do agent[a].flip[l] := FL_NONE; end;
      end;
    else
      assert agent[a].wb_out[m.line] "write-back acknowledge with no write-back outstanding";
      agent[a].wb_out[m.line] := false;
      for s: Sector do agent[a].sec[m.line][s].tracker := false; end;
    end;
  end;

  -- a grant is installed and its primary target completed in one step
  rule "receive grant"
    rsp_chan[a].count > 0 & !rsp_chan[a].msg[0].ack
  ==>
  var m: RspMsg;
      l: Line;
      s: Sector;
  begin
    m := rsp_chan[a].msg[0];
    pop_rsp(a);
    l := m.line;
    s := m.sector;
    assert agent[a].sec[l][s].pend != PD_NONE "grant for an unrequested sector";
    if m.has_data then
      assert m.data "grant carries stale data";
    end;
    if m.err then
      if agent[a].sec[l][s].pend != PD_NODATA then
        agent[a].sec[l][s].st := ST_I;
        undefine agent[a].sec[l][s].data;
      end;
    else
      switch agent[a].sec[l][s].pend
      case PD_RD_SHARED:
        assert m.has_data "read-shared grant without data";
        agent[a].sec[l][s].data := m.data;
        if m.excl then
          agent[a].sec[l][s].st := ST_E;
        else
          agent[a].sec[l][s].st := ST_S;
        end;
      case PD_RD_OWN:
        assert m.has_data & m.excl "read-own grant without data or ownership";
        store(a, l, s);
      case PD_UPGRADE:
        assert m.excl "upgrade grant without ownership";
        assert m.has_data | agent[a].sec[l][s].st = ST_S "no-data grant for a sector the agent lost";
        store(a, l, s);
      case PD_NODATA:
        assert !m.has_data & m.excl "flip grant with data or without ownership";
      end;
    end;
    agent[a].sec[l][s].ack_due := true;

    -- a flip line is done when every sector has its grant, all OK or all errors
    if agent[a].sec[l][s].pend = PD_NODATA then
      agent[a].sec[l][s].pend := PD_NONE;
      if m.err then
        assert agent[a].flip[l] = FL_FAILED
               | forall k: Sector do k = s | agent[a].sec[l][k].pend = PD_NODATA end
          "mixed grants for one no-data upgrade";
        agent[a].flip[l] := FL_FAILED;
      else
        assert agent[a].flip[l] = FL_ASKED "mixed grants for one no-data upgrade";
        if forall k: Sector do agent[a].sec[l][k].pend = PD_NONE end then
          agent[a].flip[l] := FL_GRANTED;
        end;
      end;
      if forall k: Line do agent[a].flip[k] = FL_GRANTED | agent[a].flip[k] = FL_FAILED end
         & forall k: Line do forall j: Sector do agent[a].sec[k][j].pend = PD_NONE end end then
        if forall k: Line do agent[a].flip[k] = FL_GRANTED end then
          agent[a].bias := BI_DEVICE;
        elsif exists k: Line do agent[a].flip[k] = FL_GRANTED end then
          agent[a].bias := BI_TO_HOST;
        else
          agent[a].bias := BI_HOST;
          for k: Line do agent[a].flip[k] := FL_NONE; end;
        end;
      end;
    else
      agent[a].sec[l][s].pend := PD_NONE;
    end;
  end;

  -- snoops are answered from the stable state and never wait for a request
  rule "receive snoop"
    snp_chan[a].count > 0 & srsp_room(a)
  ==>
  var m: SnpMsg;
      r: SrspMsg;
      l: Line;
  begin
    m := snp_chan[a].msg[0];
    pop_snp(a);
    l := m.line;
    assert !device_line(a, l) "snoop to a device-bias line";
    undefine r;
    r.compack := false;
    r.line := l;
    r.mask := m.mask;
    for s: Sector do
      r.kept[s] := false;
      r.has_data[s] := false;
      r.wbpend[s] := false;
      if m.mask[s] then
        assert !agent[a].sec[l][s].ack_due "snoop to a sector whose acknowledge is owed";
        if agent[a].sec[l][s].tracker then
          r.wbpend[s] := true;
        else
          if agent[a].sec[l][s].st = ST_M then
            r.has_data[s] := true;
            r.data[s] := agent[a].sec[l][s].data;
          end;
          if m.op = SN_SHARED & agent[a].sec[l][s].st != ST_I then
            agent[a].sec[l][s].st := ST_S;
            r.kept[s] := true;
          else
            agent[a].sec[l][s].st := ST_I;
            undefine agent[a].sec[l][s].data;
          end;
        end;
      end;
    end;
    push_srsp(a, r);
  end;

endruleset;

-- home

-- home outputs, sent as soon as they are ready and the channel has room

function snoop_ready(a: Agent; l: Line; op: SnpOp): boolean;
begin
  return snp_room(a) & exists s: Sector do snp_pend[a][l][s] = op end;
end;

-- one snoop carries every pending sector of the line with the same op
procedure send_snoop(a: Agent; l: Line; op: SnpOp);
var m: SnpMsg;
begin
  m.op := op;
  m.line := l;
  for s: Sector do
    m.mask[s] := snp_pend[a][l][s] = op;
    if m.mask[s] then
      snp_pend[a][l][s] := SN_NONE;
      snp_out[a][l][s] := true;
    end;
  end;
  push_snp(a, m);
end;

function wb_ack_ready(a: Agent; l: Line): boolean;
begin
  return wb_ack_due[a][l] & rsp_room(a) & forall s: Sector do !wb_busy[a][l][s] end;
end;

procedure send_wb_ack(a: Agent; l: Line; release: boolean);
var m: RspMsg;
begin
  undefine m;
  m.ack := true;
  m.release := release;
  m.line := l;
  push_rsp(a, m);
  if release then
    rel_ack_due[a][l] := false;
  else
    wb_ack_due[a][l] := false;
  end;
end;

function grant_ready(l: Line; s: Sector): boolean;
begin
  return home[l][s].kind = K_TXN & !home[l][s].granted
    & (home[l][s].err
    | (forall b: Agent do
         !home[l][s].snoop_wait[b] & !home[l][s].wb_wait[b] & !home[l][s].wb_got[b]
       end)
    & (!home[l][s].need_data | home[l][s].have_data)
    & !home[l][s].rd_busy
    & (home[l][s].op != OP_NODATA | !RULE_FLIP_WAITS_WRITES
       | !writes_out(l, s) & !write_queue[l][s].valid))
    & rsp_room(home[l][s].req);
end;

procedure send_grant(l: Line; s: Sector);
var m: RspMsg;
begin
  undefine m;
  m.ack := false;
  m.line := l;
  m.sector := s;
  m.excl := home[l][s].excl;
  m.has_data := home[l][s].need_data;
  if m.has_data then m.data := home[l][s].data; end;
  m.err := home[l][s].err;
  push_rsp(home[l][s].req, m);
  home[l][s].granted := true;
end;

procedure home_outputs();
begin
  for l: Line do
    for s: Sector do
      if grant_ready(l, s) then send_grant(l, s); end;
    end;
  end;
  for a: Agent do
    for l: Line do
      if snoop_ready(a, l, SN_INV) then send_snoop(a, l, SN_INV); end;
      if snoop_ready(a, l, SN_SHARED) then send_snoop(a, l, SN_SHARED); end;
      if wb_ack_ready(a, l) then send_wb_ack(a, l, false); end;
      if rel_ack_due[a][l] & rsp_room(a) then send_wb_ack(a, l, true); end;
    end;
  end;
end;

procedure take_writeback(a: Agent; l: Line; m: ReqMsg);
var h: HomeSector;
begin
  for s: Sector do
    if m.mask[s] then
      h := home[l][s];
      wb_busy[a][l][s] := true;
      if h.kind = K_TXN | h.kind = K_EVICT then
        if h.snoop_wait[a] | h.wb_wait[a] then
          -- announced or about to be announced by wbpend
          if h.wb_wait[a] then
            home[l][s].wb_wait[a] := false;
          else
            home[l][s].wb_got[a] := true;
          end;
        else
          -- the agent's own transaction after its grant, or an error grant, which snoops
          -- nobody, takes the data of the listed owner
          assert h.kind = K_TXN
                 & (h.req = a & h.granted
                    | h.err & in_filter(l) & filter.hold[s][a] = H_EXCL)
            "write-back from an agent that does not own the sector";
        end;
        if h.kind = K_TXN then
          if h.need_data & !h.have_data then
            home[l][s].have_data := true;
            home[l][s].data := m.data[s];
            home[l][s].mem_after := false;
          end;
          if in_filter(l) then filter.hold[s][a] := H_NONE; end;
        end;
      else
        assert h.kind = K_NONE & in_filter(l) & filter.hold[s][a] = H_EXCL
          "write-back from an agent that does not own the sector";
        open_entry(l, s, K_WB);
        home[l][s].req := a;
        filter.hold[s][a] := H_NONE;
      end;
      issue_write(l, s, m.data[s], true, a);
    end;
  end;
  wb_ack_due[a][l] := true;
  for s: Sector do
    if m.mask[s] & home[l][s].kind = K_WB then try_end(l, s); end;
  end;
end;

procedure take_release(a: Agent; l: Line);
begin
  assert owns(a, l) "release of a line the agent does not own";
  if record_active[a] then
    if record_to_host[a] then
      record_lines[a][l] := true;
      if forall k: Line do record_lines[a][k] end then
        page_device := false;
        undefine page_owner;
        record_active[a] := false;
        undefine record_to_host[a];
        for k: Line do record_lines[a][k] := false; end;
      end;
    else
      record_lines[a][l] := false;
      if forall k: Line do !record_lines[a][k] end then
        record_active[a] := false;
        undefine record_to_host[a];
      end;
    end;
  else
    record_active[a] := true;
    record_to_host[a] := true;
    for k: Line do record_lines[a][k] := k = l; end;
    if forall k: Line do record_lines[a][k] end then
      page_device := false;
      undefine page_owner;
      record_active[a] := false;
      undefine record_to_host[a];
      for k: Line do record_lines[a][k] := false; end;
    end;
  end;
  rel_ack_due[a][l] := true;
end;

ruleset a: Agent do

  -- every message is taken off the request channel at once
  rule "home takes request"
    req_chan[a].count > 0
  ==>
  var m: ReqMsg;
  begin
    m := req_chan[a].msg[0];
    pop_req(a);
    switch m.op
    case OP_WRITEBACK:
      take_writeback(a, m.line, m);
    case OP_RELEASE:
      take_release(a, m.line);
    else
      decide(a, m.op, m.line, m.mask, true, false);
    end;
    home_outputs();
  end;

  rule "home takes snoop response"
    srsp_chan[a].count > 0 & !srsp_chan[a].msg[0].compack
  ==>
  var m: SrspMsg;
      l: Line;
      h: HomeSector;
  begin
    m := srsp_chan[a].msg[0];
    pop_srsp(a);
    l := m.line;
    for s: Sector do
      if m.mask[s] then
        assert snp_out[a][l][s] "snoop response that matches no snoop";
        snp_out[a][l][s] := false;
        h := home[l][s];
        assert (h.kind = K_TXN | h.kind = K_EVICT) & h.snoop_wait[a] "snoop response for no entry";
        home[l][s].snoop_wait[a] := false;
        if m.has_data[s] then
          assert !m.wbpend[s] & !h.wb_got[a] "snoop data for a sector already written back";
          if h.kind = K_TXN & h.need_data & !h.have_data then
            home[l][s].have_data := true;
            home[l][s].data := m.data[s];
            home[l][s].mem_after := false;
            if RULE_DIRTY_TO_MEMORY then
              issue_write(l, s, m.data[s], false, a);
            end;
          else
            issue_write(l, s, m.data[s], false, a);
          end;
        elsif h.wb_got[a] then
          -- the write-back came first, and its data is in
          home[l][s].wb_got[a] := false;
        elsif m.wbpend[s] & RULE_WBPEND_WAIT then
          home[l][s].wb_wait[a] := true;
        elsif h.kind = K_TXN & h.mem_after & !h.have_data then
          home[l][s].mem_after := false;
          home[l][s].rd_busy := true;
        end;
        if h.kind = K_TXN & in_filter(l) & !m.wbpend[s] & !h.wb_got[a] then
          if m.kept[s] then
            filter.hold[s][a] := H_SHARED;
          else
            filter.hold[s][a] := H_NONE;
          end;
        end;
      end;
    end;
    for s: Sector do
      if m.mask[s] then try_end(l, s); end;
    end;
    home_outputs();
  end;

  rule "home takes acknowledge"
    srsp_chan[a].count > 0 & srsp_chan[a].msg[0].compack
  ==>
  var m: SrspMsg;
      l: Line;
  begin
    m := srsp_chan[a].msg[0];
    pop_srsp(a);
    l := m.line;
    for s: Sector do
      if m.mask[s] then
        assert home[l][s].kind = K_TXN & home[l][s].req = a & home[l][s].granted
               & !home[l][s].acked
          "acknowledge that matches nothing";
        home[l][s].acked := true;
        try_end(l, s);
      end;
    end;
    home_outputs();
  end;

endruleset;

ruleset a: Agent; l: Line do

  ruleset op: SnpOp do
    rule "home sends snoop"
      op != SN_NONE & snoop_ready(a, l, op)
    ==>
    begin
      send_snoop(a, l, op);
    end;
  endruleset;

  rule "home sends write-back acknowledge"
    wb_ack_ready(a, l)
  ==>
  begin
    send_wb_ack(a, l, false);
  end;

  rule "home sends release acknowledge"
    rel_ack_due[a][l] & rsp_room(a)
  ==>
  begin
    send_wb_ack(a, l, true);
  end;


endruleset;

ruleset l: Line; s: Sector do

  rule "home grants"
    grant_ready(l, s)
  ==>
  begin
    send_grant(l, s);
  end;

  -- memory answers with its value when the R beat returns, before or after earlier writes
  rule "memory read returns"
    home[l][s].kind = K_TXN & home[l][s].rd_busy
  ==>
  begin
    home[l][s].rd_busy := false;
    home[l][s].have_data := true;
    home[l][s].data := memory[l][s];
    home_outputs();
  end;

endruleset;

ruleset l: Line; s: Sector; i: 0..1 do

  -- writes of different sectors, and two writes of one sector, complete in any order
  rule "memory write completes"
    writes[l][s][i].valid
  ==>
  var w: MemWrite;
      q: QueuedWrite;
  begin
    w := writes[l][s][i];
    if i = 0 then
      if writes[l][s][1].valid then
        writes[l][s][0] := writes[l][s][1];
      else
        undefine writes[l][s][0];
        writes[l][s][0].valid := false;
      end;
    end;
    undefine writes[l][s][1];
    writes[l][s][1].valid := false;
    memory[l][s] := w.data;
    if w.wb then
      wb_busy[w.wb_agent][l][s] := false;
    end;
    if write_queue[l][s].valid & !writes_out(l, s) then
      q := write_queue[l][s];
      undefine write_queue[l][s];
      write_queue[l][s].valid := false;
      issue_write(l, s, q.data, q.wb, q.wb_agent);
    end;
    try_end(l, s);
    home_outputs();
  end;

endruleset;

-- properties

function writers(l: Line; s: Sector): 0..NUM_AGENTS * 2;
var n: 0..NUM_AGENTS * 2;
begin
  n := 0;
  for a: Agent do
    if agent[a].sec[l][s].st = ST_E | agent[a].sec[l][s].st = ST_M then n := n + 1; end;
    if agent[a].bias = BI_DEVICE then n := n + 1; end;
  end;
  return n;
end;

function current_dirty(l: Line; s: Sector): 0..16;
var n: 0..16;
begin
  n := 0;
  for a: Agent do
    if agent[a].sec[l][s].st = ST_M & agent[a].sec[l][s].data then n := n + 1; end;
    if agent[a].sec[l][s].axi then
      if agent[a].sec[l][s].axi_data then n := n + 1; end;
    end;
    for i: 0..CHAN_DEPTH-1 do
      if i < req_chan[a].count then
        if req_chan[a].msg[i].op = OP_WRITEBACK & req_chan[a].msg[i].line = l then
          if req_chan[a].msg[i].mask[s] then
            if req_chan[a].msg[i].data[s] then n := n + 1; end;
          end;
        end;
      end;
      if i < srsp_chan[a].count then
        if !srsp_chan[a].msg[i].compack & srsp_chan[a].msg[i].line = l then
          if srsp_chan[a].msg[i].mask[s] then
            if srsp_chan[a].msg[i].has_data[s] then
              if srsp_chan[a].msg[i].data[s] then n := n + 1; end;
            end;
          end;
        end;
      end;
    end;
  end;
  for i: 0..1 do
    if writes[l][s][i].valid then
      if writes[l][s][i].data then n := n + 1; end;
    end;
  end;
  if write_queue[l][s].valid then
    if write_queue[l][s].data then n := n + 1; end;
  end;
  return n;
end;

invariant "single writer or many readers"
  forall l: Line do forall s: Sector do
    writers(l, s) <= 1
    & (writers(l, s) = 1 -> forall a: Agent do agent[a].sec[l][s].st != ST_S end)
  end end;

invariant "every cached copy holds the last written value"
  forall a: Agent do forall l: Line do forall s: Sector do
    agent[a].sec[l][s].st != ST_I -> agent[a].sec[l][s].data
  end end end;

invariant "dirty data written back exactly once or still held"
  forall l: Line do forall s: Sector do
    current_dirty(l, s) <= 1
    & (!memory[l][s] -> current_dirty(l, s) = 1)
  end end;

invariant "a sector with waiters is held"
  forall l: Line do forall s: Sector do
    wait[l][s].count > 0 -> home[l][s].kind != K_NONE
  end end;

invariant "way waiters wait for an open line"
  way_wait.count > 0 -> filter.valid & line_open(filter.tag);

-- the liveness pass roughly doubles the run time, so the CI size leaves it out
liveness "every request completes"
  CI_SIZE
  | forall a: Agent do
    (agent[a].bias = BI_HOST | agent[a].bias = BI_DEVICE)
    & forall l: Line do
        !agent[a].wb_out[l]
        & forall s: Sector do
            agent[a].sec[l][s].pend = PD_NONE & !agent[a].sec[l][s].ack_due
          end
      end
  end;

ruleset m: Mode do
startstate
begin
  mode := m;
  for a: Agent do
    active[a] := false;
  end;
  undefine agent;
  for a: Agent do
    for l: Line do
      for s: Sector do
        agent[a].sec[l][s].st := ST_I;
        agent[a].sec[l][s].pend := PD_NONE;
        agent[a].sec[l][s].ack_due := false;
        agent[a].sec[l][s].tracker := false;
        agent[a].sec[l][s].axi := false;
        snp_pend[a][l][s] := SN_NONE;
        snp_out[a][l][s] := false;
        wb_busy[a][l][s] := false;
      end;
      agent[a].wb_out[l] := false;
      agent[a].flip[l] := FL_NONE;
      wb_ack_due[a][l] := false;
      rel_ack_due[a][l] := false;
      record_lines[a][l] := false;
    end;
    agent[a].bias := BI_HOST;
    record_active[a] := false;
    undefine record_to_host[a];
    undefine req_chan[a];
    undefine rsp_chan[a];
    undefine snp_chan[a];
    undefine srsp_chan[a];
    req_chan[a].count := 0;
    rsp_chan[a].count := 0;
    snp_chan[a].count := 0;
    srsp_chan[a].count := 0;
  end;
  undefine filter;
  filter.valid := false;
  for l: Line do
    for s: Sector do
      clear_sector(l, s);
      undefine wait[l][s];
      wait[l][s].count := 0;
      for i: 0..1 do
        undefine writes[l][s][i];
        writes[l][s][i].valid := false;
      end;
      undefine write_queue[l][s];
      write_queue[l][s].valid := false;
      memory[l][s] := true;
    end;
  end;
  undefine way_wait;
  way_wait.count := 0;
  page_device := false;
  undefine page_owner;
end;
endruleset;
