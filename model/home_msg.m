const
  CACHES: 3;
  MAX_OUT: 1;
  -- false: a grant's transaction ends when the grant is sent, and no COMP_ACK is sent
  WAIT_FOR_COMP_ACK: true;
  -- false: the owner's WB_DATA is not written to memory
  WB_DATA_KEPT: true;

type
  cache_t: scalarset(CACHES);
  line_t: scalarset(2);
  count_t: 0..CACHES;
  -- a line value is true while it equals the last write of its line
  value_t: boolean;

  cstate_t: enum {CI, CS, CE, CM};
  req_op_t: enum {RD_SHARED, RD_UNIQUE, CLEAN_UNIQUE, WRITE_BACK, EVICT};
  snp_op_t: enum {SNP_INV, SNP_SHARE};
  home_rsp_op_t: enum {DATA_S, DATA_E, GRANT_E, WB_GO, EVICT_ACK, ERR};
  cache_rsp_op_t: enum {SNP_ACK, COMP_ACK, WB_DATA};

  -- value is undefined in I, wb_value while the write-back buffer is empty; sent marks a
  -- request that the home has not looked up yet
  cline_t: record
    state: cstate_t;
    value: value_t;
    pend: req_op_t;
    sent: boolean;
    wb_value: value_t;
  end;

  -- value undefined: no line
  home_rsp_t: record
    op: home_rsp_op_t;
    value: value_t;
  end;

  cache_rsp_t: record
    op: cache_rsp_op_t;
    value: value_t;
  end;

  vector_t: array [cache_t] of boolean;

  -- one way: the two lines compete for it
  dir_t: record
    valid: boolean;
    line: line_t;
    excl: boolean;
    vec: vector_t;
  end;

  -- at most one transaction is active per line, so the table is indexed by line; binv is
  -- undefined for an idle line, snp and mask until the snoop is sent, data while no line is held
  entry_rec_t: record
    binv: boolean;
    src: cache_t;
    op: req_op_t;
    snp: snp_op_t;
    mask: vector_t;
    acks: count_t;
    owner: boolean;
    rd_clean: boolean;
    data: value_t;
    need_wr: boolean;
    rsp: home_rsp_op_t;
    exp_cack: boolean;
    exp_wbd: boolean;
    wb_keep: boolean;
  end;

var
  cache: array [cache_t] of array [line_t] of cline_t;
  mem: array [line_t] of value_t;
  dir: dir_t;
  tt: array [line_t] of entry_rec_t;

  -- messages in flight, at most one per cache, line and class
  rsp: array [cache_t] of array [line_t] of home_rsp_t;
  snp: array [cache_t] of array [line_t] of snp_op_t;
  ans: array [cache_t] of array [line_t] of cache_rsp_t;

-- cache side

function outstanding(c: cache_t): 0..2;
var n: 0..2;
begin
  n := 0;
  for l: line_t do
    if !isundefined(cache[c][l].pend) then n := n + 1; end;
  end;
  return n;
end;

function exclusive_holder(c: cache_t; l: line_t): boolean;
begin
  return cache[c][l].state = CE | cache[c][l].state = CM | !isundefined(cache[c][l].wb_value);
end;

function holder(c: cache_t; l: line_t): boolean;
begin
  return cache[c][l].state != CI | !isundefined(cache[c][l].wb_value);
end;

procedure answer(c: cache_t; l: line_t; op: cache_rsp_op_t);
begin
  if !isundefined(ans[c][l].op) then error "second answer in flight for one line"; end;
  ans[c][l].op := op;
  undefine ans[c][l].value;
end;

-- a write leaves every other copy of the line stale, in memory, in the table and in flight
procedure stale(l: line_t);
begin
  mem[l] := false;
  if !isundefined(tt[l].data) then tt[l].data := false; end;
  for c: cache_t do
    if cache[c][l].state != CI then cache[c][l].value := false; end;
    if !isundefined(cache[c][l].wb_value) then cache[c][l].wb_value := false; end;
    if !isundefined(rsp[c][l].value) then rsp[c][l].value := false; end;
    if !isundefined(ans[c][l].value) then ans[c][l].value := false; end;
  end;
