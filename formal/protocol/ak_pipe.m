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
  FAULT_BUDGET: 0;                -- snoop timeouts and double-bit errors together

  GENERAL_ENTRIES: 2;
  INTERNAL_ENTRIES: 1;
  WRITEBACK_RESERVE: 1;
  MEMORY_WRITES: 1;

  -- Each switch enables one rule of the specification. The negative check in
  -- run.sh clears one at a time on a copy and expects a violation.
  WRITEBACK_RESERVED: true;     -- R2
  RECALL_OWN_PASS: true;        -- R3: a victim keeps its way until its recall's own pass
  CAM_UNTIL_WRITE_DONE: true;   -- (a)
  LOCK_UNTIL_LINKED: true;      -- (d)
  EVICT_CMP_AT_ONCE: true;      -- (e)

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
  Phase: enum { P_LINKED, P_PASS, P_DECIDED, P_SNOOP, P_DONE };
  ReadState: enum { R_NONE, R_ISSUED, R_DONE };
  Pool: enum { POOL_GENERAL, POOL_INTERNAL, POOL_WRITEBACK };
  WbAction: enum { WB_DISCARD, WB_MERGE, WB_ALLOCATE };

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
    forwarded: boolean;       -- slot holds the predecessor's line
    fdata: Value;
    read: ReadState;
    rdata: Value;
    rpoison: boolean;
    write_pending: boolean;   -- own AXI write without B
    snapshot: boolean;        -- counted by the running flip
    pool: Pool;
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
  MemWrites: record
    count: 0..MEMORY_WRITES;
    untracked: 0..MEMORY_WRITES;  -- oldest writes whose entries have left
    write: array [0..MEMORY_WRITES-1] of Memory;
  end;
  PassReg: record
    busy: boolean;
    line: Line;
    next: Way;
    victim: boolean;
    victim_line: Line;
    victim_present: array [Host] of boolean;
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
  axi_writes: array [Line] of MemWrites;
  pass_reg: PassReg;
  unlinking: boolean;
  used_general: 0..GENERAL_ENTRIES;
  used_internal: 0..INTERNAL_ENTRIES;
  used_writeback: array [Host] of 0..WRITEBACK_RESERVE;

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

procedure new_entry(var e: Entry; k: Kind; w: Value; p: Phase; pool: Pool);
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
  e.forwarded := false;
  e.read := R_NONE;
  e.write_pending := false;
  e.snapshot := false;
  e.pool := pool;
end;

-- First entry of the chain that has not enqueued its response.
function active(l: Line): Slot;
begin
  for i: Slot do
    if i < chain[l].count then
      if chain[l].entry[i].phase != P_DONE then
        return i;
      end;
    end;
  end;
  error "no active entry";
end;

function has_active(l: Line): boolean;
begin
  return exists i: Slot do i < chain[l].count & chain[l].entry[i].phase != P_DONE end;
end;

procedure wake(l: Line);
var i: Slot;
begin
  if has_active(l) then
    i := active(l);
    if chain[l].entry[i].phase = P_LINKED then
      chain[l].entry[i].phase := P_PASS;
    end;
  end;
end;

procedure link(l: Line; var e: Entry);
begin
  assert chain[l].count < CHAIN_DEPTH "chain overflow";
  chain[l].entry[chain[l].count] := e;
  chain[l].count := chain[l].count + 1;
  wake(l);
end;

procedure free_pool(l: Line; i: Slot);
begin
  switch chain[l].entry[i].pool
  case POOL_GENERAL:
    used_general := used_general - 1;
  case POOL_INTERNAL:
    used_internal := used_internal - 1;
  case POOL_WRITEBACK:
    used_writeback[chain[l].entry[i].source] := used_writeback[chain[l].entry[i].source] - 1;
  end;
end;

procedure remove_front(l: Line);
begin
  free_pool(l, 0);
  for i: Slot do
    if i < chain[l].count - 1 then
      chain[l].entry[i] := chain[l].entry[i + 1];
    end;
  end;
  chain[l].count := chain[l].count - 1;
  undefine chain[l].entry[chain[l].count];
end;

-- Entries leave the line CAM in chain order once their own write is done.
procedure drop_done(l: Line);
begin
  for k: Slot do
    if chain[l].count > 0 then
      if chain[l].entry[0].phase = P_DONE & !chain[l].entry[0].write_pending then
        remove_front(l);
      end;
    end;
  end;
  wake(l);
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

function snoop_live(h: Host; l: Line): boolean;
begin
  return (exists i: Slot do i < chain[l].count & (chain[l].entry[i].to_send[h] | chain[l].entry[i].wait_rsp[h]) end)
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

