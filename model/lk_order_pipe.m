-- Scheduler pipeline, cycle by cycle

const
  NUM_ENTRIES: 4;
  HOST_ENTRIES: 3;
  HOST_REQUESTS: 3;
  MAX_VER: 3;
  READ_LATENCY: 2;
  DECODE_STAGES: 2;
  DEPTH: READ_LATENCY + DECODE_STAGES;
  FILL_SPACING: DECODE_STAGES + 1;
  TRANSIENTS: 1;
  EVICTIONS: 2;
  SCRUBS: 1;

type
  EntryId: scalarset(NUM_ENTRIES);
  Rank: 0..NUM_ENTRIES - 1;
  Count: 0..NUM_ENTRIES;
  Ver: 0..MAX_VER;
  Stage: 1..DEPTH;
  Group: 0..1;
  PinCount: 0..NUM_ENTRIES + READ_LATENCY;

  Kind: enum {K_READ, K_FULL, K_PARTIAL, K_SCRUB, K_MIGRATE, K_FILL, K_WRITEBACK};
  Prof: enum {P_OLD, P_NEW};
  Phase: enum {PH_READ, PH_READ_OUT, PH_WRITE};
  TokenKind: enum {T_READ, T_FILL, T_WRITE};
  LineState: enum {C_INVALID, C_FILL_WAIT, C_FILLING, C_VALID, C_VICTIM};
  Outcome: enum {O_GOOD, O_UE, O_REPLAY};
  Arrival: enum {A_NONE, A_READ, A_FULL, A_PARTIAL, A_SCRUB, A_SCRUB_FIX, A_MIGRATE, A_EVICT};
  Select: enum {S_OLDEST, S_OLDEST_BAD, S_YOUNGER, S_YOUNGER_BAD, S_NONE};

  Slot: record
    junk: boolean;
    ver: Ver;
    pois: boolean;
  end;

  Column: record
    slot: array[Prof] of Slot;
    other_pois: boolean;
  end;

  Entry: record
    valid: boolean;
    age: Rank;
    kind: Kind;
    has_dep: boolean;
    dep: EntryId;
    phase: Phase;
    tries: 0..1;
    replays: 0..1;
    rprof: Prof;
    wprof: Prof;
    ver: Ver;
    pois: boolean;
    fix: boolean;
  end;

  Token: record
    valid: boolean;
    kind: TokenKind;
    entry: EntryId;
    ver: Ver;
    lay: Prof;
    pois: boolean;
    transient: boolean;
    wprof: Prof;
    held: boolean;
    snap: Slot;
  end;

  Ref: record
    ok: boolean;
    id: EntryId;
  end;

var
  q: array[EntryId] of Entry;
  num_valid: Count;
  num_front: Count;
  num_cc: Count;
  cand: array[Group] of Ref;
  last_valid: boolean;
  last_group: Group;
  pipe: array[Stage] of Token;

  dram_ver: Ver;
  dram_lay: Prof;
  dram_pois: boolean;
  col: Column;

  line_state: LineState;
  fill_age: 0..FILL_SPACING;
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

function is_host(k: Kind): boolean;
begin
  return k = K_READ | k = K_FULL | k = K_PARTIAL;
end;

function on_check(k: Kind): boolean;
begin
  return k = K_FILL | k = K_WRITEBACK;
end;

function group_of(k: Kind): Group;
begin
  return on_check(k) ? 1 : 0;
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

function none(): Ref;
var r: Ref;
begin
  undefine r;
  r.ok := false;
  return r;
end;

function some(e: EntryId): Ref;
var r: Ref;
begin
  r.ok := true;
  r.id := e;
  return r;
end;

-- Take any free entry, since free entries are alike
function free_slot(): Ref;
begin
  for e: EntryId do
    if !q[e].valid then
      return some(e);
    end;
  end;
  return none();
end;

