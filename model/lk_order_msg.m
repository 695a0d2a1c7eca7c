-- Same-line ordering, message level

const
  NUM_ENTRIES: 4;
  HOST_ENTRIES: 3;
  NUM_PORTS: 2;
  HOST_REQUESTS: 3;
  MAX_VER: 3;
  PIPE_DEPTH: 2;
  TRANSIENTS: 1;
  EVICTIONS: 2;
  SCRUBS: 1;

type
  EntryId: 0..NUM_ENTRIES - 1;
  Count: 0..NUM_ENTRIES;
  PortId: scalarset(NUM_PORTS);
  Ver: 0..MAX_VER;
  PipeId: 0..PIPE_DEPTH - 1;
  PipeCount: 0..PIPE_DEPTH;
  PinCount: 0..NUM_ENTRIES + PIPE_DEPTH;

  Kind: enum {K_READ, K_FULL, K_PARTIAL, K_SCRUB, K_MIGRATE, K_FILL, K_WRITEBACK};
  HostKind: enum {H_READ, H_FULL, H_PARTIAL};
  Start: enum {CLEAN, DATA_POISONED, COLUMN_POISONED};
  Prof: enum {P_OLD, P_NEW};
  Phase: enum {PH_READ, PH_READ_OUT, PH_WRITE};
  TokenKind: enum {T_READ, T_FILL, T_WRITE};
  LineState: enum {C_INVALID, C_FILL_WAIT, C_FILLING, C_VALID, C_VICTIM};
  Outcome: enum {O_GOOD, O_UE, O_REPLAY};

  Slot: record
    junk: boolean;
    ver: Ver;
    pois: boolean;
  end;

  Column: record
    slot: array[Prof] of Slot;
    other_pois: boolean;
  end;

  -- Entries sit in age order, oldest at 0
  Entry: record
    kind: Kind;
    port: PortId;
    waits: boolean;
    ver: Ver;
    rprof: Prof;
    wprof: Prof;
    phase: Phase;
    tries: 0..1;
    replays: 0..1;
    pois: boolean;
  end;

  Token: record
    kind: TokenKind;
    entry: EntryId;
    ver: Ver;
    lay: Prof;
    pois: boolean;
    transient: boolean;
    wprof: Prof;
  end;

var
  q: array[EntryId] of Entry;
  num_valid: Count;
  num_front: Count;
  num_cc: Count;
  pipe: array[PipeId] of Token;
  pipe_len: PipeCount;
  reads_out: array[PortId] of 0..HOST_REQUESTS;

  dram_ver: Ver;
  dram_lay: Prof;
  dram_pois: boolean;
  col: Column;
  col_pois: boolean;

  line_state: LineState;
  cache: Column;
  dirty: boolean;
  wb_queued: boolean;
  pins: PinCount;
  fill_req: boolean;
  wb_req: boolean;

  mig_enq: boolean;
  mig_switched: boolean;
  mig_returned: boolean;

  wcount: Ver;
  truth: array[Ver] of boolean;
  host_left: 0..HOST_REQUESTS;
  transients: 0..TRANSIENTS;
  evictions: 0..EVICTIONS;
  scrubs: 0..SCRUBS;

-- Classify entries

function on_check(k: Kind): boolean;
begin
  return k = K_FILL | k = K_WRITEBACK;
end;

-- Count the entries a class holds
procedure count(k: Kind; delta: -1..1);
begin
  if on_check(k) then
    num_cc := num_cc + delta;
  else
    num_front := num_front + delta;
  end;
end;

-- Find the youngest entry of one line, or num_valid for none

function youngest_same(check: boolean): Count;
var y: Count;
begin
  y := num_valid;
  for e: EntryId do
    if e < num_valid then
      if on_check(q[e].kind) = check then
        y := e;
      end;
    end;
  end;
  return y;
end;

function old_bound_left(): boolean;
begin
  for e: EntryId do
    if e < num_valid then
      if !on_check(q[e].kind) then
        if (q[e].kind != K_FULL & q[e].rprof = P_OLD) | (q[e].kind = K_FULL & q[e].wprof = P_OLD) then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function users(): PinCount;
var n: PinCount;
begin
  n := 0;
  for e: EntryId do
    if e < num_valid then
      if !on_check(q[e].kind) then
        n := n + 1;
      end;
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

-- Queue bookkeeping

function alloc(k: Kind): EntryId;
var e: EntryId;
begin
  e := num_valid;
  undefine q[e];
  q[e].kind := k;
  q[e].waits := youngest_same(on_check(k)) < num_valid;
  q[e].tries := 0;
  q[e].replays := 0;
  num_valid := num_valid + 1;
  count(k, 1);
  return e;
