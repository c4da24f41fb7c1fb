const
  HOSTS: 2;
  LINES: 2;
  VALUES: 2;
  CHAIN_DEPTH: 3;
  TAGS: 3;
  QUEUE_DEPTH: 4;
  WAITERS: 2;
  REQUEST_BUDGET: 2;
  FLIP_BUDGET: 1;
  FAULT_BUDGET: 1;                -- INV timeouts and double-bit errors together

  -- Each switch enables one rule of the specification. The negative check in
  -- run.sh clears one at a time on a copy and expects a violation.
  LOCK_WAITERS_UNLINKED: true;  -- R1
  DIRTY_MARK: true;             -- R4
  SET_INV_WAITS_GRANTS: true;   -- R5
  MERGE_BEFORE_PASS: true;      -- (b)
  WRITEBACK_FILTER_CHECK: true; -- (c)
  WRITEBACK_QUARANTINE_CHECK: true; -- (c), second half, needs FAULT_BUDGET 2
  GRANT_ENDS_QUARANTINE: true;  -- (c), an exclusive grant ends the writeback match

type
  Host: scalarset(HOSTS);
  Line: 0..LINES-1;
  Value: 0..VALUES-1;
  Slot: 0..CHAIN_DEPTH-1;
  Tag: 0..TAGS-1;
  QIndex: 0..QUEUE_DEPTH-1;
  WIndex: 0..WAITERS-1;

  CacheState: enum { C_I, C_S, C_E, C_M };
  Kind: enum { K_RD_S, K_RD_E, K_WR, K_ATOMIC, K_WR_EVICT, K_EVICT, K_VICTIM, K_FLIP_INV };
  Phase: enum { P_LINKED, P_PASS, P_SNOOP };

  CacheLine: record
    state: CacheState;
    value: Value;
  end;

  Entry: record
    kind: Kind;
    source: Host;
    wdata: Value;
    phase: Phase;
    merged: boolean;          -- slot holds snoop or writeback data
    mdata: Value;
    dirty: boolean;
    poison: boolean;
    to_send: array [Host] of boolean;
    wait_rsp: array [Host] of boolean;
    snapshot: boolean;        -- counted by the running flip
    lock_wait: boolean;       -- linked while the page was locked
  end;

  Chain: record
    count: 0..CHAIN_DEPTH;
    entry: array [Slot] of Entry;
  end;

  DevKind: enum { D_CMP, D_CMP_WB, D_DRS, D_INV, D_INV_SET };
  DevMsg: record
    kind: DevKind;
    line: Line;
    value: Value;
    grant: CacheState;
    poison: boolean;
    tag: Tag;
  end;
  DevQueue: record
    count: 0..QUEUE_DEPTH;
    msg: array [QIndex] of DevMsg;
  end;

  HostKind: enum { H_WR_EVICT, H_EVICT, H_BIRSP };
  HostMsg: record
    kind: HostKind;
    line: Line;
    value: Value;
    dirty: boolean;
    tag: Tag;
  end;
  HostQueue: record
    count: 0..QUEUE_DEPTH;
    msg: array [QIndex] of HostMsg;
  end;

  Request: record
    busy: boolean;
    in_channel: boolean;
    kind: Kind;
    line: Line;
    wdata: Value;
  end;

  Waiter: record
    kind: Kind;
    source: Host;
    line: Line;
    wdata: Value;
  end;
  WaitList: record
    count: 0..WAITERS;
    waiter: array [WIndex] of Waiter;
  end;

  OrderList: record
    count: 0..HOSTS;
    source: array [0..HOSTS-1] of Host;
  end;

  Way: record
    valid: boolean;
    line: Line;
    present: array [Host] of boolean;
    exclusive: boolean;
  end;

  TagState: enum { T_FREE, T_LIVE, T_QUARANTINE };
  SnoopTag: record
    state: TagState;
    host: Host;
    set_inv: boolean;
    line: Line;
    matches: boolean;         -- quarantined and still checked against writebacks
  end;

  FlipDir: enum { TO_DEVICE, TO_HOST };
  FlipPhase: enum { F_SNAPSHOT, F_INVALIDATE };
  Flip: record
    active: boolean;
    dir: FlipDir;
    phase: FlipPhase;
  end;

  SetPhase: enum { S_DRAIN, S_SEND, S_WAIT };
  SetInv: record
    active: boolean;
    phase: SetPhase;
    to_send: array [Host] of boolean;
    wait_rsp: array [Host] of boolean;
  end;

  Memory: record
    value: Value;
    poison: boolean;
  end;

