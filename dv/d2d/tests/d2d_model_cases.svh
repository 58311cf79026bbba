localparam int KEY_DOWN = 8 + STATE_DOWN;

// Cycles from a TREQ's last bit on the far lanes until it ends step REQ. The end completes its
// own word in progress first, and the vote and the status registers add a few cycles.
localparam int STEP_END_SLACK = SHORT_WORD_BITS + 8;

// the far lane register and the two-cycle vote
localparam int VOTE_DELAY = 3;

// cycles of the ACTIVE guard
localparam int GUARD_LENGTH = 8;

// STATUS keys in order, with ATTEMPTS at each, as in trace_steps
int key_trace[SIDES][$];
int key_attempts[SIDES][$];

function automatic string key_name(int key);
  return key >= 8 ? state_name(key - 8) : step_name(key);
endfunction

function automatic string keys_text(int s);
  string text = "";
  for (int i = 0; i < key_trace[s].size(); i++) begin
    text = {text, " ", key_name(key_trace[s][i])};
    if (key_attempts[s][i] != 0) text = {text, $sformatf("(%0d)", key_attempts[s][i])};
  end
  return text;
endfunction

function automatic bit keys_are(int s, int expected[$]);
  if (key_trace[s].size() != expected.size()) return 1'b0;
  foreach (expected[i]) if (key_trace[s][i] != expected[i]) return 1'b0;
  return 1'b1;
endfunction

// the ATTEMPTS value at the n-th showing of a key, from 1, or -1
function automatic int attempts_at(int s, int key, int n = 1);
  for (int i = 0; i < key_trace[s].size(); i++) begin
    if (key_trace[s][i] == key) n--;
    if (n == 0) return key_attempts[s][i];
  end
  return -1;
endfunction

