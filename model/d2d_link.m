const
  WINDOW: 2;
  SEQ_SPACE: 4;
  IN_FLIGHT: 1;
  -- flits each router sends, in packets of a head and a tail, and the flits of both together
  FLITS: 2;
  TOTAL_FLITS: 2;
  VCS: 1;
  DEPTH: 1;
  RETRAIN_REWINDS: 2;
  -- false: both ends start in ACTIVE and never retrain
  TRAINING: true;
  -- a reset of either end alone, and later the survivor's own reset while it is DOWN
  RESETS: false;
  -- false: any two TREQs end REQ, whatever their FRESH bits
  FRESH_MUST_MATCH: true;
  -- steps that a received TREQ restarts: 0 every step after REQ, 1 those after the far TACK, 2
  -- MAP and READY
  TREQ_RESTARTS: 2;
  -- true: a TACK received in step REQ counts for the next step
  TACK_IN_REQ: false;
  -- TREQ restarts of a later step in a row without a fault that count as a livelock, 0 never
  RESTART_LIMIT: 4;
  -- when been_active is set: 0 on entering the guard, 1 at the end of the guard, 2 at the first
  -- good frame received in the guard or ACTIVE
  BEEN_ACTIVE_AT: 2;
  -- true: two FRESH TREQs flush the queue and replay buffer of any end, which then trains on
  FRESH_FLUSHES: false;
  -- true: the receiver takes the ACK field of a bad frame, which may hold any value
  BAD_FRAME_ACK: false;

type
  end_t: scalarset(2);
  seq_t: 0..SEQ_SPACE - 1;
  entry_t: 0..WINDOW - 1;
  flit_t: 0..FLITS - 1;
  flits_t: 0..FLITS;
  vc_t: 0..VCS - 1;
  depth_t: 0..DEPTH;
  gen_t: 0..1;
  rewinds_t: 0..RETRAIN_REWINDS;
  slot_t: 0..IN_FLIGHT - 1;
  fill_t: 0..IN_FLIGHT;
  words_t: 0..2;

  kind_t: enum {DATA, IDLE, BAD, TREQ_WORD, TACK_WORD, PATTERN, MAP_WORD, READY_WORD, DOWN_WORD};
  link_t: enum {TRAIN, GUARD, ACTIVE, FAILED, DOWN};
  step_t: enum {REQ, ACK, PRBS, MAP, READY};

  -- an undefined field is absent: a frame without a flit or without a credit
  body_t: record
    flit: flit_t;
    credit: vc_t;
  end;

  -- gen is the sender's generation, the number of its resets, and is not sent on the bond
  message_t: record
    kind: kind_t;
    seq: seq_t;
    body: body_t;
    ack: seq_t;
    nak: boolean;
    fresh: boolean;
    gen: gen_t;
  end;

  channel_t: array [slot_t] of message_t;

  -- one end: its router, the adapter's queue and credit counts, sender, receiver and link
  -- controller; training fields are undefined outside TRAIN, replay entries outside the window,
  -- rewind while no rewind runs, and paired until the end has been ACTIVE
  node_t: record
    gen: gen_t;
    sent: flits_t;
    credit: array [vc_t] of depth_t;
    held: array [vc_t] of depth_t;
    taken: flits_t;
    taken_gen: gen_t;
    open: array [vc_t] of boolean;

    queued: flits_t;
    pend: array [vc_t] of depth_t;
    acc: array [vc_t] of depth_t;

    oldest: seq_t;
    next: seq_t;
    replay: array [entry_t] of body_t;
    rewind: seq_t;
    holdoff: boolean;
    rewinds: rewinds_t;

    expect: seq_t;
    nak_req: boolean;
    ack_news: boolean;

    link: link_t;
    been_active: boolean;
    paired: gen_t;
    step: step_t;
    treq_sent: words_t;
    treq_seen: words_t;
    fresh_last: boolean;
    fresh_before: boolean;
    far_tack: boolean;
    far_pattern: boolean;
    far_map: boolean;
    far_ready: boolean;
    word_sent: boolean;
  end;