end;

-- home side

function is_active(l: line_t): boolean;
begin
  return !isundefined(tt[l].binv);
end;

function allocates(op: req_op_t): boolean;
begin
  return op = RD_SHARED | op = RD_UNIQUE | op = CLEAN_UNIQUE;
end;

function popcount(v: vector_t): count_t;
var n: count_t;
begin
  n := 0;
  for c: cache_t do
    if v[c] then n := n + 1; end;
  end;
  return n;
end;

-- a request is looked up once its line is idle and, for a miss that needs the way, once the way
-- is not held and an entry is free for the back-invalidation
function can_lookup(c: cache_t; l: line_t): boolean;
begin
  if !cache[c][l].sent then return false; end;
  if is_active(l) then return false; end;
  if allocates(cache[c][l].pend) & dir.valid then
    if dir.line != l then
      if is_active(dir.line) then return false; end;
    end;
  end;
  return true;
end;

procedure new_entry(i: line_t);
begin
  undefine tt[i];
  tt[i].binv := false;
  tt[i].acks := 0;
  tt[i].owner := false;
  tt[i].rd_clean := false;
  tt[i].need_wr := false;
  tt[i].exp_cack := false;
  tt[i].exp_wbd := false;
  tt[i].wb_keep := false;
end;

procedure set_snoop(i: line_t; op: snp_op_t; v: vector_t);
begin
  if popcount(v) > 0 then
    tt[i].snp := op;
    tt[i].mask := v;
  end;
end;

procedure install(l: line_t; excl: boolean; v: vector_t);
begin
  dir.valid := true;
  dir.line := l;
  dir.excl := excl;
  dir.vec := v;
end;

procedure invalidate_way();
begin
  dir.valid := false;
  undefine dir.line;
  undefine dir.excl;
  undefine dir.vec;
end;

procedure remove_holder(r: cache_t);
begin
  dir.vec[r] := false;
  if popcount(dir.vec) = 0 then invalidate_way(); end;
end;

-- frees the entry when no job is left, and undefines what it no longer needs
procedure tidy(i: line_t);
begin
  if !is_active(i) then return; end;
  if !tt[i].need_wr & isundefined(tt[i].rsp) then
    undefine tt[i].data;
  end;
  if isundefined(tt[i].snp) & tt[i].acks = 0 & !tt[i].rd_clean & !tt[i].need_wr &
     isundefined(tt[i].rsp) & !tt[i].exp_cack & !tt[i].exp_wbd then
    undefine tt[i];
  end;
end;

-- a send that stalls at the home and a slow channel look the same to every agent, so the
-- snoop and the response enter their channels as soon as they are ready
procedure send_ready(i: line_t);
var
  c: cache_t;
  l: line_t;
begin
  if !is_active(i) then return; end;
  l := i;

  if !isundefined(tt[i].snp) then
    for d: cache_t do
      if tt[i].mask[d] then
        if !isundefined(snp[d][l]) then error "second snoop in flight for one line"; end;
        snp[d][l] := tt[i].snp;
      end;
    end;
    tt[i].acks := popcount(tt[i].mask);
    undefine tt[i].snp;
    undefine tt[i].mask;
  end;

  if !isundefined(tt[i].rsp) & tt[i].acks = 0 &
     ((tt[i].rsp != DATA_S & tt[i].rsp != DATA_E) | !isundefined(tt[i].data)) then
    c := tt[i].src;
    if !isundefined(rsp[c][l].op) then error "second response in flight for one line"; end;
    rsp[c][l].op := tt[i].rsp;
    if tt[i].rsp = DATA_S | tt[i].rsp = DATA_E then
      rsp[c][l].value := tt[i].data;
    else
      undefine rsp[c][l].value;
    end;
    switch tt[i].rsp
    case DATA_S, DATA_E, GRANT_E: tt[i].exp_cack := WAIT_FOR_COMP_ACK;
    case WB_GO: tt[i].exp_wbd := true;
    else
    end;
    undefine tt[i].rsp;
  end;

  tidy(i);
