-- Same-line ordering, message level

const
  NUM_ENTRIES: 4;
  HOST_ENTRIES: 3;
  NUM_PORTS: 2;
  PORT_REQUESTS: 2;
  MAX_VER: 4;
  PIPE_DEPTH: 3;
  TRANSIENTS: 1;
  EVICTIONS: 2;
  SCRUBS: 1;

type
  EntryId: scalarset(NUM_ENTRIES);
  Rank: 0..NUM_ENTRIES - 1;
  Count: 0..NUM_ENTRIES;
  PortId: 0..NUM_PORTS - 1;
  ReqCount: 0..PORT_REQUESTS;
  RespId: 0..PORT_REQUESTS - 1;
  Ver: 0..MAX_VER;
  PipeId: 0..PIPE_DEPTH - 1;
  PipeCount: 0..PIPE_DEPTH;
  PinCount: 0..NUM_ENTRIES + PIPE_DEPTH;

  Kind: enum {K_READ, K_FULL, K_PARTIAL, K_SCRUB, K_MIGRATE, K_FILL, K_WRITEBACK};
  Prof: enum {P_OLD, P_NEW};
  Phase: enum {PH_READ, PH_READ_OUT, PH_WRITE};
  TokKind: enum {T_READ, T_FILL, T_WRITE};
  CacheState: enum {C_INVALID, C_FILL_WAIT, C_FILLING, C_VALID, C_VICTIM};
  Outcome: enum {O_GOOD, O_UE, O_REPLAY};

  Slot: record
    junk: boolean;
    ver: Ver;
    pois: boolean;
  end;

  Column: record
    slot: array[Prof] of Slot;
    other_pois: boolean;
    pois: boolean;
  end;

  Entry: record
    valid: boolean;
    age: Rank;
    kind: Kind;
    port: PortId;
    waits: boolean;
    dep: EntryId;
    ver: Ver;
    rprof: Prof;
    wprof: Prof;
    phase: Phase;
    tries: 0..2;
    pois: boolean;
  end;

  Token: record
    kind: TokKind;
    entry: EntryId;
    ver: Ver;
    lay: Prof;
    pois: boolean;
    transient: boolean;
    col: Column;
    wprof: Prof;
  end;

  Response: record
    valid: boolean;
    is_b: boolean;
    ver: Ver;
    slverr: boolean;
    minver: Ver;
  end;

  Port: record
    left: ReqCount;
    req_valid: boolean;
    req_kind: Kind;
    req_minver: Ver;
    resp: array[RespId] of Response;
    writes_out: ReqCount;
    reads_out: ReqCount;
  end;

var
  q: array[EntryId] of Entry;
  num_valid: Count;
  pipe: array[PipeId] of Token;
  pipe_len: PipeCount;
  port: array[PortId] of Port;

  dram_ver: Ver;
  dram_lay: Prof;
  dram_pois: boolean;
  col: Column;

  cache_state: CacheState;
  cache: Column;
  cache_dirty: boolean;
  cache_wb_queued: boolean;
  pins: PinCount;
  fill_req: boolean;
  wb_req: boolean;

  mig_enq: boolean;
  mig_switched: boolean;
  mig_returned: boolean;

  wcount: Ver;
  bmax: Ver;
  truth: array[Ver] of boolean;
  transients: 0..TRANSIENTS;
  evictions: 0..EVICTIONS;
  scrubs: 0..SCRUBS;

-- Classify entries

function is_host(k: Kind): boolean;
begin
  return k = K_READ | k = K_FULL | k = K_PARTIAL;
end;

function is_maint(k: Kind): boolean;
begin
  return k = K_SCRUB | k = K_MIGRATE;
end;

function is_cc(k: Kind): boolean;
begin
  return k = K_FILL | k = K_WRITEBACK;
end;

function on_check(k: Kind): boolean;
begin
  return is_cc(k);
end;

