// addresses that no register answers
bit [11:0] unmapped_addresses[] = '{12'h0c0, 12'h0fc, 12'h130, 12'h1fc, 12'h300, 12'h7fc, 12'hffc};

// read-only registers, one word of each lane vector and counter block
bit [11:0] read_only_addresses[] = '{
    DREG_INFO,
    DREG_STATUS,
    DREG_ERR_INFO,
    DREG_CREDITS,
    DREG_RX_MAP,
    DREG_TX_MAP + 12'h4,
    DREG_REPAIRED + 12'h1c,
    DREG_CNT + 12'(4 * CNT_FLITS_TX),
    DREG_CNT + 12'(4 * CNT_DROPPED),
    DREG_REPAIR_CNT,
    DREG_REPAIR_CNT + 12'h0fc
};

function automatic bit [31:0] info_value();
  return (LANES & 8'hff) | (LANE_GROUPS << 8) | (GROUP_SPARES << 12) |
      ((REPLAY_DEPTH & 8'hff) << 16) | ((TXQ_DEPTH & 8'hff) << 24);
endfunction

function automatic bit [31:0] width_mask(int width);
  return width >= 32 ? 32'hffffffff : (32'h1 << width) - 1;
endfunction

// every register of one end at its reset value, counters first while training runs
task automatic expect_reset_values(int s, string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  for (int k = 0; k < NUM_CNT; k++) begin
    read_counter(s, k, value);
    check_value($sformatf("%s: end %s %s", what, side_name(s), counter_name(k)), value, 0);
  end
  reg_expect(s, DREG_INFO, info_value(), {what, ": INFO"});
  reg_expect(s, DREG_CTRL, 1 << DCTRL_AUTO_REPAIR, {what, ": CTRL"});
  // the name is built before the call, because Verilator frees a concatenated argument of a
  // task that waits while the task still holds it
  for (int t = 0; t < NUM_TIMERS; t++) begin
    string name = {what, ": ", TIMER_NAME[t]};
    reg_expect(s, TIMER_ADDR[t], geometry.timer_reset[t] & width_mask(TIMER_WIDTH[t]), name);
  end
  reg_expect(s, DREG_ERR_STATUS, 0, {what, ": ERR_STATUS"});
  reg_expect(s, DREG_ERR_INFO, 0, {what, ": ERR_INFO"});
  reg_expect(s, DREG_CREDITS, 0, {what, ": CREDITS"});
  reg_read(s, DREG_STATUS, value);
  check_value({what, ": STATUS.BEEN_ACTIVE"}, value[DST_BEEN_ACTIVE], 0);
  check_value({what, ": STATUS.WINDOW"}, value[DST_WINDOW_HI:DST_WINDOW_LO], 0);
  check_value({what, ": STATUS.TXQ"}, value[DST_TXQ_HI:DST_TXQ_LO], 0);
  check_value({what, ": STATUS.STATE"}, value[DST_STATE_HI:DST_STATE_LO], STATE_TRAIN);
  expect_lanes(s, DREG_LANE_EXCLUDE, '0, {what, ": LANE_EXCLUDE"});
  expect_lanes(s, DREG_RX_MAP, '0, {what, ": RX_MAP"});
  expect_lanes(s, DREG_TX_MAP, '0, {what, ": TX_MAP"});
  expect_lanes(s, DREG_REPAIRED, '0, {what, ": REPAIRED"});
  for (int k = 0; k < REPAIR_WORDS; k++) begin
    reg_expect(s, DREG_REPAIR_CNT + 12'(4 * k), 0, {what, ": REPAIR_CNT"});
  end
endtask

task automatic expect_refused_read(int s, bit [11:0] addr,
                                   string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  reg_read(s, addr, value);
  check_value($sformatf("%s: prdata of the refused read of 0x%03h", what, addr), value, 0);
endtask

task automatic test_registers();  /*verilator no_inline_task*/
  bit [31:0] value;
  bit [31:0] old_value;
  bit [MAX_LANES-1:0] all_lanes = '0;

  power_on_reset();
  wait_start(SIDE_A);
  fork
    expect_reset_values(SIDE_A, "registers: reset");
    begin
      // RETRAIN outside ACTIVE is ignored
      reg_write(SIDE_B, DREG_CTRL, (1 << DCTRL_AUTO_REPAIR) | (1 << DCTRL_RETRAIN));
      expect_reset_values(SIDE_B, "registers: reset");
    end
  join
  bring_up("registers: bring-up");
  wait_cycles(200);
  expect_counter(SIDE_B, CNT_RETRAINS, 0, "registers: RETRAIN written in training");

  // timers and thresholds: their width, then back to the reset values
  for (int s = 0; s < SIDES; s++) begin
    for (int t = 0; t < NUM_TIMERS; t++) begin
      bit [31:0] pattern = 32'ha5c3_96e7;
      string ones_name = {"registers: ", TIMER_NAME[t], " all ones"};
      string pattern_name = {"registers: ", TIMER_NAME[t], " pattern"};
      reg_write(s, TIMER_ADDR[t], 32'hffffffff);
      reg_expect(s, TIMER_ADDR[t], width_mask(TIMER_WIDTH[t]), ones_name);
      reg_write(s, TIMER_ADDR[t], pattern);
      reg_expect(s, TIMER_ADDR[t], pattern & width_mask(TIMER_WIDTH[t]), pattern_name);
      reg_write(s, TIMER_ADDR[t], geometry.timer_reset[t]);
    end

    // CTRL holds AUTO_REPAIR alone
    reg_write(s, DREG_CTRL, 32'hffffffef);
    reg_expect(s, DREG_CTRL, 1 << DCTRL_AUTO_REPAIR, "registers: CTRL with every other bit set");
    reg_write(s, DREG_CTRL, 0);
    reg_expect(s, DREG_CTRL, 0, "registers: CTRL cleared");
    reg_write(s, DREG_CTRL, 1 << DCTRL_AUTO_REPAIR);

    // LANE_EXCLUDE holds LANES bits
    for (int lane = 0; lane < LANES; lane++) all_lanes[lane] = 1'b1;
    for (int k = 0; k < LANE_WORDS; k++) reg_write(s, DREG_LANE_EXCLUDE + 12'(4 * k), 32'hffffffff);
    expect_lanes(s, DREG_LANE_EXCLUDE, all_lanes, "registers: LANE_EXCLUDE all ones");
    write_lanes(s, DREG_LANE_EXCLUDE, '0);
    expect_lanes(s, DREG_LANE_EXCLUDE, '0, "registers: LANE_EXCLUDE cleared");

    // nothing to clear in ERR_STATUS
    reg_write(s, DREG_ERR_STATUS, 32'hffffffff);
    reg_expect(s, DREG_ERR_STATUS, 0, "registers: ERR_STATUS");

    // refused accesses change nothing and read 0
    foreach (read_only_addresses[i]) begin
      reg_read(s, read_only_addresses[i], old_value);
      reg_write(s, read_only_addresses[i], ~old_value);
      if (read_only_addresses[i] != DREG_STATUS && read_only_addresses[i] < DREG_CNT) begin
        reg_expect(s, read_only_addresses[i], old_value, "registers: refused write");
      end
    end
    foreach (unmapped_addresses[i]) begin
      expect_refused_read(s, unmapped_addresses[i], "registers");
      reg_write(s, unmapped_addresses[i], 32'hffffffff);
    end
    expect_refused_read(s, DREG_CNT_CTRL, "registers");
    reg_expect(s, DREG_INFO, info_value(), "registers: INFO after refused writes");
    reg_expect(s, DREG_CTRL, 1 << DCTRL_AUTO_REPAIR, "registers: CTRL after refused writes");
  end
  check_maps("registers: maps after refused writes");

  // counters count and clear
  clear_counters();
  add_random(SIDE_A, 50, 20);
  add_random(SIDE_B, 50, 20);
  drain(4000, "registers: traffic");
  expect_counter(SIDE_A, CNT_FLITS_TX, ports[SIDE_A].sent - base_sent[SIDE_A], "registers");
  clear_counters();
  expect_counter(SIDE_A, CNT_FLITS_TX, 0, "registers: after CNT_CTRL");
  expect_counter(SIDE_B, CNT_FLITS_RX, 0, "registers: after CNT_CTRL");
  read_counter(SIDE_A, CNT_FRAMES_TX, value);
  check_range("registers: FRAMES_TX just after CNT_CTRL", value, 0, 16);
  add_random(SIDE_A, 100, 20);
  add_random(SIDE_B, 100, 20);
  finish_traffic(quiet_link(), "registers");
endtask

// A counter clear around the count of one flit: long before the clear it is cleared, long
// after it counts, and in between the outcome steps once from 0 to 1.
task automatic clear_meets_flit(int delay, output bit [31:0] counted);  /*verilator no_inline_task*/
  drain(2000, $sformatf("reg_meet: quiet before a flit %0d cycles in", delay));
  clear_counters();
  wait_cycles(4);
  fork
    begin
      wait_cycles(8);
      reg_write(SIDE_A, DREG_CNT_CTRL, 1 << DCNT_CTRL_CLEAR);
    end
    begin
      wait_cycles(delay);
      between_edges();
      ports[SIDE_A].add_packet(0, 1, 0);
    end
  join
  drain(2000, $sformatf("reg_meet: flit %0d cycles in", delay));
  read_counter(SIDE_A, CNT_FLITS_TX, counted);
endtask

task automatic test_reg_meet();  /*verilator no_inline_task*/
  bit [31:0] counted;
  bit [31:0] previous = 0;
  bit [31:0] value;
  int steps = 0;
  bit [MAX_LANES-1:0] lanes;
  longint resume_cycles;
  longint retrain_edge;
  longint error_edge;
  int state;
  int step;

  start_link("reg_meet: bring-up");
  credit_mode(SIDE_A, CREDIT_AT_ONCE);
  credit_mode(SIDE_B, CREDIT_AT_ONCE);

  // CNT_CTRL and a FLITS_TX event, the flit offered from 8 cycles before to 12 after the write
  for (int offset = -8; offset <= 12; offset++) begin
    clear_meets_flit(offset + 8, counted);
    $display("reg_meet: flit at offset %0d from the clear write counts %0d", offset, counted);
    check(counted <= 1, $sformatf("reg_meet: FLITS_TX %0d for one flit", counted));
    if (offset == -8) check_value("reg_meet: a flit long before the clear", counted, 0);
    if (offset == 12) check_value("reg_meet: a flit long after the clear", counted, 1);
    if (counted != previous) steps++;
    check(counted >= previous, "reg_meet: a later flit is counted when an earlier one was");
    previous = counted;
  end
  check_value("reg_meet: steps from cleared to counted", steps, 1);

  // ERR_INFO holds the first error while ERR_STATUS is not zero
  start_traffic(SIDE_A, 50);
  start_traffic(SIDE_B, 50);
  lanes = '0;
  lanes[3] = 1'b1;
  lanes[17] = 1'b1;
  lanes[25] = 1'b1;
  write_lanes(SIDE_B, DREG_LANE_EXCLUDE, lanes);
  void'(plan_training(SIDE_A));
  retrain_by_write(SIDE_B, resume_cycles, "reg_meet: exclusions in group 0");
  expect_errors(SIDE_B, 1 << ERR_LANE_EXCESS, 0, "reg_meet: group 0");
  reg_read(SIDE_B, DREG_ERR_INFO, value);
  check_value("reg_meet: ERR_INFO kind", value[DEI_KIND_HI:DEI_KIND_LO], ERR_LANE_EXCESS);
  check_value("reg_meet: ERR_INFO group", value[DEI_GROUP_HI:DEI_GROUP_LO], 0);
  check_value("reg_meet: ERR_INFO state", value[DEI_STATE_HI:DEI_STATE_LO], STATE_TRAIN);
  lanes = '0;
  lanes[100] = 1'b1;
  lanes[101] = 1'b1;
  lanes[102] = 1'b1;
  write_lanes(SIDE_B, DREG_LANE_EXCLUDE, lanes);
  retrain_by_write(SIDE_B, resume_cycles, "reg_meet: exclusions in group 2");
  reg_read(SIDE_B, DREG_ERR_INFO, value);
  check_value("reg_meet: ERR_INFO keeps the first group", value[DEI_GROUP_HI:DEI_GROUP_LO], 0);
  clear_errors(SIDE_B);
  reg_expect(SIDE_B, DREG_ERR_STATUS, 0, "reg_meet: ERR_STATUS cleared");
  reg_expect(SIDE_B, DREG_ERR_INFO, 0, "reg_meet: ERR_INFO with ERR_STATUS zero");
  retrain_by_write(SIDE_B, resume_cycles, "reg_meet: exclusions in group 2 after the clear");
  reg_read(SIDE_B, DREG_ERR_INFO, value);
  check_value("reg_meet: ERR_INFO group of the next first error", value[DEI_GROUP_HI:DEI_GROUP_LO],
              2);

  // when the LANE_EXCESS of a retrain is logged, polled
  clear_errors(SIDE_B);
  void'(plan_training(SIDE_A));
  void'(plan_training(SIDE_B));
  reg_write(SIDE_B, DREG_CTRL, (1 << DCTRL_AUTO_REPAIR) | (1 << DCTRL_RETRAIN));
  retrain_edge = cycle;
  value = 0;
  while (value[ERR_LANE_EXCESS] == 0 && cycle - retrain_edge < 3000)
    reg_read(SIDE_B, DREG_ERR_STATUS, value);
  error_edge = cycle - retrain_edge;
  wait_link_up(2000, "reg_meet: polled retrain");
  adopt_training(SIDE_A);
  adopt_training(SIDE_B);
  $display("reg_meet: LANE_EXCESS read set %0d cycles after RETRAIN", error_edge);

  // A write-1-to-clear of LANE_EXCESS well before the next one leaves it set, well after clears
  // it. Around the error itself either is allowed, because the ports do not show its cycle.
  // coarse steps, then every cycle close to the error, so that one write meets it in its cycle
  for (int index = 0; index < 26; index++) begin
    int offset = index < 9 ? 50 * index - 200 : index - 23;
    bit expect_set = offset < -60;
    bit expect_clear = offset > 60;
    void'(plan_training(SIDE_A));
    void'(plan_training(SIDE_B));
    reg_write(SIDE_B, DREG_CTRL, (1 << DCTRL_AUTO_REPAIR) | (1 << DCTRL_RETRAIN));
    retrain_edge = cycle;
    wait_link_down(SIDE_B, 100, "reg_meet: clear around LANE_EXCESS");
    while (cycle - retrain_edge < error_edge + offset) @(posedge clk);
    reg_write(SIDE_B, DREG_ERR_STATUS, 1 << ERR_LANE_EXCESS);
    wait_link_up(3000, "reg_meet: clear around LANE_EXCESS");
    wait_cycles(50);
    adopt_training(SIDE_A);
    adopt_training(SIDE_B);
    reg_read(SIDE_B, DREG_ERR_STATUS, value);
    $display("reg_meet: clear at %0d cycles from LANE_EXCESS leaves it %0d", offset,
             value[ERR_LANE_EXCESS]);
    if (expect_set)
      check_value("reg_meet: LANE_EXCESS after an early clear", value[ERR_LANE_EXCESS], 1);
    if (expect_clear)
      check_value("reg_meet: LANE_EXCESS after a late clear", value[ERR_LANE_EXCESS], 0);
  end
  read_state(SIDE_B, state, step);
  check_value("reg_meet: B ACTIVE at the end", state, STATE_ACTIVE);
endtask
