const
  BC_STAGES: 2;
  RD_STAGES: 2;
  SWEEP_WINDOW: 8;
  SWEEPS_NEEDED: 2;
  -- ejection buffers in the drain flag: 0 none, 1 the SNP phase-1 buffer only, 2 all
  EJ_IN_FLAG: 2;
  -- ct_stop falls at the edge that ends the switch pulse, so bc_stop is still high in the
  -- bc_switch cycle and no send can be stamped with the retiring epoch
  STOP_AFTER_SWITCH: true;
  MAX_LIVE: 2;
  SAMPLE_DELAY: BC_STAGES + SWEEP_WINDOW + RD_STAGES + 1;

type
  node_t: 0..1;
  port_t: 0..1;
  vcc_t: 0..2;
  kind_t: enum {REQ, TREE, P1, P2};
  cfg_t: enum {CFG_TREE, CFG_SERIAL, CFG_CP_ONE, CFG_CP_HALF};
  work_kind_t: enum {W_REQ, W_TREE, W_SERIAL, W_CP_ONE, W_CP_HALF};
  send_t: enum {NO_SEND, SEND_REQ, SEND_SNP};
  go_t: enum {NO_GO, GO_TREE, GO_SERIAL, GO_CP_ONE, GO_CP_HALF};
  ctrl_state_t: enum {ST_IDLE, ST_STOP, ST_LOAD, ST_DRAIN, ST_SWITCH};
  tile_phase_t: enum {RUNNING, STOPPED, LOADED};

  -- old marks a flit of the epoch that the last switch retired
  flit_t: record
    kind: kind_t;
    old: boolean;
    dest: array [node_t] of boolean;
    contact: node_t;
    resid: array [port_t] of boolean;
  end;

  work_t: record
    kind: work_kind_t;
    old: boolean;
    index: 0..1;
  end;

  bcast_t: record
    stop: boolean;
    load: boolean;
    sweep: boolean;
    epoch_switch: boolean;
  end;

var
  -- controller
  ct_state: ctrl_state_t;
  ct_timer: 0..SAMPLE_DELAY;
  ct_clean: 0..SWEEPS_NEEDED;
  ct_stop: boolean;
  ct_load: boolean;
  ct_sweep: boolean;
  ct_switch: boolean;
  shadow_cfg: cfg_t;

  -- sideband trees, one lane for all tiles
  bcast: array [1..BC_STAGES] of bcast_t;
  rd_flag: array [1..RD_STAGES] of boolean;
  rd_sum: array [1..RD_STAGES] of 0..2;

  -- bank_next is undefined from a switch to the next load
  tile_phase: tile_phase_t;
  bank_run: cfg_t;
  bank_next: cfg_t;

  -- tiles
  work: array [node_t] of work_t;
  ibuf: array [node_t] of array [port_t] of array [vcc_t] of flit_t;
  oreg: array [node_t] of array [port_t] of flit_t;
  ej: array [node_t] of array [vcc_t] of flit_t;
  rq: array [node_t] of flit_t;
  flag: array [node_t] of boolean;

function other(n: node_t): node_t;
begin
  return 1 - n;
end;

function vcc_of(k: kind_t): vcc_t;
begin
  switch k
  case REQ: return 0;
  case TREE: return 1;
  case P1: return 1;
  else return 2;
  end;
end;

function is_flit(f: flit_t): boolean;
begin
  return !isundefined(f.kind);
end;

function has_work(n: node_t): boolean;
begin
  return !isundefined(work[n].kind);
end;

-- held items: which = 0 all, 1 retired epoch, 2 running epoch
function held(which: 0..2): 0..32;
var
  count: 0..32;
  f: flit_t;