var
  node: array [end_t] of node_t;
  -- restarts by TREQ since the last lost word, timeout, retrain trigger, reset or guard
  restarts: 0..RESTART_LIMIT;
  -- chan[e] holds what end e has sent, oldest in slot 0
  chan: array [end_t] of channel_t;

-- helpers

function other(e: end_t): end_t;
begin
  for f: end_t do
    if f != e then return f; end;
  end;
  error "no other end";
end;

function fill(e: end_t): fill_t;
var n: fill_t;
begin
  n := 0;
  for i: slot_t do
    if !isundefined(chan[e][i].kind) then n := n + 1; end;
  end;
  return n;
end;

procedure push(e: end_t; m: message_t);
var n: fill_t;
begin
  n := fill(e);
  if n = IN_FLIGHT then error "send into a full channel"; end;
  chan[e][n] := m;
end;

procedure pop(e: end_t);
begin
  for i: slot_t do
    if i < IN_FLIGHT - 1 then
      chan[e][i] := chan[e][i + 1];
    else
      undefine chan[e][i];
    end;
  end;
end;

function vc_of(i: flit_t): vc_t;
begin
  return (i / 2) % VCS;
end;

function outstanding(e: end_t): 0..SEQ_SPACE - 1;
begin
  return (node[e].next + SEQ_SPACE - node[e].oldest) % SEQ_SPACE;
end;

function slot(s: seq_t): entry_t;
begin
  return s % WINDOW;
end;

function any_pending(e: end_t): boolean;
begin
  for v: vc_t do
    if node[e].pend[v] > 0 then return true; end;
  end;
  return false;
end;

function active(e: end_t): boolean;
begin
  return node[e].link = ACTIVE;
end;

function listening(e: end_t): boolean;
begin
  return node[e].link = GUARD | node[e].link = ACTIVE;
end;

function frame_on_bond(e: end_t): boolean;
begin
  for i: slot_t do
    if !isundefined(chan[e][i].kind) then
      if chan[e][i].kind = DATA | chan[e][i].kind = IDLE then return true; end;
    end;
  end;
  return false;
end;

-- once both ends are in the guard or ACTIVE, each receives a frame of the other within the bond
-- latency; a retrain trigger is far rarer, so the model lets none fall inside that window
function settled(e: end_t): boolean;
var f: end_t;
begin
  f := other(e);
  if !listening(f) then return true; end;
  return node[e].been_active = node[f].been_active & (node[f].been_active | !frame_on_bond(e));
end;

function can_send_sequenced(e: end_t): boolean;
begin
  if !active(e) then return false; end;
  if !isundefined(node[e].rewind) then return true; end;
  return outstanding(e) < WINDOW & (node[e].queued < node[e].sent | any_pending(e));
end;

-- the last two TREQs seen end step REQ in DOWN or ACK, or leave it waiting for more
function down_pair(e: end_t): boolean;
begin
  return node[e].been_active & node[e].fresh_last & node[e].fresh_before;
end;

function flush_pair(e: end_t): boolean;
begin
  return FRESH_FLUSHES & node[e].fresh_last & node[e].fresh_before;
end;

function ack_pair(e: end_t): boolean;
begin
  if !FRESH_MUST_MATCH then return true; end;
  return node[e].fresh_last = !node[e].been_active & node[e].fresh_before = !node[e].been_active;
end;

function req_done(e: end_t): boolean;
begin
  if node[e].treq_sent < 2 | node[e].treq_seen < 2 then return false; end;
  return down_pair(e) | flush_pair(e) | ack_pair(e);
end;

-- state changes

procedure clear_training(e: end_t);
begin
  undefine node[e].step;
  undefine node[e].treq_sent;
  undefine node[e].treq_seen;
  undefine node[e].fresh_last;
  undefine node[e].fresh_before;
  undefine node[e].far_tack;
  undefine node[e].far_pattern;
  undefine node[e].far_map;
  undefine node[e].far_ready;
  undefine node[e].word_sent;
end;

procedure start_req(e: end_t);
begin
  node[e].link := TRAIN;
  node[e].step := REQ;
  node[e].treq_sent := 0;
  node[e].treq_seen := 0;
  undefine node[e].fresh_last;
  undefine node[e].fresh_before;
  node[e].far_tack := false;
  node[e].far_pattern := false;
  undefine node[e].far_map;
  undefine node[e].far_ready;
  undefine node[e].word_sent;