var
  cache: array [Host] of array [Line] of CacheLine;
  request: array [Host] of Request;
  wb_out: array [Host] of array [Line] of boolean;
  to_host: array [Host] of DevQueue;
  to_dev: array [Host] of HostQueue;

  chain: array [Line] of Chain;
  waiters: WaitList;
  way: Way;
  tags: array [Tag] of SnoopTag;
  device_bias: boolean;
  page_locked: boolean;
  flip: Flip;
  set_inv: SetInv;
  mem: array [Line] of Memory;

  -- ghost state
  golden: array [Line] of Value;
  golden_poison: array [Line] of boolean;
  orphan: array [Host] of array [Line] of boolean;
  order: array [Line] of OrderList;
  requests_left: 0..REQUEST_BUDGET;
  flips_left: 0..FLIP_BUDGET;
  faults_left: 0..FAULT_BUDGET;
  idle: boolean;

-- HELPERS

function next_value(v: Value): Value;
begin
  return (v + 1) % VALUES;
end;

function is_host_request(k: Kind): boolean;
begin
  return k = K_RD_S | k = K_RD_E | k = K_WR | k = K_ATOMIC;
end;

function dev_full(h: Host): boolean;
begin
  return to_host[h].count = QUEUE_DEPTH;
end;

procedure dev_push(h: Host; m: DevMsg);
begin
  assert to_host[h].count < QUEUE_DEPTH "device to host queue overflow";
  to_host[h].msg[to_host[h].count] := m;
  to_host[h].count := to_host[h].count + 1;
end;

procedure dev_pop(h: Host);
begin
  for i: QIndex do
    if i < to_host[h].count - 1 then
      to_host[h].msg[i] := to_host[h].msg[i + 1];
    end;
  end;
  to_host[h].count := to_host[h].count - 1;
  undefine to_host[h].msg[to_host[h].count];
end;

procedure host_push(h: Host; m: HostMsg);
begin
  assert to_dev[h].count < QUEUE_DEPTH "host to device queue overflow";
  to_dev[h].msg[to_dev[h].count] := m;
  to_dev[h].count := to_dev[h].count + 1;
end;

procedure host_pop(h: Host);
begin
  for i: QIndex do
    if i < to_dev[h].count - 1 then
      to_dev[h].msg[i] := to_dev[h].msg[i + 1];
    end;
  end;
  to_dev[h].count := to_dev[h].count - 1;
  undefine to_dev[h].msg[to_dev[h].count];
end;

procedure send_cmp(h: Host; k: DevKind; l: Line);
var m: DevMsg;
begin
  undefine m;
  m.kind := k;
  m.line := l;
  dev_push(h, m);
end;

procedure send_drs(h: Host; l: Line; v: Value; g: CacheState; p: boolean);
var m: DevMsg;
begin
  undefine m;
  m.kind := D_DRS;
  m.line := l;
  if !p then
    m.value := v;
  end;
  m.grant := g;
  m.poison := p;
  dev_push(h, m);
end;

function free_tag_exists(): boolean;
begin
  return exists t: Tag do tags[t].state = T_FREE end;
end;

function first_free_tag(): Tag;
begin
  for t: Tag do
    if tags[t].state = T_FREE then
      return t;
    end;
  end;
  error "no free snoop tag";
end;

procedure free_tag(t: Tag);
begin
  undefine tags[t];
  tags[t].state := T_FREE;
end;

procedure new_entry(var e: Entry; k: Kind; w: Value; p: Phase);
begin
  undefine e;
  e.kind := k;
  if k = K_WR | k = K_WR_EVICT then
    e.wdata := w;
  end;
  e.phase := p;
  e.merged := false;
  e.dirty := false;
  e.poison := false;
  for h: Host do
    e.to_send[h] := false;
    e.wait_rsp[h] := false;
  end;
  e.snapshot := false;
  e.lock_wait := false;
end;

procedure link(l: Line; var e: Entry);
begin
  assert chain[l].count < CHAIN_DEPTH "chain overflow";
  if chain[l].count = 0 & e.phase = P_LINKED then
    e.phase := P_PASS;
  end;
  chain[l].entry[chain[l].count] := e;
  chain[l].count := chain[l].count + 1;
end;

procedure retire_head(l: Line);
begin
  for i: Slot do
    if i < chain[l].count - 1 then
      chain[l].entry[i] := chain[l].entry[i + 1];
    end;
  end;
  chain[l].count := chain[l].count - 1;
  undefine chain[l].entry[chain[l].count];
  if chain[l].count > 0 & chain[l].entry[0].phase = P_LINKED then
    chain[l].entry[0].phase := P_PASS;
  end;
end;

procedure order_pop(l: Line; s: Host);
begin
  assert order[l].count > 0 & order[l].source[0] = s "same-line request took effect out of allocation order";
  if order[l].count = 2 then
    order[l].source[0] := order[l].source[1];
  end;
  order[l].count := order[l].count - 1;
  undefine order[l].source[order[l].count];
end;

procedure order_push(l: Line; s: Host);
begin
  order[l].source[order[l].count] := s;
  order[l].count := order[l].count + 1;
end;

procedure way_drop_if_empty();
begin
  if way.valid & !(exists h: Host do way.present[h] end) then
    undefine way;
    way.valid := false;
  end;
end;

