const
  -- the reduced size that CI runs, set by make
  CI_SIZE: false;

  NUM_AGENTS: 2;
  NUM_SECTORS: CI_SIZE ? 1 : 2;
  REQ_DEPTH: 2;
  RSP_DEPTH: 2;
  SNP_DEPTH: 2;
  SRSP_DEPTH: 2;

  -- protocol rules, each can be turned off to replay its counterexample
  RULE_FLIP_EXCLUSIVE: true;
  RULE_RELEASE_ACK: true;
  RULE_FLIP_MEMORY: true;
  RULE_SNOOP_NO_WAIT: true;
  RULE_UPGRADE_DATA: true;
  RULE_RELEASE_AFTER_AXI: true;
  RULE_VICTIM_FREE_EMPTY: true;
  RULE_TRACKER_PARKS: true;

  -- false serves each agent's ownership requests in channel order
  HOST_REQUEST_TABLE: true;

  -- a line can be evicted between the install of a grant and its completion acknowledge
  EVICT_BEFORE_ACK: true;

type
  Agent: scalarset(NUM_AGENTS);
  Sector: scalarset(NUM_SECTORS);

  State: enum { ST_I, ST_S, ST_E, ST_M };
  DirState: enum { DIR_I, DIR_S, DIR_X };
  Pending: enum { PEND_NONE, PEND_RD_SHARED, PEND_RD_OWN, PEND_UPGRADE, PEND_FLIP };

  ReqOp: enum { REQ_RD_SHARED, REQ_RD_OWN, REQ_UPGRADE, REQ_UPGRADE_NODATA, REQ_WRITEBACK, REQ_RELEASE };
  RspOp: enum { RSP_GRANT, RSP_WB_ACK, RSP_RELEASE_ACK };
  SnpOp: enum { SNP_INV, SNP_SHARED };
  SrspOp: enum { SRSP_SNOOP, SRSP_COMPACK };

  -- a data copy is tracked by whether it still holds the last written value
  SectorMask: array [Sector] of boolean;
  SectorData: array [Sector] of boolean;

  ReqMsg: record
    op: ReqOp;
    sector: Sector;
    mask: SectorMask;
    data: SectorData;
  end;

  RspMsg: record
    op: RspOp;
    sector: Sector;
    excl: boolean;
    has_data: boolean;
    data: boolean;
    err: boolean;
  end;

  SnpMsg: record
    op: SnpOp;
    sector: Sector;
  end;

  SrspMsg: record
    op: SrspOp;
    sector: Sector;
    kept_s: boolean;
    has_data: boolean;
    data: boolean;
    wbpend: boolean;
  end;

  ReqChan: record
    count: 0..REQ_DEPTH;
    msg: array [0..REQ_DEPTH-1] of ReqMsg;
  end;
  RspChan: record
    count: 0..RSP_DEPTH;
    msg: array [0..RSP_DEPTH-1] of RspMsg;
  end;
  SnpChan: record
    count: 0..SNP_DEPTH;
    msg: array [0..SNP_DEPTH-1] of SnpMsg;
  end;
  SrspChan: record
    count: 0..SRSP_DEPTH;
    msg: array [0..SRSP_DEPTH-1] of SrspMsg;
  end;

  AgentState: record
    state: array [Sector] of State;
    data: SectorData;
    pending: array [Sector] of Pending;
    ack_due: SectorMask;
    victim_mask: SectorMask;
    victim_data: SectorData;
    tracker_mask: SectorMask;
    flipping: boolean;
    device: boolean;
    releasing: boolean;
    axi_pending: SectorMask;
    axi_data: SectorData;
  end;

  HostOp: enum { HOP_NONE, HOP_RD_SHARED, HOP_RD_OWN, HOP_UPGRADE, HOP_UPGRADE_NODATA };

  Transaction: record
    busy: boolean;
    requester: Agent;
    op: HostOp;
    err: boolean;
    snoop_todo: array [Agent] of boolean;
    snoop_wait: array [Agent] of boolean;
    granted: boolean;
  end;