end;

procedure count_treq(e: end_t; fresh: boolean);
begin
  if node[e].treq_seen < 2 then node[e].treq_seen := node[e].treq_seen + 1; end;
  if !isundefined(node[e].fresh_last) then node[e].fresh_before := node[e].fresh_last; end;
  node[e].fresh_last := fresh;
end;

-- frames stop; the replay restarts from the oldest unacknowledged frame on entering ACTIVE,
-- and a NAK request is taken by a frame that is built but not sent
procedure enter_train(e: end_t);
begin
  start_req(e);
  undefine node[e].rewind;
  node[e].holdoff := false;
  node[e].nak_req := false;
  node[e].ack_news := false;
end;

procedure free_window(e: end_t);
begin
  for i: entry_t do
    if (i + WINDOW - slot(node[e].oldest)) % WINDOW >= outstanding(e) then
      undefine node[e].replay[i];
    end;
  end;
end;

-- the queue and the replay buffer are dropped and their credits returned to the router
procedure drop_all(e: end_t);
begin
  node[e].queued := node[e].sent;
  node[e].oldest := node[e].next;
  free_window(e);
  undefine node[e].rewind;
  for v: vc_t do
    node[e].credit[v] := node[e].credit[v] + node[e].acc[v];
    node[e].acc[v] := 0;
    node[e].pend[v] := 0;
  end;
end;

procedure enter_down(e: end_t);
begin
  node[e].link := DOWN;
  clear_training(e);
  drop_all(e);
  node[e].holdoff := false;
  node[e].nak_req := false;
  node[e].ack_news := false;
  node[e].rewinds := 0;
end;

procedure mark_active(e: end_t);
begin
  if !node[e].been_active then
    node[e].been_active := true;
    node[e].paired := node[other(e)].gen;
  end;
end;

procedure enter_guard(e: end_t);
var f: end_t;
begin
  f := other(e);
  -- a survivor can still enter the guard on a READY sent before the far reset, and then sees
  -- only training words, so the check is made at the reset end
  if node[f].been_active then
    if node[f].paired != node[e].gen then
      error "a reset end trains with a far end that has been ACTIVE since before the reset";
    end;
  end;
  node[e].link := GUARD;
  restarts := 0;
  clear_training(e);
  if BEEN_ACTIVE_AT = 0 then mark_active(e); end;
end;

-- move through the training steps as far as the words seen and sent allow
procedure advance(e: end_t);
begin
  if node[e].link != TRAIN then return; end;
  if node[e].step = REQ & req_done(e) then
    if down_pair(e) then
      enter_down(e);
      return;
    end;
    if flush_pair(e) then
      drop_all(e);
    end;
    node[e].step := ACK;
    node[e].word_sent := false;
    undefine node[e].treq_sent;
    undefine node[e].treq_seen;
    undefine node[e].fresh_last;
    undefine node[e].fresh_before;
  end;
  if node[e].step = ACK & node[e].word_sent then
    node[e].step := PRBS;
    node[e].word_sent := false;
  end;
  if node[e].step = PRBS & node[e].word_sent & node[e].far_pattern then
    node[e].step := MAP;
    node[e].word_sent := false;
    undefine node[e].far_tack;
    undefine node[e].far_pattern;
    node[e].far_map := false;
  end;
  if node[e].step = MAP & node[e].word_sent & node[e].far_map then
    node[e].step := READY;
    node[e].word_sent := false;
    undefine node[e].far_map;
    node[e].far_ready := false;
  end;
  if node[e].step = READY & node[e].word_sent & node[e].far_ready then
    enter_guard(e);
  end;
end;

procedure fail_attempt(e: end_t; to_failed: boolean);
begin
  restarts := 0;
  if to_failed then
    node[e].link := FAILED;
    clear_training(e);
  else
    start_req(e);
  end;
end;

