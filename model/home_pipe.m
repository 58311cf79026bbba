const
  WAYS: 2;
  TT_ENTRIES: 4;
  BINV_KEPT: 1;
  -- requests that leave the filter (EVICT and WRITE_BACK) live at once
  MAX_FREE: 0;
  -- lines of set 0, and whether set 1 has its one line
  SET0_LINES: 3;
  FAR_LINE: true;
  -- covers of the resource waits: a busy way needs three requests, a full table WAYS + 2 lines
  -- in set 0
  WAY_WAITS: true;
  ENTRY_WAITS: false;
  -- false: the line check sees older entries only
  LINE_CHECK_ANY_AGE: true;
  -- false: a release in the cycle in which a wait is decided is lost
  WAKE_IN_DECISION_CYCLE: true;

type
  tag_t: scalarset(SET0_LINES);
  set_t: 0..1;
  way_t: 0..WAYS - 1;
  entry_t: 0..TT_ENTRIES - 1;
  op_t: enum {ALLOC, FREE};
  tt_state_t: enum {NEW, WAIT, READY, PIPE, ACTIVE};
  wait_t: enum {WAIT_LINE, WAIT_WAY, WAIT_ENTRY};
  find_t: enum {F_HIT, F_MISS, F_INVALID, F_VICTIM, F_FULL};

  -- a line of set 0 by its tag, or the far line, which is set 1's
  line_t: record
    far: boolean;
    tag: tag_t;
  end;

  presence_t: record
    tags: array [tag_t] of boolean;
    far: boolean;
  end;

  -- state undefined: FREE; age 0 is the oldest live entry
  entry_rec_t: record
    state: tt_state_t;
    binv: boolean;
    op: op_t;
    line: line_t;
    age: entry_t;
    wait: wait_t;
    wait_on: entry_t;
    way: way_t;
  end;

  way_rec_t: record
    valid: boolean;
    line: line_t;
  end;

  set_word_t: array [way_t] of way_rec_t;
  table_t: array [entry_t] of entry_rec_t;
  flags_t: array [entry_t] of boolean;

  -- an undefined entry is a bubble, holder is set for F_FULL only
  stage_t: record
    entry: entry_t;
    data: set_word_t;
    find: find_t;
    way: way_t;
    holder: entry_t;
  end;

var
  tt: table_t;
  sf: array [set_t] of set_word_t;
  pointer: way_t;
  d1: stage_t;
  d2: stage_t;
  d3: stage_t;
  d4: stage_t;
  present: presence_t;

function set_of(l: line_t): set_t;
begin
  return (l.far ? 1 : 0);
end;

function same_line(a: line_t; b: line_t): boolean;
begin
  if a.far | b.far then return a.far = b.far; end;
  return a.tag = b.tag;
end;

function is_present(p: presence_t; l: line_t): boolean;
begin
  if l.far then return p.far; end;
  return p.tags[l.tag];
end;

procedure mark(var p: presence_t; l: line_t; value: boolean);
begin
  if l.far then
    p.far := value;
  else
    p.tags[l.tag] := value;
  end;
end;

function live(i: entry_t): boolean;
begin
  return !isundefined(tt[i].state);
end;

function is(i: entry_t; s: tt_state_t): boolean;
begin
  if !live(i) then return false; end;
  return tt[i].state = s;
end;

function holds_way(i: entry_t): boolean;
begin
  return is(i, ACTIVE) & !isundefined(tt[i].way);
end;

function lowest_free(): 0..TT_ENTRIES;
begin
  for i: entry_t do
    if !live(i) then return i; end;
  end;
  return TT_ENTRIES;
end;

function request_entries(): 0..TT_ENTRIES;
var n: 0..TT_ENTRIES;
begin
  n := 0;
  for i: entry_t do
    if live(i) then
      if !tt[i].binv then n := n + 1; end;
    end;
  end;
  return n;
end;