var
  agent: array [Agent] of AgentState;
  req_chan: array [Agent] of ReqChan;
  rsp_chan: array [Agent] of RspChan;
  snp_chan: array [Agent] of SnpChan;
  srsp_chan: array [Agent] of SrspChan;

  dir: array [Sector] of array [Agent] of DirState;
  device_owned: array [Sector] of boolean;
  queued: array [Agent] of array [Sector] of HostOp;
  txn: array [Sector] of Transaction;
  memory: SectorData;

-- channels

procedure push_req(a: Agent; m: ReqMsg);
begin
  assert req_chan[a].count < REQ_DEPTH "request channel overflow";
  req_chan[a].msg[req_chan[a].count] := m;
  req_chan[a].count := req_chan[a].count + 1;
end;

procedure pop_req(a: Agent);
begin
  for i: 0..REQ_DEPTH-1 do
    if i < REQ_DEPTH - 1 then
      req_chan[a].msg[i] := req_chan[a].msg[i + 1];
    end;
  end;
  undefine req_chan[a].msg[REQ_DEPTH - 1];
  req_chan[a].count := req_chan[a].count - 1;
end;

procedure push_rsp(a: Agent; m: RspMsg);
begin
  assert rsp_chan[a].count < RSP_DEPTH "response channel overflow";
  rsp_chan[a].msg[rsp_chan[a].count] := m;
  rsp_chan[a].count := rsp_chan[a].count + 1;
end;

procedure pop_rsp(a: Agent);
begin
  for i: 0..RSP_DEPTH-1 do
    if i < RSP_DEPTH - 1 then
      rsp_chan[a].msg[i] := rsp_chan[a].msg[i + 1];
    end;
  end;
  undefine rsp_chan[a].msg[RSP_DEPTH - 1];
  rsp_chan[a].count := rsp_chan[a].count - 1;
end;

procedure push_snp(a: Agent; m: SnpMsg);
begin
  assert snp_chan[a].count < SNP_DEPTH "snoop channel overflow";
  snp_chan[a].msg[snp_chan[a].count] := m;
  snp_chan[a].count := snp_chan[a].count + 1;
end;

procedure pop_snp(a: Agent);
begin
  for i: 0..SNP_DEPTH-1 do
    if i < SNP_DEPTH - 1 then
      snp_chan[a].msg[i] := snp_chan[a].msg[i + 1];
    end;
  end;
  undefine snp_chan[a].msg[SNP_DEPTH - 1];
  snp_chan[a].count := snp_chan[a].count - 1;
end;

procedure push_srsp(a: Agent; m: SrspMsg);
begin
  assert srsp_chan[a].count < SRSP_DEPTH "snoop response channel overflow";
  srsp_chan[a].msg[srsp_chan[a].count] := m;
  srsp_chan[a].count := srsp_chan[a].count + 1;
end;

procedure pop_srsp(a: Agent);
begin
  for i: 0..SRSP_DEPTH-1 do
    if i < SRSP_DEPTH - 1 then
      srsp_chan[a].msg[i] := srsp_chan[a].msg[i + 1];
    end;
  end;
  undefine srsp_chan[a].msg[SRSP_DEPTH - 1];
  srsp_chan[a].count := srsp_chan[a].count - 1;
end;

function req_room(a: Agent): boolean;
begin
  return req_chan[a].count < REQ_DEPTH;
end;

function rsp_room(a: Agent): boolean;
begin
  return rsp_chan[a].count < RSP_DEPTH;
end;

function snp_room(a: Agent): boolean;
begin
  return snp_chan[a].count < SNP_DEPTH;
end;

function srsp_room(a: Agent): boolean;
begin
  return srsp_chan[a].count < SRSP_DEPTH;
end;

-- agent helpers

function host_bias(a: Agent): boolean;
begin
  return !agent[a].device & !agent[a].flipping & !agent[a].releasing;
end;

function line_idle(a: Agent): boolean;
begin
  return forall s: Sector do
    agent[a].pending[s] = PEND_NONE & (EVICT_BEFORE_ACK | !agent[a].ack_due[s])
  end;
end;

function in_victim(a: Agent; s: Sector): boolean;
begin
  return agent[a].victim_mask[s];
end;

function victim_busy(a: Agent): boolean;
begin
  return exists s: Sector do agent[a].victim_mask[s] end;
end;

function in_tracker(a: Agent; s: Sector): boolean;
begin
  return agent[a].tracker_mask[s];