function count_class(host: boolean; maint: boolean; cc: boolean): Count;
var n: Count;
begin
  n := 0;
  for e: EntryId do
    if q[e].valid & ((host & is_host(q[e].kind)) | (maint & is_maint(q[e].kind)) |
                     (cc & is_cc(q[e].kind))) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Find the youngest valid entry of the same line

function has_same(check: boolean): boolean;
begin
  for e: EntryId do
    if q[e].valid & on_check(q[e].kind) = check then
      return true;
    end;
  end;
  return false;
end;

function youngest_same(check: boolean): EntryId;
var best: EntryId;
var found: boolean;
begin
  found := false;
  for e: EntryId do
    if q[e].valid & on_check(q[e].kind) = check then
      if !found | q[e].age > q[best].age then
        best := e;
        found := true;
      end;
    end;
  end;
  return best;
end;

function old_bound(e: EntryId): boolean;
begin
  if !q[e].valid | on_check(q[e].kind) then
    return false;
  end;
  if q[e].kind = K_FULL then
    return q[e].wprof = P_OLD;
  end;
  return q[e].rprof = P_OLD;
end;

function old_bound_left(): boolean;
begin
  for e: EntryId do
    if old_bound(e) then
      return true;
    end;
  end;
  return false;
end;

-- Queue bookkeeping

procedure alloc(e: EntryId; k: Kind);
begin
  undefine q[e];
  q[e].waits := has_same(on_check(k));
  if q[e].waits then
    q[e].dep := youngest_same(on_check(k));
  end;
  q[e].valid := true;
  q[e].age := num_valid;
  q[e].kind := k;
  q[e].tries := 0;
  num_valid := num_valid + 1;
end;

-- Complete an entry and clear the dependence of its successor
procedure complete(e: EntryId);
begin
  for f: EntryId do
    if q[f].valid & q[f].age > q[e].age then
      q[f].age := q[f].age - 1;
    end;
    if q[f].valid & q[f].waits then
      if q[f].dep = e then
        q[f].waits := false;
        undefine q[f].dep;
      end;
    end;
  end;
  undefine q[e];
  q[e].valid := false;
  num_valid := num_valid - 1;
end;

-- Check-column cache lookup at enqueue
procedure pin();
begin
  switch cache_state
  case C_INVALID:
    cache_state := C_FILL_WAIT;
    fill_req := true;
    cache_dirty := false;
    undefine cache;
  case C_VICTIM:
    cache_state := C_VALID;
  else
  end;
  pins := pins + 1;
end;

procedure unpin();
begin
  assert pins > 0 "unpin without a pin";
  pins := pins - 1;
end;

procedure respond(p: PortId; b: boolean; v: Ver; slverr: boolean; minver: Ver);
var done: boolean;
begin
  done := false;
  for i: RespId do
    if !done & !port[p].resp[i].valid then
      port[p].resp[i].valid := true;
      port[p].resp[i].is_b := b;
      port[p].resp[i].ver := v;
      port[p].resp[i].slverr := slverr;
      port[p].resp[i].minver := minver;
      done := true;
    end;
  end;
  assert done "response channel overflow";
end;

procedure push(t: Token);
begin
  assert pipe_len < PIPE_DEPTH "column pipe overflow";
  pipe[pipe_len] := t;
  pipe_len := pipe_len + 1;
end;

-- Check a write of the data line against the version history
procedure dram_write(v: Ver; lay: Prof; pois: boolean; rewrite: boolean);
begin
  if rewrite then
    assert v = dram_ver "rewrite of a stale version";
  else
    assert v = dram_ver + 1 "writes reach DRAM out of order";
  end;
  assert pois = truth[v] "stored poison disagrees with the write history";
  dram_ver := v;
  dram_lay := lay;
  dram_pois := pois;
end;

-- Decode a data read at the depth point
function decode(e: EntryId; t: Token): Outcome;
var s: Slot;
begin
  if cache_state != C_VALID then
    error "check column not present at the depth point";
  end;
  if q[e].rprof = P_OLD & mig_returned then
    error "old slot read after it was returned";
  end;
  assert t.lay = q[e].rprof "data decoded under the wrong profile";
  s := cache.slot[q[e].rprof];
  if !s.pois then
    assert !s.junk "data decoded against an unwritten slot";
    assert s.ver = t.ver "data decoded against check bits of another version";
  end;
  if t.transient | t.pois | s.pois then
    return O_UE;
  end;
  return O_GOOD;
