// STATUS polled until an end is in a state; the lanes of a FAILED end are idle
task automatic wait_state(int s, int state, int budget, string what);  /*verilator no_inline_task*/
  int seen = -1;
  int step;
  longint since = cycle;
  while (seen != state && cycle - since < budget) read_state(s, seen, step);
  check(seen == state, $sformatf(
        "%s: end %s in %s after %0d cycles, expected %s",
        what,
        side_name(
            s
        ),
        state_name(
            seen
        ),
        budget,
        state_name(
            state
        )
        ));
  if (seen == STATE_FAILED) begin
    bit [31:0] value;
    check(tx_lane[s] === '0, $sformatf("%s: end %s drives its lanes in FAILED", what, side_name(s)
          ));
    reg_read(s, DREG_STATUS, value);
    check_value($sformatf("%s: end %s STATUS.ATTEMPTS in FAILED", what, side_name(s)),
                value[DST_ATTEMPTS_HI:DST_ATTEMPTS_LO], geometry.timer_reset[T_TRAIN_ATTEMPTS]);
    check_value($sformatf("%s: end %s STATUS.STEP in FAILED", what, side_name(s)),
                value[DST_STEP_HI:DST_STEP_LO], STEP_REQ);
  end
endtask

// the link must stay down for a number of cycles
task automatic hold_down(int s, int cycles, string what);  /*verilator no_inline_task*/
  int up_cycles = 0;
  repeat (cycles) begin
    @(posedge clk);
    if (link_up[s] === 1'b1) up_cycles++;
  end
  check_value($sformatf("%s: cycles with end %s up", what, side_name(s)), up_cycles, 0);
endtask

task automatic expect_counter(int s, int index, longint expected,
                              string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  read_counter(s, index, value);
  check_value($sformatf("%s: end %s %s", what, side_name(s), counter_name(index)), value, expected);
endtask

// first delivery in both directions after an edge
task automatic wait_resume(longint after, int budget, output longint resumed,
                           input string what);  /*verilator no_inline_task*/
  longint since = cycle;
  while ((streams[SIDE_A].last_delivery <= after || streams[SIDE_B].last_delivery <= after) &&
         cycle - since < budget)
    @(posedge clk);
  resumed = streams[SIDE_A].last_delivery > streams[SIDE_B].last_delivery ?
      streams[SIDE_A].last_delivery : streams[SIDE_B].last_delivery;
  check(streams[SIDE_A].last_delivery > after && streams[SIDE_B].last_delivery > after, $sformatf(
        "%s: no delivery in both directions within %0d cycles", what, budget));
endtask

// One retrain by RETRAIN at end s in mid-traffic, or at both ends for -1. Returns the cycles from
// the write to the first delivery in both directions once the link is back.
task automatic retrain_by_write(int s, output longint resume_cycles,
                                input string what);  /*verilator no_inline_task*/
  longint write_edge;
  longint resumed;
  for (int d = 0; d < SIDES; d++) bond.clear_log(d);
  void'(plan_training(SIDE_A));
  void'(plan_training(SIDE_B));
  if (s < 0) begin
    fork
      reg_write(SIDE_A, DREG_CTRL, (1 << DCTRL_AUTO_REPAIR) | (1 << DCTRL_RETRAIN));
      reg_write(SIDE_B, DREG_CTRL, (1 << DCTRL_AUTO_REPAIR) | (1 << DCTRL_RETRAIN));
    join
  end else begin
    reg_write(s, DREG_CTRL, (1 << DCTRL_AUTO_REPAIR) | (1 << DCTRL_RETRAIN));
  end
  write_edge = cycle;
  wait_link_down(s < 0 ? SIDE_A : s, 100, what);
  wait_link_up(2000, what);
  adopt_training(SIDE_A);
  adopt_training(SIDE_B);
  wait_resume(cycle, 2000, resumed, what);
  resume_cycles = resumed - write_edge;
  check_training_words(1'b0, what);
endtask

// RETRAIN at each end in mid-traffic: nothing lost, duplicated or reordered
task automatic test_retrain_mid();  /*verilator no_inline_task*/
  expect_t e = quiet_link();
  longint resume_cycles;
  bit [31:0] value;

  start_link("retrain_mid: bring-up");
  credit_mode(SIDE_A, CREDIT_DELAYED, 0, 10);
  credit_mode(SIDE_B, CREDIT_DELAYED, 0, 10);
  start_traffic(SIDE_A, 20);
  start_traffic(SIDE_B, 20);
  fork
    watch_epochs(6000);
  join_none
  wait_cycles(800);
  retrain_by_write(SIDE_A, resume_cycles, "retrain_mid: RETRAIN at A");
  check_range("retrain_mid: cycles from RETRAIN at A to traffic", resume_cycles, 1, 1000);
  reg_read(SIDE_A, DREG_CTRL, value);
  check_value("retrain_mid: CTRL reads back without RETRAIN", value, 1 << DCTRL_AUTO_REPAIR);
  wait_cycles(800);
  retrain_by_write(SIDE_B, resume_cycles, "retrain_mid: RETRAIN at B");
  check_range("retrain_mid: cycles from RETRAIN at B to traffic", resume_cycles, 1, 1000);
  wait_cycles(800);
  retrain_by_write(-1, resume_cycles, "retrain_mid: RETRAIN at both ends");
  check_range("retrain_mid: cycles from RETRAIN at both ends to traffic", resume_cycles, 1, 1000);
  wait_cycles(800);
  e.crc_exact = 1'b0;
  e.retrains[SIDE_A] = 3;
  e.retrains[SIDE_B] = 3;
  finish_traffic(e, "retrain_mid");
  check_maps("retrain_mid");
endtask

// After TRAIN_ATTEMPTS failed attempts both ends are FAILED. The fault is removed there, and the
// ends train again after BACKOFF_CYCLES.
task automatic recover_from_failed(int s, int backoff, string what);  /*verilator no_inline_task*/
  longint failed_edge = cycle;
  longint up_edge;
  void'(plan_training(SIDE_A));
  void'(plan_training(SIDE_B));
  hold_down(s, backoff / 2, {what, ": back-off"});
  wait_link_up(backoff + 3000, {what, ": link after the back-off"});
  up_edge = cycle;
  check(up_edge - failed_edge >= backoff - 30, $sformatf(
        "%s: link up %0d cycles after FAILED, the back-off is %0d",
        what,
        up_edge - failed_edge,
        backoff
        ));
  adopt_training(SIDE_A);
  adopt_training(SIDE_B);
  wait_cycles(16);
  check_maps(what);
endtask

task automatic traffic_after_failure(string what, bit [7:0] errors_a,
                                     bit [7:0] errors_b);  /*verilator no_inline_task*/
  clear_counters();
  add_random(SIDE_A, 200, 30);
  add_random(SIDE_B, 200, 30);
  finish_traffic(quiet_link(), what, errors_a, errors_b);
endtask

// the voted channel is unusable in both directions: every step times out
task automatic test_train_timeout();  /*verilator no_inline_task*/
  int lanes[] = '{5, 20, 30, 50, 60, 70, 95, 110, 140, 150, 160, 170};
  int timeout = 300;
  int backoff = 600;
  bit [7:0] errors = (1 << ERR_TRAIN_TIMEOUT) | (1 << ERR_LINK_FAILED);

  foreach (lanes[i]) begin
    bond.set_stuck(0, lanes[i], 1'b0);
    bond.set_stuck(1, lanes[i] + 1, 1'b0);
  end
  power_on_reset();
  wait_start(SIDE_A);
  set_timer_both(T_TRAIN_TIMEOUT, timeout);
  set_timer_both(T_BACKOFF_CYCLES, backoff);
  fork
    wait_state(SIDE_A, STATE_FAILED, 4000, "train_timeout");
    wait_state(SIDE_B, STATE_FAILED, 4000, "train_timeout");
  join
  expect_counter(SIDE_A, CNT_TRAIN_FAILS, geometry.timer_reset[T_TRAIN_ATTEMPTS], "train_timeout");
  expect_counter(SIDE_B, CNT_TRAIN_FAILS, geometry.timer_reset[T_TRAIN_ATTEMPTS], "train_timeout");
  expect_errors(SIDE_A, errors, errors, "train_timeout");
  expect_errors(SIDE_B, errors, errors, "train_timeout");
  expect_first_error(SIDE_A, 1 << ERR_TRAIN_TIMEOUT, -1, "train_timeout");
  expect_first_error(SIDE_B, 1 << ERR_TRAIN_TIMEOUT, -1, "train_timeout");
  check_value("train_timeout: A was never up", been_active[SIDE_A], 0);
  reg_write(SIDE_A, DREG_CTRL, (1 << DCTRL_AUTO_REPAIR) | (1 << DCTRL_RETRAIN));
  expect_state(SIDE_A, STATE_FAILED, "train_timeout: RETRAIN written in FAILED");
  expect_counter(SIDE_A, CNT_RETRAINS, 0, "train_timeout: RETRAIN written in FAILED");

  bond.clear_faults(0);
  bond.clear_faults(1);
  recover_from_failed(SIDE_A, backoff, "train_timeout");
  expect_counter(SIDE_A, CNT_TRAIN_FAILS, geometry.timer_reset[T_TRAIN_ATTEMPTS],
                 "train_timeout after recovery");
  expect_counter(SIDE_B, CNT_TRAIN_FAILS, geometry.timer_reset[T_TRAIN_ATTEMPTS],
                 "train_timeout after recovery");
  traffic_after_failure("train_timeout", errors, errors);
endtask

// B receives every MAP word of A with a bad CRC and fails each attempt
task automatic test_train_map_crc();  /*verilator no_inline_task*/
  int backoff = 400;
  bit [7:0] errors = (1 << ERR_MAP_CRC) | (1 << ERR_LINK_FAILED);

  bond.kill(0, KILL_MAP_WORD, 1000);
  power_on_reset();
  wait_start(SIDE_A);
  set_timer_both(T_BACKOFF_CYCLES, backoff);
  wait_state(SIDE_B, STATE_FAILED, 8000, "train_map_crc");
  bond.cancel_kills(0);
  expect_state(SIDE_A, STATE_TRAIN, "train_map_crc");
  expect_counter(SIDE_B, CNT_TRAIN_FAILS, geometry.timer_reset[T_TRAIN_ATTEMPTS], "train_map_crc");
  expect_counter(SIDE_A, CNT_TRAIN_FAILS, 0, "train_map_crc");
  expect_errors(SIDE_B, errors, errors, "train_map_crc");
  expect_first_error(SIDE_B, 1 << ERR_MAP_CRC, -1, "train_map_crc");
  expect_errors(SIDE_A, 0, 0, "train_map_crc");
  recover_from_failed(SIDE_B, backoff, "train_map_crc");
  check_map_word(SIDE_A, "train_map_crc");
  check_map_word(SIDE_B, "train_map_crc");
  traffic_after_failure("train_map_crc", 0, errors);
endtask

// Three lanes of one group fail the pattern at B, so each attempt fails until B is FAILED. A then
// times out waiting for B's MAP word and trains again, and its first TREQ ends B's long back-off.
task automatic test_train_spare_fail();  /*verilator no_inline_task*/
  int backoff = 6000;
  int base = geometry.group_lanes;
  bit [7:0] errors = (1 << ERR_SPARE_FAIL) | (1 << ERR_LINK_FAILED);
  train_result_t plan;
  longint failed_edge;

  bond.set_stuck(0, base + 3, 1'b0);
  bond.set_open(0, base + 20);
  bond.set_stuck(0, base + 33, 1'b1);
  plan = plan_training(SIDE_B);
  check(plan.spare_fail && plan.spare_group == 1, "train_spare_fail: model fails group 1");
  power_on_reset();
  wait_start(SIDE_A);
  set_timer(SIDE_B, T_BACKOFF_CYCLES, backoff);
  wait_state(SIDE_B, STATE_FAILED, 8000, "train_spare_fail");
  failed_edge = cycle;
  bond.clear_lane(0, base + 20);
  void'(plan_training(SIDE_A));
  void'(plan_training(SIDE_B));
  expect_counter(SIDE_B, CNT_TRAIN_FAILS, geometry.timer_reset[T_TRAIN_ATTEMPTS],
                 "train_spare_fail");
  expect_counter(SIDE_A, CNT_TRAIN_FAILS, 0, "train_spare_fail");
  expect_errors(SIDE_B, errors, errors, "train_spare_fail");
  expect_first_error(SIDE_B, 1 << ERR_SPARE_FAIL, 1, "train_spare_fail");
  expect_errors(SIDE_A, 0, 0, "train_spare_fail");

  wait_link_up(geometry.timer_reset[T_TRAIN_TIMEOUT] + 2000, "train_spare_fail: B joins A's TREQ");
  check(cycle - failed_edge < backoff, $sformatf(
        "train_spare_fail: link up %0d cycles after FAILED, inside the back-off of %0d",
        cycle - failed_edge,
        backoff
        ));
  adopt_training(SIDE_A);
  adopt_training(SIDE_B);
  wait_cycles(16);
  check_maps("train_spare_fail");
  check(rx_map[SIDE_B][base+3] && rx_map[SIDE_B][base+33],
        "train_spare_fail: both lanes mapped out");
  expect_counter(SIDE_A, CNT_TRAIN_FAILS, 1, "train_spare_fail: A timed out in MAP once");
  expect_first_error(SIDE_A, 1 << ERR_TRAIN_TIMEOUT, -1, "train_spare_fail");
  traffic_after_failure("train_spare_fail", 1 << ERR_TRAIN_TIMEOUT, errors);
endtask

// B never receives A's READY in the first attempt. A enters ACTIVE alone, receives no good frame
// and so has not been ACTIVE; B times out in READY and trains again with FRESH, and A joins it
// without going DOWN.
task automatic test_ready_lost();  /*verilator no_inline_task*/
  bit [31:0] value;
  int waited = 0;

  bond.kill_words(0, WORD_READY, 1000);
  power_on_reset();
  wait_start(SIDE_A);
  set_timer(SIDE_B, T_TRAIN_TIMEOUT, 700);
  while (link_up[SIDE_A] !== 1'b1 && waited < 3000) begin
    @(posedge clk);
    waited++;
  end
  bond.cancel_kills(0);
  check(link_up[SIDE_A] === 1'b1 && link_up[SIDE_B] === 1'b0, "ready_lost: A alone in ACTIVE");
  wait_cycles(20);
  reg_read(SIDE_A, DREG_STATUS, value);
  check_value("ready_lost: A without a good frame has not been ACTIVE", value[DST_BEEN_ACTIVE], 0);
  bring_up("ready_lost: both ends again", 4000);
  wait_cycles(100);
  check_value("ready_lost: st_link_down at A", link_down[SIDE_A], 0);
  expect_counter(SIDE_A, CNT_RETRAINS, 1, "ready_lost");
  expect_counter(SIDE_B, CNT_TRAIN_FAILS, 1, "ready_lost");
  expect_errors(SIDE_A, 0, 0, "ready_lost");
  expect_errors(SIDE_B, 1 << ERR_TRAIN_TIMEOUT, 0, "ready_lost");
  check(bond.words_seen(0, WORD_DOWN) == 0 && bond.words_seen(1, WORD_DOWN) == 0,
        "ready_lost: no DOWN word");
  clear_counters();
  add_random(SIDE_A, 200, 30);
  add_random(SIDE_B, 200, 30);
  finish_traffic(quiet_link(), "ready_lost", 0, 1 << ERR_TRAIN_TIMEOUT);
endtask

// As ready_lost, with TRAIN_TIMEOUT 0 written at B in its first cycle and only B's router sending,
// 0.3 flits per cycle from its first cycle. B's step READY ends after 65,536 cycles, the limit
// that 0 stands for, B trains again with FRESH, and A, armed by B's READY words, joins it without
// DOWN. Every flit of B arrives once and in order.
task automatic test_ready_lost_timer_zero();  /*verilator no_inline_task*/
  string what = "ready_lost_timer_zero";
  int limit = 1 << 16;
  int state;
  int step;
  int waited = 0;
  longint ready_edge;
  expect_t e = quiet_link();

  bond.kill_words(0, WORD_READY, 1000);
  power_on_reset();
  wait_start(SIDE_B);
  start_traffic(SIDE_B, 70);
  set_timer(SIDE_B, T_TRAIN_TIMEOUT, 0);

  // B's step READY, then A alone in ACTIVE with every READY word of A corrupted
  step = STEP_REQ;
  while (step != STEP_READY && waited < 3000) begin
    read_state(SIDE_B, state, step);
    waited = int'(cycle - e2_edge[SIDE_B]);
  end
  ready_edge = cycle;
  check_value({what, ": B in step READY"}, step, STEP_READY);
  while (link_up[SIDE_A] !== 1'b1 && waited < 3000) begin
    @(posedge clk);
    waited = int'(cycle - e2_edge[SIDE_B]);
  end
  bond.cancel_kills(0);
  check(link_up[SIDE_A] === 1'b1 && link_up[SIDE_B] === 1'b0, {what, ": A alone in ACTIVE"});
  $display("%s: A sent %0d READY words, all corrupted", what, bond.words_seen(0, WORD_READY));

  // B leaves step READY by its timeout
  while (state == STATE_TRAIN && step == STEP_READY && cycle - ready_edge < limit + 2000) begin
    read_state(SIDE_B, state, step);
  end
  check(state != STATE_TRAIN || step != STEP_READY, $sformatf(
        "%s: B still in step READY %0d cycles after entering it", what, cycle - ready_edge));
  check_range({what, ": cycles of B in step READY, seen through STATUS"}, cycle - ready_edge,
              limit - 8, limit + 8);

  e.crc_exact = 1'b0;
  e.retrains[SIDE_A] = 1;
  e.train_fails_min[SIDE_B] = 1;
  e.train_fails_max[SIDE_B] = 1;
  bring_up({what, ": both ends again"}, 4000);
  check_value({what, ": st_link_down at A"}, link_down[SIDE_A], 0);
  check(bond.words_seen(0, WORD_DOWN) == 0 && bond.words_seen(1, WORD_DOWN) == 0, {
        what, ": no DOWN word"});
  wait_cycles(2000);
  finish_traffic(e, what, 0, 1 << ERR_TRAIN_TIMEOUT);
endtask
