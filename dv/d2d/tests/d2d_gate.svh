// traffic both ways, one corrupted frame replayed and one retrain that repairs a degrading lane,
// short enough for a netlist run
task automatic test_gate_mix();  /*verilator no_inline_task*/
  expect_t e = quiet_link();
  int lane = geometry.group_lanes + 10;
  bit [31:0] a_values[NUM_CNT];
  bit [31:0] b_values[NUM_CNT];

  start_link("gate_mix: bring-up");
  busy_link(10);

  // one data frame from A corrupted on the lanes
  bond.kill(0, KILL_NEW_FLIT, 1);
  wait_kills(0, KILL_NEW_FLIT, 200, "gate_mix: corrupted frame");
  wait_cycles(100);
  finish_traffic(quiet_link(), "gate_mix: replay");
  counters_of(SIDE_A, a_values);
  counters_of(SIDE_B, b_values);
  check_value("gate_mix: CRC_ERR at B", b_values[CNT_CRC_ERR], 1);
  check_range("gate_mix: REWINDS at A", a_values[CNT_REWINDS], 1, a_values[CNT_NAK_RX]);

  // a lane from A to B degrades until its repair counter starts a retrain that maps it out
  clear_counters();
  set_timer(SIDE_B, T_REPAIR_THRESHOLD, 8);
  busy_link(10);
  degrade_until_retrain(0, lane, 16, "gate_mix: lane repair");
  check(repaired[SIDE_B][lane] && rx_map[SIDE_B][lane], "gate_mix: the degrading lane is repaired");
  wait_cycles(200);
  e.crc_exact = 1'b0;
  e.retrains[SIDE_A] = 1;
  e.retrains[SIDE_B] = 1;
  finish_traffic(e, "gate_mix: lane repair");
endtask
