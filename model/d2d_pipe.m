const
  WINDOW: 8;
  SEQ_SPACE: 16;
  NAK_HOLDOFF: 7;
  REPLAY_TIMEOUT: 16;
  GUARD_CYCLES: 8;
  -- cycles from a frame's F0 to the F0 that acts on its ACK, as the stages below are built; it
  -- only tells which covers a size can reach
  ROUND_TRIP: 8;
  -- new frames, corrupted frames and retrains in one run
  FRAMES: 20;
  ERRORS: 4;
  RETRAINS: 1;
  -- false: the source offers a flit in every cycle until FRAMES are sent
  GAPS: false;
  -- a NAK caused by a frame sent before the last rewind never starts another rewind
  NO_NEEDLESS_REWIND: true;
  -- a NAK caused by a frame sent since the last rewind is never ignored
  NO_IGNORED_NAK: true;
  -- the replay timer never expires before the first error
  NO_EARLY_TIMER: true;
  -- new frames while fewer than this are outstanding; WINDOW is right
  WINDOW_LIMIT: 8;
  -- false: a rewind restarts from the oldest frame before this cycle's ACK
  REWIND_FROM_NEW_OLDEST: true;

type
  seq_t: 0..SEQ_SPACE - 1;
  body_t: 0..2 * SEQ_SPACE - 1;
  entry_t: 0..WINDOW - 1;
  holdoff_t: 0..NAK_HOLDOFF;
  timer_t: 0..REPLAY_TIMEOUT - 1;
  guard_t: 1..GUARD_CYCLES;
  kind_t: enum {IDLE, NEW, REPLAY};
  link_t: enum {ACTIVE, TRAIN, GUARD};

  -- the F0 register that F1 reads; body is set for a new frame only
  stage_t: record
    kind: kind_t;
    seq: seq_t;
    body: body_t;
    epoch: boolean;
  end;

  -- a frame on the bond; seq and body undefined for an idle frame, the whole record while the
  -- lanes carry training; epoch is the sender's rewind count modulo two, for the checks only
  frame_t: record
    seq: seq_t;
    body: body_t;
    epoch: boolean;
    bad: boolean;
  end;

  -- what the far sender's frames carry back; epoch is that of the frame that asked for the NAK
  back_t: record
    ack: seq_t;
    nak: boolean;
    epoch: boolean;
    bad: boolean;
  end;

var
  sent: 0..FRAMES;
  errors: 0..ERRORS;
  retrains: 0..RETRAINS;
  link: link_t;
  guard: guard_t;
  entering: boolean;

  -- sender
  oldest: seq_t;
  next: seq_t;
  rewind: seq_t;
  holdoff: holdoff_t;
  timer: timer_t;
  lap: boolean;
  epoch: boolean;
  ram: array [entry_t] of body_t;
  ram_q: body_t;
  f1: stage_t;

  -- lane registers at both dies
  tx: frame_t;
  rx: frame_t;

  -- far receiver
  expect: seq_t;
  expect_lap: boolean;
  nak_req: boolean;
  nak_epoch: boolean;

  -- far sender's F0 register, its lane register, the near RX lane register and the decoded
  -- ACK and NAK that the sender reads in F0
  back_f1: back_t;
  back_tx: back_t;
  back_rx: back_t;
  decoded: back_t;

function distance(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ_SPACE - b) % SEQ_SPACE;
end;

-- the body of a frame is its position in the stream modulo twice the sequence space
function body_of(s: seq_t; l: boolean): body_t;
begin
  return (l ? s + SEQ_SPACE : s);
end;

-- body written for sequence s of the window, counted back from the next new frame
function written_body(s: seq_t): body_t;
begin
  return (body_of(next, lap) + 2 * SEQ_SPACE - distance(next, s)) % (2 * SEQ_SPACE);
end;

function outstanding(): seq_t;
begin
  return distance(next, oldest);
end;

