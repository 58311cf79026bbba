// counters of one end, read after a drain
task automatic counters_of(int s, output bit [31:0] values[NUM_CNT]);  /*verilator no_inline_task*/
  for (int k = 0; k < NUM_CNT; k++) read_counter(s, k, values[k]);
endtask

// traffic both ways with every receiver answering at once, so frames follow back to back
task automatic busy_link(int gap_percent = 0);  /*verilator no_inline_task*/
  credit_mode(SIDE_A, CREDIT_AT_ONCE);
  credit_mode(SIDE_B, CREDIT_AT_ONCE);
  stream_line_percent[SIDE_A] = 20;
  stream_line_percent[SIDE_B] = 20;
  start_traffic(SIDE_A, gap_percent);
  start_traffic(SIDE_B, gap_percent);
  wait_cycles(100);
endtask

task automatic wait_kills(int d, int kind, int budget, string what);  /*verilator no_inline_task*/
  int waited = 0;
  while (bond.kills_left(
      d, kind
  ) > 0 && waited < budget) begin
    @(posedge clk);
    waited++;
  end
  check(bond.kills_left(d, kind) == 0, $sformatf("%s: the frame to corrupt never came", what));
endtask

// Random traffic both ways with single-bit and burst errors at 1 in RATE frames, some payloads
// all zeros or all ones.
task automatic test_random_err();  /*verilator no_inline_task*/
  int rate = 1000;
  int bursts = 20;
  int length = 20000;
  int plain = 10;
  bit [31:0] a_values[NUM_CNT];
  void'($value$plusargs("RATE=%d", rate));
  void'($value$plusargs("BURSTS=%d", bursts));
  void'($value$plusargs("LENGTH=%d", length));
  void'($value$plusargs("PLAIN=%d", plain));

  start_link("random_err: bring-up");
  credit_mode(SIDE_A, CREDIT_DELAYED, 0, 12);
  credit_mode(SIDE_B, CREDIT_DELAYED, 0, 12);
  stream_plain_percent[SIDE_A] = plain;
  stream_plain_percent[SIDE_B] = plain;
  stream_line_percent[SIDE_A]  = 40;
  stream_line_percent[SIDE_B]  = 40;
  start_traffic(SIDE_A, 10);
  start_traffic(SIDE_B, 10);
  bond.set_errors(0, rate, bursts, 8, 4);
  bond.set_errors(1, rate, bursts, 8, 4);
  for (int i = 0; i < 20; i++) begin
    wait_cycles(length / 20);
    check_credits_live(i % 2, "random_err");
  end
  bond.set_errors(0, 0);
  bond.set_errors(1, 0);
  stop_traffic();
  $display("random_err: %0d frames corrupted A to B, %0d B to A", bond.corrupted[0],
           bond.corrupted[1]);
  check(bond.corrupted[0] > 0 && bond.corrupted[1] > 0, "random_err: frames were corrupted");
  finish_traffic(quiet_link(), "random_err");
  counters_of(SIDE_A, a_values);
  check(a_values[CNT_REWINDS] >= 1, "random_err: A rewound for the frames lost on its way");
endtask

// one lost data frame: it is replayed, the receiver's error state ends, one rewind
task automatic test_rx_bad_frame();  /*verilator no_inline_task*/
  bit [31:0] a_values[NUM_CNT];
  bit [31:0] b_values[NUM_CNT];
  bit [31:0] status;

  start_link("rx_bad_frame: bring-up");
  busy_link();
  for (int i = 0; i < 5; i++) begin
    bond.kill(0, KILL_NEW_FLIT, 1);
    wait_kills(0, KILL_NEW_FLIT, 200, "rx_bad_frame");
    wait_cycles(200);
  end
  finish_traffic(quiet_link(), "rx_bad_frame");
  counters_of(SIDE_A, a_values);
  counters_of(SIDE_B, b_values);
  check_value("rx_bad_frame: CRC_ERR at B", b_values[CNT_CRC_ERR], 5);
  check_range("rx_bad_frame: REWINDS at A, one or more per lost frame", a_values[CNT_REWINDS], 5,
              a_values[CNT_NAK_RX]);
  reg_read(SIDE_B, DREG_STATUS, status);
  check_value("rx_bad_frame: B's error state ended", status[DST_RX_ERROR], 0);