end;

function tracker_busy(a: Agent): boolean;
begin
  return exists s: Sector do agent[a].tracker_mask[s] end;
end;

function may_request(a: Agent; s: Sector): boolean;
begin
  return host_bias(a)
       & agent[a].pending[s] = PEND_NONE
       & !in_victim(a, s)
       & (!RULE_TRACKER_PARKS | !in_tracker(a, s))
       & req_room(a);
end;

procedure send_own(a: Agent; op: ReqOp; s: Sector);
var m: ReqMsg;
begin
  undefine m;
  m.op := op;
  m.sector := s;
  push_req(a, m);
end;

-- every other copy of the sector, in caches, memory or messages, becomes stale
procedure write_sector(s: Sector);
begin
  memory[s] := false;
  for b: Agent do
    if agent[b].state[s] != ST_I then agent[b].data[s] := false; end;
    if agent[b].victim_mask[s] then agent[b].victim_data[s] := false; end;
    if agent[b].axi_pending[s] then agent[b].axi_data[s] := false; end;
    for i: 0..REQ_DEPTH-1 do
      if i < req_chan[b].count then
        if req_chan[b].msg[i].op = REQ_WRITEBACK then
          if req_chan[b].msg[i].mask[s] then req_chan[b].msg[i].data[s] := false; end;
        end;
      end;
    end;
    for i: 0..RSP_DEPTH-1 do
      if i < rsp_chan[b].count then
        if rsp_chan[b].msg[i].op = RSP_GRANT & rsp_chan[b].msg[i].sector = s then
          if rsp_chan[b].msg[i].has_data then rsp_chan[b].msg[i].data := false; end;
        end;
      end;
    end;
    for i: 0..SRSP_DEPTH-1 do
      if i < srsp_chan[b].count then
        if srsp_chan[b].msg[i].op = SRSP_SNOOP & srsp_chan[b].msg[i].sector = s then
          if srsp_chan[b].msg[i].has_data then srsp_chan[b].msg[i].data := false; end;
        end;
      end;
    end;
  end;
end;

procedure store(a: Agent; s: Sector);
begin
  write_sector(s);
  agent[a].state[s] := ST_M;
  agent[a].data[s] := true;
end;

procedure send_compack(a: Agent; s: Sector);
var m: SrspMsg;
begin
  undefine m;
  m.op := SRSP_COMPACK;
  m.sector := s;
  push_srsp(a, m);
end;

-- engine side of each agent

ruleset a: Agent; s: Sector do

  rule "read miss"
    agent[a].state[s] = ST_I & may_request(a, s)
  ==>
  begin
    agent[a].pending[s] := PEND_RD_SHARED;
    send_own(a, REQ_RD_SHARED, s);
  end;

  rule "store miss"
    agent[a].state[s] = ST_I & may_request(a, s)
  ==>
  begin
    agent[a].pending[s] := PEND_RD_OWN;
    send_own(a, REQ_RD_OWN, s);
  end;

  rule "store to shared"
    agent[a].state[s] = ST_S & may_request(a, s)
  ==>
  begin
    agent[a].pending[s] := PEND_UPGRADE;
    send_own(a, REQ_UPGRADE, s);
  end;

  -- a store to an M sector changes nothing the model tracks
  rule "store hit"
    agent[a].state[s] = ST_E & agent[a].pending[s] = PEND_NONE
  ==>
  begin
    store(a, s);
  end;

  rule "device store"
    agent[a].device & !agent[a].axi_pending[s]
  ==>
  begin
    write_sector(s);
    agent[a].axi_data[s] := true;
    agent[a].axi_pending[s] := true;
  end;

  rule "device write response"
    agent[a].axi_pending[s]
  ==>
  begin
    memory[s] := agent[a].axi_data[s];
    agent[a].axi_pending[s] := false;
    undefine agent[a].axi_data[s];
  end;

  rule "send completion acknowledge"
    agent[a].ack_due[s] & srsp_room(a)
  ==>
  begin
    agent[a].ack_due[s] := false;
    send_compack(a, s);
  end;

endruleset;

-- eviction and write-back