startstate
begin
  sent := 0;
  errors := 0;
  retrains := 0;
  link := ACTIVE;
  undefine guard;
  entering := false;
  oldest := 0;
  next := 0;
  undefine rewind;
  holdoff := 0;
  timer := 0;
  lap := false;
  epoch := false;
  undefine ram;
  undefine ram_q;
  undefine f1;
  undefine tx;
  undefine rx;
  expect := 0;
  expect_lap := false;
  nak_req := false;
  undefine nak_epoch;
  undefine back_f1;
  undefine back_tx;
  undefine back_rx;
  undefine decoded;
end;

-- one firing is one clock cycle; the choices are whether a flit is offered, whether the frame
-- crossing the bond in each direction is corrupted and whether the link retrains
procedure cycle(offered: boolean; corrupt: boolean; corrupt_back: boolean; retrain: boolean);
var
  frames_on: boolean;
  n_link: link_t;
  n_guard: guard_t;
  n_entering: boolean;
  n_oldest: seq_t;
  n_next: seq_t;
  n_rewind: seq_t;
  n_holdoff: holdoff_t;
  n_timer: timer_t;
  n_lap: boolean;
  n_epoch: boolean;
  n_ram: array [entry_t] of body_t;
  n_ram_q: body_t;
  n_f1: stage_t;
  n_tx: frame_t;
  n_rx: frame_t;
  n_expect: seq_t;
  n_expect_lap: boolean;
  n_nak_req: boolean;
  n_nak_epoch: boolean;
  n_back_f1: back_t;
  n_back_tx: back_t;
  n_back_rx: back_t;
  n_decoded: back_t;
  d: seq_t;
  n: seq_t;
  progress: boolean;
  by_nak: boolean;
  by_timer: boolean;
  start: boolean;
  reads: boolean;
  writes: boolean;
  rewind_base: seq_t;
