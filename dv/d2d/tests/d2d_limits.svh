// cycles that the replay timer runs at REPLAY_TIMEOUT 0, and the replay's margin after them
localparam int REPLAY_TIMER_SPAN = 65536;
localparam int REPLAY_SLACK = 64;

// what the lanes of an end carry in one cycle
localparam int LANES_ZERO = 0;
localparam int LANES_ONE = 1;
localparam int LANES_CUT = 2;
localparam int LANES_OTHER = 3;

typedef struct {
  int kind;
  longint start;
  longint length;
} lane_run_t;

bit run_log_on = 1'b0;
lane_run_t run_log[$];

// Both ends reset at power-on, and only end s released, so its far end stays in reset.
task automatic power_on_far_held(int s);  /*verilator no_inline_task*/
  #(0.1ns);
  rst_n[SIDE_A] = 1'b0;
  rst_n[SIDE_B] = 1'b0;
  stack_reset_model();
  repeat (RESET_CYCLES) @(posedge clk);
  #(CLOCK_HIGH / 2);
  rst_n[s] = 1'b1;
  wait_start(s);
endtask

task automatic wait_status(int s, int state, int attempts, int budget, output bit [31:0] value,
                           input string what);  /*verilator no_inline_task*/
  longint since = cycle;
  bit found = 1'b0;
  while (!found && cycle - since < budget) begin
    reg_read(s, DREG_STATUS, value);
    found = value[DST_STATE_HI:DST_STATE_LO] == state &&
        (attempts < 0 || value[DST_ATTEMPTS_HI:DST_ATTEMPTS_LO] == attempts);
  end
  check(found, $sformatf(
        "%s: end %s never showed %s%s within %0d cycles, STATUS 0x%08h",
        what,
        side_name(
            s
        ),
        state_name(
            state
        ),
        attempts < 0 ? "" : $sformatf(
            " with ATTEMPTS %0d", attempts
        ),
        budget,
        value
        ));
endtask

// a counter polled until it reaches a value
task automatic wait_counter(int s, int index, longint target, int budget,
                            output bit [31:0] value);  /*verilator no_inline_task*/
  longint since = cycle;
  do read_counter(s, index, value); while (value < target && cycle - since < budget);
  check(value >= target, $sformatf(
        "end %s: %s at %0d after %0d cycles, expected %0d",
        side_name(
            s
        ),
        counter_name(
            index
        ),
        value,
        budget,
        target
        ));
endtask

// replay timer at 0