function needs_data(k: Kind): boolean;
begin
  return k = K_RD_S | k = K_RD_E | k = K_ATOMIC;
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
  for t: Tag do
    if covers(t, h, l) then
      tags[t].matches := false;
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
  unlinking := false;
  flip.active := true;
  flip.dir := d;
  flip.phase := F_SNAPSHOT;
  for l: Line do
    for i: Slot do
      if i < chain[l].count then
        chain[l].entry[i].snapshot := true;
      end;
    end;
  end;
end;

-- Link a host request, or return false when it has to wait on the page lock.
function try_link(k: Kind; s: Host; l: Line; w: Value; waiter: boolean): boolean;
var e: Entry;
begin
  if page_locked | (LOCK_UNTIL_LINKED & unlinking & !waiter) then
    return false;
  end;
  if (k = K_RD_S | k = K_RD_E) & device_bias then
    start_flip(TO_HOST);
    return false;
  end;
  new_entry(e, k, w, P_LINKED, POOL_GENERAL);
  e.source := s;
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

procedure pop_waiter();
begin
  for i: WIndex do
    if i < waiters.count - 1 then
      waiters.waiter[i] := waiters.waiter[i + 1];
    end;
  end;
  waiters.count := waiters.count - 1;
  undefine waiters.waiter[waiters.count];
end;

procedure unlock_page();
begin
  page_locked := false;
  undefine flip;
  flip.active := false;
  unlinking := waiters.count > 0;
end;

function entries_left(): boolean;
begin
  return exists l: Line do chain[l].count > 0 end;
end;

function drained(): boolean;
begin
  return !entries_left() & waiters.count = 0 & !flip.active & !set_inv.active & !unlinking
       & !pass_reg.busy
       & (forall l: Line do axi_writes[l].count = 0 end)
       & (forall h: Host do !request[h].busy & to_host[h].count = 0 & to_dev[h].count = 0
          & (forall l: Line do !wb_out[h][l] end) end)
       & (forall t: Tag do tags[t].state != T_LIVE end);
end;

-- Writeback handling, decided on arrival.
function wb_disposition(h: Host): WbAction;
var m: HostMsg; l: Line; i: Slot;
begin
  m := to_dev[h].msg[0];
  l := m.line;
  if m.kind = H_WR_EVICT then
    if !((way.valid & way.line = l & way.present[h] & way.exclusive) | snoop_live(h, l))
       | quarantined(h, l) then
      return WB_DISCARD;
    end;
  end;
  if has_active(l) then
    i := active(l);
    if m.kind = H_WR_EVICT
       & (chain[l].entry[i].to_send[h] | chain[l].entry[i].wait_rsp[h]
          | chain[l].entry[i].phase = P_PASS) then
      return WB_MERGE;
    end;
    if m.kind = H_EVICT & EVICT_CMP_AT_ONCE then
      return WB_DISCARD;
    end;
  end;
  return WB_ALLOCATE;
end;

function wb_entry_free(h: Host): boolean;
begin
  if WRITEBACK_RESERVED then
    return used_writeback[h] < WRITEBACK_RESERVE;
  else
    return used_general < GENERAL_ENTRIES;
  end;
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
    undefine axi_writes[l];
    axi_writes[l].count := 0;
    axi_writes[l].untracked := 0;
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
  unlinking := false;
  undefine pass_reg;
  pass_reg.busy := false;
  used_general := 0;
  used_internal := 0;
  for h: Host do
    used_writeback[h] := 0;
  end;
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
    request[h].busy & request[h].in_channel & used_general < GENERAL_ENTRIES
  ==>
  begin
    request[h].in_channel := false;
    used_general := used_general + 1;
    order_push(request[h].line, h);
    if !try_link(request[h].kind, h, request[h].line, request[h].wdata, false) then
      add_waiter(request[h].kind, h, request[h].line, request[h].wdata);
    end;
  end;
end;

-- Waiters are linked one a step after unlock, in allocation order.
rule "link lock waiter"
  unlinking & !page_locked & waiters.count > 0
==>
begin
  if try_link(waiters.waiter[0].kind, waiters.waiter[0].source, waiters.waiter[0].line,
              waiters.waiter[0].wdata, true) then
    pop_waiter();
  end;
  if waiters.count = 0 then
    unlinking := false;
  end;
end;

-- WRITEBACK QUEUE AND SNOOP RESPONSES

