// repair counters of every lane at one end, lane 4k+b in byte b of word k
task automatic read_repair_counts(int s,
                                  output int counts[MAX_LANES]);  /*verilator no_inline_task*/
  bit [31:0] value;
  for (int k = 0; k < REPAIR_WORDS; k++) begin
    if (4 * k >= LANES) begin
      for (int b = 0; b < 4; b++) counts[4*k+b] = 0;
      continue;
    end
    reg_read(s, DREG_REPAIR_CNT + 12'(4 * k), value);
    for (int b = 0; b < 4; b++) counts[4*k+b] = int'(value[8*b+:8]);
  end
endtask

task automatic repair_count_of(int s, int lane, output int count);  /*verilator no_inline_task*/
  bit [31:0] value;
  reg_read(s, DREG_REPAIR_CNT + 12'(4 * (lane / 4)), value);
  count = int'(value[8*(lane%4)+:8]);
endtask

// every lane's repair counter at the receiver of direction d against the single-bit errors
// that the bond put on it
task automatic expect_repair_counts(int d, string what);  /*verilator no_inline_task*/
  int counts[MAX_LANES];
  int wrong = 0;
  read_repair_counts(1 - d, counts);
  for (int lane = 0; lane < LANES; lane++) begin
    longint expected = bond.lane_flips[d][lane] > 255 ? 255 : bond.lane_flips[d][lane];
    if (counts[lane] != expected) begin
      wrong++;
      if (wrong <= 8)
        fail($sformatf(
             "%s: end %s REPAIR_CNT of lane %0d is %0d, %0d single-bit errors put on it",
             what,
             side_name(
                 1 - d
             ),
             lane,
             counts[lane],
             expected
             ));
    end
  end
  if (wrong == 0) pass();
endtask

// two failed lanes of random kinds in every group, in both directions
function automatic void random_group_faults(int d, int g);
  int base = g * geometry.group_lanes;
  int first = $urandom_range(geometry.group_lanes - 1);
  int second;
  int picked[2];
  if ($urandom_range(3) == 0) begin
    first = $urandom_range(geometry.group_lanes - 2);
    bond.set_short(d, base + first, $urandom_range(1));
    return;
  end
  do second = $urandom_range(geometry.group_lanes - 1); while (second == first);
  picked = '{first, second};
  foreach (picked[i]) begin
    int lane = base + picked[i];
    case ($urandom_range(
        3
    ))
      0: bond.set_stuck(d, lane, 1'b0);
      1: bond.set_stuck(d, lane, 1'b1);
      2: bond.set_open(d, lane);
      default: bond.set_invert(d, lane);
    endcase
  end
endfunction

task automatic test_repair_bringup();  /*verilator no_inline_task*/
  for (int d = 0; d < SIDES; d++) for (int g = 0; g < LANE_GROUPS; g++) random_group_faults(d, g);
  power_on_reset();
  bring_up("repair_bringup: bring-up");
  for (int s = 0; s < SIDES; s++) begin
    for (int g = 0; g < LANE_GROUPS; g++) begin
      check_value($sformatf("repair_bringup: failed lanes of group %0d at end %s", g, side_name(s)),
                  geometry.map_count(rx_map[s], g), GROUP_SPARES);
    end
    check_map_word(s, "repair_bringup");
  end
  $display("repair_bringup: B maps out%s, A maps out%s", lanes_text(rx_map[SIDE_B]), lanes_text(
           rx_map[SIDE_A]));
  clear_counters();
  for (int d = 0; d < SIDES; d++) bond.clear_log(d);
  credit_mode(SIDE_A, CREDIT_DELAYED, 0, 8);
  credit_mode(SIDE_B, CREDIT_DELAYED, 0, 8);
  start_traffic(SIDE_A, 10);
  start_traffic(SIDE_B, 10);
  bond.set_errors(0, 300, 20, 8, 2);
  bond.set_errors(1, 300, 20, 8, 2);
  wait_cycles(6000);
  bond.set_errors(0, 0);
  bond.set_errors(1, 0);
  finish_traffic(quiet_link(), "repair_bringup");
  expect_repair_counts(0, "repair_bringup");
  expect_repair_counts(1, "repair_bringup");
endtask

// A lane that degrades in service until its repair counter reaches the threshold; the retrain
// that it triggers maps it out. Its errors stop once training starts, so that the map follows
// from the counter alone and not from a PRBS failure as well.
task automatic degrade_until_retrain(int d, int lane, int period,
                                     string what);  /*verilator no_inline_task*/
  bit [MAX_LANES-1:0] at_threshold = '0;
  at_threshold[lane] = 1'b1;
  void'(plan_training(1 - d, at_threshold));
  void'(plan_training(d));
  bond.set_degrade(d, lane, period);
  wait_link_down(1 - d, 6000, what);
  bond.set_degrade(d, lane, 0);
  wait_link_up(2000, what);
  adopt_training(SIDE_A);
  adopt_training(SIDE_B);
  wait_cycles(100);
  check_maps(what);
endtask

task automatic test_repair_service();  /*verilator no_inline_task*/
  expect_t e = quiet_link();
  int base = geometry.group_lanes;
  int first = base + 10;
  int second = base + 30;
  int count;

  bond.set_stuck(0, 3, 1'b1);
  start_link("repair_service: bring-up");
  set_timer(SIDE_B, T_REPAIR_THRESHOLD, 8);
  busy_link(10);
  degrade_until_retrain(0, first, 16, "repair_service: first lane");
  check(repaired[SIDE_B][first] && rx_map[SIDE_B][first], "repair_service: first lane repaired");
  repair_count_of(SIDE_B, first, count);
  check_range("repair_service: REPAIR_CNT of the first lane", count, 8, bond.lane_flips[0][first]);
  wait_cycles(500);
  degrade_until_retrain(0, second, 16, "repair_service: second lane");
  check(repaired[SIDE_B][second] && rx_map[SIDE_B][second], "repair_service: second lane repaired");
  check_value("repair_service: lanes mapped out in group 1", geometry.map_count(rx_map[SIDE_B], 1),
              2);
  wait_cycles(500);
  e.crc_exact = 1'b0;
  e.retrains[SIDE_A] = 2;
  e.retrains[SIDE_B] = 2;
  finish_traffic(e, "repair_service");
  check_maps("repair_service: end");
endtask

// exact repair counts per lane, lanes behind a failed one, spare lanes, multi-bit errors,
// saturation, auto-repair off, threshold 0 and the window clear
task automatic test_repair_counter();  /*verilator no_inline_task*/
  expect_t e = quiet_link();
  int lanes[] = '{10, 51, 130, 180};
  int counts[] = '{3, 5, 1, 7};
  int count;
  longint write_edge;

  bond.set_stuck(0, 50, 1'b0);
  start_link("repair_counter: bring-up");
  reg_write(SIDE_B, DREG_CTRL, 0);
  set_timer(SIDE_B, T_REPAIR_WINDOW, 0);
  set_timer(SIDE_B, T_TRAIN_ARM, 255);
  set_timer(SIDE_A, T_RETRAIN_REWINDS, 0);
  busy_link(50);

  foreach (lanes[i]) begin
    bond.aim(0, lanes[i]);
    repeat (counts[i]) begin
      bond.kill(0, KILL_ANY, 1);
      wait_kills(0, KILL_ANY, 20, "repair_counter");
      wait_cycles(30);
    end
  end

  // a spare lane carries nothing, two lanes at once are no single-bit error
  bond.aim(0, 136);
  bond.kill(0, KILL_ANY, 3);
  wait_kills(0, KILL_ANY, 20, "repair_counter: spare lane");
  wait_cycles(30);
  bond.aim(0, 20, 21);
  bond.kill(0, KILL_ANY, 2);
  wait_kills(0, KILL_ANY, 20, "repair_counter: two lanes");
  wait_cycles(60);
  check_value("repair_counter: frames corrupted", bond.corrupted[0] - base_corrupted[0], 18);
  expect_repair_counts(0, "repair_counter");
  expect_repair_counts(1, "repair_counter");

  // saturation, with auto-repair off
  bond.aim(0, 10);
  bond.kill(0, KILL_ANY, 300);
  wait_kills(0, KILL_ANY, 400, "repair_counter: saturation");
  bond.aim(0, -1);
  wait_cycles(200);
  repair_count_of(SIDE_B, 10, count);
  check_value("repair_counter: REPAIR_CNT saturates", count, 255);

  // threshold 0 never triggers
  set_timer(SIDE_B, T_REPAIR_THRESHOLD, 0);
  reg_write(SIDE_B, DREG_CTRL, 1 << DCTRL_AUTO_REPAIR);
  wait_cycles(500);
  check(link_up[SIDE_B] === 1'b1, "repair_counter: a threshold of 0 triggers nothing");

  // the window clears every counter
  write_edge = cycle;
  set_timer(SIDE_B, T_REPAIR_WINDOW, 1000);
  count = 255;
  while (count != 0 && cycle - write_edge < 1200) begin
    wait_cycles(20);
    repair_count_of(SIDE_B, 10, count);
  end
  check_value("repair_counter: REPAIR_CNT after a window of 1000 frames", count, 0);
  for (int d = 0; d < SIDES; d++)
    for (int lane = 0; lane < LANES; lane++) bond.lane_flips[d][lane] = 0;
  expect_repair_counts(0, "repair_counter: after the window");

  set_timer(SIDE_B, T_REPAIR_THRESHOLD, geometry.timer_reset[T_REPAIR_THRESHOLD]);
  set_timer(SIDE_B, T_REPAIR_WINDOW, geometry.timer_reset[T_REPAIR_WINDOW]);
  e.crc_exact = 1'b1;
  finish_traffic(e, "repair_counter");
endtask

// LANE_EXCLUDE with the link up takes effect at the next training; exclusions past the spares
// are dropped and reported, the link comes up
task automatic test_lane_excess_exclude();  /*verilator no_inline_task*/
  expect_t e = quiet_link();
  bit [MAX_LANES-1:0] lanes = '0;
  int excluded[] = '{3, 17, 25, 96, 120};
  train_result_t plan;
  longint resume_cycles;

  bond.set_stuck(0, 100, 1'b1);
  start_link("lane_excess_exclude: bring-up");
  credit_mode(SIDE_A, CREDIT_DELAYED, 0, 8);
  credit_mode(SIDE_B, CREDIT_DELAYED, 0, 8);
  start_traffic(SIDE_A, 20);
  start_traffic(SIDE_B, 20);
  wait_cycles(300);
  foreach (excluded[i]) lanes[excluded[i]] = 1'b1;
  write_lanes(SIDE_B, DREG_LANE_EXCLUDE, lanes);
  expect_lanes(SIDE_B, DREG_LANE_EXCLUDE, lanes, "lane_excess_exclude: LANE_EXCLUDE");
  wait_cycles(100);
  check_maps("lane_excess_exclude: before the training");

  plan = plan_training(SIDE_B);
  check(plan.excess && plan.excess_group == 0 && plan.dropped[25] && plan.dropped[120],
        "lane_excess_exclude: model drops lanes 25 and 120");
  retrain_by_write(SIDE_A, resume_cycles, "lane_excess_exclude: retrain");
  check_maps("lane_excess_exclude: after the training");
  expect_errors(SIDE_B, 1 << ERR_LANE_EXCESS, 1 << ERR_LANE_EXCESS, "lane_excess_exclude");
  expect_first_error(SIDE_B, 1 << ERR_LANE_EXCESS, 0, "lane_excess_exclude");
  check(link_up[SIDE_A] === 1'b1 && link_up[SIDE_B] === 1'b1, "lane_excess_exclude: link up");

  // the exclusions lifted, only the PRBS failure stays
  clear_errors(SIDE_B);
  write_lanes(SIDE_B, DREG_LANE_EXCLUDE, '0);
  wait_cycles(200);
  retrain_by_write(SIDE_B, resume_cycles, "lane_excess_exclude: exclusions lifted");
  check_value("lane_excess_exclude: B's failed lanes", count_ones(rx_map[SIDE_B]), 1);
  wait_cycles(300);
  e.crc_exact = 1'b0;
  e.retrains[SIDE_A] = 2;
  e.retrains[SIDE_B] = 2;
  finish_traffic(e, "lane_excess_exclude");
endtask

// a third lane degrades in a group whose spares are used: no retrain, and the next training
// reports it with the link up
task automatic test_lane_excess_counter();  /*verilator no_inline_task*/
  expect_t e = quiet_link();
  int base = geometry.group_lanes;
  int lane = base + 20;
  bit [MAX_LANES-1:0] at_threshold = '0;
  train_result_t plan;
  longint resume_cycles;
  longint since;
  int count;
  int down_cycles = 0;

  bond.set_stuck(0, base + 5, 1'b0);
  bond.set_stuck(0, base + 6, 1'b1);
  start_link("lane_excess_counter: bring-up");
  set_timer(SIDE_B, T_REPAIR_THRESHOLD, 8);
  busy_link(10);
  bond.set_degrade(0, lane, 16);
  since = cycle;
  while ((cycle - since < 2000 || bond.lane_flips[0][lane] < 40) && cycle - since < 20000) begin
    @(posedge clk);
    if (link_up[SIDE_A] !== 1'b1 || link_up[SIDE_B] !== 1'b1) down_cycles++;
  end
  bond.set_degrade(0, lane, 0);
  check_value("lane_excess_counter: cycles down while the third lane degrades", down_cycles, 0);
  repair_count_of(SIDE_B, lane, count);
  check_range("lane_excess_counter: REPAIR_CNT of the third lane", count, 8, 255);
  expect_counter(SIDE_B, CNT_RETRAINS, 0, "lane_excess_counter: no free spare");

  at_threshold[lane] = 1'b1;
  plan = plan_training(SIDE_B, at_threshold);
  check(plan.excess && plan.excess_group == 1 && plan.dropped[lane],
        "lane_excess_counter: model drops the third lane");
  retrain_by_write(SIDE_B, resume_cycles, "lane_excess_counter: retrain");
  check_maps("lane_excess_counter: after the training");
  expect_errors(SIDE_B, 1 << ERR_LANE_EXCESS, 1 << ERR_LANE_EXCESS, "lane_excess_counter");
  expect_first_error(SIDE_B, 1 << ERR_LANE_EXCESS, 1, "lane_excess_counter");
  wait_cycles(300);
  e.crc_exact = 1'b0;
  e.retrains[SIDE_A] = 1;
  e.retrains[SIDE_B] = 1;
  finish_traffic(e, "lane_excess_counter", 0, 1 << ERR_LANE_EXCESS);
endtask

// a long run at one bad frame in 1,000 with auto-repair on: the window keeps healthy lanes
// below the threshold, so nothing retrains
task automatic test_d2_long();  /*verilator no_inline_task*/
  int length = 60000;
  int counts[MAX_LANES];
  int high = 0;
  int down_cycles = 0;
  longint since;
  void'($value$plusargs("LENGTH=%d", length));

  start_link("d2_long: bring-up");
  set_timer_both(T_REPAIR_THRESHOLD, 4);
  set_timer_both(T_REPAIR_WINDOW, 4096);
  credit_mode(SIDE_A, CREDIT_DELAYED, 0, 8);
  credit_mode(SIDE_B, CREDIT_DELAYED, 0, 8);
  start_traffic(SIDE_A, 5);
  start_traffic(SIDE_B, 5);
  bond.set_errors(0, 1000);
  bond.set_errors(1, 1000);
  since = cycle;
  while (cycle - since < length) begin
    @(posedge clk);
    if (link_up[SIDE_A] !== 1'b1 || link_up[SIDE_B] !== 1'b1) down_cycles++;
  end
  bond.set_errors(0, 0);
  bond.set_errors(1, 0);
  check_value("d2_long: cycles down", down_cycles, 0);
  for (int d = 0; d < SIDES; d++)
    for (int lane = 0; lane < LANES; lane++) if (bond.lane_flips[d][lane] >= 4) high++;
  $display("d2_long: %0d and %0d frames corrupted, %0d lanes with 4 or more errors over the run",
           bond.corrupted[0], bond.corrupted[1], high);
  finish_traffic(quiet_link(), "d2_long");
  check_maps("d2_long");
  for (int s = 0; s < SIDES; s++) begin
    read_repair_counts(s, counts);
    foreach (counts[lane]) begin
      if (counts[lane] >= 4)
        fail($sformatf(
             "d2_long: end %s lane %0d REPAIR_CNT %0d at the threshold",
             side_name(
                 s
             ),
             lane,
             counts[lane]
             ));
    end
  end
endtask

// one and two failed lanes moved over the positions of a group, every shift carried by traffic
task automatic test_lanes_walk();  /*verilator no_inline_task*/
  int base = 2 * geometry.group_lanes;
  for (int p = 0; p < geometry.group_lanes; p += 3) begin
    string what = $sformatf(
        "lanes_walk: lanes %0d and %0d", base + p, base + (p + 7) % geometry.group_lanes
    );
    bond.clear_faults(0);
    bond.clear_faults(1);
    bond.set_stuck(0, base + p, p % 2);
    bond.set_stuck(0, base + (p + 7) % geometry.group_lanes, 1'b1);
    bond.set_stuck(1, geometry.group_lanes + (p + 20) % geometry.group_lanes, 1'b0);
    if (p == 0) begin
      power_on_reset();
    end else begin
      wait_cycles(2);
      reset_both(4);
    end
    bring_up(what, 2000);
    for (int d = 0; d < SIDES; d++) bond.clear_log(d);
    clear_counters();
    add_random(SIDE_A, 60, 30);
    add_random(SIDE_B, 60, 30);
    finish_traffic(quiet_link(), what, 0, 0, 4000);
  end
endtask

// The link held in training while the router sends until its credits run out: the queue holds
// the credit bound, and every flit is delivered once training ends.
task automatic test_txq_bound();  /*verilator no_inline_task*/
  int lanes[] = '{5, 20, 30, 50, 60, 70, 95, 110, 140};
  bit [31:0] value;
  foreach (lanes[i]) begin
    bond.set_stuck(0, lanes[i], 1'b0);
    bond.set_stuck(1, lanes[i], 1'b0);
  end
  power_on_reset();
  wait_start(SIDE_A);
  for (int vc = 0; vc < NUM_VC; vc++) begin
    add_packet(SIDE_A, vc, 1, 1, 0);
    add_packet(SIDE_A, vc, vc % 4 == 3 ? 5 : 1, 1, 0);
    repeat (4) add_packet(SIDE_A, vc, 1, 1, 0);
  end
  wait_cycles(300);
  check_value("txq_bound: flits sent on the router's credits", ports[SIDE_A].sent, total_depth());
  reg_read(SIDE_A, DREG_STATUS, value);
  check_value("txq_bound: STATUS.TXQ", value[DST_TXQ_HI:DST_TXQ_LO], total_depth());
  check_value("txq_bound: STATUS.STATE", value[DST_STATE_HI:DST_STATE_LO], STATE_TRAIN);
  reg_read(SIDE_A, DREG_CREDITS, value);
  check_value("txq_bound: CREDITS.acc", value[7:0], total_depth());
  check_value("txq_bound: st_epoch_held with epoch 1 flits queued", epoch_held[SIDE_A], 2'b10);
  bond.clear_faults(0);
  bond.clear_faults(1);
  bring_up("txq_bound: bring-up", 6000);
  clear_counters();
  finish_traffic(quiet_link(), "txq_bound");
  check_value("txq_bound: flits delivered at B", streams[SIDE_A].delivered, ports[SIDE_A].sent);
endtask