procedure start_rewind(e: end_t);
var limit: boolean;
begin
  if outstanding(e) = 0 then return; end;
  limit := false;
  cover "a rewind restarts a rewind" !isundefined(node[e].rewind);
  node[e].rewind := node[e].oldest;
  node[e].holdoff := true;
  if TRAINING & RETRAIN_REWINDS > 0 then
    if node[e].rewinds = RETRAIN_REWINDS - 1 & settled(e) then
      limit := true;
      node[e].rewinds := 0;
      restarts := 0;
      enter_train(e);
    elsif node[e].rewinds < RETRAIN_REWINDS - 1 then
      node[e].rewinds := node[e].rewinds + 1;
    end;
  end;
  cover "rewinds without progress start a retrain" !TRAINING | RETRAIN_REWINDS = 0 | limit;
end;

-- cumulative ACK k from a frame sent by the far end in generation g
procedure take_ack(e: end_t; k: seq_t; g: gen_t);
var
  f: end_t;
  n: 0..SEQ_SPACE - 1;
  offset: 0..SEQ_SPACE - 1;
  delivered: 0..SEQ_SPACE - 1;
begin
  f := other(e);
  n := outstanding(e);
  offset := (k + SEQ_SPACE - node[e].oldest) % SEQ_SPACE;
  if offset >= n then
    -- acks arrive in order, so one outside the window repeats the last one
    if offset != SEQ_SPACE - 1 then error "an ACK behind the last one"; end;
    return;
  end;
  if g = node[f].gen then
    delivered := (node[f].expect + SEQ_SPACE - node[e].oldest) % SEQ_SPACE;
    if delivered <= offset then
      error "an ACK frees a frame that the far end has not delivered";
    end;
  end;
  node[e].oldest := (k + 1) % SEQ_SPACE;
  free_window(e);
  node[e].rewinds := 0;
  if !isundefined(node[e].rewind) then
    -- the replay pointer never trails the oldest unacknowledged frame
    if (node[e].rewind + SEQ_SPACE - node[e].oldest) % SEQ_SPACE >= outstanding(e) then
      if outstanding(e) = 0 then
        undefine node[e].rewind;
      else
        node[e].rewind := node[e].oldest;
      end;
    end;
  end;
end;

procedure take_nak(e: end_t);
begin
  if !active(e) then return; end;
  if node[e].holdoff then
    cover "a NAK is ignored in the holdoff" outstanding(e) > 0;
    return;
  end;
  start_rewind(e);
end;

procedure deliver_flit(e: end_t; i: flit_t; g: gen_t);
var v: vc_t;
begin
  v := vc_of(i);
  if isundefined(node[e].taken_gen) then
    if i != 0 then error "the first flit after a reset is not the first of its stream"; end;
    node[e].taken_gen := g;
  end;
  if g != node[e].taken_gen then error "a flit from another generation of the far router"; end;
  if i != node[e].taken then error "a flit is lost, duplicated or out of order"; end;
  if i % 2 = 0 then
    if node[e].open[v] then error "a head inside an open packet"; end;
    node[e].open[v] := true;
  else
    if !node[e].open[v] then error "a tail without its head"; end;
    node[e].open[v] := false;
  end;
  if node[e].held[v] = DEPTH then error "overrun of the router's input buffer"; end;
  node[e].held[v] := node[e].held[v] + 1;
  node[e].taken := node[e].taken + 1;
end;

procedure deliver_credit(e: end_t; v: vc_t);
begin
  if node[e].acc[v] = 0 then error "a credit for no flit"; end;
  if node[e].credit[v] = DEPTH then error "a credit beyond the buffer depth"; end;
  node[e].acc[v] := node[e].acc[v] - 1;
  node[e].credit[v] := node[e].credit[v] + 1;
end;