ruleset h: Host do

  rule "writeback arrives"
    to_dev[h].count > 0 & to_dev[h].msg[0].kind != H_BIRSP & !dev_full(h)
    & (wb_disposition(h) != WB_ALLOCATE | wb_entry_free(h))
  ==>
  var m: HostMsg; l: Line; e: Entry; i: Slot;
  begin
    m := to_dev[h].msg[0];
    l := m.line;
    switch wb_disposition(h)
    case WB_DISCARD:
      send_cmp(h, D_CMP_WB, l);
    case WB_MERGE:
      i := active(l);
      chain[l].entry[i].merged := true;
      chain[l].entry[i].mdata := m.value;
      chain[l].entry[i].dirty := true;
      send_cmp(h, D_CMP_WB, l);
    case WB_ALLOCATE:
      if WRITEBACK_RESERVED then
        used_writeback[h] := used_writeback[h] + 1;
        if m.kind = H_WR_EVICT then
          new_entry(e, K_WR_EVICT, m.value, P_LINKED, POOL_WRITEBACK);
        else
          new_entry(e, K_EVICT, 0, P_LINKED, POOL_WRITEBACK);
        end;
      else
        used_general := used_general + 1;
        if m.kind = H_WR_EVICT then
          new_entry(e, K_WR_EVICT, m.value, P_LINKED, POOL_GENERAL);
        else
          new_entry(e, K_EVICT, 0, P_LINKED, POOL_GENERAL);
        end;
      end;
      e.source := h;
      link(l, e);
    end;
    host_pop(h);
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

-- The recall is an ordinary chain member of the victim's line and changes
-- the filter only in its own pass. Without the switch the requester takes
-- the way at once and hands the holders to an eviction entry linked after
-- the pass, which is the scheme the switch replaces.
procedure link_recall(v: Line);
var e: Entry;
begin
  new_entry(e, K_VICTIM, 0, P_LINKED, POOL_INTERNAL);
  link(v, e);
end;

procedure link_victim(v: Line; present: array [Host] of boolean);
var e: Entry;
begin
  new_entry(e, K_VICTIM, 0, P_SNOOP, POOL_INTERNAL);
  for g: Host do
    e.to_send[g] := present[g];
  end;
  link(v, e);
end;

ruleset l: Line do

  -- No pass on a device-biased page, and none for a writeback to a set
  -- being emptied.
  rule "pass skipped"
    has_active(l) & chain[l].entry[active(l)].phase = P_PASS
    & ((device_bias & chain[l].entry[active(l)].kind != K_RD_S & chain[l].entry[active(l)].kind != K_RD_E)
       | (set_inv.active & (chain[l].entry[active(l)].kind = K_WR_EVICT | chain[l].entry[active(l)].kind = K_EVICT)))
  ==>
  begin
    chain[l].entry[active(l)].phase := P_SNOOP;
  end;

  rule "pass read and decide"
    has_active(l) & chain[l].entry[active(l)].phase = P_PASS & !pass_reg.busy & !set_inv.active
    & !(device_bias & chain[l].entry[active(l)].kind != K_RD_S & chain[l].entry[active(l)].kind != K_RD_E)
  ==>
  var k: Kind; s: Host; hit: boolean; refused: boolean; next: Way; i: Slot; victim: Line;
  begin
    i := active(l);
    alias head: chain[l].entry[i] do
    k := head.kind;
    refused := false;
    next := way;
    hit := next.valid & next.line = l;
    undefine pass_reg;
    pass_reg.victim := false;

    switch k
    case K_RD_S, K_RD_E:
      s := head.source;
      if !hit & next.valid then
        victim := next.line;
        if RECALL_OWN_PASS then
          -- refused; one recall per victim, started when an internal entry is free
          refused := true;
          if used_internal < INTERNAL_ENTRIES & chain[victim].count < CHAIN_DEPTH
             & !(exists j: Slot do j < chain[victim].count
                                  & chain[victim].entry[j].kind = K_VICTIM end) then
            used_internal := used_internal + 1;
            link_recall(victim);
          end;
        elsif used_internal = INTERNAL_ENTRIES | chain[victim].count = CHAIN_DEPTH then
          refused := true;
        else
          used_internal := used_internal + 1;
          pass_reg.victim := true;
          pass_reg.victim_line := victim;
          for g: Host do
            pass_reg.victim_present[g] := next.present[g];
          end;
          undefine next;
          next.valid := false;
        end;
      end;
      if !refused then
        if !next.valid then
          next.valid := true;
          next.line := l;
          next.exclusive := false;
          for g: Host do next.present[g] := false; end;
        end;
        for g: Host do
          if g != s & next.present[g] & (k = K_RD_E | next.exclusive) then
            head.to_send[g] := true;
            next.present[g] := false;
          end;
        end;
        next.present[s] := true;
        next.exclusive := k = K_RD_E;
      end;
    case K_WR, K_ATOMIC, K_FLIP_INV, K_VICTIM:
      if hit then
        for g: Host do
          head.to_send[g] := next.present[g];
        end;
        undefine next;
        next.valid := false;
      end;
    case K_WR_EVICT, K_EVICT:
      if hit then
        next.present[head.source] := false;
        if !(exists g: Host do next.present[g] end) then
          undefine next;
          next.valid := false;
        end;
      end;
    else
      error "filter pass for an entry that needs none";
    end;

    if refused then
      undefine pass_reg;
      pass_reg.busy := false;
    else
      pass_reg.busy := true;
      pass_reg.line := l;
      pass_reg.next := next;
      head.phase := P_DECIDED;
    end;
    endalias;
  end;

  rule "pass write"
    pass_reg.busy & pass_reg.line = l
  ==>
  var i: Slot;
  begin
    i := active(l);
    assert chain[l].entry[i].phase = P_DECIDED "pass register without its entry";
    way := pass_reg.next;
    if chain[l].entry[i].kind = K_RD_E then
      end_quarantine_match(chain[l].entry[i].source, l);
    end;
    if pass_reg.victim then
      link_victim(pass_reg.victim_line, pass_reg.victim_present);
    end;
    chain[l].entry[i].phase := P_SNOOP;
    undefine pass_reg;
    pass_reg.busy := false;
  end;

  rule "pass finds double-bit error"
    has_active(l) & chain[l].entry[active(l)].phase = P_PASS & faults_left > 0
    & !pass_reg.busy & !set_inv.active
    & !(device_bias & chain[l].entry[active(l)].kind != K_RD_S & chain[l].entry[active(l)].kind != K_RD_E)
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