function snoop_live(h: Host; l: Line): boolean;
begin
  return (chain[l].count > 0 & (exists i: Slot do i < chain[l].count & (chain[l].entry[i].to_send[h] | chain[l].entry[i].wait_rsp[h]) end))
       | (set_inv.active & (set_inv.to_send[h] | set_inv.wait_rsp[h]));
end;

-- Entry of line l that waits for a snoop response from host h.
function owner(h: Host; l: Line): Slot;
begin
  for i: Slot do
    if i < chain[l].count then
      if chain[l].entry[i].wait_rsp[h] then
        return i;
      end;
    end;
  end;
  error "snoop response without a waiting owner";
end;

function upgrading(h: Host; l: Line): boolean;
begin
  return request[h].busy & request[h].line = l & request[h].kind = K_RD_E;
end;

function needs_response(k: Kind): boolean;
begin
  return is_host_request(k) | k = K_WR_EVICT | k = K_EVICT;
end;

-- A timed-out snoop of h covers line l in the writeback check. The model
-- has one filter set, so an INV_SET covers every line.
function covers(t: Tag; h: Host; l: Line): boolean;
begin
  return tags[t].state = T_QUARANTINE & tags[t].host = h & tags[t].matches
         & (tags[t].set_inv | tags[t].line = l);
end;

function quarantined(h: Host; l: Line): boolean;
begin
  return exists t: Tag do covers(t, h, l) end;
end;

-- An exclusive grant to h ends the match of its quarantined tags for the
-- line, and of a quarantined INV_SET for the whole set. The tags stay
-- quarantined, so a late answer is still discarded.
procedure end_quarantine_match(h: Host; l: Line);
begin
  if GRANT_ENDS_QUARANTINE then
    for t: Tag do
      if covers(t, h, l) then
        tags[t].matches := false;
      end;
    end;
  end;
end;

function holds(h: Host; l: Line): boolean;
begin
  return cache[h][l].state != C_I & !orphan[h][l];
end;

function answered(t: Tag): boolean;
begin
  return !(exists i: QIndex do i < to_host[tags[t].host].count
           & (to_host[tags[t].host].msg[i].kind = D_INV | to_host[tags[t].host].msg[i].kind = D_INV_SET)
           & to_host[tags[t].host].msg[i].tag = t end);
end;

function writeback_queued(h: Host; l: Line): boolean;
begin
  return exists i: QIndex do i < to_dev[h].count
         & to_dev[h].msg[i].kind = H_WR_EVICT & to_dev[h].msg[i].line = l end;
end;

function timed_out(m: DevMsg): boolean;
begin
  return (m.kind = D_INV | m.kind = D_INV_SET) & tags[m.tag].state = T_QUARANTINE;
end;

-- A timed-out snoop of line l still waits in h's egress, so a copy that h
-- takes ahead of it is an orphan.
function timed_out_queued(h: Host; l: Line): boolean;
begin
  return exists i: QIndex do i < to_host[h].count & timed_out(to_host[h].msg[i])
         & (to_host[h].msg[i].kind = D_INV_SET | to_host[h].msg[i].line = l) end;
end;

-- An INV of line l waits ahead of the INV_SET with tag t in h's egress.
function inv_ahead(h: Host; l: Line; t: Tag): boolean;
begin
  return exists i: QIndex do i < to_host[h].count
         & to_host[h].msg[i].kind = D_INV & to_host[h].msg[i].line = l
         & (exists j: QIndex do i < j & j < to_host[h].count
            & to_host[h].msg[j].kind = D_INV_SET & to_host[h].msg[j].tag = t end) end;
end;

-- Start a flip: lock the page and snapshot the linked entries.
procedure start_flip(d: FlipDir);
begin
  page_locked := true;
  flip.active := true;
  flip.dir := d;
  flip.phase := F_SNAPSHOT;
  for l: Line do
    for i: Slot do
      if i < chain[l].count then
        if !chain[l].entry[i].lock_wait then
          chain[l].entry[i].snapshot := true;
        end;
      end;
    end;
  end;
end;

-- Allocation of a host request (or of a lock waiter at unlock).
-- Returns false when the request has to wait on the page lock.
function try_link(k: Kind; s: Host; l: Line; w: Value): boolean;
var e: Entry;
begin
  if page_locked & LOCK_WAITERS_UNLINKED then
    return false;
  end;
  if (k = K_RD_S | k = K_RD_E) & device_bias & !page_locked then
    start_flip(TO_HOST);
    if LOCK_WAITERS_UNLINKED then
      return false;
    end;
  end;
  new_entry(e, k, w, P_LINKED);
  e.source := s;
  e.lock_wait := page_locked;
  link(l, e);
  return true;
end;

procedure add_waiter(k: Kind; s: Host; l: Line; w: Value);
begin
  assert waiters.count < WAITERS "lock waiter overflow";
  undefine waiters.waiter[waiters.count];
  waiters.waiter[waiters.count].kind := k;
  waiters.waiter[waiters.count].source := s;
  waiters.waiter[waiters.count].line := l;
  if k = K_WR then
    waiters.waiter[waiters.count].wdata := w;
  end;
  waiters.count := waiters.count + 1;