// One flit from A is lost on its way to B. Either B's NAK for it is lost too, or the NAK rewinds
// and the first replay is lost, its NAK falling in the holdoff. REPLAY_TIMEOUT 0 stands for 65,536
// cycles, after which the timer's rewind delivers the flit.
task automatic timer_zero_case(bit lose_replay, string what);  /*verilator no_inline_task*/
  bit [31:0] a_values[NUM_CNT];
  bit [31:0] b_values[NUM_CNT];
  bit [31:0] value;
  longint received_before;
  longint waited = 0;

  start_link({what, ": bring-up"});
  credit_mode(SIDE_A, CREDIT_AT_ONCE);
  credit_mode(SIDE_B, CREDIT_AT_ONCE);
  set_timer(SIDE_A, T_REPLAY_TIMEOUT, 0);
  if (lose_replay) set_timer(SIDE_A, T_NAK_HOLDOFF, 16);
  reg_expect(SIDE_A, DREG_REPLAY_TIMEOUT, 0, what);
  wait_cycles(20);
  clear_counters();
  received_before = ports[SIDE_B].received;

  // the flit, and the frames of its recovery that are lost
  if (!lose_replay) bond.kill(1, KILL_NAK, 1);
  bond.kill(0, KILL_NEW_FLIT, 1);
  streams[SIDE_A].clear_latency();
  between_edges();
  ports[SIDE_A].add_packet(0, 1, 0);
  wait_kills(0, KILL_NEW_FLIT, 50, what);
  if (lose_replay) begin
    bond.kill(0, KILL_REPLAY, 1);
    wait_kills(0, KILL_REPLAY, 50, what);
  end else begin
    wait_kills(1, KILL_NAK, 50, what);
  end
  wait_cycles(100);
  reg_read(SIDE_A, DREG_STATUS, value);
  check_value({what, ": A's window while the timer runs"}, value[DST_WINDOW_HI:DST_WINDOW_LO], 1);
  reg_read(SIDE_B, DREG_STATUS, value);
  check_value({what, ": B's error state while the timer runs"}, value[DST_RX_ERROR], 1);

  // nothing more is presented at A
  while (streams[SIDE_A].latency_last < 0 && waited < REPLAY_TIMER_SPAN + 2 * REPLAY_SLACK) begin
    @(posedge clk);
    waited++;
  end
  if (streams[SIDE_A].latency_last < 0) begin
    fail($sformatf("%s: the flit was not delivered at B within %0d cycles", what, waited));
    return;
  end
  $display("%s: flit delivered at B %0d cycles after its send", what, streams[SIDE_A].latency_last);
  check_range({what, ": cycles from the flit's send to its delivery at B"},
              streams[SIDE_A].latency_last, REPLAY_TIMER_SPAN, REPLAY_TIMER_SPAN + REPLAY_SLACK);
  wait_cycles(100);
  check_value({what, ": flits delivered at B"}, ports[SIDE_B].received - received_before, 1);
  finish_traffic(quiet_link(), what);

  counters_of(SIDE_A, a_values);
  counters_of(SIDE_B, b_values);
  check_value({what, ": A's TIMEOUTS"}, a_values[CNT_TIMEOUTS], 1);
  check_value({what, ": B's REWINDS"}, b_values[CNT_REWINDS], 0);
  check_value({what, ": B's TIMEOUTS"}, b_values[CNT_TIMEOUTS], 0);
  if (lose_replay) begin
    check_value({what, ": A's REWINDS, one by NAK and one by the timer"}, a_values[CNT_REWINDS], 2);
    check_value({what, ": A's NAK_RX, the second in the holdoff"}, a_values[CNT_NAK_RX], 2);
    check_value({what, ": B's NAK_TX"}, b_values[CNT_NAK_TX], 2);
    check_value({what, ": B's CRC_ERR"}, b_values[CNT_CRC_ERR], 2);
    check_value({what, ": A's CRC_ERR"}, a_values[CNT_CRC_ERR], 0);
  end else begin
    check_value({what, ": A's REWINDS"}, a_values[CNT_REWINDS], 1);
    check_value({what, ": A's NAK_RX, its NAK frame lost"}, a_values[CNT_NAK_RX], 0);
    check_value({what, ": B's NAK_TX"}, b_values[CNT_NAK_TX], 1);
    check_value({what, ": B's CRC_ERR"}, b_values[CNT_CRC_ERR], 1);
    check_value({what, ": A's CRC_ERR, B's NAK frame"}, a_values[CNT_CRC_ERR], 1);
    check_value({what, ": B's NAK_RX, A's NAK with B's window empty"}, b_values[CNT_NAK_RX], 1);
  end
endtask