end;

-- Complete an entry, release its successor and close the gap
procedure complete(e: EntryId);
var released: boolean;
begin
  count(q[e].kind, -1);
  released := false;
  for f: EntryId do
    if f > e & f < num_valid & !released then
      if on_check(q[f].kind) = on_check(q[e].kind) then
        assert q[f].waits "successor was not waiting";
        q[f].waits := false;
        released := true;
      end;
    end;
  end;
  for i: PipeId do
    if i < pipe_len & pipe[i].kind != T_WRITE then
      if pipe[i].entry = e then
        error "entry completed with read data outstanding";
      elsif pipe[i].entry > e then
        pipe[i].entry := pipe[i].entry - 1;
      end;
    end;
  end;
  for f: EntryId do
    if f >= e & f + 1 < num_valid then
      q[f] := q[f + 1];
    end;
  end;
  num_valid := num_valid - 1;
  undefine q[num_valid];
end;

-- Look up the check column at enqueue and pin it
procedure pin();
begin
  switch line_state
  case C_INVALID:
    line_state := C_FILL_WAIT;
    fill_req := true;
    dirty := false;
  case C_VICTIM:
    line_state := C_VALID;
  else
  end;
  pins := pins + 1;
end;

procedure unpin();
begin
  assert pins > 0 "unpin without a pin";
  pins := pins - 1;
end;

-- Return read data to a port and check it against the write history
procedure respond(p: PortId; v: Ver; slverr: boolean; minver: Ver);
begin
  if reads_out[p] = 0 then
    error "R with no read outstanding";
  end;
  reads_out[p] := reads_out[p] - 1;
  assert v >= minver "read returned data older than an acknowledged write";
  assert v <= wcount "read returned a version never written";
  assert slverr = truth[v] "read outcome disagrees with the write history";
end;

procedure push(t: Token);
begin
  assert pipe_len < PIPE_DEPTH "column pipe overflow";
  pipe[pipe_len] := t;
  pipe_len := pipe_len + 1;
end;

-- Write the data line and check it against the version history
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
  -- Replay without using the retry when the fill ahead was repeated
  if line_state != C_VALID then
    return O_REPLAY;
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

function scrub_at_head(): boolean;
begin
  if pipe[0].kind = T_READ then
    return q[pipe[0].entry].kind = K_SCRUB;
  end;
  return false;
end;

-- Rank the remaining work, which every rule must reduce
function work(e: EntryId): 0..15;
var w: 0..15;
var left: 0..3;
begin
  w := 1;
  if q[e].kind != K_READ & q[e].kind != K_FILL then
    w := w + 2;
  end;
  if q[e].phase != PH_WRITE then
    left := 1 - q[e].tries;
    if q[e].kind != K_FILL then
      left := left + 1 - q[e].replays;
    end;
    if q[e].phase = PH_READ then
      left := left + 1;
    else
      w := w + 1;
    end;
    w := w + 3 * left;
  end;
  return w;
end;

function potential(): 0..1000;
var n: 0..1000;
begin
  n := 30 * (host_left + scrubs) + 20 * evictions + pipe_len;
  if !mig_enq then n := n + 30; end;
  if !mig_switched then n := n + 2; end;
  if !mig_returned then n := n + 1; end;
  if fill_req then n := n + 10; end;
  if wb_req then n := n + 10; end;
  for e: EntryId do
    if e < num_valid then
      n := n + work(e);
    end;
  end;
  return n;
end;

procedure progress(before: 0..1000);
begin
  assert potential() < before "a rule made no progress";
end;

-- Start clean or with the line or its check column stored poisoned
ruleset start: Start do
  startstate "initial"
  var data_bad: boolean;
  var column_bad: boolean;
  begin
    data_bad := start = DATA_POISONED;
    column_bad := start = COLUMN_POISONED;
    undefine q;
    num_valid := 0;
    num_front := 0;
      num_cc := 0;
    undefine pipe;
    pipe_len := 0;
    for p: PortId do
      reads_out[p] := 0;
    end;
    dram_ver := 0;
    dram_lay := P_OLD;
    dram_pois := data_bad;
    col_pois := column_bad;
    col.other_pois := false;
    col.slot[P_OLD].junk := false;
    col.slot[P_OLD].ver := 0;
    col.slot[P_OLD].pois := data_bad;
    col.slot[P_NEW].junk := true;
    col.slot[P_NEW].ver := 0;
    col.slot[P_NEW].pois := false;
    line_state := C_INVALID;
    undefine cache;
    dirty := false;
    wb_queued := false;
    pins := 0;
    fill_req := false;
    wb_req := false;
    mig_enq := false;
    mig_switched := false;
    mig_returned := false;
    wcount := 0;
    undefine truth;
    truth[0] := data_bad | column_bad;
    host_left := HOST_REQUESTS;
    transients := TRANSIENTS;
    evictions := EVICTIONS;
    scrubs := SCRUBS;
  end;