-- a good frame at an end whose receiver is on
procedure take_frame(e: end_t; m: message_t);
var d: 0..SEQ_SPACE - 1;
begin
  if BEEN_ACTIVE_AT = 2 then mark_active(e); end;
  -- frames still on the bond from before a far reset may arrive, none sent after it
  if !isundefined(node[e].paired) then
    if m.gen > node[e].paired then
      error "an end that has been ACTIVE takes a frame sent after a far reset";
    end;
  end;
  take_ack(e, m.ack, m.gen);
  if m.nak then take_nak(e); end;
  if m.kind = IDLE then return; end;

  node[e].ack_news := true;
  d := (m.seq + SEQ_SPACE - node[e].expect) % SEQ_SPACE;
  if d = 0 then
    if !isundefined(m.body.flit) then deliver_flit(e, m.body.flit, m.gen); end;
    if !isundefined(m.body.credit) then deliver_credit(e, m.body.credit); end;
    node[e].expect := (node[e].expect + 1) % SEQ_SPACE;
  elsif d < WINDOW then
    cover "a frame ahead of E is discarded" true;
    node[e].nak_req := true;
  else
    cover "a replayed duplicate is discarded" true;
  end;
end;

procedure reset_node(e: end_t; g: gen_t);
begin
  undefine node[e];
  node[e].gen := g;
  node[e].sent := 0;
  node[e].taken := 0;
  node[e].queued := 0;
  for v: vc_t do
    node[e].credit[v] := DEPTH;
    node[e].held[v] := 0;
    node[e].open[v] := false;
    node[e].pend[v] := 0;
    node[e].acc[v] := 0;
  end;
  node[e].oldest := 0;
  node[e].next := 0;
  node[e].holdoff := false;
  node[e].rewinds := 0;
  node[e].expect := 0;
  node[e].nak_req := false;
  node[e].ack_news := false;
  node[e].been_active := false;
  start_req(e);
end;

startstate
begin
  for e: end_t do
    reset_node(e, 0);
    if !TRAINING then
      node[e].link := ACTIVE;
      clear_training(e);
      node[e].been_active := true;
      node[e].paired := 0;
    end;
  end;
  undefine chan;
  restarts := 0;
end;

-- routers

ruleset e: end_t do
rule "router sends a flit"
  node[e].sent < FLITS & node[e].credit[vc_of(node[e].sent)] > 0 &
  node[e].sent + node[other(e)].sent < TOTAL_FLITS
==>
var v: vc_t;
begin
  v := vc_of(node[e].sent);
  node[e].sent := node[e].sent + 1;
  if node[e].link = DOWN then
    -- dropped, and its credit returned at once
    node[e].queued := node[e].sent;
  else
    node[e].credit[v] := node[e].credit[v] - 1;
    node[e].acc[v] := node[e].acc[v] + 1;
  end;
end;
end;

ruleset e: end_t; v: vc_t do
rule "router frees a buffer slot and returns its credit"
  node[e].held[v] > 0
==>
begin
  node[e].held[v] := node[e].held[v] - 1;
  if node[e].link != DOWN then
    node[e].pend[v] := node[e].pend[v] + 1;
  end;
end;
end;

-- sender

ruleset e: end_t do
rule "sender sends a sequenced frame"
  fill(e) < IN_FLIGHT & can_send_sequenced(e)
==>
var
  m: message_t;
  s: seq_t;
  credit_vc: vc_t;
begin
  undefine m;
  m.kind := DATA;
  if !isundefined(node[e].rewind) then
    s := node[e].rewind;
    m.body := node[e].replay[slot(s)];
    if (s + 1) % SEQ_SPACE = node[e].next then
      undefine node[e].rewind;
    else
      node[e].rewind := (s + 1) % SEQ_SPACE;
    end;
  else
    s := node[e].next;
    if node[e].queued < node[e].sent then
      m.body.flit := node[e].queued;
      node[e].queued := node[e].queued + 1;
    end;
    undefine credit_vc;
    for v: vc_t do
      if isundefined(credit_vc) & node[e].pend[v] > 0 then credit_vc := v; end;
    end;
    if !isundefined(credit_vc) then
      m.body.credit := credit_vc;
      node[e].pend[credit_vc] := node[e].pend[credit_vc] - 1;
    end;
    node[e].replay[slot(s)] := m.body;
    node[e].next := (s + 1) % SEQ_SPACE;
    -- four sequenced frames of one sender, which take two flits each way
    cover "the sequence number wraps" TOTAL_FLITS < 4 | s = SEQ_SPACE - 1;
    cover "the window fills" outstanding(e) = WINDOW;
  end;
  m.seq := s;
  m.ack := (node[e].expect + SEQ_SPACE - 1) % SEQ_SPACE;
  m.nak := node[e].nak_req;
  node[e].nak_req := false;
  node[e].ack_news := false;
  m.gen := node[e].gen;
  push(e, m);