begin
  count := 0;
  for n: node_t do
    if has_work(n) then
      if which = 0 | (which = 1) = work[n].old then count := count + 1; end;
    end;
    for i: 0..8 do
      if i = 0 then f := rq[n];
      elsif i <= 2 then f := oreg[n][i - 1];
      elsif i <= 5 then f := ej[n][i - 3];
      else f := ibuf[n][0][i - 6];
      end;
      if is_flit(f) then
        if which = 0 | (which = 1) = f.old then count := count + 1; end;
      end;
    end;
    for c: vcc_t do
      f := ibuf[n][1][c];
      if is_flit(f) then
        if which = 0 | (which = 1) = f.old then count := count + 1; end;
      end;
    end;
  end;
  return count;
end;

function tile_busy(n: node_t): boolean;
begin
  if has_work(n) | is_flit(rq[n]) then return true; end;
  for p: port_t do
    if is_flit(oreg[n][p]) then return true; end;
    for c: vcc_t do
      if is_flit(ibuf[n][p][c]) then return true; end;
    end;
  end;
  if EJ_IN_FLAG >= 1 & is_flit(ej[n][1]) then return true; end;
  if EJ_IN_FLAG = 2 & (is_flit(ej[n][0]) | is_flit(ej[n][2])) then return true; end;
  return false;
end;

-- lookahead at tile n
function route(n: node_t; f: flit_t): flit_t;
var r: flit_t;
begin
  r := f;
  if f.old & !isundefined(bank_next) then
    error "old-epoch flit routed by the new epoch's bank";
  end;
  if f.kind = P1 then
    r.resid[0] := (f.contact = n);
    r.resid[1] := (f.contact != n);
  else
    r.resid[0] := f.dest[n];
    r.resid[1] := f.dest[other(n)];
  end;
  if !r.resid[0] & !r.resid[1] then
    error "flit with an empty residual";
  end;
  return r;
end;

-- copy sent through output p of tile n
function branch(n: node_t; p: port_t; f: flit_t): flit_t;
var b: flit_t;
begin
  b := f;
  undefine b.resid;
  if f.kind != P1 then
    if p = 0 then
      b.dest[other(n)] := false;
    else
      b.dest[n] := false;
    end;
  end;
  return b;
end;

-- next flit of accepted NI work at tile n
function emit(n: node_t; w: work_t): flit_t;
var f: flit_t;
begin
  undefine f;
  f.old := w.old;
  f.dest[0] := true;
  f.dest[1] := true;
  switch w.kind
  case W_REQ:
    f.kind := REQ;
    f.dest[n] := false;
  case W_TREE:
    f.kind := TREE;
  case W_SERIAL:
    f.kind := TREE;
    f.dest[1 - w.index] := false;
  case W_CP_ONE:
    f.kind := P1;
    f.contact := n;
  case W_CP_HALF:
    f.kind := P1;
    f.contact := w.index;
    f.dest[1 - w.index] := false;
  end;
  return f;
end;

function work_flits(k: work_kind_t): 1..2;
begin
  if k = W_SERIAL | k = W_CP_HALF then return 2; end;
  return 1;
end;

function work_for(s: send_t; c: cfg_t): work_kind_t;
begin
  if s = SEND_REQ then return W_REQ; end;
  switch c
  case CFG_TREE: return W_TREE;
  case CFG_SERIAL: return W_SERIAL;
  case CFG_CP_ONE: return W_CP_ONE;
  else return W_CP_HALF;
  end;
end;

function cfg_for(g: go_t): cfg_t;
begin
  switch g
  case GO_TREE: return CFG_TREE;
  case GO_SERIAL: return CFG_SERIAL;
  case GO_CP_ONE: return CFG_CP_ONE;
  else return CFG_CP_HALF;
  end;
end;

-- credit for output p and vc class c
function credit(n: node_t; p: port_t; c: vcc_t): boolean;
begin
  if is_flit(oreg[n][p]) then
    if vcc_of(oreg[n][p].kind) = c then return false; end;
  end;
  if p = 0 then
    return !is_flit(ej[n][c]);
  end;
  return !is_flit(ibuf[other(n)][1][c]);