endtask

// acknowledgments lost on the way back: the replay timer rewinds and the receiver discards
// what it already has
task automatic test_rx_duplicate();  /*verilator no_inline_task*/
  bit [31:0] a_values[NUM_CNT];
  expect_t e = quiet_link();

  start_link("rx_duplicate: bring-up");
  set_timer(SIDE_A, T_REPLAY_TIMEOUT, 40);
  credit_mode(SIDE_A, CREDIT_AT_ONCE);
  credit_mode(SIDE_B, CREDIT_AT_ONCE);

  // A holds all its credits, so the 36 flits that it sends fill the window of 32
  for (int i = 0; i < 3; i++) begin
    int window_max = 0;
    bit [31:0] status;
    drain(2000, "rx_duplicate: quiet");
    for (int vc = 0; vc < NUM_VC; vc++) repeat (vc_depth(vc)) add_packet(SIDE_A, vc, 1, -1, 0);
    between_edges();
    bond.kill(1, KILL_ANY, 60);
    repeat (18) begin
      reg_read(SIDE_A, DREG_STATUS, status);
      if (status[DST_WINDOW_HI:DST_WINDOW_LO] > window_max)
        window_max = status[DST_WINDOW_HI:DST_WINDOW_LO];
    end
    check_value("rx_duplicate: A's window fills while acknowledgments are lost", window_max,
                REPLAY_DEPTH);
    wait_kills(1, KILL_ANY, 100, "rx_duplicate");
    wait_cycles(150);
  end
  finish_traffic(e, "rx_duplicate");
  counters_of(SIDE_A, a_values);
  check_value("rx_duplicate: CRC_ERR at A", a_values[CNT_CRC_ERR], 180);
  check(a_values[CNT_TIMEOUTS] >= 3, $sformatf(
        "rx_duplicate: %0d replay timeouts at A for three gaps of acknowledgments",
        a_values[CNT_TIMEOUTS]
        ));
endtask

// frames behind a lost one are ahead of the receiver and draw NAKs, which the holdoff absorbs
task automatic test_rx_ahead();  /*verilator no_inline_task*/
  bit [31:0] a_values[NUM_CNT];
  bit [31:0] b_values[NUM_CNT];

  start_link("rx_ahead: bring-up");
  busy_link();
  stream_on[SIDE_B] = 1'b0;
  wait_cycles(40);
  bond.kill(0, KILL_NEW_FLIT, 1);
  wait_kills(0, KILL_NEW_FLIT, 200, "rx_ahead");
  wait_cycles(200);
  finish_traffic(quiet_link(), "rx_ahead");
  counters_of(SIDE_A, a_values);
  counters_of(SIDE_B, b_values);
  check_value("rx_ahead: CRC_ERR at B", b_values[CNT_CRC_ERR], 1);
  check(b_values[CNT_NAK_TX] >= 2, $sformatf(
        "rx_ahead: B sent %0d NAK frames, the frames ahead draw more than the bad one",
        b_values[CNT_NAK_TX]
        ));
  check_value("rx_ahead: REWINDS at A, the later NAKs fall in the holdoff", a_values[CNT_REWINDS],
              1);
  check_value("rx_ahead: TIMEOUTS at A", a_values[CNT_TIMEOUTS], 0);
endtask