end;
end;

-- the hardware sends a frame every cycle; the model sends an idle frame only for a NAK, after a
-- sequenced frame arrived, which is when the far sender can be waiting for its ACK, or to a
-- far end in the guard or ACTIVE that has not yet received a good frame
ruleset e: end_t do
rule "sender sends an idle frame"
  fill(e) < IN_FLIGHT & listening(e) & !can_send_sequenced(e) &
  (node[e].nak_req | node[e].ack_news |
   (fill(e) = 0 & listening(other(e)) & !node[other(e)].been_active))
==>
var m: message_t;
begin
  undefine m;
  m.kind := IDLE;
  m.ack := (node[e].expect + SEQ_SPACE - 1) % SEQ_SPACE;
  m.nak := node[e].nak_req;
  node[e].nak_req := false;
  node[e].ack_news := false;
  m.gen := node[e].gen;
  push(e, m);
end;
end;

-- the timeout is longer than the round trip, so it expires only when the bond is empty and the
-- far end owes no answer, that is when an ACK or NAK was lost or ignored
ruleset e: end_t do
rule "replay timer expires"
  active(e) & outstanding(e) > 0 & fill(e) = 0 & fill(other(e)) = 0 &
  !node[other(e)].ack_news & !node[other(e)].nak_req
==>
begin
  cover "a replay timer rewind" true;
  start_rewind(e);
end;
end;

ruleset e: end_t do
rule "NAK holdoff ends"
  node[e].holdoff
==>
begin
  node[e].holdoff := false;
end;
end;

-- link controller

ruleset e: end_t do
rule "link controller sends a training word"
  fill(e) < IN_FLIGHT &
  ((node[e].link = TRAIN &
    ((node[e].step = REQ & !req_done(e)) | (node[e].step != REQ & !node[e].word_sent) |
     (node[e].step = READY & !node[e].far_ready))) |
   node[e].link = DOWN)
==>
var m: message_t;
begin
  undefine m;
  if node[e].link = DOWN then
    m.kind := DOWN_WORD;
  else
    switch node[e].step
    case REQ:
      m.kind := TREQ_WORD;
      m.fresh := !node[e].been_active;
      if node[e].treq_sent < 2 then node[e].treq_sent := node[e].treq_sent + 1; end;
    case ACK:
      m.kind := TACK_WORD;
      node[e].word_sent := true;
    case PRBS:
      m.kind := PATTERN;
      node[e].word_sent := true;
    case MAP:
      m.kind := MAP_WORD;
      node[e].word_sent := true;
    case READY:
      m.kind := READY_WORD;
      node[e].word_sent := true;
    end;
  end;
  push(e, m);
  advance(e);
end;
end;

ruleset e: end_t do
rule "end starts a retrain"
  TRAINING & listening(e) & settled(e)
==>
begin
  restarts := 0;
  enter_train(e);
end;
end;

ruleset e: end_t do
rule "guard ends and the sender rewinds"
  node[e].link = GUARD
==>
begin
  node[e].link := ACTIVE;
  if BEEN_ACTIVE_AT = 1 then mark_active(e); end;
  start_rewind(e);
end;
end;

-- a training timeout is far longer than a word's round trip, so no word is in flight then
ruleset e: end_t; to_failed: boolean do
rule "training step times out"
  node[e].link = TRAIN & fill(e) = 0 & fill(other(e)) = 0
==>
begin
  fail_attempt(e, to_failed);
end;
end;

ruleset e: end_t do
rule "back-off ends"
  node[e].link = FAILED
==>
begin
  restarts := 0;
  start_req(e);
end;
end;

-- a reset of one end alone, or of the survivor in DOWN with its router
ruleset e: end_t do
rule "end and its router are reset"
  RESETS & node[e].gen = 0 &
  (node[other(e)].gen = 0 | node[e].link = DOWN)