end;

procedure unlock_page();
var rest: WaitList;
begin
  page_locked := false;
  undefine flip;
  flip.active := false;
  undefine rest;
  rest.count := 0;
  for i: WIndex do
    if i < waiters.count then
      if rest.count > 0 | !try_link(waiters.waiter[i].kind, waiters.waiter[i].source,
                                    waiters.waiter[i].line, waiters.waiter[i].wdata) then
        rest.waiter[rest.count] := waiters.waiter[i];
        rest.count := rest.count + 1;
      end;
    end;
  end;
  waiters := rest;
end;

function entries_left(): boolean;
begin
  return exists l: Line do chain[l].count > 0 end;
end;

function drained(): boolean;
begin
  return !entries_left() & waiters.count = 0 & !flip.active & !set_inv.active
       & (forall h: Host do !request[h].busy & to_host[h].count = 0 & to_dev[h].count = 0
          & (forall l: Line do !wb_out[h][l] end) end)
       & (forall t: Tag do tags[t].state != T_LIVE end);
end;

-- START

-- One host starts with line 0 exclusive, so that two requests reach every case.
ruleset owner0: Host do
startstate
begin
  for h: Host do
    for l: Line do
      undefine cache[h][l];
      cache[h][l].state := C_I;
      wb_out[h][l] := false;
      orphan[h][l] := false;
    end;
    undefine request[h];
    request[h].busy := false;
    undefine to_host[h];
    to_host[h].count := 0;
    undefine to_dev[h];
    to_dev[h].count := 0;
  end;
  for l: Line do
    undefine chain[l];
    chain[l].count := 0;
    mem[l].value := 0;
    mem[l].poison := false;
    golden[l] := 0;
    golden_poison[l] := false;
    undefine order[l];
    order[l].count := 0;
  end;
  undefine waiters;
  waiters.count := 0;
  undefine way;
  way.valid := false;
  for t: Tag do
    free_tag(t);
  end;
  device_bias := false;
  page_locked := false;
  undefine flip;
  flip.active := false;
  undefine set_inv;
  set_inv.active := false;
  requests_left := REQUEST_BUDGET;
  flips_left := FLIP_BUDGET;
  faults_left := FAULT_BUDGET;
  idle := false;
  for l: Line do
    if l = 0 then
      cache[owner0][l].state := C_E;
      cache[owner0][l].value := 0;
      way.valid := true;
      way.line := l;
      for g: Host do way.present[g] := false; end;
      way.present[owner0] := true;
      way.exclusive := true;
    end;
  end;
end;
end;

-- HOSTS

ruleset h: Host; l: Line do

  rule "host read shared"
    requests_left > 0 & !request[h].busy & !wb_out[h][l] & cache[h][l].state = C_I
  ==>
  begin
    undefine request[h];
    requests_left := requests_left - 1;
    request[h].busy := true;
    request[h].in_channel := true;
    request[h].kind := K_RD_S;
    request[h].line := l;
  end;

  rule "host read exclusive"
    requests_left > 0 & !request[h].busy & !wb_out[h][l] & cache[h][l].state = C_I
  ==>
  begin
    undefine request[h];
    requests_left := requests_left - 1;
    request[h].busy := true;
    request[h].in_channel := true;
    request[h].kind := K_RD_E;
    request[h].line := l;
  end;

  rule "host atomic"
    requests_left > 0 & !request[h].busy & !wb_out[h][l] & (cache[h][l].state = C_I | cache[h][l].state = C_S)
  ==>
  begin
    undefine request[h];
    requests_left := requests_left - 1;
    request[h].busy := true;
    request[h].in_channel := true;
    request[h].kind := K_ATOMIC;
    request[h].line := l;
  end;

  -- One store per ownership, so that a lost writeback always shows.
  rule "host store"
    cache[h][l].state = C_E
  ==>
  begin
    cache[h][l].state := C_M;
    cache[h][l].value := next_value(cache[h][l].value);
    if !orphan[h][l] then
      golden[l] := cache[h][l].value;
    end;
  end;

  rule "host evict clean"
    (cache[h][l].state = C_S | cache[h][l].state = C_E) & to_dev[h].count < QUEUE_DEPTH
    & !(request[h].busy & request[h].line = l)
  ==>
  var m: HostMsg;
  begin
    undefine m;
    m.kind := H_EVICT;
    m.line := l;
    host_push(h, m);
    wb_out[h][l] := true;
    undefine cache[h][l];
    cache[h][l].state := C_I;
  end;

  rule "host evict dirty"
    cache[h][l].state = C_M & to_dev[h].count < QUEUE_DEPTH
    & !(request[h].busy & request[h].line = l)
  ==>
  var m: HostMsg;
  begin
    undefine m;
    m.kind := H_WR_EVICT;
    m.line := l;
    m.value := cache[h][l].value;
    host_push(h, m);
    wb_out[h][l] := true;
    undefine cache[h][l];
    cache[h][l].state := C_I;
  end;