// STATUS polled until it shows stop_key after a change, so a trace that starts in ACTIVE can run
// through training and back to the guard
task automatic trace_keys(int s, int stop_key, int budget);  /*verilator no_inline_task*/
  bit [31:0] value;
  int last = -1;
  longint since = cycle;
  key_trace[s].delete();
  key_attempts[s].delete();
  while (cycle - since < budget) begin
    int state;
    int key;
    reg_read(s, DREG_STATUS, value);
    state = int'(value[DST_STATE_HI:DST_STATE_LO]);
    if (state == STATE_RESET) continue;
    if (state == STATE_TRAIN) key = int'(value[DST_STEP_HI:DST_STEP_LO]);
    else if (state == STATE_ACTIVE) key = STEP_GUARD;
    else key = 8 + state;
    if (key != last) begin
      key_trace[s].push_back(key);
      key_attempts[s].push_back(int'(value[DST_ATTEMPTS_HI:DST_ATTEMPTS_LO]));
    end
    last = key;
    if (key == stop_key && key_trace[s].size() > 1) break;
  end
endtask

// completed training words of one kind that end d sent since its log was cleared
function automatic void words_of(int d, int kind, ref word_t found[$]);
  found.delete();
  for (int i = 0; i < bond.words[d].size(); i++) begin
    if (bond.words[d][i].kind == kind) found.push_back(bond.words[d][i]);
  end
endfunction

// stamps of a word list, with FRESH for TREQs
function automatic string words_text(word_t list[$]);
  string text = "";
  foreach (list[i]) begin
    text = {text, $sformatf(" %0d", list[i].stamp)};
    if (list[i].kind == WORD_TREQ) text = {text, list[i].payload[0] ? "F" : ""};
  end
  return text;
endfunction

function automatic int count_between(word_t list[$], longint after, longint last);
  int total = 0;
  foreach (list[i]) if (list[i].stamp > after && list[i].stamp <= last) total++;
  return total;
endfunction

task automatic expect_error_info(int s, int kind, int group,
                                 string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  reg_read(s, DREG_ERR_INFO, value);
  check_value($sformatf("%s: end %s ERR_INFO.KIND", what, side_name(s)),
              value[DEI_KIND_HI:DEI_KIND_LO], kind);
  check_value($sformatf("%s: end %s ERR_INFO.STATE", what, side_name(s)),
              value[DEI_STATE_HI:DEI_STATE_LO], STATE_TRAIN);
  if (group >= 0) begin
    check_value($sformatf("%s: end %s ERR_INFO.GROUP", what, side_name(s)),
                value[DEI_GROUP_HI:DEI_GROUP_LO], group);
  end
endtask

task automatic wait_words(int d, int kind, int count, int budget,
                          string what);  /*verilator no_inline_task*/
  int waited = 0;
  int seen = bond.words_seen(d, kind);
  while (seen < count && waited < budget) begin
    @(negedge clk);
    waited++;
    seen = bond.words_seen(d, kind);
  end
  check(seen >= count, $sformatf(
        "%s: end %s completed %0d words of type %0d, expected %0d",
        what,
        side_name(
            d
        ),
        seen,
        kind,
        count
        ));
endtask

task automatic wait_down(int s, int budget, output longint down_edge,
                         input string what);  /*verilator no_inline_task*/
  int waited = 0;
  while (link_down[s] !== 1'b1 && waited < budget) begin
    @(posedge clk);
    waited++;
  end
  down_edge = cycle;
  check(link_down[s] === 1'b1, $sformatf(
        "%s: end %s not DOWN after %0d cycles", what, side_name(s), budget));
endtask

// An end in DOWN after its router has stopped: every credit back, nothing held, DOWN words sent.
task automatic check_survivor(int s, string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  check_value($sformatf("%s: credits that end %s's router still waits for", what, side_name(s)),
              ports[s].owed_total(), 0);
  check(link_up[s] === 1'b0 && link_down[s] === 1'b1, $sformatf(
        "%s: end %s st_link_up %b st_link_down %b", what, side_name(s), link_up[s], link_down[s]));
  reg_read(s, DREG_CREDITS, value);
  check_value($sformatf("%s: end %s CREDITS in DOWN", what, side_name(s)), value[15:0], 0);
  reg_read(s, DREG_STATUS, value);
  check_value($sformatf("%s: end %s STATUS.STATE", what, side_name(s)),
              value[DST_STATE_HI:DST_STATE_LO], STATE_DOWN);
  check_value($sformatf("%s: end %s STATUS.STEP in DOWN", what, side_name(s)),
              value[DST_STEP_HI:DST_STEP_LO], STEP_REQ);
  check_value($sformatf("%s: end %s STATUS.WINDOW in DOWN", what, side_name(s)),
              value[DST_WINDOW_HI:DST_WINDOW_LO], 0);
  check_value($sformatf("%s: end %s STATUS.TXQ in DOWN", what, side_name(s)),
              value[DST_TXQ_HI:DST_TXQ_LO], 0);
  check_value($sformatf("%s: end %s STATUS.BEEN_ACTIVE in DOWN", what, side_name(s)),
              value[DST_BEEN_ACTIVE], 1);
  check_value($sformatf("%s: end %s epoch flags in DOWN", what, side_name(s)), epoch_held[s], 0);
  check(bond.words_seen(s, WORD_DOWN) >= 1, $sformatf(
        "%s: end %s sends no DOWN word", what, side_name(s)));
endtask

// The survivor s is reset with its router, the two fresh ends train, the flits that the far
// router queued meanwhile are delivered, and traffic runs on a clean link.
task automatic recover_survivor(int s, string what);  /*verilator no_inline_task*/
  string label;
  reset_end(s, 8);
  void'(plan_training(SIDE_A));
  void'(plan_training(SIDE_B));
  label = {what, ": link after the survivor's reset"};
  wait_link_up(geometry.timer_reset[T_BACKOFF_CYCLES] + 3000, label);
  adopt_training(SIDE_A);
  adopt_training(SIDE_B);
  label = {what, ": flits queued by the far end"};
  drain(4000, label);
  check_maps(what);
  clear_errors(SIDE_A);
  clear_errors(SIDE_B);
  clear_counters();
  start_traffic(SIDE_A, 10);
  start_traffic(SIDE_B, 10);
  wait_cycles(1000);
  label = {what, ": traffic after both resets"};
  finish_traffic(quiet_link(), label);
endtask

// B retrains and is reset alone just after its first TREQ, which A joins on. A has been ACTIVE,
// so it must not pair that TREQ with a FRESH one. It enters DOWN on B's first two intact FRESH
// TREQs. lost picks B's first or second FRESH TREQ to corrupt, or none for 0.
task automatic fresh_mixed_case(int lost, string what);  /*verilator no_inline_task*/
  word_t b_treqs[$];
  word_t a_treqs[$];
  bit [31:0] value;
  longint received_a;
  longint late;
  longint delivered_from_a;
  longint sent_by_a;
  longint down_edge;
  longint pair_edge = -1;
  int intact = 0;
  string label;
  int expected_keys[$] = '{STEP_GUARD, STEP_REQ, KEY_DOWN};
  bit [7:0] b_allowed = (1 << ERR_LINK_FAILED) | (1 << ERR_TRAIN_TIMEOUT);

  // TRAIN_ARM 0 keeps A armed, so that it joins on B's first TREQ
  set_timer(SIDE_A, T_TRAIN_ARM, 0);
  clear_counters();
  delivered_from_a = streams[SIDE_A].delivered;
  start_traffic(SIDE_A, 10);
  start_traffic(SIDE_B, 10);
  wait_cycles(600);

  // RETRAIN at B, and B's reset as soon as its first TREQ is on the lanes
  for (int d = 0; d < SIDES; d++) bond.clear_log(d);
  fork
    trace_keys(SIDE_A, KEY_DOWN, 2000);
    begin
      reg_write(SIDE_B, DREG_CTRL, (1 << DCTRL_AUTO_REPAIR) | (1 << DCTRL_RETRAIN));
      wait_words(1, WORD_TREQ, 1, 400, what);
      if (lost == 1) bond.kill_words(1, WORD_TREQ, 1);
      reset_end(SIDE_B, 8);
      received_a = received_at_cut[SIDE_A];
      if (lost == 2) begin
        wait_words(1, WORD_TREQ, 2, 200, what);
        bond.kill_words(1, WORD_TREQ, 1);
      end
      wait_down(SIDE_A, 1000, down_edge, what);
    end
  join
  $display("%s: end A steps%s, DOWN at cycle %0d", what, keys_text(SIDE_A), down_edge);

  // B's TREQs: one without FRESH before its reset, FRESH after it
  words_of(1, WORD_TREQ, b_treqs);
  words_of(0, WORD_TREQ, a_treqs);
  $display("%s: TREQs of A at%s, of B at%s (F for FRESH)", what, words_text(a_treqs), words_text(
           b_treqs));
  if (lost > 0)
    check_value({what, ": B's FRESH TREQ corrupted"}, bond.kills_left(1, KILL_MAP_WORD), 0);
  check(b_treqs.size() >= 3, $sformatf("%s: B sent %0d TREQs", what, b_treqs.size()));
  for (int i = 0; i < b_treqs.size(); i++) begin
    check_value($sformatf("%s: FRESH of B's TREQ %0d", what, i), b_treqs[i].payload[0], i > 0);
    if (i > 0 && i != lost) begin
      intact++;
      if (intact == 2) pair_edge = b_treqs[i].stamp;
    end
  end

  // A pairs only agreeing TREQs: DOWN once two intact FRESH TREQs arrived, never ACK
  check(keys_are(SIDE_A, expected_keys), $sformatf("%s: end A steps%s", what, keys_text(SIDE_A)));
  check(pair_edge > 0, $sformatf("%s: A was DOWN before two intact FRESH TREQs", what));
  check_range({what, ": cycles from B's second intact FRESH TREQ to A's DOWN"},
              down_edge - pair_edge, 1, STEP_END_SLACK);
  check(a_treqs.size() >= 2, $sformatf("%s: A sent %0d TREQs", what, a_treqs.size()));
  foreach (a_treqs[i])
    check_value($sformatf("%s: FRESH of A's TREQ %0d", what, i), a_treqs[i].payload[0], 0);
  check_value({what, ": TACK words of A"}, bond.words_seen(0, WORD_TACK), 0);

  // A in DOWN while its router sends on, B out of ACTIVE
  label = {what, ": B stays out of ACTIVE"};
  fork
    hold_down(SIDE_B, 2500, label);
    begin
      wait_cycles(1000);
      stream_on[SIDE_A] = 1'b0;
      wait_cycles(100);
      check_survivor(SIDE_A, what);
    end
  join
  stream_on[SIDE_B] = 1'b0;
  late = ports[SIDE_A].received - received_a;
  check_value({what, ": flits delivered at A after B's reset"}, late, 0);
  check_value({what, ": flits delivered at B since its reset"}, ports[SIDE_B].received, 0);

  // error logs and counters
  expect_errors(SIDE_A, 1 << ERR_FAR_RESET, 0, what);
  expect_error_info(SIDE_A, ERR_FAR_RESET, -1, what);
  expect_errors(SIDE_B, 1 << ERR_FAR_DOWN, b_allowed, what);
  expect_error_info(SIDE_B, ERR_FAR_DOWN, -1, what);
  sent_by_a = ports[SIDE_A].sent - base_sent[SIDE_A];
  delivered_from_a = streams[SIDE_A].delivered - delivered_from_a;
  read_counter(SIDE_A, CNT_DROPPED, value);
  check_range({what, ": A's DROPPED"}, value, sent_by_a - delivered_from_a,
              sent_by_a - delivered_from_a + 8);
  read_counter(SIDE_A, CNT_FLITS_TX, value);
  check_range({what, ": A's FLITS_TX"}, value, delivered_from_a, sent_by_a);
  expect_counter(SIDE_A, CNT_FLITS_RX, received_a - base_received[SIDE_A], what);
  expect_counter(SIDE_A, CNT_RETRAINS, 1, what);
  expect_counter(SIDE_A, CNT_TRAIN_FAILS, 0, what);
  expect_counter(SIDE_B, CNT_FLITS_RX, 0, what);
  expect_counter(SIDE_B, CNT_DROPPED, 0, what);
  reg_read(SIDE_B, DREG_STATUS, value);
  check_value({what, ": B's STATUS.BEEN_ACTIVE"}, value[DST_BEEN_ACTIVE], 0);
  read_counter(SIDE_B, CNT_TRAIN_FAILS, value);
  check(value >= 1, {what, ": B's attempts fail on A's DOWN words"});

  recover_survivor(SIDE_A, what);
endtask

task automatic test_fresh_mixed();  /*verilator no_inline_task*/
  string what;
  start_link("fresh_mixed: bring-up");
  credit_mode(SIDE_A, CREDIT_DELAYED, 1, 10);
  credit_mode(SIDE_B, CREDIT_DELAYED, 1, 10);
  stream_line_percent[SIDE_A] = 60;
  stream_line_percent[SIDE_B] = 60;
  for (int lost = 0; lost <= 2; lost++) begin
    what = lost == 0 ? "fresh_mixed" : $sformatf("fresh_mixed, FRESH TREQ %0d lost", lost);
    fresh_mixed_case(lost, what);
  end
endtask

// A retrain at B in which A's second TREQ is corrupted on every lane. A, which joined on B's
// TREQs, sends exactly two and goes on to ACK. B stays in REQ with one TREQ received and ignores
// A's TACK there, so A's PRBS step and B's REQ step time out, and the next attempt brings the
// link up with nothing lost.
task automatic test_tack_in_req();  /*verilator no_inline_task*/
  string what = "tack_in_req";
  word_t a_treqs[$];
  word_t a_tacks[$];
  word_t b_treqs[$];
  word_t b_tacks[$];
  word_t b_maps[$];
  expect_t e = quiet_link();
  int a_keys[$] = '{
      STEP_GUARD,
      STEP_REQ,
      STEP_ACK,
      STEP_PRBS,
      STEP_REQ,
      STEP_ACK,
      STEP_PRBS,
      STEP_MAP,
      STEP_READY,
      STEP_GUARD
  };
  int b_keys[$] = '{STEP_GUARD, STEP_REQ, STEP_ACK, STEP_PRBS, STEP_MAP, STEP_READY, STEP_GUARD};
  int timeout = geometry.timer_reset[T_TRAIN_TIMEOUT];
  int treqs_before;

  start_link("tack_in_req: bring-up");
  credit_mode(SIDE_A, CREDIT_DELAYED, 1, 10);
  credit_mode(SIDE_B, CREDIT_DELAYED, 1, 10);
  start_traffic(SIDE_A, 10);
  start_traffic(SIDE_B, 10);
  wait_cycles(600);

  for (int d = 0; d < SIDES; d++) bond.clear_log(d);
  for (int s = 0; s < SIDES; s++) void'(plan_training(s));
  fork
    trace_keys(SIDE_A, STEP_GUARD, 3 * timeout);
    begin
      reg_write(SIDE_B, DREG_CTRL, (1 << DCTRL_AUTO_REPAIR) | (1 << DCTRL_RETRAIN));
      trace_keys(SIDE_B, STEP_GUARD, 3 * timeout);
    end
    begin
      wait_words(0, WORD_TREQ, 1, 600, what);
      bond.kill_words(0, WORD_TREQ, 1);
    end
  join
  wait_link_up(200, what);
  for (int s = 0; s < SIDES; s++) adopt_training(s);
  wait_cycles(16);
  check_maps(what);
  $display("%s: end A steps%s", what, keys_text(SIDE_A));
  $display("%s: end B steps%s", what, keys_text(SIDE_B));

  words_of(0, WORD_TREQ, a_treqs);
  words_of(0, WORD_TACK, a_tacks);
  words_of(1, WORD_TREQ, b_treqs);
  words_of(1, WORD_TACK, b_tacks);
  words_of(1, WORD_MAP, b_maps);
  check_value({what, ": A's second TREQ corrupted"}, bond.kills_left(0, KILL_MAP_WORD), 0);
  check_value({what, ": A's TACK words"}, a_tacks.size(), 2);
  check_value({what, ": B's TACK words"}, b_tacks.size(), 1);
  check_value({what, ": B's MAP words"}, b_maps.size(), 1);
  check_value({what, ": A's MAP words"}, bond.words_seen(0, WORD_MAP), 1);
  if (a_tacks.size() == 2 && b_tacks.size() == 1 && b_maps.size() == 1 && b_treqs.size() > 0) begin
    treqs_before = count_between(a_treqs, -1, a_tacks[0].stamp);
    check_value({what, ": A's TREQs before its first TACK"}, treqs_before, 2);
    check(b_tacks[0].stamp > b_treqs[0].stamp + timeout - SHORT_WORD_BITS, $sformatf(
          "%s: B's TACK at cycle %0d, before its REQ step from cycle %0d could time out",
          what,
          b_tacks[0].stamp,
          b_treqs[0].stamp - SHORT_WORD_BITS
          ));
    check(b_maps[0].stamp > a_tacks[1].stamp, $sformatf(
          "%s: B's MAP word at cycle %0d, before A's second TACK at cycle %0d",
          what,
          b_maps[0].stamp,
          a_tacks[1].stamp
          ));
  end

  // B left REQ only in its second attempt, A failed once in PRBS
  check(keys_are(SIDE_A, a_keys), $sformatf("%s: end A steps%s", what, keys_text(SIDE_A)));
  check(keys_are(SIDE_B, b_keys), $sformatf("%s: end B steps%s", what, keys_text(SIDE_B)));
  check_value({what, ": B's ATTEMPTS as it left REQ"}, attempts_at(SIDE_B, STEP_ACK), 1);
  expect_counter(SIDE_A, CNT_TRAIN_FAILS, 1, what);
  expect_counter(SIDE_B, CNT_TRAIN_FAILS, 1, what);
  expect_train_error(SIDE_A, ERR_TRAIN_TIMEOUT, what);
  expect_train_error(SIDE_B, ERR_TRAIN_TIMEOUT, what);

  e.crc_exact = 1'b0;
  e.retrains[SIDE_A] = 1;
  e.retrains[SIDE_B] = 1;
  e.train_fails_min[SIDE_A] = 1;
  e.train_fails_max[SIDE_A] = 1;
  e.train_fails_min[SIDE_B] = 1;
  e.train_fails_max[SIDE_B] = 1;
  finish_traffic(e, what, 1 << ERR_TRAIN_TIMEOUT, 1 << ERR_TRAIN_TIMEOUT);
endtask

// A retrain at A, which B joins and so leads by about one word. B then starts again, after its
// TACK while A checks B's pattern, or in its ACK so that its first new TREQ reaches A in ACK. A
// ignores B's TREQs in both steps. Its attempt fails with SPARE_FAIL on the cut pattern, or with
// TRAIN_TIMEOUT in PRBS when B's TACK never came, and the next attempt brings the link up.
task automatic treq_in_pattern_case(bit in_ack, string what);  /*verilator no_inline_task*/
  word_t a_treqs[$];
  word_t a_tacks[$];
  word_t b_treqs[$];
  word_t b_tacks[$];
  expect_t e = quiet_link();
  int timeout = geometry.timer_reset[T_TRAIN_TIMEOUT];
  longint restart_word = -1;
  int treqs_early;
  bit error;
  bit next_error;
  bit [31:0] unused;
  int span;
  int a_keys[$];
  int a_fail = in_ack ? ERR_TRAIN_TIMEOUT : ERR_SPARE_FAIL;
  int b_fails = in_ack ? 2 : 1;

  if (in_ack)
    a_keys = '{
        STEP_GUARD,
        STEP_REQ,
        STEP_ACK,
        STEP_PRBS,
        STEP_REQ,
        STEP_ACK,
        STEP_PRBS,
        STEP_MAP,
        STEP_READY,
        STEP_GUARD
    };
  else
    a_keys = '{
        STEP_GUARD,
        STEP_REQ,
        STEP_ACK,
        STEP_PRBS,
        STEP_MAP,
        STEP_REQ,
        STEP_ACK,
        STEP_PRBS,
        STEP_MAP,
        STEP_READY,
        STEP_GUARD
    };
  clear_errors(SIDE_A);
  clear_errors(SIDE_B);
  clear_counters();
  start_traffic(SIDE_A, 10);
  start_traffic(SIDE_B, 10);
  wait_cycles(600);

  for (int d = 0; d < SIDES; d++) bond.clear_log(d);
  for (int s = 0; s < SIDES; s++) void'(plan_training(s));
  if (!in_ack) bond.expect_cut(1);
  reg_write(SIDE_A, DREG_CTRL, (1 << DCTRL_AUTO_REPAIR) | (1 << DCTRL_RETRAIN));
  fork
    trace_keys(SIDE_A, STEP_GUARD, 3 * timeout);
    if (in_ack) begin
      // TRAIN_TIMEOUT is written below the count of B's ACK step and restored by the next access,
      // before B's new step REQ can reach the low value
      wait_step(SIDE_B, STEP_ACK, 600, what);
      wait_cycles(6);
      apb_b.apb_write_chained(DREG_TRAIN_TIMEOUT, 6, 1'b1, DREG_TRAIN_TIMEOUT, timeout, error,
                              next_error, unused, span);
      check(!error && !next_error, {what, ": TRAIN_TIMEOUT writes at B"});
    end else begin
      wait_step(SIDE_B, STEP_PRBS, 600, what);
      set_timer(SIDE_B, T_TRAIN_TIMEOUT, 40);
      wait_cycles(47);
      set_timer(SIDE_B, T_TRAIN_TIMEOUT, timeout);
    end
  join
  wait_link_up(200, what);
  for (int s = 0; s < SIDES; s++) adopt_training(s);
  wait_cycles(16);
  check_maps(what);
  $display("%s: end A steps%s", what, keys_text(SIDE_A));

  words_of(0, WORD_TREQ, a_treqs);
  words_of(0, WORD_TACK, a_tacks);
  words_of(1, WORD_TREQ, b_treqs);
  words_of(1, WORD_TACK, b_tacks);
  $display("%s: TACKs of A at%s, of B at%s, TREQs of B at%s", what, words_text(a_tacks),
           words_text(b_tacks), words_text(b_treqs));
  check_value({what, ": A's TACK words"}, a_tacks.size(), 2);
  check_value({what, ": B's TACK words"}, b_tacks.size(), in_ack ? 1 : 2);

  // B's first TREQ of the new attempt, and the step of A that it met
  if (a_tacks.size() == 2 && b_treqs.size() > 2) begin
    longint first_check_end = a_tacks[0].stamp + (in_ack ? timeout : geometry.pattern_cycles);
    for (int i = 1; i < b_treqs.size() && restart_word < 0; i++) begin
      if (b_treqs[i].stamp - b_treqs[i-1].stamp > SHORT_WORD_BITS) restart_word = b_treqs[i].stamp;
    end
    check(restart_word > 0, {what, ": B did not start again"});
    if (in_ack) begin
      check(
          restart_word + VOTE_DELAY > a_tacks[0].stamp - SHORT_WORD_BITS &&
                restart_word + VOTE_DELAY <= a_tacks[0].stamp,
          $sformatf(
          "%s: B's first new TREQ reached A at cycle %0d, A's ACK from %0d to %0d",
          what,
          restart_word + VOTE_DELAY,
          a_tacks[0].stamp - SHORT_WORD_BITS,
          a_tacks[0].stamp
          ));
    end else if (b_tacks.size() == 2) begin
      check(
          restart_word - SHORT_WORD_BITS > a_tacks[0].stamp &&
                restart_word - SHORT_WORD_BITS < b_tacks[0].stamp + geometry.pattern_cycles,
          $sformatf(
          "%s: B started again near cycle %0d, A in PRBS from %0d, B's pattern until %0d",
          what,
          restart_word - SHORT_WORD_BITS,
          a_tacks[0].stamp,
          b_tacks[0].stamp + geometry.pattern_cycles
          ));
    end

    // A sent no TREQ until its attempt failed
    treqs_early = count_between(a_treqs, a_tacks[0].stamp, first_check_end);
    check_value({what, ": A's TREQs in its first ACK and PRBS"}, treqs_early, 0);
  end

  check(keys_are(SIDE_A, a_keys), $sformatf("%s: end A steps%s", what, keys_text(SIDE_A)));
  check_value({what, ": A's ATTEMPTS in its second REQ"}, attempts_at(SIDE_A, STEP_REQ, 2), 1);
  expect_counter(SIDE_A, CNT_TRAIN_FAILS, 1, what);
  expect_counter(SIDE_B, CNT_TRAIN_FAILS, b_fails, what);
  expect_errors(SIDE_A, 1 << a_fail, 0, what);
  expect_error_info(SIDE_A, a_fail, in_ack ? -1 : 0, what);
  expect_train_error(SIDE_B, ERR_TRAIN_TIMEOUT, what);

  e.crc_exact = 1'b0;
  e.retrains[SIDE_A] = 1;
  e.retrains[SIDE_B] = 1;
  e.train_fails_min[SIDE_A] = 1;
  e.train_fails_max[SIDE_A] = 1;
  e.train_fails_min[SIDE_B] = b_fails;
  e.train_fails_max[SIDE_B] = b_fails;
  finish_traffic(e, what, 1 << a_fail, 1 << ERR_TRAIN_TIMEOUT);