// idle frames deliver nothing, a bad idle frame keeps the error state until a flit arrives, and
// a lost credit-only frame is replayed
task automatic test_rx_idle();  /*verilator no_inline_task*/
  bit [31:0] status;
  bit [31:0] a_values[NUM_CNT];
  bit [31:0] b_values[NUM_CNT];
  longint credits_before;

  start_link("rx_idle: bring-up");
  wait_cycles(500);
  check_value("rx_idle: flits delivered at A by idle frames", ports[SIDE_A].received, 0);
  check_value("rx_idle: flits delivered at B by idle frames", ports[SIDE_B].received, 0);

  bond.kill(0, KILL_ANY, 1);
  wait_kills(0, KILL_ANY, 50, "rx_idle: bad idle frame");
  wait_cycles(40);
  reg_read(SIDE_B, DREG_STATUS, status);
  check_value("rx_idle: B in the error state after a bad idle frame", status[DST_RX_ERROR], 1);
  wait_cycles(200);
  reg_read(SIDE_B, DREG_STATUS, status);
  check_value("rx_idle: good idle frames leave the error state", status[DST_RX_ERROR], 1);

  // a flit ends it; its credit rides a credit-only frame that is lost once
  credit_mode(SIDE_B, CREDIT_DELAYED, 20, 20);
  ports[SIDE_A].add_packet(1, 1, 0);
  wait_cycles(12);
  bond.kill(1, KILL_NEW_SEQ, 1);
  credits_before = ports[SIDE_A].credits_back;
  wait_kills(1, KILL_NEW_SEQ, 100, "rx_idle: credit-only frame");
  wait_cycles(100);
  reg_read(SIDE_B, DREG_STATUS, status);
  check_value("rx_idle: the flit ended B's error state", status[DST_RX_ERROR], 0);
  check_value("rx_idle: credits back at A", ports[SIDE_A].credits_back - credits_before, 1);
  finish_traffic(quiet_link(), "rx_idle");
  counters_of(SIDE_A, a_values);
  counters_of(SIDE_B, b_values);
  check_value("rx_idle: CRC_ERR at B", b_values[CNT_CRC_ERR], 1);
  check_value("rx_idle: CRC_ERR at A", a_values[CNT_CRC_ERR], 1);
  check_value("rx_idle: NAK_TX at B for one bad idle frame", b_values[CNT_NAK_TX], 1);
  check(b_values[CNT_REWINDS] >= 1, "rx_idle: B replayed its credit-only frame");
  check_value("rx_idle: REWINDS at A, a NAK with an empty window starts none",
              a_values[CNT_REWINDS], 0);
endtask

// every NAK frame on the way back is lost: the replay timer recovers
task automatic test_lost_nak();  /*verilator no_inline_task*/
  bit [31:0] a_values[NUM_CNT];
  bit [31:0] b_values[NUM_CNT];
  expect_t e = quiet_link();

  start_link("lost_nak: bring-up");
  busy_link();
  stream_on[SIDE_B] = 1'b0;
  wait_cycles(40);
  for (int i = 0; i < 4; i++) begin
    bond.kill(1, KILL_NAK, 1000);
    bond.kill(0, KILL_NEW_FLIT, 1);
    wait_kills(0, KILL_NEW_FLIT, 200, "lost_nak");
    wait_cycles(300);
    bond.cancel_kills(1);
    wait_cycles(10);
  end
  finish_traffic(e, "lost_nak");
  counters_of(SIDE_A, a_values);
  counters_of(SIDE_B, b_values);
  check_value("lost_nak: CRC_ERR at B", b_values[CNT_CRC_ERR], 4);
  check_value("lost_nak: NAK_RX at A, every NAK frame lost", a_values[CNT_NAK_RX], 0);
  check_value("lost_nak: CRC_ERR at A, one per NAK frame of B", a_values[CNT_CRC_ERR],
              b_values[CNT_NAK_TX]);
  check(a_values[CNT_TIMEOUTS] >= 4, $sformatf(
        "lost_nak: %0d replay timeouts at A for 4 lost NAKs", a_values[CNT_TIMEOUTS]));
endtask

// the replayed frame is lost too, and its NAK arrives inside the holdoff
task automatic test_nak_holdoff();  /*verilator no_inline_task*/
  bit [31:0] a_values[NUM_CNT];
  bit [31:0] b_values[NUM_CNT];

  start_link("nak_holdoff: bring-up");
  busy_link();
  stream_on[SIDE_B] = 1'b0;
  wait_cycles(40);
  for (int i = 0; i < 4; i++) begin
    bond.kill(0, KILL_NEW_FLIT, 1);
    wait_kills(0, KILL_NEW_FLIT, 200, "nak_holdoff: first frame");
    bond.kill(0, KILL_REPLAY, 1);
    wait_kills(0, KILL_REPLAY, 200, "nak_holdoff: replayed frame");
    wait_cycles(300);
  end
  finish_traffic(quiet_link(), "nak_holdoff");
  counters_of(SIDE_A, a_values);
  counters_of(SIDE_B, b_values);
  check_value("nak_holdoff: CRC_ERR at B", b_values[CNT_CRC_ERR], 8);
  check(a_values[CNT_REWINDS] >= 4, $sformatf(
        "nak_holdoff: %0d rewinds at A for 4 lost frames", a_values[CNT_REWINDS]));
  check(a_values[CNT_REWINDS] - a_values[CNT_TIMEOUTS] < a_values[CNT_NAK_RX], $sformatf(
        "nak_holdoff: %0d NAKs gave %0d NAK rewinds at A, none was held off",
        a_values[CNT_NAK_RX],
        a_values[CNT_REWINDS] - a_values[CNT_TIMEOUTS]
        ));