ruleset a: Agent do

  -- clean sectors are dropped silently and dirty ones go to the victim entry
  rule "evict line"
    host_bias(a)
    & line_idle(a)
    & (exists s: Sector do agent[a].state[s] != ST_I end)
    & (!victim_busy(a) | !(exists s: Sector do agent[a].state[s] = ST_M end))
  ==>
  begin
    for s: Sector do
      if agent[a].state[s] = ST_M then
        agent[a].victim_mask[s] := true;
        agent[a].victim_data[s] := agent[a].data[s];
      end;
      agent[a].state[s] := ST_I;
      undefine agent[a].data[s];
    end;
  end;

  rule "send write-back"
    victim_busy(a) & !tracker_busy(a) & req_room(a)
  ==>
  var m: ReqMsg;
  begin
    undefine m;
    m.op := REQ_WRITEBACK;
    for s: Sector do
      m.mask[s] := agent[a].victim_mask[s];
      if agent[a].victim_mask[s] then
        m.data[s] := agent[a].victim_data[s];
      end;
      agent[a].tracker_mask[s] := agent[a].victim_mask[s];
      agent[a].victim_mask[s] := false;
    end;
    push_req(a, m);
    undefine agent[a].victim_data;
  end;

  -- software never gives the page device bias on two agents
  rule "flip to device"
    host_bias(a)
    & line_idle(a)
    & (forall s: Sector do agent[a].state[s] = ST_I end)
    & !victim_busy(a)
    & !tracker_busy(a)
    & (forall b: Agent do !agent[b].device & !agent[b].flipping & !agent[b].releasing end)
    & req_room(a)
  ==>
  var m: ReqMsg;
  begin
    undefine m;
    m.op := REQ_UPGRADE_NODATA;
    push_req(a, m);
    agent[a].flipping := true;
    for s: Sector do
      agent[a].pending[s] := PEND_FLIP;
    end;
  end;

  rule "flip to host"
    agent[a].device
    & (!RULE_RELEASE_AFTER_AXI | !(exists s: Sector do agent[a].axi_pending[s] end))
    & req_room(a)
  ==>
  var m: ReqMsg;
  begin
    undefine m;
    m.op := REQ_RELEASE;
    push_req(a, m);
    agent[a].device := false;
    agent[a].releasing := RULE_RELEASE_ACK;
  end;

  rule "receive release acknowledge"
    rsp_chan[a].count > 0 & rsp_chan[a].msg[0].op = RSP_RELEASE_ACK
  ==>
  begin
    pop_rsp(a);
    assert agent[a].releasing "release acknowledge with no release outstanding";
    agent[a].releasing := false;
  end;

  rule "receive write-back acknowledge"
    rsp_chan[a].count > 0 & rsp_chan[a].msg[0].op = RSP_WB_ACK
  ==>
  begin
    pop_rsp(a);
    assert tracker_busy(a) "write-back acknowledge with no tracker entry";
    for s: Sector do
      agent[a].tracker_mask[s] := false;
    end;
  end;

  -- a grant is installed and its primary target completed in one step
  rule "receive grant"
    rsp_chan[a].count > 0 & rsp_chan[a].msg[0].op = RSP_GRANT
  ==>
  var m: RspMsg;
      s: Sector;
  begin
    m := rsp_chan[a].msg[0];
    pop_rsp(a);
    s := m.sector;
    assert agent[a].pending[s] != PEND_NONE "grant for an unrequested sector";
    if m.err then
      assert agent[a].pending[s] != PEND_FLIP "error grant for a flip";
      agent[a].state[s] := ST_I;
      undefine agent[a].data[s];
    else
      switch agent[a].pending[s]
      case PEND_RD_SHARED:
        assert m.has_data "read-shared grant without data";
        agent[a].data[s] := m.data;
        if m.excl then
          agent[a].state[s] := ST_E;
        else
          agent[a].state[s] := ST_S;
        end;
      case PEND_RD_OWN:
        assert m.has_data & m.excl "read-own grant without data or ownership";
        store(a, s);
      case PEND_UPGRADE:
        assert m.excl "upgrade grant without ownership";
        assert m.has_data | agent[a].state[s] = ST_S "no-data grant for a sector the agent lost";
        store(a, s);
      case PEND_FLIP:
        assert !m.has_data & m.excl "flip grant with data or without ownership";
      end;
    end;
    if agent[a].pending[s] = PEND_FLIP
       & (forall i: Sector do i = s | agent[a].pending[i] = PEND_NONE end) then
      agent[a].flipping := false;
      agent[a].device := true;
    end;
    agent[a].pending[s] := PEND_NONE;
    agent[a].ack_due[s] := true;
  end;

  -- snoops are answered from the stable state
  rule "receive snoop"
    snp_chan[a].count > 0 & srsp_room(a)
    & (RULE_SNOOP_NO_WAIT | agent[a].pending[snp_chan[a].msg[0].sector] = PEND_NONE)
  ==>
  var m: SnpMsg;
      r: SrspMsg;
      s: Sector;
  begin
    m := snp_chan[a].msg[0];
    pop_snp(a);
    s := m.sector;
    assert !agent[a].device "snoop to a device-bias line";
    undefine r;
    r.op := SRSP_SNOOP;
    r.sector := s;
    r.kept_s := false;
    r.has_data := false;
    r.wbpend := false;
    if in_victim(a, s) then
      r.has_data := true;
      r.data := agent[a].victim_data[s];
      agent[a].victim_mask[s] := false;
      undefine agent[a].victim_data[s];
      if !RULE_VICTIM_FREE_EMPTY & !victim_busy(a) then
        error "victim entry emptied by snoops is never freed";
      end;
    elsif in_tracker(a, s) then
      r.wbpend := true;
    else
      if agent[a].state[s] = ST_M then
        r.has_data := true;
        r.data := agent[a].data[s];
      end;
      if m.op = SNP_SHARED & agent[a].state[s] != ST_I then
        agent[a].state[s] := ST_S;
        r.kept_s := true;
      else
        agent[a].state[s] := ST_I;
        undefine agent[a].data[s];
      end;
    end;
    push_srsp(a, r);
  end;