end;

-- Start with the line or its check column stored poisoned
ruleset data_bad: boolean; column_bad: boolean do
  startstate "initial"
  begin
  for e: EntryId do
    undefine q[e];
    q[e].valid := false;
  end;
  num_valid := 0;
  undefine pipe;
  pipe_len := 0;
  for p: PortId do
    undefine port[p];
    port[p].left := PORT_REQUESTS;
    port[p].req_valid := false;
    for i: RespId do
      port[p].resp[i].valid := false;
    end;
    port[p].writes_out := 0;
    port[p].reads_out := 0;
  end;
  dram_ver := 0;
  dram_lay := P_OLD;
  dram_pois := data_bad;
  col.pois := column_bad;
  col.other_pois := false;
  col.slot[P_OLD].junk := false;
  col.slot[P_OLD].ver := 0;
  col.slot[P_OLD].pois := data_bad;
  col.slot[P_NEW].junk := true;
  col.slot[P_NEW].ver := 0;
  col.slot[P_NEW].pois := false;
  cache_state := C_INVALID;
  undefine cache;
  cache_dirty := false;
  cache_wb_queued := false;
  pins := 0;
  fill_req := false;
  wb_req := false;
  mig_enq := false;
  mig_switched := false;
  mig_returned := false;
  wcount := 0;
  bmax := 0;
  undefine truth;
  truth[0] := data_bad | column_bad;
  transients := TRANSIENTS;
  evictions := EVICTIONS;
  scrubs := SCRUBS;
  end;
end;

-- Issue a host request at a port
ruleset p: PortId; k: Kind do
  rule "port request"
    is_host(k) & port[p].left > 0 & !port[p].req_valid
  ==>
  begin
    port[p].left := port[p].left - 1;
    port[p].req_valid := true;
    port[p].req_kind := k;
    if k = K_READ then
      port[p].req_minver := bmax;
      port[p].reads_out := port[p].reads_out + 1;
    else
      port[p].writes_out := port[p].writes_out + 1;
    end;
  end;
end;

-- Accept a host request into the queue
ruleset p: PortId; e: EntryId do
  rule "enqueue host"
    port[p].req_valid & !q[e].valid & count_class(true, true, false) < HOST_ENTRIES
  ==>
  var y: EntryId;
  var k: Kind;
  begin
    k := port[p].req_kind;
    if k = K_READ & has_same(false) & q[youngest_same(false)].kind = K_FULL then
      y := youngest_same(false);
      respond(p, false, q[y].ver, false, port[p].req_minver);
    else
      alloc(e, k);
      q[e].port := p;
      q[e].phase := (k = K_FULL) ? PH_WRITE : PH_READ;
      q[e].rprof := mig_enq ? P_NEW : P_OLD;
      q[e].wprof := q[e].rprof;
      if k = K_READ then
        q[e].ver := port[p].req_minver;
      else
        wcount := wcount + 1;
        q[e].ver := wcount;
        truth[wcount] := (k = K_FULL) ? false : truth[wcount - 1];
        if k = K_FULL then q[e].pois := false; end;
        respond(p, true, wcount, false, 0);
      end;
      if k = K_READ then undefine q[e].wprof; end;
      if k = K_FULL then undefine q[e].rprof; end;
      pin();
    end;
    port[p].req_valid := false;
    undefine port[p].req_kind;
    undefine port[p].req_minver;
  end;
end;