end;

procedure action(i: line_t; r: cache_t; l: line_t; op: req_op_t; hit: boolean; v: vector_t);
begin
  switch op
  case RD_SHARED:
    tt[i].rsp := DATA_S;
    if !hit then
      tt[i].data := mem[l];
      tt[i].rsp := DATA_E;
      install(l, true, v);
    elsif !dir.excl then
      tt[i].data := mem[l];
      dir.vec[r] := true;
    else
      set_snoop(i, SNP_SHARE, dir.vec);
      tt[i].owner := true;
      tt[i].rd_clean := true;
      dir.excl := false;
      dir.vec[r] := true;
    end;

  case RD_UNIQUE, CLEAN_UNIQUE:
    tt[i].rsp := DATA_E;
    if !hit then
      tt[i].data := mem[l];
    elsif dir.excl then
      set_snoop(i, SNP_INV, dir.vec);
      tt[i].owner := true;
      tt[i].rd_clean := true;
    else
      if op = CLEAN_UNIQUE & dir.vec[r] then
        tt[i].rsp := GRANT_E;
      else
        tt[i].data := mem[l];
      end;
      dir.vec[r] := false;
      set_snoop(i, SNP_INV, dir.vec);
    end;
    install(l, true, v);

  case WRITE_BACK:
    tt[i].rsp := WB_GO;
    if hit then
      if dir.excl & dir.vec[r] then
        tt[i].wb_keep := true;
        invalidate_way();
      else
        remove_holder(r);
      end;
    end;

  case EVICT:
    tt[i].rsp := EVICT_ACK;
    if hit then remove_holder(r); end;
  end;
end;

procedure lookup(r: cache_t; l: line_t);
var
  i: line_t;
  b: line_t;
  op: req_op_t;
  hit: boolean;
  v: vector_t;
begin
  op := cache[r][l].pend;
  cache[r][l].sent := false;
  i := l;
  new_entry(i);
  tt[i].src := r;
  tt[i].op := op;
  hit := dir.valid;
  if hit then hit := dir.line = l; end;
  for c: cache_t do v[c] := false; end;
  v[r] := true;
  undefine b;

  -- back-invalidation of the way's line
  if !hit & allocates(op) & dir.valid then
    b := dir.line;
    new_entry(b);
    tt[b].binv := true;
    set_snoop(b, SNP_INV, dir.vec);
    tt[b].owner := dir.excl;
    invalidate_way();
  end;

  if hit & allocates(op) & dir.excl & dir.vec[r] then
    tt[i].rsp := ERR;
  else
    action(i, r, l, op, hit, v);
  end;
  send_ready(i);
  if !isundefined(b) then send_ready(b); end;
end;

startstate
begin
  for c: cache_t do
    for l: line_t do
      cache[c][l].state := CI;
      undefine cache[c][l].value;
      undefine cache[c][l].pend;
      cache[c][l].sent := false;
      undefine cache[c][l].wb_value;
    end;
  end;
  for l: line_t do
    mem[l] := true;
  end;
  invalidate_way();
  undefine tt;
  undefine rsp;
  undefine snp;
  undefine ans;
end;

-- cache requests

ruleset c: cache_t; l: line_t; op: req_op_t do
rule "cache sends a request"
  isundefined(cache[c][l].pend) & outstanding(c) < MAX_OUT &
  (((op = RD_SHARED | op = RD_UNIQUE) & cache[c][l].state = CI) |
   (op = CLEAN_UNIQUE & cache[c][l].state = CS) |
   (op = EVICT & (cache[c][l].state = CS | cache[c][l].state = CE)) |
   (op = WRITE_BACK & (cache[c][l].state = CE | cache[c][l].state = CM)))