function in_stage(s: stage_t): boolean;
begin
  return !isundefined(s.entry);
end;

function stage_set(s: stage_t): set_t;
begin
  return set_of(tt[s.entry].line);
end;

-- D0 candidate: the oldest READY entry, else the oldest NEW one
function candidate(): 0..TT_ENTRIES;
var
  best: 0..TT_ENTRIES;
begin
  best := TT_ENTRIES;
  for i: entry_t do
    if is(i, READY) then
      if best = TT_ENTRIES then best := i;
      elsif tt[i].age < tt[best].age then best := i;
      end;
    end;
  end;
  if best != TT_ENTRIES then return best; end;
  for i: entry_t do
    if is(i, NEW) then
      if best = TT_ENTRIES then best := i;
      elsif tt[i].age < tt[best].age then best := i;
      end;
    end;
  end;
  return best;
end;

function set_busy(s: set_t): boolean;
begin
  return (in_stage(d1) & stage_set(d1) = s) | (in_stage(d2) & stage_set(d2) = s) |
         (in_stage(d3) & stage_set(d3) = s) | (in_stage(d4) & stage_set(d4) = s);
end;

-- lowest-index entry that blocks candidate c on its line, TT_ENTRIES when none
function line_blocker(c: entry_t): 0..TT_ENTRIES;
begin
  for i: entry_t do
    if i != c & live(i) then
      if same_line(tt[i].line, tt[c].line) then
        if tt[i].state = ACTIVE & (LINE_CHECK_ANY_AGE | tt[i].age < tt[c].age) then return i; end;
        if (tt[i].state = WAIT | tt[i].state = READY) & tt[i].age < tt[c].age then return i; end;
      end;
    end;
  end;
  return TT_ENTRIES;
end;

function holder_of(s: set_t; w: way_t): 0..TT_ENTRIES;
begin
  for i: entry_t do
    if holds_way(i) then
      if set_of(tt[i].line) = s & tt[i].way = w then return i; end;
    end;
  end;
  return TT_ENTRIES;
end;

function lines_in(s: set_t): 0..SET0_LINES;
var n: 0..SET0_LINES;
begin
  if s = 1 then return (present.far ? 1 : 0); end;
  n := 0;
  for t: tag_t do
    if present.tags[t] then n := n + 1; end;
  end;
  return n;
end;

-- D3: tag compare and victim choice
function find(st: stage_t): stage_t;
var
  r: stage_t;
  l: line_t;
  s: set_t;
  w: way_t;
begin
  r := st;
  l := tt[st.entry].line;
  s := set_of(l);
  for k: way_t do
    if st.data[k].valid & isundefined(r.find) then
      if same_line(st.data[k].line, l) then
        r.find := F_HIT;
        r.way := k;
      end;
    end;
  end;
  if isundefined(r.find) & tt[st.entry].op = FREE then
    r.find := F_MISS;
  end;
  for k: way_t do
    if !st.data[k].valid & isundefined(r.find) then
      r.find := F_INVALID;
      r.way := k;
    end;
  end;
  for k: way_t do
    w := (pointer + k) % WAYS;
    if isundefined(r.find) & holder_of(s, w) = TT_ENTRIES then
      r.find := F_VICTIM;
      r.way := w;
    end;
  end;
  if isundefined(r.find) then
    r.find := F_FULL;
    for k: way_t do
      if isundefined(r.holder) then r.holder := holder_of(s, k); end;
    end;
  end;
  undefine r.data;
  return r;
end;

-- a wait takes effect at the next edge; a release in this cycle, or a record that is
-- already free, sends the entry back to READY at once
procedure wait_on(var n_tt: table_t; released: flags_t; any_release: boolean; i: entry_t;
                kind: wait_t; on: 0..TT_ENTRIES);