endtask

// A short holdoff lets the NAKs of the frames ahead restart a rewind that is running, and a
// replay timeout of a full window meets a NAK for one of its frames.
task automatic test_rewind_in_rewind();  /*verilator no_inline_task*/
  bit [31:0] a_values[NUM_CNT];
  bit [31:0] b_values[NUM_CNT];
  expect_t e = quiet_link();

  start_link("rewind_in_rewind: bring-up");
  set_timer(SIDE_A, T_NAK_HOLDOFF, 2);
  busy_link();
  stream_on[SIDE_B] = 1'b0;
  wait_cycles(40);
  for (int i = 0; i < 4; i++) begin
    bond.kill(0, KILL_NEW_FLIT, 1);
    wait_kills(0, KILL_NEW_FLIT, 200, "rewind_in_rewind: lost frame");
    wait_cycles(8);
    bond.kill(0, KILL_REPLAY, 1);
    wait_kills(0, KILL_REPLAY, 200, "rewind_in_rewind: lost replayed frame");
    wait_cycles(200);
  end

  // the window fills while acknowledgments are lost, the timer replays all of it
  set_timer(SIDE_A, T_REPLAY_TIMEOUT, 20);
  for (int i = 0; i < 3; i++) begin
    bond.kill(1, KILL_ANY, 22);
    wait_cycles(23);
    bond.kill(0, KILL_REPLAY, 1);
    wait_kills(0, KILL_REPLAY, 200, "rewind_in_rewind: lost frame of a timer replay");
    wait_cycles(200);
  end
  finish_traffic(e, "rewind_in_rewind");
  counters_of(SIDE_A, a_values);
  counters_of(SIDE_B, b_values);
  check_value("rewind_in_rewind: CRC_ERR at B", b_values[CNT_CRC_ERR], 11);
  check_value("rewind_in_rewind: CRC_ERR at A", a_values[CNT_CRC_ERR], 66);
  check(a_values[CNT_REWINDS] >= 14, $sformatf(
        "rewind_in_rewind: %0d rewinds at A, at least two per lost frame pair and the timeouts",
        a_values[CNT_REWINDS]
        ));
endtask

// Every frame from A is corrupted by an inverted lane. A rewinds without progress until it
// retrains, and training maps the lane out.
task automatic test_rewind_limit();  /*verilator no_inline_task*/
  expect_t e = quiet_link();
  int lane = geometry.group_lanes + 7;

  start_link("rewind_limit: bring-up");
  reg_write(SIDE_B, DREG_CTRL, 0);
  busy_link();
  bond.set_invert(0, lane);
  void'(plan_training(SIDE_B));
  void'(plan_training(SIDE_A));
  wait_link_down(SIDE_A, 2000, "rewind_limit: A leaves ACTIVE");
  wait_link_up(3000, "rewind_limit: retrain");
  adopt_training(SIDE_A);
  adopt_training(SIDE_B);
  wait_cycles(500);
  check_maps("rewind_limit");
  check(rx_map[SIDE_B][lane], "rewind_limit: the inverted lane is in B's map");
  e.crc_exact = 1'b0;
  e.retrains[SIDE_A] = 1;
  e.retrains[SIDE_B] = 1;
  finish_traffic(e, "rewind_limit", 1 << ERR_REWIND_LIMIT, 0);
  expect_first_error(SIDE_A, 1 << ERR_REWIND_LIMIT, -1, "rewind_limit");
endtask