==>
var f: end_t;
begin
  f := other(e);
  restarts := 0;
  reset_node(e, 1);
  undefine chan[f];
end;
end;

-- receivers: every message that a state does not expect is an error

ruleset e: end_t; corrupt: boolean; join: boolean; bad_ack: seq_t do
rule "end receives a message"
  !isundefined(chan[other(e)][0].kind) &
  (bad_ack = 0 | (BAD_FRAME_ACK & corrupt)) &
  (!join | (!corrupt & chan[other(e)][0].kind = TREQ_WORD & listening(e)))
==>
var
  f: end_t;
  m: message_t;
  joined: boolean;
  ignored: boolean;
  restarted: boolean;
  held_off: boolean;
begin
  f := other(e);
  m := chan[f][0];
  pop(f);
  joined := false;
  ignored := false;
  restarted := false;
  held_off := false;
  if corrupt then
    undefine m;
    m.kind := BAD;
    restarts := 0;
  end;

  switch node[e].link
  case GUARD, ACTIVE:
    switch m.kind
    case DATA, IDLE:
      take_frame(e, m);
    case BAD:
      node[e].nak_req := true;
      if BAD_FRAME_ACK then take_ack(e, bad_ack, node[f].gen); end;
    case TREQ_WORD:
      -- a bad frame, and after TRAIN_ARM of them the far end's TREQ
      node[e].nak_req := true;
      if join then
        joined := true;
        enter_train(e);
        count_treq(e, m.fresh);
        advance(e);
      end;
    case READY_WORD:
      -- the far end sends READY until it sees ours
      node[e].nak_req := true;
    case TACK_WORD:
      error "TACK at an end in ACTIVE";
    case PATTERN:
      error "PRBS pattern at an end in ACTIVE";
    case MAP_WORD:
      error "MAP at an end in ACTIVE";
    case DOWN_WORD:
      error "DOWN at an end in ACTIVE";
    end;

  case TRAIN:
    switch m.kind
    case DATA, IDLE, BAD:
      -- frames of an end still in ACTIVE or already in the guard, or a word lost to an error
    case TREQ_WORD:
      if (node[e].step = ACK | node[e].step = PRBS) &
         (TREQ_RESTARTS = 2 | (TREQ_RESTARTS = 1 & !node[e].far_tack)) then
        -- the far end sends TREQ until it has seen two, so one can follow this end out of REQ
        ignored := true;
      else
        if node[e].step != REQ then
          restarted := true;
          if RESTART_LIMIT > 0 then
            if restarts = RESTART_LIMIT - 1 then
              error "training restarts itself without a fault";
            end;
            restarts := restarts + 1;
          end;
          start_req(e);
        end;
        count_treq(e, m.fresh);
      end;
    case TACK_WORD:
      switch node[e].step
      case REQ:
        -- the far end leaves REQ after this end, so a TACK here is from an earlier attempt
        if TACK_IN_REQ then node[e].far_tack := true; end;
      case ACK, PRBS:
        node[e].far_tack := true;
      case MAP:
        error "TACK in step MAP";
      case READY:
        error "TACK in step READY";
      end;
    case PATTERN:
      switch node[e].step
      case REQ, ACK, PRBS:
        -- checked only after the far TACK, which may have been lost
        if node[e].far_tack then node[e].far_pattern := true; end;
      case MAP:
        error "PRBS pattern in step MAP";
      case READY:
        error "PRBS pattern in step READY";
      end;
    case MAP_WORD:
      switch node[e].step
      case REQ:
        -- sent before this end restarted training
      case ACK:
        error "MAP in step ACK";
      case PRBS:
        -- the far pattern was lost, so this end waits for its timeout
        if node[e].far_pattern then error "MAP in step PRBS after the far pattern"; end;
      case MAP:
        node[e].far_map := true;
      case READY:
        error "MAP in step READY";
      end;
    case READY_WORD:
      switch node[e].step
      case REQ:
        -- sent before this end restarted training
      case ACK:
        error "READY in step ACK";
      case PRBS:
        error "READY in step PRBS";
      case MAP:
        -- the far MAP was lost, so this end waits for its timeout
        if node[e].far_map then error "READY in step MAP after the far MAP"; end;
      case READY:
        node[e].far_ready := true;
      end;
    case DOWN_WORD:
      held_off := true;
      fail_attempt(e, false);
    end;
    advance(e);

  case FAILED:
    -- not listening

  case DOWN:
    if m.kind = DOWN_WORD then error "DOWN at an end in DOWN"; end;
  end;

  cover "an end joins a retrain from ACTIVE" !TRAINING | joined;
  cover "a TREQ in step ACK or PRBS is ignored" !TRAINING | TREQ_RESTARTS = 0 | ignored;
  cover "a TREQ restarts a later step" !TRAINING | restarted;
  cover "a reset end is held off by DOWN" !RESETS | held_off;