==>
begin
  if op = WRITE_BACK then
    cache[c][l].wb_value := cache[c][l].value;
  end;
  if op = WRITE_BACK | op = EVICT then
    cache[c][l].state := CI;
    undefine cache[c][l].value;
  end;
  cache[c][l].pend := op;
  cache[c][l].sent := true;
end;
end;

ruleset c: cache_t; l: line_t do
rule "cache writes"
  cache[c][l].state = CE
==>
begin
  if !cache[c][l].value then error "write to a stale copy"; end;
  stale(l);
  cache[c][l].state := CM;
  cache[c][l].value := true;
end;
end;

-- cache receives a response

ruleset c: cache_t; l: line_t do
rule "cache receives a response"
  !isundefined(rsp[c][l].op)
==>
var
  m: home_rsp_t;
  p: req_op_t;
begin
  m := rsp[c][l];
  undefine rsp[c][l];
  if m.op = ERR then error "ERR to a cache that follows the rules"; end;
  if isundefined(cache[c][l].pend) then error "response without a request"; end;
  if cache[c][l].sent then error "response before the lookup"; end;
  p := cache[c][l].pend;
  switch m.op
  case DATA_S, DATA_E:
    if p = WRITE_BACK | p = EVICT then error "data for a write-back or evict"; end;
    if m.op = DATA_S & p != RD_SHARED then error "DATA_S for an exclusive request"; end;
    if cache[c][l].state != CI then error "data for a line held"; end;
    cover "CLEAN_UNIQUE that lost its copy takes DATA_E" p = CLEAN_UNIQUE;
    if !m.value then error "read returns a stale value"; end;
    cache[c][l].state := (m.op = DATA_S ? CS : CE);
    cache[c][l].value := m.value;
    undefine cache[c][l].pend;
    if WAIT_FOR_COMP_ACK then answer(c, l, COMP_ACK); end;
  case GRANT_E:
    if p != CLEAN_UNIQUE then error "GRANT_E for a request other than CLEAN_UNIQUE"; end;
    if cache[c][l].state != CS then error "GRANT_E to a cache that lost its copy"; end;
    cache[c][l].state := CE;
    undefine cache[c][l].pend;
    if WAIT_FOR_COMP_ACK then answer(c, l, COMP_ACK); end;
  case WB_GO:
    if p != WRITE_BACK then error "WB_GO for a request other than WRITE_BACK"; end;
    cover "WB_GO after a snoop took the buffered line" isundefined(cache[c][l].wb_value);
    answer(c, l, WB_DATA);
    if !isundefined(cache[c][l].wb_value) then
      ans[c][l].value := cache[c][l].wb_value;
      undefine cache[c][l].wb_value;
    end;
    undefine cache[c][l].pend;
  case EVICT_ACK:
    if p != EVICT then error "EVICT_ACK for a request other than EVICT"; end;
    undefine cache[c][l].pend;
  else
  end;
end;
end;

-- cache answers a snoop from any state

ruleset c: cache_t; l: line_t do
rule "cache answers a snoop"
  !isundefined(snp[c][l])
==>
var op: snp_op_t;
begin
  op := snp[c][l];
  undefine snp[c][l];
  answer(c, l, SNP_ACK);
  if cache[c][l].state = CM then
    ans[c][l].value := cache[c][l].value;
  elsif !isundefined(cache[c][l].wb_value) then
    cover "snoop takes a line from the write-back buffer" true;
    ans[c][l].value := cache[c][l].wb_value;
    undefine cache[c][l].wb_value;
  end;
  if !isundefined(cache[c][l].pend) then
    cover "snoop meets a pending CLEAN_UNIQUE" cache[c][l].pend = CLEAN_UNIQUE & cache[c][l].state = CS;
  end;
  if op = SNP_INV then
    cache[c][l].state := CI;
    undefine cache[c][l].value;
  elsif cache[c][l].state != CI then
    cache[c][l].state := CS;
  end;
end;
end;