-- Enqueue maintenance work
ruleset e: EntryId do
  rule "enqueue scrub"
    scrubs > 0 & !q[e].valid & count_class(false, true, false) = 0 &
    count_class(true, true, false) < HOST_ENTRIES
  ==>
  begin
    scrubs := scrubs - 1;
    alloc(e, K_SCRUB);
    q[e].phase := PH_READ;
    q[e].rprof := mig_enq ? P_NEW : P_OLD;
    q[e].wprof := q[e].rprof;
    pin();
  end;

  rule "enqueue migration"
    !mig_enq & !q[e].valid & count_class(false, true, false) = 0 &
    count_class(true, true, false) < HOST_ENTRIES
  ==>
  begin
    alloc(e, K_MIGRATE);
    q[e].phase := PH_READ;
    q[e].rprof := P_OLD;
    q[e].wprof := P_NEW;
    mig_enq := true;
    pin();
  end;

  rule "enqueue fill"
    fill_req & !q[e].valid & count_class(false, false, true) = 0
  ==>
  begin
    alloc(e, K_FILL);
    q[e].phase := PH_READ;
    fill_req := false;
  end;

  rule "enqueue writeback"
    wb_req & !q[e].valid & count_class(false, false, true) = 0
  ==>
  begin
    alloc(e, K_WRITEBACK);
    q[e].phase := PH_WRITE;
    wb_req := false;
  end;
end;

-- Switch the region table and return the old slot
rule "switch region table"
  mig_enq & !mig_switched
==>
begin
  mig_switched := true;
end;

rule "return old slot"
  mig_switched & !mig_returned & !old_bound_left()
==>
begin
  mig_returned := true;
end;

-- Evict the unpinned check column for another column
rule "evict"
  evictions > 0 & cache_state = C_VALID & pins = 0
==>
begin
  evictions := evictions - 1;
  if cache_dirty then
    cache_state := C_VICTIM;
    if !cache_wb_queued then
      wb_req := true;
      cache_wb_queued := true;
    end;
  else
    cache_state := C_INVALID;
    undefine cache;
  end;
end;

-- Issue a read column command
ruleset e: EntryId; transient: boolean do
  rule "issue read"
    q[e].valid & !q[e].waits & q[e].phase = PH_READ & pipe_len < PIPE_DEPTH &
    (!transient | transients > 0) &
    (q[e].kind = K_FILL -> cache_state = C_FILL_WAIT) &
    (q[e].kind != K_FILL -> (cache_state = C_FILLING | cache_state = C_VALID))
  ==>
  var t: Token;
  begin
    undefine t;
    t.entry := e;
    t.transient := transient;
    if transient then transients := transients - 1; end;
    if q[e].kind = K_FILL then
      t.kind := T_FILL;
      t.col := col;
      cache_state := C_FILLING;
    else
      t.kind := T_READ;
      t.ver := dram_ver;
      t.lay := dram_lay;
      t.pois := dram_pois;
    end;
    q[e].phase := PH_READ_OUT;
    push(t);
  end;
end;

-- Issue a write column command
ruleset e: EntryId do
  rule "issue write"
    q[e].valid & !q[e].waits & q[e].phase = PH_WRITE & pipe_len < PIPE_DEPTH &
    (q[e].kind != K_WRITEBACK -> cache_state = C_VALID)
  ==>
  var t: Token;
  begin
    if q[e].kind = K_WRITEBACK then
      switch cache_state
      case C_VICTIM:
        col := cache;
        cache_state := C_INVALID;
        cache_dirty := false;
        undefine cache;
      else
        error "writeback issued for a line that is no longer a victim";
      end;
      cache_wb_queued := false;
    else
      if q[e].wprof = P_OLD & mig_returned then
        error "old slot written after it was returned";
      end;
      dram_write(q[e].ver, q[e].wprof, q[e].pois, q[e].kind = K_SCRUB | q[e].kind = K_MIGRATE);
      undefine t;
      t.kind := T_WRITE;
      t.ver := q[e].ver;
      t.pois := q[e].pois;
      t.wprof := q[e].wprof;
      push(t);
    end;
    complete(e);
  end;
end;