end;

-- Issue and accept a host request, with B returned at acceptance
ruleset p: PortId; h: HostKind do
  rule "host request"
    host_left > 0 & num_valid < NUM_ENTRIES & num_front < HOST_ENTRIES
  ==>
  var p0: 0..1000;
  var k: Kind;
  var y: Count;
  var e: EntryId;
  var minver: Ver;
  begin
    p0 := potential();
    k := (h = H_READ) ? K_READ : ((h = H_FULL) ? K_FULL : K_PARTIAL);
    host_left := host_left - 1;
    minver := wcount;
    y := youngest_same(false);
    if k = K_READ then
      reads_out[p] := reads_out[p] + 1;
    end;
    if k = K_READ & y < num_valid & q[y].kind = K_FULL then
      respond(p, q[y].ver, false, minver);
    else
      e := alloc(k);
      q[e].port := p;
      q[e].phase := (k = K_FULL) ? PH_WRITE : PH_READ;
      if k != K_FULL then
        q[e].rprof := mig_enq ? P_NEW : P_OLD;
      end;
      if k = K_READ then
        q[e].ver := minver;
      else
        q[e].wprof := mig_enq ? P_NEW : P_OLD;
        wcount := wcount + 1;
        q[e].ver := wcount;
        truth[wcount] := (k = K_FULL) ? false : truth[wcount - 1];
        if k = K_FULL then
          q[e].pois := false;
        end;
      end;
      pin();
    end;
    progress(p0);
  end;
end;

-- Enqueue maintenance and check-column work

rule "enqueue scrub"
  scrubs > 0 & num_valid < NUM_ENTRIES & num_front < HOST_ENTRIES
==>
var p0: 0..1000;
var e: EntryId;
begin
  p0 := potential();
  scrubs := scrubs - 1;
  e := alloc(K_SCRUB);
  q[e].phase := PH_READ;
  q[e].rprof := mig_enq ? P_NEW : P_OLD;
  q[e].wprof := q[e].rprof;
  pin();
  progress(p0);
end;

rule "enqueue migration"
  !mig_enq & num_valid < NUM_ENTRIES & num_front < HOST_ENTRIES
==>
var p0: 0..1000;
var e: EntryId;
begin
  p0 := potential();
  e := alloc(K_MIGRATE);
  q[e].phase := PH_READ;
  q[e].rprof := P_OLD;
  q[e].wprof := P_NEW;
  mig_enq := true;
  pin();
  progress(p0);
end;

rule "enqueue fill"
  fill_req & num_valid < NUM_ENTRIES & num_cc = 0
==>
var p0: 0..1000;
var e: EntryId;
begin
  p0 := potential();
  e := alloc(K_FILL);
  q[e].phase := PH_READ;
  fill_req := false;
  progress(p0);
end;

rule "enqueue writeback"
  wb_req & num_valid < NUM_ENTRIES & num_cc = 0
==>
var p0: 0..1000;
var e: EntryId;
begin
  p0 := potential();
  e := alloc(K_WRITEBACK);
  q[e].phase := PH_WRITE;
  wb_req := false;
  progress(p0);
end;

-- Switch the region table and return the old slot

rule "switch region table"
  mig_enq & !mig_switched
==>
var p0: 0..1000;
begin
  p0 := potential();
  mig_switched := true;
  progress(p0);
end;

rule "return old slot"
  mig_switched & !mig_returned & !old_bound_left()
==>
var p0: 0..1000;
begin
  p0 := potential();
  mig_returned := true;
  progress(p0);
end;

-- Evict the unpinned check column for another column
rule "evict"
  evictions > 0 & line_state = C_VALID & pins = 0
==>
var p0: 0..1000;
begin
  p0 := potential();
  evictions := evictions - 1;
  if dirty then
    line_state := C_VICTIM;
    if !wb_queued then
      wb_req := true;
      wb_queued := true;
    end;
  else
    line_state := C_INVALID;
    undefine cache;
  end;
  progress(p0);