endruleset;

-- host

function others_clear(s: Sector): boolean;
begin
  return forall b: Agent do
    b = txn[s].requester
    | (txn[s].op = HOP_RD_SHARED & dir[s][b] != DIR_X)
    | (txn[s].op != HOP_RD_SHARED & dir[s][b] = DIR_I)
  end;
end;

-- without the request table, a request is taken only when its transactions can start next
function head_can_start(a: Agent): boolean;
var m: ReqMsg;
begin
  m := req_chan[a].msg[0];
  if m.op = REQ_WRITEBACK | m.op = REQ_RELEASE then
    return true;
  end;
  return forall s: Sector do
    ((m.op != REQ_UPGRADE_NODATA & s != m.sector)
     | (!txn[s].busy & forall b: Agent do queued[b][s] = HOP_NONE end))
  end;
end;

ruleset a: Agent do

  -- ownership requests wait in a table and are served in any order
  rule "host takes request"
    req_chan[a].count > 0
    & (req_chan[a].msg[0].op != REQ_WRITEBACK & req_chan[a].msg[0].op != REQ_RELEASE
       | rsp_room(a))
    & (HOST_REQUEST_TABLE | head_can_start(a))
  ==>
  var m: ReqMsg;
      r: RspMsg;
  begin
    m := req_chan[a].msg[0];
    pop_req(a);
    switch m.op
    case REQ_RD_SHARED:
      assert queued[a][m.sector] = HOP_NONE "second request for one sector";
      queued[a][m.sector] := HOP_RD_SHARED;
    case REQ_RD_OWN:
      assert queued[a][m.sector] = HOP_NONE "second request for one sector";
      queued[a][m.sector] := HOP_RD_OWN;
    case REQ_UPGRADE:
      assert queued[a][m.sector] = HOP_NONE "second request for one sector";
      queued[a][m.sector] := HOP_UPGRADE;
    case REQ_UPGRADE_NODATA:
      for s: Sector do
        assert queued[a][s] = HOP_NONE "second request for one sector";
        queued[a][s] := HOP_UPGRADE_NODATA;
      end;
    case REQ_WRITEBACK:
      for s: Sector do
        if m.mask[s] then
          assert dir[s][a] = DIR_X "write-back from an agent that does not own the sector";
          memory[s] := m.data[s];
          dir[s][a] := DIR_I;
        end;
      end;
      undefine r;
      r.op := RSP_WB_ACK;
      push_rsp(a, r);
    case REQ_RELEASE:
      for s: Sector do
        assert device_owned[s] "release of a sector not in device bias";
        device_owned[s] := false;
      end;
      if RULE_RELEASE_ACK then
        undefine r;
        r.op := RSP_RELEASE_ACK;
        push_rsp(a, r);
      end;
    end;
  end;