-- Find the youngest valid entry of one line
function youngest_same(check: boolean): Ref;
var y: Ref;
begin
  y := none();
  for e: EntryId do
    if q[e].valid then
      if on_check(q[e].kind) = check then
        if !y.ok then
          y := some(e);
        elsif q[e].age > q[y.id].age then
          y := some(e);
        end;
      end;
    end;
  end;
  return y;
end;

function old_bound_left(): boolean;
begin
  for e: EntryId do
    if q[e].valid then
      if !on_check(q[e].kind) then
        if (q[e].kind != K_FULL & q[e].rprof = P_OLD) | (q[e].kind = K_FULL & q[e].wprof = P_OLD) then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

-- Decide whether an entry may be picked next cycle
function ready(e: EntryId): boolean;
begin
  if !q[e].valid then
    return false;
  end;
  if q[e].has_dep then
    return false;
  end;
  switch q[e].kind
  case K_FILL:
    return q[e].phase = PH_READ & line_state = C_FILL_WAIT;
  case K_WRITEBACK:
    return q[e].phase = PH_WRITE;
  else
    if q[e].phase = PH_READ then
      return line_state = C_VALID | (line_state = C_FILLING & fill_age + 1 >= FILL_SPACING);
    end;
    return q[e].phase = PH_WRITE & line_state = C_VALID;
  end;
end;

-- Pick among the registered candidates that are not masked
function unmasked(g: Group): boolean;
begin
  return cand[g].ok & !(last_valid & last_group = g);
end;

function pick(sel: Select): Ref;
var older: Group;
begin
  if unmasked(0) & unmasked(1) then
    older := (q[cand[0].id].age < q[cand[1].id].age) ? 0 : 1;
    switch sel
    case S_OLDEST, S_OLDEST_BAD:
      return cand[older];
    case S_YOUNGER, S_YOUNGER_BAD:
      return cand[1 - older];
    else
      return none();
    end;
  end;
  if sel = S_NONE then
    return none();
  end;
  for g: Group do
    if unmasked(g) then
      return cand[g];
    end;
  end;
  return none();
end;

function users(): PinCount;
var n: PinCount;
begin
  n := 0;
  for e: EntryId do
    if q[e].valid then
      if !on_check(q[e].kind) then
        n := n + 1;
      end;
    end;
  end;
  for s: Stage do
    if pipe[s].valid then
      if pipe[s].kind = T_WRITE then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function cc_takes_slot(): boolean;
begin
  return (fill_req | wb_req) & num_cc = 0 & num_valid < NUM_ENTRIES;
end;

-- Check that one cycle's inputs are meaningful
function inputs_ok(a: Arrival; sel: Select): boolean;
var room: boolean;
var p: Ref;
var choices: 0..2;
begin
  choices := 0;
  for g: Group do
    if unmasked(g) then
      choices := choices + 1;
    end;
  end;
  switch sel
  case S_NONE:
    if choices = 0 then return false; end;
  case S_YOUNGER, S_YOUNGER_BAD:
    if choices < 2 then return false; end;
  else
  end;
  if sel = S_OLDEST_BAD | sel = S_YOUNGER_BAD then
    if transients = 0 | choices = 0 then
      return false;
    end;
    p := pick(sel);
    if q[p.id].phase != PH_READ then
      return false;
    end;
  end;
  room := num_valid < NUM_ENTRIES & num_front < HOST_ENTRIES & !cc_takes_slot();
  switch a
  case A_READ, A_FULL, A_PARTIAL:
    return room & host_left > 0;
  case A_SCRUB, A_SCRUB_FIX:
    return room & scrubs > 0;
  case A_MIGRATE:
    return room & !mig_enq;
  case A_EVICT:
    return evictions > 0 & line_state = C_VALID & pins = 0 & !cc_takes_slot();
  else
    return true;
  end;
end;