end;

-- choices that cannot change the next state are left out
function can_send(n: node_t): boolean;
begin
  return !bcast[BC_STAGES].stop & !has_work(n) & held(0) < MAX_LIVE;
end;

function has_output(n: node_t): boolean;
begin
  return is_flit(ej[n][0]) | is_flit(ej[n][2]) | (is_flit(ej[n][1]) & ej[n][1].kind != P1);
end;

startstate
begin
  ct_state := ST_IDLE;
  undefine ct_timer;
  undefine ct_clean;
  ct_stop := false;
  ct_load := false;
  ct_sweep := false;
  ct_switch := false;
  undefine shadow_cfg;
  for i: 1..BC_STAGES do
    bcast[i].stop := false;
    bcast[i].load := false;
    bcast[i].sweep := false;
    bcast[i].epoch_switch := false;
  end;
  for i: 1..RD_STAGES do
    rd_flag[i] := false;
    rd_sum[i] := 0;
  end;
  tile_phase := RUNNING;
  bank_run := CFG_TREE;
  undefine bank_next;
  undefine work;
  undefine ibuf;
  undefine oreg;
  undefine ej;
  undefine rq;
  for n: node_t do
    flag[n] := false;
  end;
end;

ruleset send0: send_t; send1: send_t; ready0: boolean; ready1: boolean; go: go_t do
rule "cycle"
  (go = NO_GO | ct_state = ST_IDLE) &
  (send0 = NO_SEND | can_send(0)) & (send1 = NO_SEND | can_send(1)) &
  (ready0 | has_output(0)) & (ready1 | has_output(1))
==>
var
  b: bcast_t;
  sends: array [node_t] of send_t;
  ready: array [node_t] of boolean;
  taken: array [port_t] of boolean;
  granted: boolean;
  sum: 0..2;
  clean: boolean;
  retire: boolean;
  f: flit_t;
  c: vcc_t;
  n_work: array [node_t] of work_t;
  n_ibuf: array [node_t] of array [port_t] of array [vcc_t] of flit_t;
  n_oreg: array [node_t] of array [port_t] of flit_t;
  n_ej: array [node_t] of array [vcc_t] of flit_t;
  n_rq: array [node_t] of flit_t;
  n_flag: array [node_t] of boolean;
  n_bank_run: cfg_t;
  n_bank_next: cfg_t;
  n_phase: tile_phase_t;