endruleset;

ruleset a: Agent; s: Sector do

  rule "host starts transaction"
    queued[a][s] != HOP_NONE & !txn[s].busy
  ==>
  begin
    txn[s].busy := true;
    txn[s].requester := a;
    txn[s].op := queued[a][s];
    txn[s].granted := false;
    queued[a][s] := HOP_NONE;
    txn[s].err := RULE_FLIP_EXCLUSIVE & device_owned[s];
    for b: Agent do
      txn[s].snoop_wait[b] := false;
      if txn[s].err | b = a then
        txn[s].snoop_todo[b] := false;
      elsif txn[s].op = HOP_RD_SHARED then
        txn[s].snoop_todo[b] := dir[s][b] = DIR_X;
      else
        txn[s].snoop_todo[b] := dir[s][b] != DIR_I;
      end;
    end;
  end;

  rule "host sends snoop"
    txn[s].busy & txn[s].snoop_todo[a] & snp_room(a)
  ==>
  var m: SnpMsg;
  begin
    m.sector := s;
    if txn[s].op = HOP_RD_SHARED then
      m.op := SNP_SHARED;
    else
      m.op := SNP_INV;
    end;
    push_snp(a, m);
    txn[s].snoop_todo[a] := false;
    txn[s].snoop_wait[a] := true;
  end;

endruleset;

ruleset s: Sector do

  -- memory must hold the newest data before any grant, so write-backs announced by wbpend are awaited
  rule "host grants"
    txn[s].busy & !txn[s].granted
    & (forall b: Agent do !txn[s].snoop_todo[b] & !txn[s].snoop_wait[b] end)
    & (txn[s].err | others_clear(s)
       | (!RULE_FLIP_MEMORY & txn[s].op = HOP_UPGRADE_NODATA))
    & rsp_room(txn[s].requester)
  ==>
  var m: RspMsg;
      r: Agent;
  begin
    r := txn[s].requester;
    undefine m;
    m.op := RSP_GRANT;
    m.sector := s;
    m.err := txn[s].err;
    m.excl := false;
    m.has_data := false;
    if !txn[s].err then
      switch txn[s].op
      case HOP_RD_SHARED:
        m.has_data := true;
        m.excl := forall b: Agent do b = r | dir[s][b] = DIR_I end;
        if m.excl then
          dir[s][r] := DIR_X;
        else
          dir[s][r] := DIR_S;
        end;
      case HOP_RD_OWN:
        m.has_data := true;
        m.excl := true;
        dir[s][r] := DIR_X;
      case HOP_UPGRADE:
        assert dir[s][r] != DIR_X "upgrade from an agent recorded as owner";
        m.has_data := RULE_UPGRADE_DATA & dir[s][r] = DIR_I;
        m.excl := true;
        dir[s][r] := DIR_X;
      case HOP_UPGRADE_NODATA:
        m.excl := true;
        dir[s][r] := DIR_I;
        device_owned[s] := true;
      end;
      if m.has_data then
        m.data := memory[s];
      end;
    end;
    push_rsp(r, m);
    txn[s].granted := true;
  end;

endruleset;

ruleset a: Agent do

  rule "host takes snoop response"
    srsp_chan[a].count > 0
  ==>
  var m: SrspMsg;
      s: Sector;
  begin
    m := srsp_chan[a].msg[0];
    pop_srsp(a);
    s := m.sector;
    if m.op = SRSP_COMPACK then
      assert txn[s].busy & txn[s].granted & txn[s].requester = a "unexpected completion acknowledge";
      undefine txn[s];
      txn[s].busy := false;
    else
      assert txn[s].busy & txn[s].snoop_wait[a] "unexpected snoop response";
      txn[s].snoop_wait[a] := false;
      if m.has_data then
        memory[s] := m.data;
      end;
      if !m.wbpend then
        if m.kept_s then
          dir[s][a] := DIR_S;
        else
          dir[s][a] := DIR_I;
        end;
      end;
    end;
  end;