end;

ruleset h: Host; l: Line do
  rule "host write"
    requests_left > 0 & !request[h].busy & !wb_out[h][l] & (cache[h][l].state = C_I | cache[h][l].state = C_S)
  ==>
  begin
    undefine request[h];
    requests_left := requests_left - 1;
    request[h].busy := true;
    request[h].in_channel := true;
    request[h].kind := K_WR;
    request[h].line := l;
    request[h].wdata := next_value(golden[l]);
  end;
end;

ruleset h: Host do

  rule "host receives"
    to_host[h].count > 0
    & (to_host[h].msg[0].kind != D_INV | to_dev[h].count < QUEUE_DEPTH)
    & (to_host[h].msg[0].kind != D_INV_SET | to_dev[h].count + LINES < QUEUE_DEPTH)
  ==>
  var m: DevMsg; r: HostMsg;
  begin
    m := to_host[h].msg[0];
    dev_pop(h);
    switch m.kind
    case D_DRS:
      if !request[h].busy | request[h].in_channel | request[h].line != m.line
         | request[h].kind = K_WR then
        error "unexpected DRS";
      end;
      if request[h].kind = K_ATOMIC then
        if m.grant != C_I then error "atomic or uncached read granted a state"; end;
      end;
      -- a poisoned grant of I also drops the copy held before an upgrade
      if m.grant != C_I then
        cache[h][m.line].state := m.grant;
        cache[h][m.line].value := m.value;
      elsif request[h].kind = K_RD_E then
        undefine cache[h][m.line];
        cache[h][m.line].state := C_I;
      end;
      undefine request[h];
      request[h].busy := false;
    case D_CMP:
      if !request[h].busy | request[h].in_channel | request[h].line != m.line
         | request[h].kind != K_WR then
        error "unexpected CMP";
      end;
      undefine request[h];
      request[h].busy := false;
    case D_CMP_WB:
      if !wb_out[h][m.line] then
        error "unexpected writeback CMP";
      end;
      wb_out[h][m.line] := false;
    case D_INV:
      undefine r;
      r.kind := H_BIRSP;
      r.tag := m.tag;
      r.dirty := cache[h][m.line].state = C_M;
      if r.dirty then
        r.value := cache[h][m.line].value;
      end;
      host_push(h, r);
      undefine cache[h][m.line];
      cache[h][m.line].state := C_I;
      orphan[h][m.line] := timed_out_queued(h, m.line);
    case D_INV_SET:
      for l: Line do
        if cache[h][l].state = C_M then
          undefine r;
          r.kind := H_WR_EVICT;
          r.line := l;
          r.value := cache[h][l].value;
          host_push(h, r);
          wb_out[h][l] := true;
        end;
        undefine cache[h][l];
        cache[h][l].state := C_I;
        orphan[h][l] := timed_out_queued(h, l);
      end;
      undefine r;
      r.kind := H_BIRSP;
      r.tag := m.tag;
      r.dirty := false;
      host_push(h, r);
    end;
  end;

  -- A silent host drops what the snoop covers and never answers, so the
  -- tag stays quarantined to the end of the run.
  rule "host takes a timed-out snoop silently"
    to_host[h].count > 0 & timed_out(to_host[h].msg[0])
  ==>
  var m: DevMsg;
  begin
    m := to_host[h].msg[0];
    dev_pop(h);
    for l: Line do
      if m.kind = D_INV_SET | m.line = l then
        undefine cache[h][l];
        cache[h][l].state := C_I;
        orphan[h][l] := timed_out_queued(h, l);
      end;
    end;
  end;

end;

-- ALLOCATION

ruleset h: Host do
  rule "allocate request"
    request[h].busy & request[h].in_channel
  ==>
  begin
    request[h].in_channel := false;
    order_push(request[h].line, h);
    if !try_link(request[h].kind, h, request[h].line, request[h].wdata) then
      add_waiter(request[h].kind, h, request[h].line, request[h].wdata);
    end;
  end;
end;

-- WRITEBACK QUEUE AND SNOOP RESPONSES