var woken: boolean;
begin
  if kind = WAIT_ENTRY then
    woken := WAKE_IN_DECISION_CYCLE & any_release;
  else
    woken := !live(on);
    if !woken then
      woken := WAKE_IN_DECISION_CYCLE & released[on];
      cover "line or way wait released in the decision cycle" woken;
    end;
  end;
  undefine n_tt[i].wait;
  undefine n_tt[i].wait_on;
  if woken then
    n_tt[i].state := READY;
  else
    n_tt[i].state := WAIT;
    n_tt[i].wait := kind;
    if kind != WAIT_ENTRY then n_tt[i].wait_on := on; end;
  end;
end;

procedure activate(var n_tt: table_t; i: entry_t);
begin
  for j: entry_t do
    if live(j) & j != i then
      if !tt[j].binv & same_line(tt[j].line, tt[i].line) & tt[j].age < tt[i].age then
        error "a request overtakes an older request for its line";
      end;
    end;
  end;
  n_tt[i].state := ACTIVE;
end;

startstate
begin
  undefine tt;
  for s: set_t do
    for w: way_t do
      sf[s][w].valid := false;
      undefine sf[s][w].line;
    end;
  end;
  pointer := 0;
  undefine d1;
  undefine d2;
  undefine d3;
  undefine d4;
  for t: tag_t do present.tags[t] := false; end;
  present.far := false;
end;

procedure cycle(done: flags_t; arrival: boolean; arrival_line: line_t; arrival_op: op_t);
var
  released: flags_t;
  any_release: boolean;
  fresh: flags_t;
  n_tt: table_t;
  n_sf: array [set_t] of set_word_t;
  n_pointer: way_t;
  n_d1: stage_t;
  n_d2: stage_t;
  n_d3: stage_t;
  n_d4: stage_t;
  n_present: presence_t;
  e: entry_t;
  l: line_t;
  s: set_t;
  v: line_t;
  f: 0..TT_ENTRIES;
  c: 0..TT_ENTRIES;
  blocker: 0..TT_ENTRIES;
  binv_alloc: boolean;
  n: 0..TT_ENTRIES;

