localparam int SHORT_WORD_BITS = 32;

// steps that STATUS showed, in order, while an end trained, and the most failed attempts seen
int step_trace[SIDES][$];
int attempts_seen[SIDES];

function automatic string step_name(int step);
  case (step)
    STEP_REQ: return "REQ";
    STEP_ACK: return "ACK";
    STEP_PRBS: return "PRBS";
    STEP_MAP: return "MAP";
    STEP_READY: return "READY";
    STEP_GUARD: return "GUARD";
    default: return $sformatf("state %0d", step - 8);
  endcase
endfunction

function automatic string trace_text(int s);
  string text = "";
  for (int i = 0; i < step_trace[s].size(); i++) text = {text, " ", step_name(step_trace[s][i])};
  return text;
endfunction

// STATUS polled until the end is ACTIVE. Every step lasts longer than one read, so each shows.
// FAILED and DOWN are kept as 8 plus the state, RESET is left out.
task automatic trace_steps(int s, int budget);  /*verilator no_inline_task*/
  bit [31:0] value;
  int last = -1;
  longint since = cycle;
  step_trace[s].delete();
  attempts_seen[s] = 0;
  while (cycle - since < budget) begin
    int state;
    int key;
    reg_read(s, DREG_STATUS, value);
    state = int'(value[DST_STATE_HI:DST_STATE_LO]);
    if (state == STATE_RESET) continue;
    if (state == STATE_TRAIN) key = int'(value[DST_STEP_HI:DST_STEP_LO]);
    else if (state == STATE_ACTIVE) key = STEP_GUARD;
    else key = 8 + state;
    if (key != last) step_trace[s].push_back(key);
    last = key;
    if (int'(value[DST_ATTEMPTS_HI:DST_ATTEMPTS_LO]) > attempts_seen[s])
      attempts_seen[s] = int'(value[DST_ATTEMPTS_HI:DST_ATTEMPTS_LO]);
    if (state == STATE_ACTIVE) break;
  end
endtask

function automatic bit trace_has(int s, int from, int to);
  for (int i = 0; i + 1 < step_trace[s].size(); i++) begin
    if (step_trace[s][i] == from && step_trace[s][i+1] == to) return 1'b1;
  end
  return 1'b0;
endfunction

// training traced at the ends given, with the maps checked against the model
task automatic traced_bring_up(bit trace_a, bit trace_b, int budget,
                               string what);  /*verilator no_inline_task*/
  for (int s = 0; s < SIDES; s++) void'(plan_training(s));
  fork
    if (trace_a) trace_steps(SIDE_A, budget);
    if (trace_b) trace_steps(SIDE_B, budget);
  join
  wait_link_up(budget, what);
  for (int s = 0; s < SIDES; s++) adopt_training(s);
  wait_cycles(16);
  check_maps(what);
  for (int s = 0; s < SIDES; s++) begin
    if (s == SIDE_A ? trace_a : trace_b)
      $display("%s: end %s steps%s", what, side_name(s), trace_text(s));
  end
endtask

task automatic wait_step(int s, int step, int budget, string what);  /*verilator no_inline_task*/
  int state = -1;
  int seen = -1;
  longint since = cycle;
  while (!(state == STATE_TRAIN && seen == step) && cycle - since < budget)
    read_state(s, state, seen);
  check(state == STATE_TRAIN && seen == step, $sformatf(
        "%s: end %s never showed step %s", what, side_name(s), step_name(step)));
endtask

task automatic expect_status_field(int s, int step, int attempts,
                                   string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  reg_read(s, DREG_STATUS, value);
  check_value($sformatf("%s: end %s STATUS.STATE", what, side_name(s)),
              value[DST_STATE_HI:DST_STATE_LO], STATE_TRAIN);
  check_value($sformatf("%s: end %s STATUS.STEP", what, side_name(s)),
              value[DST_STEP_HI:DST_STEP_LO], step);
  check_value($sformatf("%s: end %s STATUS.ATTEMPTS", what, side_name(s)),
              value[DST_ATTEMPTS_HI:DST_ATTEMPTS_LO], attempts);
endtask

// the ERR_INFO of a training failure: its kind, logged in TRAIN
task automatic expect_train_error(int s, int kind, string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  expect_errors(s, 1 << kind, 0, what);
  reg_read(s, DREG_ERR_INFO, value);
  check_value($sformatf("%s: end %s ERR_INFO.KIND", what, side_name(s)),
              value[DEI_KIND_HI:DEI_KIND_LO], kind);
  check_value($sformatf("%s: end %s ERR_INFO.STATE", what, side_name(s)),
              value[DEI_STATE_HI:DEI_STATE_LO], STATE_TRAIN);
endtask

// flits queued during training at both ends, delivered once the link is up
task automatic deliver_queued(string what);  /*verilator no_inline_task*/
  drain(4000, what);
  for (int s = 0; s < SIDES; s++) begin
    check_value($sformatf("%s: flits from %s delivered", what, side_name(s)), ports[1-s].received,
                ports[s].sent);
  end
endtask

// Step ACK of A times out: once STATUS shows ACK, TRAIN_TIMEOUT is written with 24, below the
// 32 cycles of the TACK, and restored before step REQ, which takes at least 64 cycles, can time
// out. A's TACK is cut, so B never sees it and times out in PRBS while it ignores A's TREQs.
task automatic test_train_ack_timeout();  /*verilator no_inline_task*/
  string what = "train_ack_timeout";

  power_on_reset();
  wait_start(SIDE_A);
  add_random(SIDE_A, 20, 30);
  add_random(SIDE_B, 20, 30);
  set_timer(SIDE_B, T_TRAIN_TIMEOUT, 700);
  wait_step(SIDE_A, STEP_ACK, 600, what);
  set_timer(SIDE_A, T_TRAIN_TIMEOUT, 24);
  wait_cycles(25);
  set_timer(SIDE_A, T_TRAIN_TIMEOUT, geometry.timer_reset[T_TRAIN_TIMEOUT]);
  wait_cycles(60);

  // A trains again, B waits in PRBS for a TACK that never came
  expect_status_field(SIDE_A, STEP_REQ, 1, what);
  expect_status_field(SIDE_B, STEP_PRBS, 0, what);
  check_value("train_ack_timeout: TACK words completed by A", bond.words_seen(0, WORD_TACK), 0);
  check_value("train_ack_timeout: TACK words completed by B", bond.words_seen(1, WORD_TACK), 1);
  expect_counter(SIDE_A, CNT_TRAIN_FAILS, 1, what);
  expect_train_error(SIDE_A, ERR_TRAIN_TIMEOUT, what);
  expect_errors(SIDE_B, 0, 0, "train_ack_timeout: B before its own timeout");

  bring_up("train_ack_timeout: link after the failed attempts", 3000);
  expect_counter(SIDE_A, CNT_TRAIN_FAILS, 1, what);
  expect_counter(SIDE_B, CNT_TRAIN_FAILS, 1, what);
  expect_counter(SIDE_A, CNT_RETRAINS, 0, what);
  expect_counter(SIDE_B, CNT_RETRAINS, 0, what);
  expect_train_error(SIDE_A, ERR_TRAIN_TIMEOUT, what);
  expect_train_error(SIDE_B, ERR_TRAIN_TIMEOUT, what);
  reg_expect(SIDE_A, DREG_TRAIN_TIMEOUT, geometry.timer_reset[T_TRAIN_TIMEOUT], what);
  check_value("train_ack_timeout: TACK words completed by A", bond.words_seen(0, WORD_TACK), 1);
  check_value("train_ack_timeout: TACK words completed by B", bond.words_seen(1, WORD_TACK), 2);
  deliver_queued(what);

  set_timer(SIDE_B, T_TRAIN_TIMEOUT, geometry.timer_reset[T_TRAIN_TIMEOUT]);
  clear_counters();
  add_random(SIDE_A, 200, 30);
  add_random(SIDE_B, 200, 30);
  finish_traffic(quiet_link(), what, 1 << ERR_TRAIN_TIMEOUT, 1 << ERR_TRAIN_TIMEOUT);
endtask

// a reset of both ends, with flits queued at both during training
task automatic treq_late_start();  /*verilator no_inline_task*/
  wait_cycles(2);
  reset_both(4);
  wait_start(SIDE_A);
  for (int d = 0; d < SIDES; d++) bond.clear_log(d);
  add_random(SIDE_A, 12, 30);
  add_random(SIDE_B, 12, 30);
endtask

// A restart of the far end after its TACK restarts training without a failed attempt, and the
// last TREQs of a slow far end before its TACK are ignored.
task automatic test_treq_late();  /*verilator no_inline_task*/
  word_t late_treq;
  word_t tack;
  int treqs_a;
  int treqs_b;
  string what;

  // A's first TREQ is lost, so B stays in REQ longer and its last TREQs reach A in ACK and PRBS
  what = "treq_late: slow far end";
  bond.kill_words(0, WORD_TREQ, 1);
  power_on_reset();
  wait_start(SIDE_A);
  traced_bring_up(1'b1, 1'b1, 4000, what);
  check_value({what, ": A's TREQs corrupted"}, bond.kills_left(0, KILL_MAP_WORD), 0);
  late_treq = bond.last_word(1, WORD_TREQ);
  tack = bond.last_word(0, WORD_TACK);
  treqs_a = bond.words_seen(0, WORD_TREQ);
  treqs_b = bond.words_seen(1, WORD_TREQ);
  check(treqs_b > treqs_a, $sformatf("%s: B sent %0d TREQs, A %0d", what, treqs_b, treqs_a));
  check(late_treq.stamp > tack.stamp - SHORT_WORD_BITS, $sformatf(
        "%s: B's last TREQ ended at %0d, before A's TACK began at %0d",
        what,
        late_treq.stamp,
        tack.stamp - SHORT_WORD_BITS
        ));
  for (int s = 0; s < SIDES; s++) begin
    check(step_trace[s].size() == 6 && !trace_has(s, STEP_ACK, STEP_REQ) && !trace_has(
          s, STEP_PRBS, STEP_REQ), $sformatf("%s: end %s steps%s", what, side_name(s), trace_text(s)
          ));
    check_value($sformatf("%s: end %s TACK words", what, side_name(s)), bond.words_seen(s, WORD_TACK
                ), 1);
    check_value($sformatf("%s: end %s ATTEMPTS while training", what, side_name(s)),
                attempts_seen[s], 0);
    expect_counter(s, CNT_TRAIN_FAILS, 0, what);
    expect_errors(s, 0, 0, what);
  end
  deliver_queued(what);

  // B times out in PRBS with TRAIN_TIMEOUT 40. A ignores B's TREQs in PRBS, finishes its own
  // pattern, and its check of B's cut pattern fails the attempt with SPARE_FAIL in step MAP.
  what = "treq_late: B times out in PRBS";
  treq_late_start();
  bond.expect_cut(0);
  bond.expect_cut(1);
  for (int s = 0; s < SIDES; s++) void'(plan_training(s));
  fork
    trace_steps(SIDE_A, 5000);
    begin
      wait_step(SIDE_B, STEP_PRBS, 600, what);
      set_timer(SIDE_B, T_TRAIN_TIMEOUT, 40);
      wait_cycles(47);
      set_timer(SIDE_B, T_TRAIN_TIMEOUT, geometry.timer_reset[T_TRAIN_TIMEOUT]);
    end
  join
  bring_up(what, 3000);
  $display("%s: end A steps%s", what, trace_text(SIDE_A));
  check(trace_has(SIDE_A, STEP_MAP, STEP_REQ), $sformatf(
        "%s: A did not fail in MAP, steps%s", what, trace_text(SIDE_A)));
  check(!trace_has(SIDE_A, STEP_PRBS, STEP_REQ), $sformatf(
        "%s: A restarted from PRBS on a TREQ, steps%s", what, trace_text(SIDE_A)));
  check_value({what, ": A's ATTEMPTS while training"}, attempts_seen[SIDE_A], 1);
  check_value({what, ": patterns of A cut"}, bond.patterns_cut[0], 0);
  check_value({what, ": patterns of B cut by the timeout"}, bond.patterns_cut[1], 1);
  check_value({what, ": A's TACK words"}, bond.words_seen(0, WORD_TACK), 2);
  expect_counter(SIDE_A, CNT_TRAIN_FAILS, 1, what);
  expect_counter(SIDE_B, CNT_TRAIN_FAILS, 1, what);
  expect_train_error(SIDE_A, ERR_SPARE_FAIL, what);
  expect_train_error(SIDE_B, ERR_TRAIN_TIMEOUT, what);
  deliver_queued(what);

  // A's TACK is corrupted on every lane, so B times out in PRBS; A waits in MAP for B's MAP word
  // and restarts on B's TREQ
  what = "treq_late: A's TACK lost";
  bond.kill_words(0, WORD_TACK, 1);
  treq_late_start();
  set_timer(SIDE_B, T_TRAIN_TIMEOUT, 700);
  traced_bring_up(1'b1, 1'b1, 5000, what);
  check_value({what, ": A's TACK corrupted"}, bond.kills_left(0, KILL_MAP_WORD), 0);
  check(trace_has(SIDE_A, STEP_MAP, STEP_REQ), $sformatf(
        "%s: A did not restart from MAP, steps%s", what, trace_text(SIDE_A)));
  check(trace_has(SIDE_B, STEP_PRBS, STEP_REQ), $sformatf(
        "%s: B did not fail in PRBS, steps%s", what, trace_text(SIDE_B)));
  check_value({what, ": A's ATTEMPTS while training"}, attempts_seen[SIDE_A], 0);
  check_value({what, ": B's ATTEMPTS while training"}, attempts_seen[SIDE_B], 1);
  check_value({what, ": A's TACK words"}, bond.words_seen(0, WORD_TACK), 2);
  expect_counter(SIDE_A, CNT_TRAIN_FAILS, 0, what);
  expect_counter(SIDE_B, CNT_TRAIN_FAILS, 1, what);
  expect_errors(SIDE_A, 0, 0, what);
  expect_train_error(SIDE_B, ERR_TRAIN_TIMEOUT, what);
  deliver_queued(what);

  // A's MAP word fails its CRC at B; A, already in READY, restarts on B's TREQ
  what = "treq_late: A's MAP word lost";
  bond.kill_words(0, WORD_MAP, 1);
  treq_late_start();
  traced_bring_up(1'b1, 1'b1, 5000, what);
  check_value({what, ": A's MAP word corrupted"}, bond.kills_left(0, KILL_MAP_WORD), 0);
  check(trace_has(SIDE_A, STEP_READY, STEP_REQ), $sformatf(
        "%s: A did not restart from READY, steps%s", what, trace_text(SIDE_A)));
  check(trace_has(SIDE_B, STEP_MAP, STEP_REQ) || trace_has(SIDE_B, STEP_PRBS, STEP_REQ), $sformatf(
        "%s: B did not fail in MAP or PRBS, steps%s", what, trace_text(SIDE_B)));
  check_value({what, ": A's ATTEMPTS while training"}, attempts_seen[SIDE_A], 0);
  check_value({what, ": B's ATTEMPTS while training"}, attempts_seen[SIDE_B], 1);
  expect_counter(SIDE_A, CNT_TRAIN_FAILS, 0, what);
  expect_counter(SIDE_B, CNT_TRAIN_FAILS, 1, what);
  expect_errors(SIDE_A, 0, 0, what);
  expect_train_error(SIDE_B, ERR_MAP_CRC, what);
  deliver_queued(what);

  clear_counters();
  add_random(SIDE_A, 200, 30);
  add_random(SIDE_B, 200, 30);
  finish_traffic(quiet_link(), "treq_late", 0, 1 << ERR_MAP_CRC);
endtask