ruleset h: Host do

  rule "writeback arrives"
    to_dev[h].count > 0 & to_dev[h].msg[0].kind != H_BIRSP & !dev_full(h)
  ==>
  var m: HostMsg; l: Line; e: Entry; done: boolean;
  begin
    m := to_dev[h].msg[0];
    l := m.line;
    host_pop(h);
    done := false;

    -- stale writeback from a host that no longer owns the line
    if m.kind = H_WR_EVICT & WRITEBACK_FILTER_CHECK then
      if !((way.valid & way.line = l & way.present[h] & way.exclusive) | snoop_live(h, l))
         | (WRITEBACK_QUARANTINE_CHECK & quarantined(h, l)) then
        send_cmp(h, D_CMP_WB, l);
        done := true;
      end;
    end;

    -- dirty data crossing a snoop, or meeting a head before its pass
    if !done & m.kind = H_WR_EVICT & chain[l].count > 0 then
      if chain[l].entry[0].to_send[h] | chain[l].entry[0].wait_rsp[h]
         | (MERGE_BEFORE_PASS & chain[l].entry[0].phase = P_PASS) then
        chain[l].entry[0].merged := true;
        chain[l].entry[0].mdata := m.value;
        chain[l].entry[0].dirty := true;
        send_cmp(h, D_CMP_WB, l);
        done := true;
      end;
    end;

    if !done & m.kind = H_EVICT & chain[l].count > 0 then
      send_cmp(h, D_CMP_WB, l);
      done := true;
    end;

    if !done then
      if m.kind = H_WR_EVICT then
        new_entry(e, K_WR_EVICT, m.value, P_LINKED);
      else
        new_entry(e, K_EVICT, 0, P_LINKED);
      end;
      e.source := h;
      link(l, e);
    end;
  end;

  rule "snoop response"
    to_dev[h].count > 0 & to_dev[h].msg[0].kind = H_BIRSP
  ==>
  var m: HostMsg; t: Tag; l: Line; i: Slot;
  begin
    m := to_dev[h].msg[0];
    t := m.tag;
    host_pop(h);
    if tags[t].state = T_FREE | tags[t].host != h then
      error "snoop response with unknown tag";
    end;
    if tags[t].state = T_QUARANTINE then
      free_tag(t);
    elsif tags[t].set_inv then
      if m.dirty | !set_inv.active | !set_inv.wait_rsp[h] then
        error "unexpected INV_SET response";
      end;
      set_inv.wait_rsp[h] := false;
      free_tag(t);
    else
      l := tags[t].line;
      i := owner(h, l);
      chain[l].entry[i].wait_rsp[h] := false;
      if m.dirty then
        chain[l].entry[i].merged := true;
        chain[l].entry[i].mdata := m.value;
        chain[l].entry[i].dirty := true;
      end;
      free_tag(t);
    end;
  end;

end;

-- FILTER PASS

ruleset l: Line do

  rule "filter pass"
    chain[l].count > 0 & chain[l].entry[0].phase = P_PASS
    & !(chain[l].entry[0].lock_wait & page_locked)
    & (!set_inv.active | chain[l].entry[0].kind = K_WR_EVICT | chain[l].entry[0].kind = K_EVICT)
  ==>
  var k: Kind; s: Host; hit: boolean; refused: boolean; victim: Line; e: Entry;
  begin
    alias head: chain[l].entry[0] do
    k := head.kind;
    refused := false;
    hit := way.valid & way.line = l;

    if set_inv.active | (device_bias & k != K_RD_S & k != K_RD_E) then
      -- writeback to a set being emptied, or no pass on a device-biased page
    else
      switch k
      case K_RD_S, K_RD_E:
        s := head.source;
        if !hit & way.valid then
          victim := way.line;
          if chain[victim].count > 0 then
            refused := true;
          else
            new_entry(e, K_VICTIM, 0, P_SNOOP);
            for g: Host do
              e.to_send[g] := way.present[g];
            end;
            link(victim, e);
            undefine way;
            way.valid := false;
          end;
        end;
        if !refused then
          if !way.valid then
            way.valid := true;
            way.line := l;
            way.exclusive := false;
            for g: Host do way.present[g] := false; end;
          end;
          for g: Host do
            if g != s & way.present[g] & (k = K_RD_E | way.exclusive) then
              head.to_send[g] := true;
              way.present[g] := false;
            end;
          end;
          way.present[s] := true;
          way.exclusive := k = K_RD_E;
          if k = K_RD_E then
            end_quarantine_match(s, l);
          end;
        end;
      case K_WR, K_ATOMIC, K_FLIP_INV:
        if hit then
          for g: Host do
            head.to_send[g] := way.present[g];
          end;
          undefine way;
          way.valid := false;
        end;
      case K_WR_EVICT, K_EVICT:
        if hit then
          way.present[head.source] := false;
          if !(exists g: Host do way.present[g] end) then
            way.exclusive := false;
          end;
          way_drop_if_empty();
        end;
      else
        error "filter pass for an entry that needs none";
      end;
    end;

    if !refused then
      head.phase := P_SNOOP;
    end;
    endalias;
  end;

  rule "filter pass finds double-bit error"
    chain[l].count > 0 & chain[l].entry[0].phase = P_PASS & faults_left > 0 & flips_left = FLIP_BUDGET
    & !set_inv.active & !(chain[l].entry[0].lock_wait & page_locked)
    & !(device_bias & chain[l].entry[0].kind != K_RD_S & chain[l].entry[0].kind != K_RD_E)
  ==>
  begin
    faults_left := faults_left - 1;
    undefine set_inv;
    set_inv.active := true;
    set_inv.phase := S_DRAIN;
    for g: Host do
      set_inv.to_send[g] := false;
      set_inv.wait_rsp[g] := false;
    end;
  end;