-- home

ruleset c: cache_t; l: line_t do
rule "home looks up a request"
  can_lookup(c, l)
==>
begin
  cover "back-invalidation of an exclusive line" allocates(cache[c][l].pend) & dir.valid &
    dir.excl & dir.line != l;
  lookup(c, l);
end;
end;

ruleset i: line_t do
rule "memory write"
  is_active(i) & tt[i].need_wr
==>
begin
  mem[i] := tt[i].data;
  tt[i].need_wr := false;
  send_ready(i);
end;
end;

-- every answer that the entry does not expect is an error

ruleset c: cache_t; l: line_t do
rule "home receives an answer"
  !isundefined(ans[c][l].op)
==>
var
  m: cache_rsp_t;
  i: line_t;
begin
  m := ans[c][l];
  undefine ans[c][l];
  i := l;
  if !is_active(i) then error "answer for a line without a transaction"; end;
  switch m.op
  case SNP_ACK:
    if !isundefined(tt[i].snp) | tt[i].acks = 0 then error "ack not expected"; end;
    tt[i].acks := tt[i].acks - 1;
    if !isundefined(m.value) then
      if !tt[i].owner then error "ack with data to a snoop of a shared line"; end;
      if !isundefined(tt[i].data) then error "second line for one entry"; end;
      cover "owner's ack with dirty data for a request" !tt[i].binv;
      cover "owner's ack with dirty data for a back-invalidation" tt[i].binv;
      tt[i].data := m.value;
      tt[i].need_wr := true;
      tt[i].rd_clean := false;
    elsif tt[i].rd_clean then
      tt[i].rd_clean := false;
      tt[i].data := mem[l];
    end;
  case COMP_ACK:
    if !tt[i].exp_cack then error "COMP_ACK not expected"; end;
    if tt[i].src != c then error "COMP_ACK from a cache other than the requester"; end;
    tt[i].exp_cack := false;
  case WB_DATA:
    if !tt[i].exp_wbd then error "WB_DATA not expected"; end;
    if tt[i].src != c then error "WB_DATA from a cache other than the requester"; end;
    tt[i].exp_wbd := false;
    if !isundefined(m.value) then
      if !tt[i].wb_keep then error "WB_DATA with data from a cache that is not the owner"; end;
      tt[i].data := m.value;
      tt[i].need_wr := WB_DATA_KEPT;
    end;
  end;
  send_ready(i);
end;
end;

-- single writer, counting a line in a write-back buffer as held
invariant "single writer"
  forall l: line_t do
    forall c: cache_t do
      exclusive_holder(c, l) ->
        forall d: cache_t do d = c | !holder(d, l) endforall
    endforall
  endforall;

invariant "every copy holds the last write"
  forall l: line_t do
    forall c: cache_t do
      (cache[c][l].state = CI | cache[c][l].value) &
      (isundefined(cache[c][l].wb_value) | cache[c][l].wb_value)
    endforall
  endforall;

-- a holder missing from the vector must have an invalidation on its way to it, or its own
-- write-back under way
invariant "the directory covers every holder"
  forall l: line_t do
    forall c: cache_t do
      holder(c, l) ->
        ((dir.valid & dir.line = l & dir.vec[c]) |
         (is_active(l) & !tt[l].binv & tt[l].src = c & tt[l].op = WRITE_BACK) |
         (!isundefined(snp[c][l]) & snp[c][l] = SNP_INV))
    endforall
  endforall;

liveness "every request completes"
  forall l: line_t do !is_active(l) endforall &
  forall c: cache_t do
    forall l: line_t do
      isundefined(cache[c][l].pend) & isundefined(rsp[c][l].op) & isundefined(snp[c][l]) &
      isundefined(ans[c][l].op)
    endforall
  endforall;

cover "a request waits behind a back-invalidation of its line"
  exists c: cache_t do
    exists l: line_t do
      cache[c][l].sent & is_active(l) & tt[l].binv
    endexists
  endexists;