ruleset t: Tag do
  rule "snoop timeout"
    faults_left > 0 & tags[t].state = T_LIVE & !tags[t].set_inv & !answered(t)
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
-- writebacks still queued are lost, so the serial value falls back to the
-- last write of the line. Every line of the set is orphaned, because a
-- grant still queued ahead of the INV_SET reaches the host after it was
-- dropped from the way. A line with an INV queued ahead is left alone,
-- because that INV still collects the line. One host at most times out, as
-- in the message model.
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
      if !(exists g: Host do way.present[g] end) then
        undefine way;
        way.valid := false;
      end;
    end;
    for l: Line do
      if writeback_queued(h, l) | (holds(h, l) & cache[h][l].state = C_M & !inv_ahead(h, l, t)) then
        if axi_writes[l].count > 0 then
          golden[l] := axi_writes[l].write[axi_writes[l].count - 1].value;
          golden_poison[l] := axi_writes[l].write[axi_writes[l].count - 1].poison;
        else
          golden[l] := mem[l].value;
          golden_poison[l] := mem[l].poison;
        end;
      end;
      if !inv_ahead(h, l, t) then
        orphan[h][l] := true;
      end;
    end;
  end;
end;

-- MEMORY

ruleset l: Line; i: Slot do
  -- A read waits for the write response of a chain predecessor that gave it no line.
  rule "issue memory read"
    i < chain[l].count & chain[l].entry[i].phase = P_SNOOP & needs_data(chain[l].entry[i].kind)
    & chain[l].entry[i].read = R_NONE & !chain[l].entry[i].forwarded & !chain[l].entry[i].merged
    & !(exists j: Slot do j < i & chain[l].entry[j].write_pending end)
  ==>
  begin
    chain[l].entry[i].read := R_ISSUED;
  end;

  -- AXI gives no order between this read and an earlier write.
  rule "memory returns read"
    i < chain[l].count & chain[l].entry[i].phase = P_SNOOP & chain[l].entry[i].read = R_ISSUED
  ==>
  begin
    chain[l].entry[i].read := R_DONE;
    chain[l].entry[i].rdata := mem[l].value;
    chain[l].entry[i].rpoison := mem[l].poison;
  end;
end;

ruleset l: Line do
  rule "memory write lands"
    axi_writes[l].count > 0
  ==>
  var found: boolean;
  begin
    mem[l] := axi_writes[l].write[0];
    for j: 0..MEMORY_WRITES-1 do
      if j < axi_writes[l].count - 1 then
        axi_writes[l].write[j] := axi_writes[l].write[j + 1];
      end;
    end;
    axi_writes[l].count := axi_writes[l].count - 1;
    undefine axi_writes[l].write[axi_writes[l].count];
    if axi_writes[l].untracked > 0 then
      axi_writes[l].untracked := axi_writes[l].untracked - 1;
    else
      found := false;
      for j: Slot do
        if !found & j < chain[l].count then
          if chain[l].entry[j].write_pending then
            chain[l].entry[j].write_pending := false;
            found := true;
          end;
        end;
      end;
      assert found "write response without its entry";
      drop_done(l);
    end;
  end;