end;

-- Issue a read column command
ruleset e: EntryId; transient: boolean do
  rule "issue read"
    e < num_valid & pipe_len < PIPE_DEPTH & (!transient | transients > 0) &
    !q[e].waits & q[e].phase = PH_READ &
    ((q[e].kind = K_FILL & line_state = C_FILL_WAIT) |
     (q[e].kind != K_FILL & (line_state = C_FILLING | line_state = C_VALID)))
  ==>
  var p0: 0..1000;
  var t: Token;
  begin
    p0 := potential();
    undefine t;
    t.entry := e;
    t.transient := transient;
    if transient then
      transients := transients - 1;
    end;
    if q[e].kind = K_FILL then
      t.kind := T_FILL;
      line_state := C_FILLING;
    else
      t.kind := T_READ;
      t.ver := dram_ver;
      t.lay := dram_lay;
      t.pois := dram_pois;
    end;
    q[e].phase := PH_READ_OUT;
    push(t);
    progress(p0);
  end;
end;

-- Issue a write column command, which completes the entry
ruleset e: EntryId do
  rule "issue write"
    e < num_valid & pipe_len < PIPE_DEPTH &
    !q[e].waits & q[e].phase = PH_WRITE & (q[e].kind = K_WRITEBACK | line_state = C_VALID)
  ==>
  var p0: 0..1000;
  var t: Token;
  begin
    p0 := potential();
    -- Store poisoned slots inverted under good column check bits
    if q[e].kind = K_WRITEBACK then
      switch line_state
      case C_VICTIM:
        col := cache;
        col_pois := false;
        line_state := C_INVALID;
        dirty := false;
        undefine cache;
      -- Keep a reclaimed line valid and dirty
      case C_VALID:
        col := cache;
        col_pois := false;
      else
        error "writeback of a line that was neither victim nor reclaimed";
      end;
      wb_queued := false;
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
    progress(p0);
  end;
end;

-- Handle the oldest column command at read-latency depth
ruleset corrected: boolean do
  rule "depth point"
    pipe_len > 0 & (corrected -> scrub_at_head())
  ==>
  var p0: 0..1000;
  var t: Token;
  var e: EntryId;
  var o: Outcome;
  begin
    p0 := potential();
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
      if line_state != C_VALID then
        error "slot write to a check column that is not held";
      end;
      cache.slot[t.wprof].junk := false;
      cache.slot[t.wprof].ver := t.ver;
      cache.slot[t.wprof].pois := t.pois;
      dirty := true;
      unpin();

    case T_FILL:
      e := t.entry;
      if e >= num_valid | q[e].kind != K_FILL | q[e].phase != PH_READ_OUT |
         line_state != C_FILLING then
        error "fill data that no fill is waiting for";
      end;
      -- Repeat an uncorrectable fill once before holding it poisoned
      if (t.transient | col_pois) & q[e].tries = 0 then
        q[e].tries := 1;
        q[e].phase := PH_READ;
        line_state := C_FILL_WAIT;
      else
        cache := col;
        if t.transient | col_pois then
          cache.other_pois := true;
          for s: Prof do
            cache.slot[s].pois := true;
          end;
        end;
        line_state := C_VALID;
        complete(e);
      end;

    case T_READ:
      e := t.entry;
      if e >= num_valid | q[e].kind = K_FULL | on_check(q[e].kind) |
         q[e].phase != PH_READ_OUT then
        error "read data that no entry is waiting for";
      end;
      o := decode(e, t);
      if o = O_REPLAY then
        assert q[e].replays = 0 "read replayed twice";
        q[e].replays := 1;
        q[e].phase := PH_READ;
      elsif o = O_UE & q[e].tries = 0 & q[e].kind != K_SCRUB then
        q[e].tries := 1;
        q[e].phase := PH_READ;
      else
        switch q[e].kind
        case K_READ:
          respond(q[e].port, t.ver, o = O_UE, q[e].ver);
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
    progress(p0);
  end;
end;

function quiet(): boolean;
begin
  for p: PortId do
    if reads_out[p] > 0 then
      return false;
    end;
  end;
  return host_left = 0 & num_valid = 0 & pipe_len = 0 & !fill_req & !wb_req;
end;

rule "idle"
  quiet()
==>
begin
end;

invariant "pins match users"
  pins = users();

invariant "no eviction while pinned"
  pins > 0 -> line_state != C_VICTIM & line_state != C_INVALID;

invariant "a victim has its writeback"
  line_state = C_VICTIM -> wb_queued;