begin
  sends[0] := send0;
  sends[1] := send1;
  ready[0] := ready0;
  ready[1] := ready1;
  b := bcast[BC_STAGES];
  retire := false;

  n_work := work;
  n_ibuf := ibuf;
  undefine n_oreg;
  n_ej := ej;
  n_rq := rq;
  n_bank_run := bank_run;
  if isundefined(bank_next) then
    undefine n_bank_next;
  else
    n_bank_next := bank_next;
  end;
  n_phase := tile_phase;

  -- sticky drain flags
  for n: node_t do
    n_flag[n] := (b.sweep ? tile_busy(n) : flag[n] | tile_busy(n));
  end;

  -- tile view of the broadcast
  switch tile_phase
  case RUNNING:
    if b.load | b.sweep | b.epoch_switch then error "command while running"; end;
    if b.stop then n_phase := STOPPED; end;
  case STOPPED:
    if b.sweep | b.epoch_switch then error "sweep or switch before load"; end;
    if !b.stop then error "stop dropped before switch"; end;
    if b.load then
      if held(1) != 0 then error "bank loaded while a flit of its epoch exists"; end;
      n_bank_next := shadow_cfg;
      n_phase := LOADED;
    end;
  case LOADED:
    if b.load then error "second load"; end;
    if b.epoch_switch then
      if held(2) != 0 then error "tiles switched with an old-epoch flit in the network"; end;
      retire := true;
      n_bank_run := bank_next;
      undefine n_bank_next;
      n_phase := RUNNING;
    elsif !b.stop then
      error "stop dropped before switch";
    end;
  end;

  -- sinks and recycle queues
  for n: node_t do
    if is_flit(ej[n][0]) & ready[n] then
      undefine n_ej[n][0];
    end;
    if is_flit(ej[n][1]) then
      if ej[n][1].kind = P1 then
        if ej[n][1].contact != n then error "phase-1 copy ejected away from its contact"; end;
        if !is_flit(rq[n]) then
          n_rq[n] := ej[n][1];
          undefine n_ej[n][1];
        end;
      elsif ready[n] then
        undefine n_ej[n][1];
      end;
    end;
    if is_flit(ej[n][2]) & ready[n] then
      undefine n_ej[n][2];
    end;
  end;

  -- links and local ejection
  for n: node_t do
    if is_flit(oreg[n][1]) then
      c := vcc_of(oreg[n][1].kind);
      if is_flit(ibuf[other(n)][1][c]) then error "link flit without a credit"; end;
      n_ibuf[other(n)][1][c] := route(other(n), oreg[n][1]);
    end;
    if is_flit(oreg[n][0]) then
      c := vcc_of(oreg[n][0].kind);
      if is_flit(ej[n][c]) then error "ejection without a credit"; end;
      if oreg[n][0].kind != P1 & !oreg[n][0].dest[n] then error "copy ejected outside its mask"; end;
      n_ej[n][c] := oreg[n][0];
    end;
  end;

  -- allocation and switch traversal, link input first
  for n: node_t do
    taken[0] := false;
    taken[1] := false;
    for q: port_t do
      granted := false;
      for v: vcc_t do
        if !granted & is_flit(ibuf[n][1 - q][v]) then
          f := ibuf[n][1 - q][v];
          for o: port_t do
            if f.resid[o] & !taken[o] & credit(n, o, v) then
              taken[o] := true;
              granted := true;
              n_oreg[n][o] := branch(n, o, f);
              n_ibuf[n][1 - q][v].resid[o] := false;
            end;
          end;
          if !n_ibuf[n][1 - q][v].resid[0] & !n_ibuf[n][1 - q][v].resid[1] then
            undefine n_ibuf[n][1 - q][v];
          end;
        end;
      end;
    end;
  end;

  -- injection, recycle queue first
  for n: node_t do
    if is_flit(rq[n]) & !is_flit(ibuf[n][0][2]) then
      f := rq[n];
      f.kind := P2;
      if f.old then error "phase-2 copy injected under the new epoch's bank"; end;
      n_ibuf[n][0][2] := route(n, f);
      undefine n_rq[n];
    elsif has_work(n) then
      f := emit(n, work[n]);
      c := vcc_of(f.kind);
      if !is_flit(ibuf[n][0][c]) then
        if f.old then error "work injected under the new epoch's bank"; end;
        n_ibuf[n][0][c] := route(n, f);
        if work[n].index + 1 < work_flits(work[n].kind) then
          n_work[n].index := work[n].index + 1;
        else
          undefine n_work[n];
        end;
      end;
    end;
  end;

  -- agent sends, stamped with the epoch running in this cycle
  for n: node_t do
    if sends[n] != NO_SEND & can_send(n) then
      n_work[n].kind := work_for(sends[n], bank_run);
      n_work[n].old := false;
      n_work[n].index := 0;
    end;
  end;

  -- a switch at this edge retires everything still held
  if retire then
    for n: node_t do
      if !isundefined(n_work[n].kind) then n_work[n].old := true; end;
      if is_flit(n_rq[n]) then n_rq[n].old := true; end;
      for p: port_t do
        if is_flit(n_oreg[n][p]) then n_oreg[n][p].old := true; end;
        for v: vcc_t do
          if is_flit(n_ibuf[n][p][v]) then n_ibuf[n][p][v].old := true; end;
        end;
      end;
      for v: vcc_t do
        if is_flit(n_ej[n][v]) then n_ej[n][v].old := true; end;
      end;
    end;
  end;

  -- drain reduction tree
  sum := 0;
  for n: node_t do
    if is_flit(rq[n]) then sum := sum + 1; end;
  end;
  clean := !rd_flag[RD_STAGES] & rd_sum[RD_STAGES] = 0;
  for i := RD_STAGES to 2 by -1 do
    rd_flag[i] := rd_flag[i - 1];
    rd_sum[i] := rd_sum[i - 1];
  end;
  rd_flag[1] := flag[0] | flag[1];
  rd_sum[1] := sum;

  -- broadcast tree
  for i := BC_STAGES to 2 by -1 do
    bcast[i] := bcast[i - 1];
  end;
  bcast[1].stop := ct_stop;
  bcast[1].load := ct_load;
  bcast[1].sweep := ct_sweep;
  bcast[1].epoch_switch := ct_switch;

  -- controller
  switch ct_state
  case ST_IDLE:
    if go != NO_GO then
      cover "GO while a phase-1 copy waits in a recycle queue" is_flit(rq[0]) | is_flit(rq[1]);
      shadow_cfg := cfg_for(go);
      ct_stop := true;
      ct_state := ST_STOP;
      ct_timer := BC_STAGES;
    end;
  case ST_STOP:
    if ct_timer = 0 then
      ct_load := true;
      ct_state := ST_LOAD;
      ct_timer := BC_STAGES;
    else
      ct_timer := ct_timer - 1;
    end;
  case ST_LOAD:
    ct_load := false;
    if ct_timer = 0 then
      ct_sweep := true;
      ct_state := ST_DRAIN;
      ct_timer := SAMPLE_DELAY - 1;
      ct_clean := 0;
    else
      ct_timer := ct_timer - 1;
    end;
  case ST_DRAIN:
    ct_sweep := false;
    if ct_timer = 0 then
      if clean then
        cover "clean sweep" true;
        if ct_clean + 1 = SWEEPS_NEEDED then
          if held(0) != 0 then
            error "drained reported while an old-epoch flit or work exists";
          end;
          ct_switch := true;
          if !STOP_AFTER_SWITCH then ct_stop := false; end;
          ct_state := ST_SWITCH;
          undefine ct_timer;
          undefine ct_clean;
        else
          ct_clean := ct_clean + 1;
          ct_sweep := true;
          ct_timer := SAMPLE_DELAY - 1;
        end;
      else
        cover "dirty sweep" true;
        ct_clean := 0;
        ct_sweep := true;
        ct_timer := SAMPLE_DELAY - 1;
      end;
    else
      ct_timer := ct_timer - 1;
    end;
  case ST_SWITCH:
    ct_switch := false;
    ct_stop := false;
    undefine shadow_cfg;
    ct_state := ST_IDLE;
  end;

  for n: node_t do
    if is_flit(rq[n]) & !is_flit(n_rq[n]) & tile_phase != RUNNING then
      cover "phase-2 copy made after STOP" true;
    end;
  end;

  work := n_work;
  ibuf := n_ibuf;
  oreg := n_oreg;
  ej := n_ej;
  rq := n_rq;
  flag := n_flag;
  bank_run := n_bank_run;
  if isundefined(n_bank_next) then
    undefine bank_next;
  else
    bank_next := n_bank_next;
  end;
  tile_phase := n_phase;
end;
end;

invariant "no flit or work of a retired epoch"
  held(1) = 0;

liveness "the change completes"
  ct_state = ST_IDLE;

cover "change under way with a phase-1 copy on the link"
  ct_state = ST_DRAIN & exists n: node_t do
    is_flit(oreg[n][1]) & oreg[n][1].kind = P1 endexists;