end;

-- EXECUTE AND RESPOND

ruleset l: Line; fail: boolean do
  rule "execute"
    has_active(l) & chain[l].entry[active(l)].phase = P_SNOOP
    & !(exists g: Host do chain[l].entry[active(l)].to_send[g] | chain[l].entry[active(l)].wait_rsp[g] end)
    & (!needs_data(chain[l].entry[active(l)].kind) | chain[l].entry[active(l)].merged
       | chain[l].entry[active(l)].forwarded | chain[l].entry[active(l)].read = R_DONE)
    & (!needs_response(chain[l].entry[active(l)].kind) | !dev_full(chain[l].entry[active(l)].source))
    & axi_writes[l].count < MEMORY_WRITES
    & (!fail | chain[l].entry[active(l)].kind = K_ATOMIC)
  ==>
  var i: Slot; slot: Value; known: boolean; poison: boolean; write: boolean; wvalue: Value;
      wpoison: boolean; g: CacheState; s: Host;
  begin
    i := active(l);
    alias head: chain[l].entry[i] do

    known := true;
    if head.merged then
      slot := head.mdata;
      poison := head.poison;
    elsif head.forwarded then
      slot := head.fdata;
      poison := head.poison;
    elsif head.read = R_DONE then
      slot := head.rdata;
      poison := head.poison | head.rpoison;
    else
      known := false;
      poison := head.poison;
    end;

    if needs_data(head.kind) then
      assert poison = golden_poison[l] "device read disagrees with the poison state";
      if !poison then
        assert slot = golden[l] "device read a stale line";
      end;
    end;

    write := head.dirty | head.poison;
    wpoison := poison;
    if known then wvalue := slot; else wvalue := 0; end;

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
      known := true;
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
      known := true;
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
      if wpoison then wvalue := 0; end;
      axi_writes[l].write[axi_writes[l].count].value := wvalue;
      axi_writes[l].write[axi_writes[l].count].poison := wpoison;
      axi_writes[l].count := axi_writes[l].count + 1;
      head.write_pending := true;
    end;

    -- hand the full line to a linked successor
    if i + 1 < chain[l].count & known & !wpoison then
      chain[l].entry[i + 1].forwarded := true;
      chain[l].entry[i + 1].fdata := wvalue;
    end;

    head.phase := P_DONE;
    for h: Host do
      head.to_send[h] := false;
      head.wait_rsp[h] := false;
    end;
    undefine head.merged;
    undefine head.mdata;
    undefine head.dirty;
    undefine head.forwarded;
    undefine head.fdata;
    undefine head.read;
    undefine head.rdata;
    undefine head.rpoison;
    undefine head.wdata;
    undefine head.poison;
    endalias;

    if !CAM_UNTIL_WRITE_DONE & chain[l].entry[i].write_pending then
      assert i = 0 "entry left the CAM out of order";
      axi_writes[l].untracked := axi_writes[l].untracked + 1;
      chain[l].entry[i].write_pending := false;
    end;
    drop_done(l);
  end;
end;

-- BIAS FLIPS

rule "hot page flips to device bias"
  !device_bias & !page_locked & !unlinking & flips_left > 0
==>
begin
  flips_left := flips_left - 1;
  start_flip(TO_DEVICE);
end;

rule "flip snapshot drained"
  flip.active & flip.phase = F_SNAPSHOT & !pass_reg.busy
  & !(exists l: Line do exists i: Slot do i < chain[l].count & chain[l].entry[i].snapshot end end)
  & (flip.dir = TO_HOST | used_internal < INTERNAL_ENTRIES)
==>
var e: Entry;
begin
  if flip.dir = TO_DEVICE then
    for l: Line do
      if way.valid & way.line = l then
        new_entry(e, K_FLIP_INV, 0, P_LINKED, POOL_INTERNAL);
        used_internal := used_internal + 1;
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
  set_inv.active & set_inv.phase = S_DRAIN & !pass_reg.busy
  & !(exists l: Line do exists i: Slot do i < chain[l].count
       & (chain[l].entry[i].phase = P_DECIDED | chain[l].entry[i].phase = P_SNOOP) end end)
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
    (chain[l].count = 0 & axi_writes[l].count = 0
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