-- Free an entry and release whatever depends on it
procedure complete(e: EntryId);
begin
  count(q[e].kind, -1);
  for f: EntryId do
    if q[f].valid & q[f].age > q[e].age then
      q[f].age := q[f].age - 1;
    end;
    if q[f].valid & q[f].has_dep then
      if q[f].dep = e then
        q[f].has_dep := false;
        undefine q[f].dep;
      end;
    end;
  end;
  undefine q[e];
  q[e].valid := false;
  num_valid := num_valid - 1;
end;

procedure unpin();
begin
  assert pins > 0 "unpin without a pin";
  pins := pins - 1;
end;

-- Return read data to the host and check it against the write history
procedure respond(v: Ver; slverr: boolean; minver: Ver);
begin
  assert v >= minver "read returned data older than an acknowledged write";
  assert v <= wcount "read returned a version never written";
  assert slverr = truth[v] "read outcome disagrees with the write history";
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

-- Decode a data read at the end of the decoder
function decode(e: EntryId; t: Token): Outcome;
begin
  -- Replay without using the retry when the fill ahead was repeated
  if !t.held then
    return O_REPLAY;
  end;
  if q[e].rprof = P_OLD & mig_returned then
    error "old slot read after it was returned";
  end;
  assert t.lay = q[e].rprof "data decoded under the wrong profile";
  if !t.snap.pois then
    assert !t.snap.junk "data decoded against an unwritten slot";
    assert t.snap.ver = t.ver "data decoded against check bits of another version";
  end;
  if t.transient | t.pois | t.snap.pois then
    return O_UE;
  end;
  return O_GOOD;
end;

-- Rank the accepted work, which a cycle without arrivals must reduce
function work(): 0..1000;
var n: 0..1000;
begin
  n := 0;
  for e: EntryId do
    if q[e].valid then
      n := n + 10;
      if q[e].kind != K_READ & q[e].kind != K_FILL then
        n := n + 4;
      end;
      if q[e].phase != PH_WRITE then
        n := n + 12 * (1 - q[e].tries);
        if q[e].kind != K_FILL then
          n := n + 12 * (1 - q[e].replays);
        end;
      end;
      switch q[e].phase
      case PH_READ_OUT:
        n := n + 3;
      case PH_READ:
        n := n + 9 + ((cand[group_of(q[e].kind)].ok & cand[group_of(q[e].kind)].id = e) ? 1 : 2);
      case PH_WRITE:
        n := n + ((cand[group_of(q[e].kind)].ok & cand[group_of(q[e].kind)].id = e) ? 1 : 2);
      end;
    end;
  end;
  for s: Stage do
    if pipe[s].valid then
      n := n + ((pipe[s].kind = T_WRITE) ? READ_LATENCY : DEPTH) + 1 - s;
    end;
  end;
  if fill_req then n := n + 40; end;
  if wb_req then n := n + 20; end;
  if last_valid then n := n + 2; end;
  if line_state = C_FILL_WAIT then n := n + FILL_SPACING + 1; end;
  if line_state = C_FILLING then n := n + FILL_SPACING - fill_age; end;
  if mig_enq & !mig_switched then n := n + 2; end;
  if mig_switched & !mig_returned then n := n + 1; end;
  return n;
end;

function drained(): boolean;
begin
  for s: Stage do
    if pipe[s].valid then
      return false;
    end;
  end;
  return num_valid = 0 & !fill_req & !wb_req;
end;

startstate "initial"
begin
  for e: EntryId do
    undefine q[e];
    q[e].valid := false;
  end;
  num_valid := 0;
  num_front := 0;
  num_cc := 0;
  for g: Group do
    cand[g] := none();
  end;
  last_valid := false;
  undefine last_group;
  for s: Stage do
    undefine pipe[s];
    pipe[s].valid := false;
  end;
  dram_ver := 0;
  dram_lay := P_OLD;
  dram_pois := false;
  col.other_pois := false;
  col.slot[P_OLD].junk := false;
  col.slot[P_OLD].ver := 0;
  col.slot[P_OLD].pois := false;
  col.slot[P_NEW].junk := true;
  col.slot[P_NEW].ver := 0;
  col.slot[P_NEW].pois := false;
  line_state := C_INVALID;
  undefine fill_age;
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
  truth[0] := false;
  host_left := HOST_REQUESTS;
  transients := TRANSIENTS;
  evictions := EVICTIONS;
  scrubs := SCRUBS;