-- Handle the oldest column command at read-latency depth
ruleset corrected: boolean do
  rule "depth point"
    pipe_len > 0
  ==>
  var t: Token;
  var e: EntryId;
  var o: Outcome;
  begin
    t := pipe[0];
    for i: PipeId do
      if i + 1 < pipe_len then
        pipe[i] := pipe[i + 1];
      end;
    end;
    pipe_len := pipe_len - 1;
    undefine pipe[pipe_len];

    switch t.kind
    case T_WRITE:
      if cache_state != C_VALID then
        error "slot write to a check column that is not held";
      end;
      cache.slot[t.wprof].junk := false;
      cache.slot[t.wprof].ver := t.ver;
      cache.slot[t.wprof].pois := t.pois;
      cache_dirty := true;
      unpin();

    case T_FILL:
      e := t.entry;
      if !q[e].valid | q[e].kind != K_FILL | q[e].phase != PH_READ_OUT | cache_state != C_FILLING then
        error "fill data that no fill is waiting for";
      end;
      if t.transient | t.col.pois then
        cache := t.col;
        cache.pois := true;
        cache.other_pois := true;
        for s: Prof do
          cache.slot[s].pois := true;
        end;
      else
        cache := t.col;
      end;
      cache_state := C_VALID;
      cache_dirty := false;
      complete(e);

    case T_READ:
      e := t.entry;
      if !q[e].valid | q[e].kind = K_FULL | on_check(q[e].kind) | q[e].phase != PH_READ_OUT then
        error "read data that no entry is waiting for";
      end;
      o := decode(e, t);
      if o = O_UE & q[e].tries = 0 & q[e].kind != K_SCRUB then
        q[e].tries := 1;
        q[e].phase := PH_READ;
      else
        switch q[e].kind
        case K_READ:
          respond(q[e].port, false, t.ver, o = O_UE, q[e].ver);
          complete(e);
          unpin();
        case K_PARTIAL:
          assert t.ver + 1 = q[e].ver "partial write merged onto a stale version";
          q[e].pois := o = O_UE;
          q[e].phase := PH_WRITE;
        case K_MIGRATE:
          q[e].ver := t.ver;
          q[e].pois := o = O_UE;
          q[e].phase := PH_WRITE;
        case K_SCRUB:
          if o = O_GOOD & corrected then
            q[e].ver := t.ver;
            q[e].pois := false;
            q[e].phase := PH_WRITE;
          else
            complete(e);
            unpin();
          end;
        end;
      end;
    end;
  end;
end;

-- Take responses at the ports
ruleset p: PortId; i: RespId do
  rule "port takes response"
    port[p].resp[i].valid
  ==>
  begin
    alias r: port[p].resp[i] do
      if r.is_b then
        if port[p].writes_out = 0 then
          error "B with no write outstanding";
        end;
        port[p].writes_out := port[p].writes_out - 1;
        if r.ver > bmax then
          bmax := r.ver;
        end;
      else
        if port[p].reads_out = 0 then
          error "R with no read outstanding";
        end;
        port[p].reads_out := port[p].reads_out - 1;
        assert r.ver >= r.minver "read returned data older than an acknowledged write";
        assert r.ver <= wcount "read returned a version never written";
        assert r.slverr = truth[r.ver] "read outcome disagrees with the write history";
      end;
      undefine r;
      r.valid := false;
    end;
  end;
end;

function users(): PinCount;
var n: PinCount;
begin
  n := 0;
  for e: EntryId do
    if q[e].valid & !on_check(q[e].kind) then
      n := n + 1;
    end;
  end;
  for i: PipeId do
    if i < pipe_len then
      if pipe[i].kind = T_WRITE then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function quiet(): boolean;
begin
  for p: PortId do
    if port[p].left > 0 | port[p].req_valid | port[p].writes_out > 0 | port[p].reads_out > 0 then
      return false;
    end;
  end;
  return num_valid = 0 & pipe_len = 0 & !fill_req & !wb_req;
end;

rule "idle"
  quiet()
==>
begin
end;

invariant "pins match users"
  pins = users();

invariant "no eviction while pinned"
  pins > 0 -> cache_state != C_VICTIM & cache_state != C_INVALID;

liveness "every request completes"
  quiet();