end;

-- SNOOPS

ruleset l: Line; i: Slot; h: Host do
  rule "send snoop"
    i < chain[l].count & chain[l].entry[i].to_send[h] & !dev_full(h) & free_tag_exists()
  ==>
  var t: Tag; m: DevMsg;
  begin
    t := first_free_tag();
    tags[t].state := T_LIVE;
    tags[t].host := h;
    tags[t].set_inv := false;
    tags[t].line := l;
    undefine m;
    m.kind := D_INV;
    m.line := l;
    m.tag := t;
    dev_push(h, m);
    chain[l].entry[i].to_send[h] := false;
    chain[l].entry[i].wait_rsp[h] := true;
  end;
end;

-- A timeout stands for a host that has not even taken the snoop for the
-- whole timeout. A response already sent is never timed out.
ruleset t: Tag do
  rule "snoop timeout"
    faults_left > 0 & flips_left = FLIP_BUDGET & tags[t].state = T_LIVE & !tags[t].set_inv & !answered(t)
  ==>
  var l: Line; h: Host; i: Slot;
  begin
    faults_left := faults_left - 1;
    l := tags[t].line;
    h := tags[t].host;
    i := owner(h, l);
    chain[l].entry[i].wait_rsp[h] := false;
    chain[l].entry[i].poison := true;
    tags[t].state := T_QUARANTINE;
    tags[t].matches := true;
    golden_poison[l] := true;
    orphan[h][l] := true;
  end;
end;

-- An INV_SET timeout poisons nothing. The host's modified lines and its
-- writebacks still queued are lost, so the serial value falls back to
-- memory. Every line of the set is orphaned, because a grant still queued
-- ahead of the INV_SET reaches the host after it was dropped from the way.
-- A line with an INV queued ahead is left alone, because that INV still
-- collects the line. This happens only with SET_INV_WAITS_GRANTS cleared.
-- The timeout belongs to the fault of the set's double-bit error and takes
-- nothing from the budget. It needs every tag out of quarantine, so one host
-- at most times out, which keeps the run short.
ruleset t: Tag do
  rule "set snoop timeout"
    tags[t].state = T_LIVE & tags[t].set_inv & !answered(t)
    & !(exists u: Tag do tags[u].state = T_QUARANTINE end)
  ==>
  var h: Host;
  begin
    h := tags[t].host;
    set_inv.wait_rsp[h] := false;
    tags[t].state := T_QUARANTINE;
    tags[t].matches := true;
    if way.valid then
      way.present[h] := false;
      way_drop_if_empty();
    end;
    for l: Line do
      if writeback_queued(h, l) | (holds(h, l) & cache[h][l].state = C_M & !inv_ahead(h, l, t)) then
        golden[l] := mem[l].value;
        golden_poison[l] := mem[l].poison;
      end;
      if !inv_ahead(h, l, t) then
        orphan[h][l] := true;
      end;
    end;
  end;
end;

-- EXECUTE AND RETIRE

ruleset l: Line; fail: boolean do
  rule "execute head"
    chain[l].count > 0 & chain[l].entry[0].phase = P_SNOOP
    & !(exists g: Host do chain[l].entry[0].to_send[g] | chain[l].entry[0].wait_rsp[g] end)
    & (!needs_response(chain[l].entry[0].kind) | !dev_full(chain[l].entry[0].source))
    & (!fail | chain[l].entry[0].kind = K_ATOMIC)
  ==>
  var slot: Value; poison: boolean; write: boolean; wvalue: Value; wpoison: boolean;
      g: CacheState; s: Host;
  begin
    alias head: chain[l].entry[0] do

    if head.merged then
      slot := head.mdata;
      poison := head.poison;
    else
      slot := mem[l].value;
      poison := head.poison | mem[l].poison;
    end;

    -- the device's view of the line must be the serial value
    if is_host_request(head.kind) & head.kind != K_WR then
      assert poison = golden_poison[l] "device read disagrees with the poison state";
      if !poison then
        assert slot = golden[l] "device read a stale line";
      end;
    end;

    -- internal entries always write merged dirty data themselves
    write := (head.dirty & (DIRTY_MARK | !needs_response(head.kind))) | head.poison;
    wvalue := slot;
    wpoison := poison;

    switch head.kind
    case K_RD_S, K_RD_E:
      s := head.source;
      order_pop(l, s);
      g := C_I;
      if !poison & head.kind = K_RD_S then g := C_S; end;
      if !poison & head.kind = K_RD_E then g := C_E; end;
      send_drs(s, l, slot, g, poison);
    case K_WR:
      s := head.source;
      order_pop(l, s);
      write := true;
      wvalue := head.wdata;
      wpoison := false;
      golden[l] := head.wdata;
      golden_poison[l] := false;
      send_cmp(s, D_CMP, l);
    case K_ATOMIC:
      s := head.source;
      order_pop(l, s);
      if !poison & !fail then
        write := true;
        wvalue := next_value(slot);
        golden[l] := wvalue;
      end;
      send_drs(s, l, slot, C_I, poison);
    case K_WR_EVICT:
      write := true;
      wvalue := head.wdata;
      wpoison := false;
      send_cmp(head.source, D_CMP_WB, l);
    case K_EVICT:
      send_cmp(head.source, D_CMP_WB, l);
    case K_VICTIM, K_FLIP_INV:
    end;

    if write then
      for h: Host do
        if holds(h, l) then
          assert cache[h][l].state = C_S & !(head.kind = K_WR | head.kind = K_ATOMIC)
            "device wrote a line a host may write";
        end;
      end;
      mem[l].value := wvalue;
      mem[l].poison := wpoison;
      if wpoison then
        mem[l].value := 0;
      end;
    end;
    endalias;
    retire_head(l);
  end;