end;

-- Advance every table by one clock
ruleset a: Arrival; sel: Select do
  rule "cycle"
    inputs_ok(a, sel)
  ==>
  var q0: array[EntryId] of Entry;
  var p0: 0..1000;
  var was_drained: boolean;
  var line0: LineState;
  var wb_queued0: boolean;
  var cache0: Column;
  var pipe0: array[Stage] of Token;
  var next_cand: array[Group] of Ref;
  var issued: Ref;
  var issued_group: Group;
  var t: Token;
  var e: EntryId;
  var y: Ref;
  var o: Outcome;
  var wrote_slot: boolean;
  var issued_writeback: boolean;
  var reclaim: boolean;
  var enq_kind_valid: boolean;
  var enq_kind: Kind;
  var enq_slot: Ref;
  begin
    p0 := work();
    was_drained := drained();
    q0 := q;
    line0 := line_state;
    wb_queued0 := wb_queued;
    cache0 := cache;
    pipe0 := pipe;
    wrote_slot := false;
    undefine t;
    t.valid := false;
    issued_writeback := false;

    -- Decide this cycle's enqueue from the current entries
    enq_kind_valid := false;
    undefine enq_kind;
    undefine enq_slot;
    y := none();
    if cc_takes_slot() then
      enq_kind_valid := true;
      enq_kind := wb_req ? K_WRITEBACK : K_FILL;
    else
      switch a
      case A_READ:
        enq_kind := K_READ;
      case A_FULL:
        enq_kind := K_FULL;
      case A_PARTIAL:
        enq_kind := K_PARTIAL;
      case A_SCRUB, A_SCRUB_FIX:
        enq_kind := K_SCRUB;
      case A_MIGRATE:
        enq_kind := K_MIGRATE;
      else
      end;
      enq_kind_valid := a != A_NONE & a != A_EVICT;
    end;
    reclaim := enq_kind_valid & !on_check(enq_kind) & line0 = C_VICTIM;
    if enq_kind_valid then
      y := youngest_same(on_check(enq_kind));
      enq_slot := free_slot();
      if enq_kind = K_READ & y.ok then
        if q[y.id].kind = K_FULL then
          enq_kind_valid := false;
        end;
      end;
    end;

    -- Register the per-group candidates from this cycle's state
    for g: Group do
      next_cand[g] := none();
      for f: EntryId do
        if ready(f) & group_of(q[f].kind) = g then
          if !next_cand[g].ok then
            next_cand[g] := some(f);
          elsif q[f].age < q[next_cand[g].id].age then
            next_cand[g] := some(f);
          end;
        end;
      end;
    end;

    -- Pick and issue one column command
    issued := pick(sel);
    if issued.ok then
      e := issued.id;
      issued_group := group_of(q0[e].kind);
      if !q0[e].valid | q0[e].has_dep | q0[e].phase = PH_READ_OUT then
        error "registered candidate no longer owns its entry";
      end;
      t.valid := true;
      t.entry := e;
      if q0[e].phase = PH_READ then
        t.transient := sel = S_OLDEST_BAD | sel = S_YOUNGER_BAD;
        if t.transient then
          transients := transients - 1;
        end;
        if q0[e].kind = K_FILL then
          t.kind := T_FILL;
          line_state := C_FILLING;
          fill_age := 0;
        else
          t.kind := T_READ;
          t.ver := dram_ver;
          t.lay := dram_lay;
          t.pois := dram_pois;
        end;
        q[e].phase := PH_READ_OUT;
      elsif q0[e].kind = K_WRITEBACK then
        t.valid := false;
        issued_writeback := true;
        -- Let a reclaim in this cycle keep the line valid and dirty
        switch line0
        case C_VICTIM:
          if !reclaim then
            line_state := C_INVALID;
            dirty := false;
            undefine cache;
          end;
        case C_VALID:
        else
          error "writeback of a line that was neither victim nor reclaimed";
        end;
        col := cache0;
        wb_queued := false;
        complete(e);
      else
        if q0[e].wprof = P_OLD & mig_returned then
          error "old slot written after it was returned";
        end;
        dram_write(q0[e].ver, q0[e].wprof, q0[e].pois, q0[e].kind = K_SCRUB | q0[e].kind = K_MIGRATE);
        t.kind := T_WRITE;
        t.ver := q0[e].ver;
        t.pois := q0[e].pois;
        t.wprof := q0[e].wprof;
        complete(e);
      end;
    end;

    -- Access the check-column array at read-latency depth
    if pipe0[READ_LATENCY].valid then
      alias r: pipe[READ_LATENCY] do
        switch r.kind
        -- Miss a fill landing in this cycle, since the array has no bypass
        case T_READ:
          r.held := line0 = C_VALID;
          if r.held then
            r.snap := cache0.slot[q0[r.entry].rprof];
          end;
        case T_WRITE:
          if line0 != C_VALID then
            error "slot write to a check column that is not held";
          end;
          cache.slot[r.wprof].junk := false;
          cache.slot[r.wprof].ver := r.ver;
          cache.slot[r.wprof].pois := r.pois;
          dirty := true;
          wrote_slot := true;
          unpin();
          undefine r;
          r.valid := false;
        else
        end;
      end;
    end;

    -- Act on the decoder output
    if pipe0[DEPTH].valid then
      alias r: pipe0[DEPTH] do
        e := r.entry;
        switch r.kind
        case T_FILL:
          if !q0[e].valid | q0[e].kind != K_FILL | q0[e].phase != PH_READ_OUT |
             line0 != C_FILLING then
            error "fill data that no fill is waiting for";
          end;
          if wrote_slot then
            error "fill landed in the cycle of a slot write";
          end;
          -- Repeat an uncorrectable fill once before holding it poisoned
          if r.transient & q0[e].tries = 0 then
            q[e].tries := 1;
            q[e].phase := PH_READ;
            line_state := C_FILL_WAIT;
            undefine fill_age;
          else
            cache := col;
            if r.transient then
              cache.other_pois := true;
              for s: Prof do
                cache.slot[s].pois := true;
              end;
            end;
            line_state := C_VALID;
            undefine fill_age;
            complete(e);
          end;
        case T_READ:
          if !q0[e].valid | q0[e].kind = K_FULL | on_check(q0[e].kind) |
             q0[e].phase != PH_READ_OUT then
            error "read data that no entry is waiting for";
          end;
          o := decode(e, r);
          if o = O_REPLAY then
            assert q0[e].replays = 0 "read replayed twice";
            q[e].replays := 1;
            q[e].phase := PH_READ;
          elsif o = O_UE & q0[e].tries = 0 & q0[e].kind != K_SCRUB then
            q[e].tries := 1;
            q[e].phase := PH_READ;
          else
            switch q0[e].kind
            case K_READ:
              respond(r.ver, o = O_UE, q0[e].ver);
              complete(e);
              unpin();
            case K_PARTIAL:
              assert r.ver + 1 = q0[e].ver "partial write merged onto a stale version";
              q[e].pois := o = O_UE;
              q[e].phase := PH_WRITE;
            case K_MIGRATE:
              q[e].ver := r.ver;
              q[e].pois := o = O_UE;
              q[e].phase := PH_WRITE;
            case K_SCRUB:
              if o = O_GOOD & q0[e].fix then
                q[e].ver := r.ver;
                q[e].pois := false;
                q[e].phase := PH_WRITE;
              else
                complete(e);
                unpin();
              end;
            end;
          end;
        else
        end;
      end;
    end;

    -- Enqueue one request, resolved against this cycle's valid entries
    if enq_kind_valid then
      e := enq_slot.id;
      undefine q[e];
      q[e].valid := true;
      q[e].age := num_valid;
      q[e].kind := enq_kind;
      -- Drop a dependence on an entry that completed in this same cycle
      q[e].has_dep := false;
      if y.ok then
        if q[y.id].valid then
          q[e].has_dep := true;
          q[e].dep := y.id;
        end;
      end;
      q[e].tries := 0;
      q[e].replays := 0;
      num_valid := num_valid + 1;
      count(enq_kind, 1);
      switch enq_kind
      case K_FILL:
        q[e].phase := PH_READ;
        fill_req := false;
      case K_WRITEBACK:
        q[e].phase := PH_WRITE;
        wb_req := false;
      case K_READ:
        q[e].phase := PH_READ;
        q[e].rprof := mig_enq ? P_NEW : P_OLD;
        q[e].ver := wcount;
      case K_FULL, K_PARTIAL:
        q[e].phase := (enq_kind = K_FULL) ? PH_WRITE : PH_READ;
        if enq_kind = K_PARTIAL then
          q[e].rprof := mig_enq ? P_NEW : P_OLD;
        end;
        q[e].wprof := mig_enq ? P_NEW : P_OLD;
        wcount := wcount + 1;
        q[e].ver := wcount;
        truth[wcount] := (enq_kind = K_FULL) ? false : truth[wcount - 1];
        if enq_kind = K_FULL then
          q[e].pois := false;
        end;
      case K_SCRUB:
        scrubs := scrubs - 1;
        q[e].phase := PH_READ;
        q[e].rprof := mig_enq ? P_NEW : P_OLD;
        q[e].wprof := q[e].rprof;
        q[e].fix := a = A_SCRUB_FIX;
      case K_MIGRATE:
        mig_enq := true;
        q[e].phase := PH_READ;
        q[e].rprof := P_OLD;
        q[e].wprof := P_NEW;
      end;
      if is_host(enq_kind) then
        host_left := host_left - 1;
      end;

      -- Look up and pin the check column
      if !on_check(enq_kind) then
        switch line0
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
    elsif a = A_READ then
      host_left := host_left - 1;
      respond(q0[y.id].ver, false, wcount);
    elsif a = A_EVICT then
      evictions := evictions - 1;
      if dirty then
        line_state := C_VICTIM;
        -- Request a new writeback if the queued one issues in this cycle
        if !wb_queued0 | issued_writeback then
          wb_req := true;
          wb_queued := true;
        end;
      else
        line_state := C_INVALID;
        undefine cache;
      end;
    end;

    -- Register the candidates and advance the column pipe
    cand := next_cand;
    last_valid := issued.ok;
    if issued.ok then
      last_group := issued_group;
    else
      undefine last_group;
    end;
    for s: Stage do
      if s > 1 then
        pipe[DEPTH + 2 - s] := pipe[DEPTH + 1 - s];
      end;
    end;
    pipe[1] := t;
    if line_state = C_FILLING & fill_age < FILL_SPACING then
      fill_age := fill_age + 1;
    end;

    -- Switch the region table and return the old slot
    if mig_enq & !mig_switched then
      mig_switched := true;
    elsif mig_switched & !mig_returned & !old_bound_left() then
      mig_returned := true;
    end;

    -- Require progress from a cycle with no arrival and no stall
    if a = A_NONE & sel = S_OLDEST & !was_drained then
      assert work() < p0 "accepted work made no progress";
    end;
  end;
end;

invariant "a dependence names an older valid entry of the same line"
  forall e: EntryId do
    (q[e].valid & q[e].has_dep) ->
      (q[q[e].dep].valid & q[q[e].dep].age < q[e].age &
       on_check(q[q[e].dep].kind) = on_check(q[e].kind))
  endforall;

invariant "pins match users"
  pins = users();

invariant "no eviction while pinned"
  pins > 0 -> line_state != C_VICTIM & line_state != C_INVALID;

invariant "a victim has its writeback"
  line_state = C_VICTIM -> wb_queued;