task automatic test_timer_zero();  /*verilator no_inline_task*/
  timer_zero_case(1'b0, "timer_zero");
endtask

task automatic test_timer_zero_replay();  /*verilator no_inline_task*/
  timer_zero_case(1'b1, "timer_zero_replay");
endtask

// Random traffic both ways with the replay timer below the acknowledgment round trip, so that it
// rewinds frames that are on their way. Delivery stays exactly once and in order. The delivered
// rate and the retrains that rewinds without progress cause are printed.
task automatic test_timer_below_ack();  /*verilator no_inline_task*/
  int timeouts[] = '{1, 7};

  start_link("timer_below_ack: bring-up");
  credit_mode(SIDE_A, CREDIT_AT_ONCE);
  credit_mode(SIDE_B, CREDIT_AT_ONCE);
  stream_line_percent[SIDE_A] = 20;
  stream_line_percent[SIDE_B] = 20;
  foreach (timeouts[i]) begin
    string what = $sformatf("timer_below_ack: REPLAY_TIMEOUT %0d", timeouts[i]);
    expect_t e = quiet_link();
    real rate[SIDES];
    longint exits[SIDES];
    bit [31:0] counts[SIDES][NUM_CNT];
    bit [31:0] errors[SIDES];
    bit retrained;

    set_timer_both(T_REPLAY_TIMEOUT, timeouts[i]);
    clear_counters();
    for (int s = 0; s < SIDES; s++) exits[s] = active_exits[s];
    start_traffic(SIDE_A);
    start_traffic(SIDE_B);
    measure_rates(3000, rate);
    drain(20000, what);
    wait_cycles(20);

    for (int s = 0; s < SIDES; s++) e.retrains[s] = int'(active_exits[s] - exits[s]);
    retrained = e.retrains[SIDE_A] != 0 || e.retrains[SIDE_B] != 0;
    e.crc_exact = !retrained;
    e.timer_below_ack = 1'b1;
    check_counters(e, what);
    read_counters(counts);
    for (int s = 0; s < SIDES; s++) begin
      check(counts[s][CNT_TIMEOUTS] >= 1, $sformatf("%s: end %s never timed out", what, side_name(s)
            ));
      reg_read(s, DREG_ERR_STATUS, errors[s]);
      check(errors[s] == 0 || errors[s] == (1 << ERR_REWIND_LIMIT), $sformatf(
            "%s: end %s ERR_STATUS 0x%02h", what, side_name(s), errors[s]));
      check_idle_end(s, what);
    end
    check(!retrained || errors[SIDE_A][ERR_REWIND_LIMIT] || errors[SIDE_B][ERR_REWIND_LIMIT], {
          what, ": retrains without REWIND_LIMIT"});
    $display("%s: A to B %0.3f and B to A %0.3f flits per cycle, retrains A %0d B %0d", what,
             rate[SIDE_A], rate[SIDE_B], e.retrains[SIDE_A], e.retrains[SIDE_B]);
    $display("%s: rewinds A %0d B %0d, timeouts A %0d B %0d", what, counts[SIDE_A][CNT_REWINDS],
             counts[SIDE_B][CNT_REWINDS], counts[SIDE_A][CNT_TIMEOUTS],
             counts[SIDE_B][CNT_TIMEOUTS]);
    measure($sformatf("timer_%0d_a_to_b_flits_per_cycle", timeouts[i]), rate[SIDE_A]);
    measure($sformatf("timer_%0d_b_to_a_flits_per_cycle", timeouts[i]), rate[SIDE_B]);
    measure($sformatf("timer_%0d_retrains", timeouts[i]), e.retrains[SIDE_A] + e.retrains[SIDE_B]);
    clear_errors(SIDE_A);
    clear_errors(SIDE_B);
  end
endtask

// cut word on a failed attempt

function automatic int lanes_kind(logic [LANES-1:0] lanes);
  if (lanes === '0) return LANES_ZERO;
  if (lanes === '1) return LANES_ONE;
  if (MAX_LANES'(lanes) == bond.cut_lanes()) return LANES_CUT;
  return LANES_OTHER;
endfunction

// the lanes of end s at each edge, as runs of one kind
task automatic log_runs(int s);  /*verilator no_inline_task*/
  run_log.delete();
  while (run_log_on) begin
    int kind;
    @(posedge clk);
    kind = lanes_kind(tx_lane[s]);
    if (run_log.size() != 0 && run_log[$].kind == kind) begin
      run_log[$].length++;
    end else begin
      lane_run_t r;
      r.kind   = kind;
      r.start  = cycle;
      r.length = 1;
      run_log.push_back(r);
    end
  end
endtask

// The attempt whose first TREQ bit follows edge `after` fails by its step timeout. Its word in
// progress is cut, lane i carries i mod 2 for exactly one cycle, and then TREQs follow at once
// (backoff -1) or the lanes stay zero for the back-off. Returns the edge of the cut, or -1.
function automatic longint check_cut(longint after, int timeout, int backoff, string what);
  int first = -1;
  int cut = -1;
  int next;
  int zeros = 0;
  int failed_cycles = backoff > 1 ? backoff : 1;
  longint offset;
  for (int i = 0; i < run_log.size() && first < 0; i++) begin
    if (run_log[i].start > after && run_log[i].kind == LANES_ONE) first = i;
  end
  if (first < 0) begin
    fail($sformatf("%s: no TREQ after edge %0d", what, after));
    return -1;
  end
  for (int i = first; i < run_log.size() && cut < 0; i++) begin
    if (run_log[i].kind == LANES_CUT) cut = i;
    else if (run_log[i].kind == LANES_OTHER) break;
    else if (run_log[i].kind == LANES_ZERO && run_log[i].length > SHORT_WORD_BITS) break;
  end
  if (cut < 0) begin
    fail($sformatf(
         "%s: the TREQs from edge %0d end without a cycle of lane i at i mod 2",
         what,
         run_log[first].start
         ));
    return -1;
  end
  offset = run_log[cut].start - run_log[first].start;
  $display("%s: TREQs from edge %0d, cut at edge %0d", what, run_log[first].start,
           run_log[cut].start);
  check_range({what, ": edges from the attempt's first TREQ bit to the cut"}, offset, timeout - 4,
              timeout + 4);
  check(offset % SHORT_WORD_BITS != 0, $sformatf(
        "%s: the cut %0d edges after the first TREQ bit falls between words", what, offset));
  check_value({what, ": cycles of lane i at i mod 2"}, run_log[cut].length, 1);
  next = cut + 1;
  if (next < run_log.size() && run_log[next].kind == LANES_ZERO) begin
    zeros = int'(run_log[next].length);
    next++;
  end
  check(next < run_log.size() && run_log[next].kind == LANES_ONE, $sformatf(
        "%s: no TREQ after the cut at edge %0d", what, run_log[cut].start));
  if (backoff < 0) begin
    check_value({what, ": zero cycles between the cut and the restart's TREQ"}, zeros, 0);
  end else begin
    check_range({what, ": zero cycles of the back-off after the cut"}, zeros, failed_cycles - 2,
                failed_cycles + 4);
  end
  return run_log[cut].start;
endfunction

// With the far end in reset every attempt of A times out in step REQ, at TRAIN_TIMEOUT values
// that end the step inside a TREQ word. Each failed attempt cuts the word, whether it enters
// FAILED or restarts at REQ, and with BACKOFF_CYCLES 3000 or 0.
task automatic test_fail_cut();  /*verilator no_inline_task*/
  string what = "fail_cut";
  int backoff = 3000;
  longint cut_edge;
  bit [31:0] value;
  bit [7:0] errors = (1 << ERR_TRAIN_TIMEOUT) | (1 << ERR_LINK_FAILED);

  power_on_far_held(SIDE_A);
  run_log_on = 1'b1;
  fork
    log_runs(SIDE_A);
  join_none
  set_timer(SIDE_A, T_TRAIN_TIMEOUT, 76);
  set_timer(SIDE_A, T_TRAIN_ATTEMPTS, 1);
  set_timer(SIDE_A, T_BACKOFF_CYCLES, backoff);

  // one attempt into FAILED, and after the back-off another
  wait_status(SIDE_A, STATE_FAILED, -1, 400, value, what);
  set_timer(SIDE_A, T_TRAIN_TIMEOUT, 81);
  wait_status(SIDE_A, STATE_TRAIN, -1, backoff + 100, value, what);
  wait_status(SIDE_A, STATE_FAILED, -1, 400, value, what);

  // Two attempts, one restarting at REQ and one entering FAILED with no back-off. BACKOFF_CYCLES
  // is written once the back-off has ended, because a lower value would end it early.
  set_timer(SIDE_A, T_TRAIN_TIMEOUT, 87);
  set_timer(SIDE_A, T_TRAIN_ATTEMPTS, 2);
  clear_errors(SIDE_A);
  reg_write(SIDE_A, DREG_CNT_CTRL, 1 << DCNT_CTRL_CLEAR);
  wait_status(SIDE_A, STATE_TRAIN, -1, backoff + 100, value, what);
  set_timer(SIDE_A, T_BACKOFF_CYCLES, 0);
  wait_counter(SIDE_A, CNT_TRAIN_FAILS, 2, 400, value);
  set_timer(SIDE_A, T_TRAIN_TIMEOUT, 0);
  wait_cycles(200);
  run_log_on = 1'b0;
  wait_cycles(2);
  expect_counter(SIDE_A, CNT_TRAIN_FAILS, 2, what);
  expect_errors(SIDE_A, errors, errors, what);
  expect_first_error(SIDE_A, 1 << ERR_TRAIN_TIMEOUT, -1, what);
  expect_status_field(SIDE_A, STEP_REQ, 0, what);

  cut_edge = check_cut(e2_edge[SIDE_A], 76, backoff, "fail_cut: TRAIN_TIMEOUT 76 into FAILED");
  if (cut_edge < 0) return;
  cut_edge = check_cut(cut_edge, 81, backoff, "fail_cut: TRAIN_TIMEOUT 81 into FAILED");
  if (cut_edge < 0) return;
  cut_edge = check_cut(cut_edge, 87, -1, "fail_cut: TRAIN_TIMEOUT 87 with an attempt left");
  if (cut_edge < 0) return;
  cut_edge = check_cut(cut_edge, 87, 0, "fail_cut: TRAIN_TIMEOUT 87 into FAILED, no back-off");
  if (cut_edge < 0) return;
  foreach (run_log[i]) begin
    check(run_log[i].start <= cut_edge || run_log[i].kind != LANES_CUT, $sformatf(
          "%s: a cut at edge %0d with the timeout off", what, run_log[i].start));
  end
endtask

// limits written during training

// With the far end in reset every attempt times out after 40 cycles. TRAIN_ATTEMPTS written below
// the count of failed attempts acts at the next one, once from 10 down to 2 with four failed, and
// once from 0 down to 2 with ATTEMPTS stopped at 15.
task automatic test_attempts_written();  /*verilator no_inline_task*/
  string what = "attempts_written";
  bit [31:0] value;
  bit [31:0] fails;
  bit [7:0] errors = (1 << ERR_TRAIN_TIMEOUT) | (1 << ERR_LINK_FAILED);

  power_on_far_held(SIDE_A);
  set_timer(SIDE_A, T_TRAIN_TIMEOUT, 40);
  set_timer(SIDE_A, T_TRAIN_ATTEMPTS, 10);
  set_timer(SIDE_A, T_BACKOFF_CYCLES, 200);
  wait_status(SIDE_A, STATE_TRAIN, 4, 400, value, what);
  set_timer(SIDE_A, T_TRAIN_ATTEMPTS, 2);
  wait_status(SIDE_A, STATE_FAILED, -1, 200, value, what);
  check_value({what, ": ATTEMPTS in FAILED"}, value[DST_ATTEMPTS_HI:DST_ATTEMPTS_LO], 5);
  check(tx_lane[SIDE_A] === '0, {what, ": lanes in FAILED"});
  expect_counter(SIDE_A, CNT_TRAIN_FAILS, 5, what);
  expect_errors(SIDE_A, errors, errors, what);
  expect_first_error(SIDE_A, 1 << ERR_TRAIN_TIMEOUT, -1, what);

  // no limit: ATTEMPTS stops at 15 while attempts go on failing
  what = "attempts_written from 0";
  clear_errors(SIDE_A);
  reg_write(SIDE_A, DREG_CNT_CTRL, 1 << DCNT_CTRL_CLEAR);
  set_timer(SIDE_A, T_TRAIN_ATTEMPTS, 0);
  wait_status(SIDE_A, STATE_TRAIN, -1, 300, value, what);
  wait_counter(SIDE_A, CNT_TRAIN_FAILS, 17, 1200, fails);
  reg_read(SIDE_A, DREG_STATUS, value);
  check_value({what, ": STATUS.STATE"}, value[DST_STATE_HI:DST_STATE_LO], STATE_TRAIN);
  check_value({what, ": STATUS.ATTEMPTS"}, value[DST_ATTEMPTS_HI:DST_ATTEMPTS_LO], 15);
  expect_errors(SIDE_A, 1 << ERR_TRAIN_TIMEOUT, 0, what);

  // the write follows a failed attempt, so the next one is the first after it
  read_counter(SIDE_A, CNT_TRAIN_FAILS, fails);
  wait_counter(SIDE_A, CNT_TRAIN_FAILS, fails + 1, 100, fails);
  set_timer(SIDE_A, T_TRAIN_ATTEMPTS, 2);
  wait_status(SIDE_A, STATE_FAILED, -1, 200, value, what);
  check_value({what, ": ATTEMPTS in FAILED"}, value[DST_ATTEMPTS_HI:DST_ATTEMPTS_LO], 15);
  expect_counter(SIDE_A, CNT_TRAIN_FAILS, fails + 1, what);
  expect_errors(SIDE_A, errors, errors, what);
endtask

// TRAIN_TIMEOUT written below the running step timer fails the attempt at the next cycle. It is
// the second of two, so the end enters FAILED, and TRAIN_ATTEMPTS written with 4 in the next
// access changes nothing of it.
task automatic test_timeout_written();  /*verilator no_inline_task*/
  string what = "timeout_written";
  int backoff = 300;
  bit [31:0] value;
  bit [31:0] unused;
  bit error;
  bit next_error;
  int span;
  longint write_edge;
  bit [7:0] errors = (1 << ERR_TRAIN_TIMEOUT) | (1 << ERR_LINK_FAILED);

  power_on_far_held(SIDE_A);
  set_timer(SIDE_A, T_TRAIN_TIMEOUT, 64);
  set_timer(SIDE_A, T_TRAIN_ATTEMPTS, 2);
  set_timer(SIDE_A, T_BACKOFF_CYCLES, backoff);
  wait_status(SIDE_A, STATE_TRAIN, 1, 300, value, what);
  set_timer(SIDE_A, T_TRAIN_TIMEOUT, 0);
  wait_cycles(1500);
  expect_status_field(SIDE_A, STEP_REQ, 1, {what, ": step timer off"});

  apb_a.apb_write_chained(DREG_TRAIN_TIMEOUT, 1024, 1'b1, DREG_TRAIN_ATTEMPTS, 4, error, next_error,
                          unused, span);
  write_edge = cycle;
  check(!error && !next_error, {what, ": TRAIN_TIMEOUT and TRAIN_ATTEMPTS writes"});
  wait_cycles(4);
  reg_read(SIDE_A, DREG_STATUS, value);
  check_value({what, ": STATUS.STATE after the write"}, value[DST_STATE_HI:DST_STATE_LO],
              STATE_FAILED);
  check_value({what, ": STATUS.ATTEMPTS in FAILED"}, value[DST_ATTEMPTS_HI:DST_ATTEMPTS_LO], 2);
  expect_counter(SIDE_A, CNT_TRAIN_FAILS, 2, what);
  expect_errors(SIDE_A, errors, errors, what);
  expect_first_error(SIDE_A, 1 << ERR_TRAIN_TIMEOUT, -1, what);
  reg_expect(SIDE_A, DREG_TRAIN_TIMEOUT, 1024, what);
  reg_expect(SIDE_A, DREG_TRAIN_ATTEMPTS, 4, what);

  // the back-off, then training with ATTEMPTS cleared
  wait_cycles(backoff - 40);
  expect_state(SIDE_A, STATE_FAILED, {what, ": back-off"});
  check(tx_lane[SIDE_A] === '0, {what, ": lanes in the back-off"});
  wait_status(SIDE_A, STATE_TRAIN, 0, 100, value, what);
  check_range({what, ": cycles from the write to training after the back-off"}, cycle - write_edge,
              backoff - 8, backoff + 40);
endtask

// reset between clock edges

// tx_lane of the end in reset at each edge from A1 to E2: frames up to the cycle after A2, which
// carries the last, then zeros
task automatic watch_reset_lanes(int r, string what);  /*verilator no_inline_task*/
  int low = 0;
  int high = 0;
  int frames = 0;
  int zeros = 0;
  int quiet = 0;
  wait (rst_n[r] === 1'b0);
  while (high < 2) begin
    logic [LANES-1:0] lanes;
    @(posedge clk);
    lanes = tx_lane[r];
    if (rst_n[r] === 1'b0) low++;
    else high++;
    if (high == 0 && low <= 3) begin
      if (geometry.frame_good(geometry.frame_of(MAX_LANES'(lanes), bond.physical_list[r])))
        frames++;
    end else begin
      quiet++;
      if (lanes === '0) zeros++;
    end
  end
  check_value({what, ": good frames on the lanes at A1, A2 and A3"}, frames, 3);
  check_value({what, ": edges from A4 to E2 with the lanes all zero"}, zeros, quiet);
endtask

// End r is reset alone under traffic, rst_n falling at a share of the period after an edge. Its
// lanes change only at edges, and the survivor goes DOWN as it does for any one-end reset.
task automatic reset_off_edge_case(int r, int percent);  /*verilator no_inline_task*/
  int s = 1 - r;
  string what = $sformatf("reset_off_edge: end %s at %0d%%", side_name(r), percent);
  realtime offset = (CLOCK_HIGH + CLOCK_LOW) * percent / 100.0;
  longint changes_before = lane_changes_off_edge[r];
  longint delivered_at_clear;
  longint delivered_from_survivor;
  longint received_from_reset_end;
  longint dropped_min;
  longint down_edge;
  word_t treqs[$];
  bit [31:0] value;
  bit [7:0] survivor_allowed = (1 << ERR_FAR_RESET) | (1 << ERR_REWIND_LIMIT);
  bit [7:0] reset_allowed = (1 << ERR_FAR_DOWN) | (1 << ERR_LINK_FAILED) | (1 << ERR_TRAIN_TIMEOUT);

  clear_counters();
  delivered_at_clear = streams[s].delivered;
  start_traffic(SIDE_A, 10);
  start_traffic(SIDE_B, 10);
  wait_cycles($urandom_range(300, 200));
  for (int d = 0; d < SIDES; d++) bond.clear_log(d);
  fork
    watch_reset_lanes(r, what);
    reset_end(r, 8, offset);
  join
  check_value({what, ": tx_lane changes between edges"}, lane_changes_off_edge[r] - changes_before,
              0);
  received_from_reset_end = received_at_cut[s];
  delivered_from_survivor = streams[s].delivered - delivered_at_clear;

  // the reset end trains from its release, the survivor goes DOWN on its FRESH TREQs
  wait_down(s, 2000, down_edge, what);
  words_of(r, WORD_TREQ, treqs);
  check(treqs.size() >= 2 && treqs[0].payload[0] == 1'b1, $sformatf(
        "%s: %0d TREQs from the reset end, the first without FRESH", what, treqs.size()));
  if (treqs.size() > 0)
    check_range({what, ": edges from E2 to the end of the reset end's first TREQ"},
                treqs[0].stamp - e2_edge[r], SHORT_WORD_BITS, SHORT_WORD_BITS + 4);
  stream_on[s] = 1'b0;
  wait_cycles(100);
  check_survivor(s, what);
  stream_on[r] = 1'b0;
  check_value({what, ": flits delivered at the survivor after the reset end's last frame"},
              ports[s].received - received_from_reset_end, 0);
  check_value({what, ": flits delivered at the reset end since its reset"}, ports[r].received, 0);
  expect_errors(s, 1 << ERR_FAR_RESET, survivor_allowed, what);
  expect_first_error(s, survivor_allowed, -1, what);
  expect_errors(r, 1 << ERR_FAR_DOWN, reset_allowed, what);
  dropped_min = ports[s].sent - base_sent[s] - delivered_from_survivor - ports[r].lost_in_reset;
  read_counter(s, CNT_DROPPED, value);
  check_range({what, ": survivor DROPPED"}, value, dropped_min, dropped_min + 8);
  expect_counter(s, CNT_RETRAINS, 1, what);
  expect_counter(s, CNT_FLITS_RX, received_from_reset_end - base_received[s], what);

  recover_survivor(s, what);
endtask

task automatic test_reset_off_edge();  /*verilator no_inline_task*/
  start_link("reset_off_edge: bring-up");
  credit_mode(SIDE_A, CREDIT_DELAYED, 1, 10);
  credit_mode(SIDE_B, CREDIT_DELAYED, 1, 10);
  stream_line_percent[SIDE_A] = 60;
  stream_line_percent[SIDE_B] = 60;
  reset_off_edge_case(SIDE_A, 10);
  reset_off_edge_case(SIDE_B, 50);
  reset_off_edge_case(SIDE_A, 90);
endtask