end;

-- BIAS FLIPS

-- A run has either a flip or a fault, which keeps the check under five minutes.
rule "hot page flips to device bias"
  !device_bias & !page_locked & flips_left > 0 & faults_left = FAULT_BUDGET
==>
begin
  flips_left := flips_left - 1;
  start_flip(TO_DEVICE);
end;

rule "flip snapshot drained"
  flip.active & flip.phase = F_SNAPSHOT
  & !(exists l: Line do exists i: Slot do i < chain[l].count & chain[l].entry[i].snapshot end end)
==>
var e: Entry;
begin
  if flip.dir = TO_DEVICE then
    for l: Line do
      if way.valid & way.line = l & (exists h: Host do way.present[h] end) then
        new_entry(e, K_FLIP_INV, 0, P_LINKED);
        link(l, e);
      end;
    end;
    flip.phase := F_INVALIDATE;
  else
    device_bias := false;
    unlock_page();
  end;
end;

rule "flip invalidations done"
  flip.active & flip.phase = F_INVALIDATE
  & !(exists l: Line do exists i: Slot do i < chain[l].count & chain[l].entry[i].kind = K_FLIP_INV end end)
==>
begin
  device_bias := true;
  unlock_page();
end;

-- SET INVALIDATION

rule "set invalidation drained"
  set_inv.active & set_inv.phase = S_DRAIN
  & (!SET_INV_WAITS_GRANTS
     | !(exists l: Line do exists i: Slot do i < chain[l].count & chain[l].entry[i].phase = P_SNOOP end end))
==>
begin
  set_inv.phase := S_SEND;
  for h: Host do
    set_inv.to_send[h] := true;
  end;
end;

ruleset h: Host do
  rule "send INV_SET"
    set_inv.active & set_inv.phase = S_SEND & set_inv.to_send[h] & !dev_full(h) & free_tag_exists()
  ==>
  var t: Tag; m: DevMsg;
  begin
    t := first_free_tag();
    tags[t].state := T_LIVE;
    tags[t].host := h;
    tags[t].set_inv := true;
    undefine m;
    m.kind := D_INV_SET;
    m.tag := t;
    dev_push(h, m);
    set_inv.to_send[h] := false;
    set_inv.wait_rsp[h] := true;
  end;
end;

rule "set invalidation done"
  set_inv.active & set_inv.phase = S_SEND
  & !(exists h: Host do set_inv.to_send[h] | set_inv.wait_rsp[h] end)
==>
begin
  undefine way;
  way.valid := false;
  undefine set_inv;
  set_inv.active := false;
end;

-- PROPERTIES

invariant "no host keeps stale data"
  forall h: Host do forall l: Line do
    holds(h, l) -> (golden_poison[l] & (snoop_live(h, l) | upgrading(h, l))
                    | !golden_poison[l] & cache[h][l].value = golden[l])
  end end;

invariant "single writer"
  forall l: Line do forall h: Host do forall g: Host do
    (h != g & holds(h, l) & holds(g, l)) -> (cache[h][l].state = C_S & cache[g][l].state = C_S)
  end end end;

invariant "filter covers every held line"
  forall h: Host do forall l: Line do
    holds(h, l) -> ((way.valid & way.line = l & way.present[h]) | snoop_live(h, l))
  end end;

invariant "memory holds the serial value"
  forall l: Line do
    (chain[l].count = 0
     & !(exists h: Host do holds(h, l) & cache[h][l].state = C_M end)
     & !(exists h: Host do exists i: QIndex do i < to_dev[h].count
         & to_dev[h].msg[i].kind = H_WR_EVICT & to_dev[h].msg[i].line = l end end))
    -> (mem[l].poison = golden_poison[l] & (golden_poison[l] | mem[l].value = golden[l]))
  end;

invariant "device-biased page has no filter entry"
  (device_bias & !page_locked) -> !way.valid;

-- Every activity is bounded, so a state that is not drained and has no step
-- that changes it is a deadlock. A drained state toggles a ghost bit to stay
-- clear of the stuttering check.
rule "quiescent"
  drained()
==>
begin
  idle := !idle;
end;