end;
end;

-- invariants

invariant "the window never exceeds the replay depth"
  forall e: end_t do
    outstanding(e) <= WINDOW &
    (isundefined(node[e].rewind) |
     (node[e].rewind + SEQ_SPACE - node[e].oldest) % SEQ_SPACE < outstanding(e))
  endforall;

-- ends of one generation pair: the far receiver's E lies within the sender's window
invariant "the far receiver expects a frame within the window"
  forall e: end_t do
    forall f: end_t do
      e = f | node[e].gen != node[f].gen | node[e].link = DOWN | node[f].link = DOWN |
      (node[f].expect + SEQ_SPACE - node[e].oldest) % SEQ_SPACE <= outstanding(e)
    endforall
  endforall;

invariant "a router at a DOWN end holds all its credits"
  forall e: end_t do
    node[e].link != DOWN | forall v: vc_t do node[e].credit[v] = DEPTH endforall
  endforall;

function undelivered(d: end_t; f: end_t; v: vc_t): flits_t;
var n: flits_t;
begin
  n := 0;
  for i: flit_t do
    if i >= node[f].taken & i < node[d].sent & vc_of(i) = v then n := n + 1; end;
  end;
  return n;
end;

-- credits of f's router for flits of d, in frames not yet delivered at d
function credits_in_flight(f: end_t; d: end_t; v: vc_t): depth_t;
var
  n: depth_t;
  first: 0..SEQ_SPACE - 1;
  s: seq_t;
begin
  n := 0;
  first := (node[d].expect + SEQ_SPACE - node[f].oldest) % SEQ_SPACE;
  for j: 0..WINDOW - 1 do
    if j >= first & j < outstanding(f) then
      s := (node[f].oldest + j) % SEQ_SPACE;
      if !isundefined(node[f].replay[slot(s)].credit) then
        if node[f].replay[slot(s)].credit = v then n := n + 1; end;
      end;
    end;
  end;
  return n;
end;

invariant "credits are conserved"
  forall d: end_t do
    forall f: end_t do
      d = f | node[d].gen != node[f].gen | node[d].link = DOWN | node[f].link = DOWN |
      forall v: vc_t do
        node[d].credit[v] + node[d].acc[v] = DEPTH &
        node[d].credit[v] + undelivered(d, f, v) + node[f].held[v] + node[f].pend[v] +
          credits_in_flight(f, d, v) = DEPTH
      endforall
    endforall
  endforall;

-- after a reset the flits sent before it need not arrive, so every flit of the current
-- generation counts
liveness "every flit is delivered and every credit returned"
  forall e: end_t do
    node[e].link = ACTIVE & node[e].queued = node[e].sent & outstanding(e) = 0 & fill(e) = 0 &
    node[other(e)].taken = node[e].sent &
    (node[e].sent = 0 | node[other(e)].taken_gen = node[e].gen) &
    forall v: vc_t do
      node[e].credit[v] = DEPTH & node[e].held[v] = 0 & node[e].pend[v] = 0
    endforall
  endforall;

cover "every flit sent" forall e: end_t do node[e].sent = FLITS endforall | TOTAL_FLITS < 2 * FLITS;

cover "a retrain with frames unacknowledged"
  !TRAINING | exists e: end_t do node[e].link = TRAIN & outstanding(e) > 0 endexists;

cover "the survivor of a reset enters DOWN"
  !RESETS | exists e: end_t do node[e].link = DOWN endexists;