begin
  -- the lanes carry frames in ACTIVE and in the guard, training words otherwise
  frames_on := link != TRAIN & !retrain;

  n_link := link;
  undefine n_guard;
  if !isundefined(guard) then n_guard := guard; end;
  n_entering := false;
  n_oldest := oldest;
  n_next := next;
  undefine n_rewind;
  if !isundefined(rewind) then n_rewind := rewind; end;
  n_holdoff := holdoff;
  n_timer := timer;
  n_lap := lap;
  n_epoch := epoch;
  n_ram := ram;
  n_expect := expect;
  n_expect_lap := expect_lap;
  undefine n_ram_q;
  undefine n_f1;
  undefine n_tx;
  undefine n_rx;
  undefine n_nak_epoch;
  n_nak_req := false;
  undefine n_back_f1;
  undefine n_back_tx;
  undefine n_back_rx;
  undefine n_decoded;

  -- far receiver, cycle 3; a NAK request set here goes into the far sender's next frame
  if frames_on & !isundefined(rx.bad) then
    if rx.bad then
      n_nak_req := true;
      n_nak_epoch := rx.epoch;
    elsif !isundefined(rx.seq) then
      d := distance(rx.seq, expect);
      if d = 0 then
        if rx.body != body_of(expect, expect_lap) then
          error "a flit is lost, duplicated or out of order";
        end;
        n_expect := (expect + 1) % SEQ_SPACE;
        if n_expect = 0 then n_expect_lap := !expect_lap; end;
      elsif d < WINDOW then
        cover "a frame ahead of E" true;
        n_nak_req := true;
        n_nak_epoch := rx.epoch;
      else
        cover "a replayed duplicate" true;
      end;
    end;
  end;

  -- far sender, cycles 4 and 5, carrying E - 1 and the NAK request of the previous decode
  if frames_on then
    n_back_f1.ack := (expect + SEQ_SPACE - 1) % SEQ_SPACE;
    n_back_f1.nak := nak_req;
    if nak_req then n_back_f1.epoch := nak_epoch; end;
    n_back_f1.bad := false;
    n_back_tx := back_f1;
  end;

  -- near RX lane register, cycle 6, and decode, cycle 7; the sender reads the result in cycle 8
  if frames_on & !isundefined(back_tx.bad) then
    n_back_rx := back_tx;
    n_back_rx.bad := corrupt_back;
  end;
  if frames_on & !isundefined(back_rx.bad) then
    if !back_rx.bad then
      n_decoded := back_rx;
    end;
  end;

  -- bond, cycle 2
  if frames_on & !isundefined(tx.bad) then
    n_rx := tx;
    n_rx.bad := corrupt;
  end;

  -- F1, cycle 1: the body of a replayed frame is the RAM output of the read issued in F0
  if frames_on & !isundefined(f1.kind) then
    n_tx.epoch := f1.epoch;
    n_tx.bad := false;
    switch f1.kind
    case IDLE:
    case NEW:
      n_tx.seq := f1.seq;
      n_tx.body := f1.body;
    case REPLAY:
      if isundefined(ram_q) then error "a replay without a RAM read"; end;
      if ram_q != written_body(f1.seq) then error "a replayed frame carries another body"; end;
      n_tx.seq := f1.seq;
      n_tx.body := ram_q;
    end;
  end;

  -- F0, cycle 0: ACK, rewind triggers, then the frame
  progress := false;
  by_nak := false;
  by_timer := false;
  start := false;
  reads := false;
  writes := false;
  rewind_base := oldest;
  if link != TRAIN & !isundefined(decoded.ack) then
    n := outstanding();
    if distance(decoded.ack, oldest) < n then
      if distance(expect, oldest) <= distance(decoded.ack, oldest) then
        error "an ACK frees a frame that the far end has not delivered";
      end;
      n_oldest := (decoded.ack + 1) % SEQ_SPACE;
      progress := true;
    end;
  end;
  if REWIND_FROM_NEW_OLDEST then rewind_base := n_oldest; end;
  n := distance(next, n_oldest);

  -- the replay pointer never trails the oldest unacknowledged frame
  if !isundefined(n_rewind) then
    if n = 0 then
      undefine n_rewind;
    elsif distance(n_rewind, n_oldest) >= n then
      n_rewind := n_oldest;
    end;
  end;

  if link = ACTIVE & !retrain then
    if !isundefined(decoded.ack) then
      if decoded.nak & holdoff = 0 then by_nak := true; end;
    end;

    if progress | n = 0 then
      n_timer := 0;
    elsif timer + 1 >= REPLAY_TIMEOUT then
      by_timer := true;
      n_timer := 0;
    else
      n_timer := timer + 1;
    end;

    start := (entering | by_nak | by_timer) & n > 0;
    if !isundefined(decoded.ack) & !start & n > 0 then
      if decoded.nak & holdoff > 0 then
        cover "a NAK is ignored in the holdoff" true;
        if NO_IGNORED_NAK & decoded.epoch = epoch then
          error "a NAK caused by a frame sent since the last rewind is ignored";
        end;
      end;
    end;
    if start then
      cover "a rewind during a rewind"
        WINDOW <= ROUND_TRIP | FRAMES <= ROUND_TRIP | !isundefined(n_rewind);
      cover "a timer rewind meets a NAK" by_nak & by_timer;
      cover "a timer rewind" by_timer;
      if NO_EARLY_TIMER & by_timer & errors = 0 then
        error "the replay timer expires without an error";
      end;
      cover "a rewind with frames unacknowledged on entering ACTIVE" entering;
      if NO_NEEDLESS_REWIND & by_nak & !by_timer & !entering & decoded.epoch != epoch then
        error "a NAK for a frame sent before the last rewind starts another rewind";
      end;
      n_rewind := rewind_base;
      n_holdoff := NAK_HOLDOFF;
      n_timer := 0;
      n_epoch := !epoch;
    elsif holdoff > 0 then
      n_holdoff := holdoff - 1;
    end;
    cover "an ACK and a NAK arrive together" progress & by_nak;

    if !isundefined(n_rewind) then
      -- replay: read in F0, body in F1
      n_f1.kind := REPLAY;
      n_f1.seq := n_rewind;
      reads := true;
      n_ram_q := ram[n_rewind % WINDOW];
      n_rewind := (n_rewind + 1) % SEQ_SPACE;
      if n_rewind = next then undefine n_rewind; end;
    elsif offered & sent < FRAMES & n < WINDOW_LIMIT then
      sent := sent + 1;
      n_f1.kind := NEW;
      n_f1.seq := next;
      n_f1.body := body_of(next, lap);
      writes := true;
      n_ram[next % WINDOW] := n_f1.body;
      n_next := (next + 1) % SEQ_SPACE;
      cover "the sequence number wraps" FRAMES < SEQ_SPACE | n_next = 0;
      if n_next = 0 then n_lap := !lap; end;
      cover "the window fills" WINDOW > ROUND_TRIP | distance(n_next, n_oldest) = WINDOW;
    else
      n_f1.kind := IDLE;
    end;
    n_f1.epoch := n_epoch;
  elsif link = GUARD then
    n_f1.kind := IDLE;
    n_f1.epoch := epoch;
  end;
  if reads & writes then error "the replay RAM is read and written in one cycle"; end;

  -- link: a retrain flushes the lanes, and the guard of idle frames ends with the rewind
  -- the holdoff and the timer count only in ACTIVE, and the rewind on entering it sets both
  if retrain then
    cover "a retrain with frames unacknowledged" outstanding() > 0;
    n_link := TRAIN;
    undefine n_rewind;
    n_holdoff := 0;
    n_timer := 0;
  elsif link = TRAIN then
    n_link := GUARD;
    n_guard := GUARD_CYCLES;
  elsif link = GUARD then
    if guard = 1 then
      n_link := ACTIVE;
      undefine n_guard;
      n_entering := true;
    else
      n_guard := guard - 1;
    end;
  end;

  link := n_link;
  undefine guard;
  if !isundefined(n_guard) then guard := n_guard; end;
  entering := n_entering;
  oldest := n_oldest;
  next := n_next;
  undefine rewind;
  if !isundefined(n_rewind) then rewind := n_rewind; end;
  holdoff := n_holdoff;
  timer := n_timer;
  lap := n_lap;
  epoch := n_epoch;
  ram := n_ram;
  undefine ram_q;
  if !isundefined(n_ram_q) then ram_q := n_ram_q; end;
  f1 := n_f1;
  tx := n_tx;
  rx := n_rx;
  expect := n_expect;
  expect_lap := n_expect_lap;
  nak_req := n_nak_req;
  undefine nak_epoch;
  if !isundefined(n_nak_epoch) then nak_epoch := n_nak_epoch; end;
  back_f1 := n_back_f1;
  back_tx := n_back_tx;
  back_rx := n_back_rx;
  decoded := n_decoded;
end;

ruleset offered: boolean; corrupt: boolean; corrupt_back: boolean; retrain: boolean do
rule "cycle"
  (offered | GAPS) & (!corrupt | !isundefined(tx.bad)) &
  (!corrupt_back | !isundefined(back_tx.bad)) &
  (!retrain | link = ACTIVE) &
  errors + (corrupt ? 1 : 0) + (corrupt_back ? 1 : 0) <= ERRORS & (!retrain | retrains < RETRAINS)
==>
begin
  if corrupt then errors := errors + 1; end;
  if corrupt_back then errors := errors + 1; end;
  if retrain then retrains := retrains + 1; end;
  cycle(offered, corrupt, corrupt_back, retrain);
end;
end;

invariant "the window never exceeds the replay depth"
  outstanding() <= WINDOW;

invariant "the far receiver expects a frame within the window"
  distance(expect, oldest) <= outstanding();

liveness "every frame is sent, delivered and acknowledged"
  sent = FRAMES & outstanding() = 0 & isundefined(rewind);