begin
  n_tt := tt;
  n_sf := sf;
  n_pointer := pointer;
  n_present := present;
  for i: entry_t do fresh[i] := false; end;

  -- answers and completions
  any_release := false;
  for i: entry_t do
    released[i] := false;
    if done[i] then
      released[i] := true;
      any_release := true;
      undefine n_tt[i];
    end;
  end;

  -- wake-ups
  for i: entry_t do
    if is(i, WAIT) then
      if (tt[i].wait = WAIT_ENTRY & any_release) |
         (tt[i].wait != WAIT_ENTRY & released[tt[i].wait_on]) then
        n_tt[i].state := READY;
        undefine n_tt[i].wait;
        undefine n_tt[i].wait_on;
      end;
    end;
  end;

  -- D4: decide, write the way, register the entries
  binv_alloc := false;
  if in_stage(d4) then
    e := d4.entry;
    l := tt[e].line;
    s := set_of(l);
    if d4.find = F_HIT | d4.find = F_MISS | d4.find = F_INVALID | d4.find = F_VICTIM then
      if (d4.find = F_HIT) != is_present(present, l) then error "lookup used a stale copy of the set"; end;
    end;
    switch d4.find
    case F_HIT:
      activate(n_tt, e);
      if tt[e].op = ALLOC then
        n_tt[e].way := d4.way;
      else
        n_sf[s][d4.way].valid := false;
        undefine n_sf[s][d4.way].line;
        mark(n_present, l, false);
      end;
    case F_MISS:
      activate(n_tt, e);
    case F_INVALID:
      if lines_in(s) >= WAYS then error "invalid way found in a full set"; end;
      activate(n_tt, e);
      n_tt[e].way := d4.way;
      n_sf[s][d4.way].valid := true;
      n_sf[s][d4.way].line := l;
      mark(n_present, l, true);
    case F_VICTIM:
      f := lowest_free();
      if f < TT_ENTRIES then
        v := sf[s][d4.way].line;
        if !is_present(present, v) | lines_in(s) != WAYS then error "victim taken from a set with room"; end;
        cover "back-invalidation" true;
        activate(n_tt, e);
        n_tt[e].way := d4.way;
        n_sf[s][d4.way].line := l;
        mark(n_present, v, false);
        mark(n_present, l, true);
        n_pointer := (d4.way + 1) % WAYS;
        undefine n_tt[f];
        n_tt[f].state := ACTIVE;
        n_tt[f].binv := true;
        n_tt[f].line := v;
        fresh[f] := true;
        binv_alloc := true;
      else
        wait_on(n_tt, released, any_release, e, WAIT_ENTRY, TT_ENTRIES);
      end;
    case F_FULL:
      wait_on(n_tt, released, any_release, e, WAIT_WAY, d4.holder);
    end;
  end;

  -- D1 to D3; the RAM is read in D1 and registered in D2
  if in_stage(d3) then
    n_d4 := find(d3);
  else
    undefine n_d4;
  end;
  n_d3 := d2;
  n_d2 := d1;
  if in_stage(d1) then
    n_d2.data := sf[stage_set(d1)];
  end;
  undefine n_d1;

  -- D0: set check, line check, and no read in the slot of a D4 write
  c := candidate();
  if c < TT_ENTRIES then
    if set_busy(set_of(tt[c].line)) then
      cover "set check holds the candidate" true;
    else
      blocker := line_blocker(c);
      if blocker < TT_ENTRIES then
        cover "line wait" true;
        wait_on(n_tt, released, any_release, c, WAIT_LINE, blocker);
      elsif !in_stage(d3) then
        n_tt[c].state := PIPE;
        n_d1.entry := c;
      end;
    end;
  end;

  -- intake, not ready while D4 allocates a back-invalidation
  if arrival & !binv_alloc then
    f := lowest_free();
    undefine n_tt[f];
    n_tt[f].state := NEW;
    n_tt[f].binv := false;
    n_tt[f].line := arrival_line;
    n_tt[f].op := arrival_op;
    fresh[f] := true;
  end;

  -- ages: survivors keep their order, a new entry is the youngest
  for i: entry_t do
    if live(i) & !fresh[i] & !isundefined(n_tt[i].state) then
      n := 0;
      for j: entry_t do
        if live(j) & !isundefined(n_tt[j].state) & !fresh[j] then
          if tt[j].age < tt[i].age then n := n + 1; end;
        end;
      end;
      n_tt[i].age := n;
    end;
  end;
  n := 0;
  for i: entry_t do
    if !isundefined(n_tt[i].state) & !fresh[i] then n := n + 1; end;
  end;
  for i: entry_t do
    if fresh[i] then n_tt[i].age := n; end;
  end;

  tt := n_tt;
  sf := n_sf;
  pointer := n_pointer;
  d1 := n_d1;
  d2 := n_d2;
  d3 := n_d3;
  d4 := n_d4;
  present := n_present;
end;

-- a request enters the table only when the one before it has left NEW
function done_ok(d0: boolean; d1: boolean; d2: boolean; d3: boolean): boolean;
begin
  return (!d0 | is(0, ACTIVE)) & (!d1 | is(1, ACTIVE)) & (!d2 | is(2, ACTIVE)) &
         (!d3 | is(3, ACTIVE));
end;

function free_ops(): 0..TT_ENTRIES;
var n: 0..TT_ENTRIES;
begin
  n := 0;
  for i: entry_t do
    if live(i) then
      if !tt[i].binv & tt[i].op = FREE then n := n + 1; end;
    end;
  end;
  return n;
end;

function room(): boolean;
begin
  for i: entry_t do
    if is(i, NEW) then return false; end;
  end;
  return request_entries() < TT_ENTRIES - BINV_KEPT & lowest_free() < TT_ENTRIES;
end;

-- one firing is one clock cycle; the choices are which active entries complete, standing for
-- the caches' answers at any time after the lookup, and which request arrives