endtask

task automatic test_treq_in_pattern();  /*verilator no_inline_task*/
  start_link("treq_in_pattern: bring-up");
  credit_mode(SIDE_A, CREDIT_DELAYED, 1, 10);
  credit_mode(SIDE_B, CREDIT_DELAYED, 1, 10);
  treq_in_pattern_case(1'b0, "treq_in_pattern: B starts again in PRBS");
  treq_in_pattern_case(1'b1, "treq_in_pattern: B starts again in ACK");
endtask

// A good frame in the guard makes an end ACTIVE. B's first READY word is corrupted, so B enters
// ACTIVE about one word before A and A receives B's idle frames from its first guard cycle. A
// retrains by RETRAIN inside its guard, and B is reset alone. A has been ACTIVE, so it must enter
// DOWN on B's FRESH TREQs rather than train with the reset end.
task automatic test_guard_frame();  /*verilator no_inline_task*/
  string what = "guard_frame";
  string label;
  longint up_edge;
  longint write_edge;
  longint left_edge = -1;
  longint down_edge;
  int waited = 0;
  bit [31:0] value;
  bit [7:0] b_allowed = (1 << ERR_LINK_FAILED) | (1 << ERR_TRAIN_TIMEOUT);

  bond.kill_words(1, WORD_READY, 1);
  power_on_reset();
  wait_start(SIDE_A);
  for (int s = 0; s < SIDES; s++) void'(plan_training(s));
  while (link_up[SIDE_A] !== 1'b1 && waited < 4000) begin
    @(negedge clk);
    waited++;
  end
  up_edge = cycle;
  check(link_up[SIDE_A] === 1'b1 && link_up[SIDE_B] === 1'b1, $sformatf(
        "%s: A up %b, B up %b", what, link_up[SIDE_A], link_up[SIDE_B]));
  check_value({what, ": B's first READY corrupted"}, bond.kills_left(1, KILL_MAP_WORD), 0);

  // RETRAIN at A in its guard, then B's reset
  fork
    begin
      reg_write(SIDE_A, DREG_CTRL, (1 << DCTRL_AUTO_REPAIR) | (1 << DCTRL_RETRAIN));
      write_edge = cycle;
      reset_end_now(SIDE_B, 8);
    end
    begin
      while (link_up[SIDE_A] === 1'b1 && cycle - up_edge < 4 * GUARD_LENGTH) @(negedge clk);
      left_edge = cycle;
    end
  join
  $display("%s: A up after edge %0d, RETRAIN written at edge %0d, A left ACTIVE after edge %0d",
           what, up_edge, write_edge, left_edge);
  check_range({what, ": cycles from A's ACTIVE entry to its exit"}, left_edge - up_edge, 1,
              GUARD_LENGTH);
  wait_down(SIDE_A, 2000, down_edge, what);

  fork
    begin
      label = {what, ": B stays out of ACTIVE"};
      hold_down(SIDE_B, 2000, label);
    end
    begin
      wait_cycles(200);
      check_survivor(SIDE_A, what);
    end
  join
  expect_errors(SIDE_A, 1 << ERR_FAR_RESET, 0, what);
  expect_error_info(SIDE_A, ERR_FAR_RESET, -1, what);
  expect_errors(SIDE_B, 1 << ERR_FAR_DOWN, b_allowed, what);
  read_counter(SIDE_A, CNT_FRAMES_RX, value);
  check_range({what, ": good frames A received in its guard"}, value, 1, GUARD_LENGTH);
  expect_counter(SIDE_A, CNT_RETRAINS, 1, what);
  expect_counter(SIDE_A, CNT_FLITS_RX, 0, what);
  expect_counter(SIDE_A, CNT_DROPPED, 0, what);
  reg_read(SIDE_B, DREG_STATUS, value);
  check_value({what, ": B's STATUS.BEEN_ACTIVE"}, value[DST_BEEN_ACTIVE], 0);

  recover_survivor(SIDE_A, what);
endtask