endruleset;

-- properties

function writeback_in_flight(a: Agent; s: Sector): boolean;
begin
  return exists i: 0..REQ_DEPTH-1 do
    i < req_chan[a].count
    & req_chan[a].msg[i].op = REQ_WRITEBACK
    & req_chan[a].msg[i].mask[s]
  end;
end;

function snoop_data_in_flight(a: Agent; s: Sector): boolean;
begin
  return exists i: 0..SRSP_DEPTH-1 do
    i < srsp_chan[a].count
    & srsp_chan[a].msg[i].op = SRSP_SNOOP
    & srsp_chan[a].msg[i].sector = s
    & srsp_chan[a].msg[i].has_data
  end;
end;

function writers(s: Sector): 0..8;
var n: 0..8;
begin
  n := 0;
  for a: Agent do
    if agent[a].state[s] = ST_E | agent[a].state[s] = ST_M then n := n + 1; end;
    if in_victim(a, s) then n := n + 1; end;
    if agent[a].device then n := n + 1; end;
    if writeback_in_flight(a, s) then n := n + 1; end;
  end;
  return n;
end;

function dirty_copies(s: Sector): 0..8;
var n: 0..8;
begin
  n := 0;
  for a: Agent do
    if agent[a].state[s] = ST_M then n := n + 1; end;
    if in_victim(a, s) then n := n + 1; end;
    if agent[a].axi_pending[s] then n := n + 1; end;
    if writeback_in_flight(a, s) then n := n + 1; end;
    if snoop_data_in_flight(a, s) then n := n + 1; end;
  end;
  return n;
end;

invariant "single writer or many readers"
  forall s: Sector do
    writers(s) <= 1
    & (writers(s) = 1 -> forall a: Agent do agent[a].state[s] != ST_S end)
  end;

invariant "every copy holds the last written value"
  forall s: Sector do forall a: Agent do
    (agent[a].state[s] != ST_I -> agent[a].data[s])
    & (in_victim(a, s) -> agent[a].victim_data[s])
    & (agent[a].axi_pending[s] -> agent[a].axi_data[s])
    & (agent[a].device & !agent[a].axi_pending[s] -> memory[s])
    & (forall i: 0..RSP_DEPTH-1 do
         i < rsp_chan[a].count & rsp_chan[a].msg[i].op = RSP_GRANT
         & rsp_chan[a].msg[i].sector = s & rsp_chan[a].msg[i].has_data
         -> rsp_chan[a].msg[i].data
       end)
    & (forall i: 0..REQ_DEPTH-1 do
         i < req_chan[a].count & req_chan[a].msg[i].op = REQ_WRITEBACK
         & req_chan[a].msg[i].mask[s] -> req_chan[a].msg[i].data[s]
       end)
  end end;

invariant "dirty data written back exactly once or still held"
  forall s: Sector do
    dirty_copies(s) <= 1
    & (!memory[s] -> dirty_copies(s) = 1)
  end;

liveness "every request completes"
  forall a: Agent do forall s: Sector do
    agent[a].pending[s] = PEND_NONE & !agent[a].ack_due[s] & !in_tracker(a, s) & !in_victim(a, s)
  end end;

startstate
begin
  undefine agent;
  for a: Agent do
    for s: Sector do
      agent[a].state[s] := ST_I;
      agent[a].pending[s] := PEND_NONE;
      agent[a].ack_due[s] := false;
      agent[a].victim_mask[s] := false;
      agent[a].tracker_mask[s] := false;
      agent[a].axi_pending[s] := false;
      queued[a][s] := HOP_NONE;
    end;
    agent[a].flipping := false;
    agent[a].device := false;
    agent[a].releasing := false;
    undefine req_chan[a];
    undefine rsp_chan[a];
    undefine snp_chan[a];
    undefine srsp_chan[a];
    req_chan[a].count := 0;
    rsp_chan[a].count := 0;
    snp_chan[a].count := 0;
    srsp_chan[a].count := 0;
  end;
  for s: Sector do
    for a: Agent do
      dir[s][a] := DIR_I;
    end;
    device_owned[s] := false;
    undefine txn[s];
    txn[s].busy := false;
    memory[s] := true;
  end;
end;