ruleset done0: boolean; done1: boolean; done2: boolean; done3: boolean; arrival: 0..2 do
rule "cycle without a request for set 0"
  done_ok(done0, done1, done2, done3) &
  (arrival = 0 | (FAR_LINE & room() & (arrival = 1 | free_ops() < MAX_FREE)))
==>
var
  done: flags_t;
  line: line_t;
begin
  done[0] := done0;
  done[1] := done1;
  done[2] := done2;
  done[3] := done3;
  undefine line;
  line.far := true;
  cycle(done, arrival > 0, line, (arrival = 2 ? FREE : ALLOC));
end;
end;

ruleset done0: boolean; done1: boolean; done2: boolean; done3: boolean; tag: tag_t; op: op_t do
rule "cycle with a request for set 0"
  done_ok(done0, done1, done2, done3) & room() & (op = ALLOC | free_ops() < MAX_FREE)
==>
var
  done: flags_t;
  line: line_t;
begin
  done[0] := done0;
  done[1] := done1;
  done[2] := done2;
  done[3] := done3;
  line.far := false;
  line.tag := tag;
  cycle(done, true, line, op);
end;
end;

invariant "the snoop filter equals the sequential directory"
  forall t: tag_t do
    present.tags[t] = exists w: way_t do
      sf[0][w].valid & !sf[0][w].line.far & sf[0][w].line.tag = t
    endexists
  endforall &
  present.far = (exists w: way_t do sf[1][w].valid endexists) &
  forall s: set_t do
    forall w: way_t do
      (!sf[s][w].valid | set_of(sf[s][w].line) = s) &
      forall k: way_t do
        w = k | !sf[s][w].valid | !sf[s][k].valid | !same_line(sf[s][w].line, sf[s][k].line)
      endforall
    endforall
  endforall;

invariant "one active entry per line"
  forall i: entry_t do
    forall j: entry_t do
      i = j | !is(i, ACTIVE) | !is(j, ACTIVE) | !same_line(tt[i].line, tt[j].line)
    endforall
  endforall;

invariant "one lookup per set in D1 to D4"
  (!in_stage(d1) | !in_stage(d2) | stage_set(d1) != stage_set(d2)) &
  (!in_stage(d1) | !in_stage(d3) | stage_set(d1) != stage_set(d3)) &
  (!in_stage(d1) | !in_stage(d4) | stage_set(d1) != stage_set(d4)) &
  (!in_stage(d2) | !in_stage(d3) | stage_set(d2) != stage_set(d3)) &
  (!in_stage(d2) | !in_stage(d4) | stage_set(d2) != stage_set(d4)) &
  (!in_stage(d3) | !in_stage(d4) | stage_set(d3) != stage_set(d4));

invariant "a held way holds its entry's line"
  forall i: entry_t do
    holds_way(i) ->
      (sf[set_of(tt[i].line)][tt[i].way].valid &
       same_line(sf[set_of(tt[i].line)][tt[i].way].line, tt[i].line) &
       forall j: entry_t do
         j = i | !holds_way(j) | set_of(tt[j].line) != set_of(tt[i].line) | tt[j].way != tt[i].way
       endforall)
  endforall;

-- a lost wake-up leaves a waiter whose record is gone, or a wait for an entry while one is free
invariant "every wait can still be released"
  forall i: entry_t do
    is(i, WAIT) ->
      (tt[i].wait = WAIT_ENTRY ? lowest_free() = TT_ENTRIES : live(tt[i].wait_on))
  endforall;

liveness "every accepted request completes"
  forall i: entry_t do !live(i) endforall;

cover "wait for a busy way"
  !WAY_WAITS | exists i: entry_t do is(i, WAIT) & tt[i].wait = WAIT_WAY endexists;

cover "wait for a free entry"
  !ENTRY_WAITS | exists i: entry_t do is(i, WAIT) & tt[i].wait = WAIT_ENTRY endexists;
