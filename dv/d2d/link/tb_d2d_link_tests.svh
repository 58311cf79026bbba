// bring-up, registers at reset, zero-load latency and clean traffic both ways
task automatic test_smoke();  /*verilator no_inline_task*/
  longint lower_count[NUM_CNT];
  longint upper_count[NUM_CNT];
  bit [31:0] info = 0;
  longint clear_cycle;

  // flits offered as soon as the routers run wait in the adapters through training
  reset_dies();
  lower.send_packet(UPPER_NODE, VCC_REQ, 1'b0);
  lower.send_packet(UPPER_NODE, VCC_RSP, 1'b1);
  upper.send_packet(LOWER_NODE, VCC_SNP1, 1'b0);
  upper.send_packet(LOWER_NODE, VCC_RSP, 1'b1);
  wait_link(BRING_UP_BUDGET, "bring-up");
  drain(2000, "bring-up");
  check_value(up_mon.flits_out, 6, "flits up the link held through training");
  check_value(down_mon.flits_out, 6, "flits down the link held through training");

  info[DINFO_LANES_HI:DINFO_LANES_LO] = LANES;
  info[DINFO_GROUPS_HI:DINFO_GROUPS_LO] = LANE_GROUPS;
  info[DINFO_SPARES_HI:DINFO_SPARES_LO] = GROUP_SPARES;
  info[DINFO_REPLAY_HI:DINFO_REPLAY_LO] = REPLAY_DEPTH;
  info[DINFO_TXQ_HI:DINFO_TXQ_LO] = TXQ_DEPTH;
  for (int die = 0; die < 2; die++) begin
    string who = die_name(die);
    reg_expect(die, DREG_INFO, info, '1, {who, " INFO"});
    reg_expect(die, DREG_CTRL, 32'h1 << DCTRL_AUTO_REPAIR, '1, {who, " CTRL"});
    reg_expect(die, DREG_REPLAY_TIMEOUT, RESET_REPLAY_TIMEOUT, '1, {who, " REPLAY_TIMEOUT"});
    reg_expect(die, DREG_NAK_HOLDOFF, RESET_NAK_HOLDOFF, '1, {who, " NAK_HOLDOFF"});
    reg_expect(die, DREG_RETRAIN_REWINDS, RESET_RETRAIN_REWINDS, '1, {who, " RETRAIN_REWINDS"});
    reg_expect(die, DREG_TRAIN_TIMEOUT, RESET_TRAIN_TIMEOUT, '1, {who, " TRAIN_TIMEOUT"});
    reg_expect(die, DREG_TRAIN_ATTEMPTS, RESET_TRAIN_ATTEMPTS, '1, {who, " TRAIN_ATTEMPTS"});
    reg_expect(die, DREG_BACKOFF_CYCLES, RESET_BACKOFF_CYCLES, '1, {who, " BACKOFF_CYCLES"});
    reg_expect(die, DREG_TRAIN_ARM, RESET_TRAIN_ARM, '1, {who, " TRAIN_ARM"});
    reg_expect(die, DREG_REPAIR_THRESHOLD, RESET_REPAIR_THRESHOLD, '1, {who, " REPAIR_THRESHOLD"});
    reg_expect(die, DREG_REPAIR_WINDOW, RESET_REPAIR_WINDOW, '1, {who, " REPAIR_WINDOW"});
    reg_expect(die, DREG_ERR_INFO, 0, '1, {who, " ERR_INFO"});
    expect_lanes(die, DREG_LANE_EXCLUDE, '0, "LANE_EXCLUDE");
    expect_lanes(die, DREG_RX_MAP, '0, "RX_MAP");
    expect_lanes(die, DREG_TX_MAP, '0, "TX_MAP");
    expect_lanes(die, DREG_REPAIRED, '0, "REPAIRED");
    check_idle_status(die, {who, " after bring-up"});
  end

  if (moved_map) move_map();

  // zero load, one flit at a time each way
  up_mon.clear_counts();
  down_mon.clear_counts();
  for (int count = 0; count < 8; count++) begin
    lower.send_packet(UPPER_NODE, count % NUM_VCC, 1'b0);
    drain(200, "zero-load flit up");
    upper.send_packet(LOWER_NODE, count % NUM_VCC, 1'b0);
    drain(200, "zero-load flit down");
  end
  check(up_mon.max_flit_latency <= LINK_LATENCY && down_mon.max_flit_latency <= LINK_LATENCY,
        $sformatf(
        "zero-load flit latency %0d up and %0d down, at most %0d",
        up_mon.max_flit_latency,
        down_mon.max_flit_latency,
        LINK_LATENCY
        ));
  check(up_mon.max_credit_latency <= LINK_LATENCY && down_mon.max_credit_latency <= LINK_LATENCY,
        $sformatf(
        "zero-load credit latency %0d up and %0d down, at most %0d",
        up_mon.max_credit_latency,
        down_mon.max_credit_latency,
        LINK_LATENCY
        ));

  // traffic both ways, every frame clean
  clear_counters();
  clear_cycle = cycle;
  traffic(20000, 350);
  drain(20000, "traffic both ways");
  read_counters(LOWER, lower_count);
  check(
      lower_count[CNT_FRAMES_TX] >= cycle - clear_cycle - 2 * NUM_CNT * 3 &&
            lower_count[CNT_FRAMES_TX] <= cycle - clear_cycle,
      $sformatf(
      "lower adapter sent %0d frames in about %0d cycles",
      lower_count[CNT_FRAMES_TX],
      cycle - clear_cycle
      ));
  read_counters(UPPER, upper_count);
  check(
      upper_count[CNT_FRAMES_RX] >= lower_count[CNT_FRAMES_TX] &&
            upper_count[CNT_FRAMES_RX] <= cycle - clear_cycle,
      $sformatf(
      "upper adapter received %0d good frames, lower sent %0d earlier",
      upper_count[CNT_FRAMES_RX],
      lower_count[CNT_FRAMES_TX]
      ));
  check_flit_counters(lower_count, upper_count, "clean traffic");
  check_clean_counters(LOWER, lower_count, "clean traffic");
  check_clean_counters(UPPER, upper_count, "clean traffic");
  check(up_mon.flits_in > 1000 && down_mon.flits_in > 1000, $sformatf(
        "traffic crossed the link, %0d flits up and %0d down", up_mon.flits_in, down_mon.flits_in));
  check_value(outages, 0, "link outages");
  if (moved_map) begin
    check(
        crossed[UPPER_NODE][PORT_W_] + crossed[UPPER_NODE][PORT_S] > 0 &&
              crossed[LOWER_NODE][PORT_W_] + crossed[LOWER_NODE][PORT_S] > 0,
        "no flit crossed the link toward a column that rides this elevator");
  end
  check_idle_status(LOWER, "lower adapter after traffic");
  check_idle_status(UPPER, "upper adapter after traffic");
endtask

// single-bit errors both ways at 1 in 1,000 and then 1 in 100, under traffic
task automatic test_errors();  /*verilator no_inline_task*/
  longint lower_count[NUM_CNT];
  longint upper_count[NUM_CNT];
  int lower_before[LANES];
  int upper_before[LANES];
  int lower_after[LANES];
  int upper_after[LANES];
  logic [LANES-1:0] lower_map;
  logic [LANES-1:0] upper_map;
  logic [LANES-1:0] lower_used;
  logic [LANES-1:0] upper_used;
  int wrong;

  bring_up("bring-up");

  // repair counters never clear, so each must count exactly the flips on its lane
  reg_write(LOWER, DREG_REPAIR_WINDOW, 0);
  reg_write(UPPER, DREG_REPAIR_WINDOW, 0);
  reg_expect(LOWER, DREG_REPAIR_WINDOW, 0, '1, "lower adapter REPAIR_WINDOW");
  reg_expect(UPPER, DREG_REPAIR_WINDOW, 0, '1, "upper adapter REPAIR_WINDOW");
  read_lanes(LOWER, DREG_RX_MAP, lower_map);
  read_lanes(UPPER, DREG_RX_MAP, upper_map);
  check_value($countones(lower_map) + $countones(upper_map), 0, "lanes mapped out at bring-up");
  lower_used = used_lanes(lower_map);
  upper_used = used_lanes(upper_map);
  read_repair_counts(LOWER, lower_before);
  read_repair_counts(UPPER, upper_before);

  clear_counters();
  bond.clear_tally();
  bond.set_rate(UP, 1000);
  bond.set_rate(DOWN, 1000);
  bond.set_enable(1'b1);
  traffic(30000, 350);
  $display("1 in 1000: %0d flips up, %0d down", bond.total_flips(UP), bond.total_flips(DOWN));
  bond.set_rate(UP, 100);
  bond.set_rate(DOWN, 100);
  traffic(20000, 350);
  bond.set_enable(1'b0);
  drain(20000, "traffic with bit errors");
  $display("in all: %0d flips up, %0d down", bond.total_flips(UP), bond.total_flips(DOWN));

  read_counters(LOWER, lower_count);
  read_counters(UPPER, upper_count);
  check_flit_counters(lower_count, upper_count, "bit errors");
  $display("CRC errors %0d up and %0d down, rewinds %0d up and %0d down", upper_count[CNT_CRC_ERR],
           lower_count[CNT_CRC_ERR], lower_count[CNT_REWINDS], upper_count[CNT_REWINDS]);
  check_value(upper_count[CNT_CRC_ERR], bond.flips_on(UP, upper_used),
              "upper adapter CRC errors against flipped frame lanes");
  check_value(lower_count[CNT_CRC_ERR], bond.flips_on(DOWN, lower_used),
              "lower adapter CRC errors against flipped frame lanes");
  check(upper_count[CNT_NAK_TX] > 0 && lower_count[CNT_NAK_TX] > 0, $sformatf(
        "NAKs sent, %0d up and %0d down", lower_count[CNT_NAK_TX], upper_count[CNT_NAK_TX]));
  check(lower_count[CNT_NAK_RX] > 0 && lower_count[CNT_NAK_RX] <= upper_count[CNT_NAK_TX],
        $sformatf(
        "lower adapter received %0d NAKs of %0d sent",
        lower_count[CNT_NAK_RX],
        upper_count[CNT_NAK_TX]
        ));
  check(upper_count[CNT_NAK_RX] > 0 && upper_count[CNT_NAK_RX] <= lower_count[CNT_NAK_TX],
        $sformatf(
        "upper adapter received %0d NAKs of %0d sent",
        upper_count[CNT_NAK_RX],
        lower_count[CNT_NAK_TX]
        ));
  for (int die = 0; die < 2; die++) begin
    longint value[NUM_CNT];
    if (die == LOWER) value = lower_count;
    else value = upper_count;
    check(value[CNT_REWINDS] > 0 && value[CNT_REWINDS] <= value[CNT_NAK_RX] + value[CNT_TIMEOUTS],
          $sformatf(
          "%s: %0d rewinds from %0d NAKs and %0d timeouts",
          die_name(
              die
          ),
          value[CNT_REWINDS],
          value[CNT_NAK_RX],
          value[CNT_TIMEOUTS]
          ));
    check_value(value[CNT_RETRAINS], 0, {die_name(die), " retrains"});
  end
  check_value(outages, 0, "link outages");

  // the syndrome of every corrupted frame names the lane that was flipped
  read_repair_counts(LOWER, lower_after);
  read_repair_counts(UPPER, upper_after);
  wrong = 0;
  for (int lane = 0; lane < LANES; lane++) begin
    int want_upper = upper_used[lane] ? bond.flips[UP][lane] : 0;
    int want_lower = lower_used[lane] ? bond.flips[DOWN][lane] : 0;
    if (upper_after[lane] - upper_before[lane] != want_upper && upper_after[lane] != 255) begin
      if (wrong < 8) begin
        fail($sformatf(
             "upper adapter lane %0d repair count rose by %0d for %0d flips",
             lane,
             upper_after[lane] - upper_before[lane],
             want_upper
             ));
      end
      wrong++;
    end
    if (lower_after[lane] - lower_before[lane] != want_lower && lower_after[lane] != 255) begin
      if (wrong < 8) begin
        fail($sformatf(
             "lower adapter lane %0d repair count rose by %0d for %0d flips",
             lane,
             lower_after[lane] - lower_before[lane],
             want_lower
             ));
      end
      wrong++;
    end
  end
  check_value(wrong, 0, "repair counts that differ from the flips on their lane");
  for (int die = 0; die < 2; die++) begin
    expect_lanes(die, DREG_RX_MAP, '0, "RX_MAP after errors");
    expect_lanes(die, DREG_REPAIRED, '0, "REPAIRED after errors");
    check_idle_status(die, {die_name(die), " after errors"}, 1'b0);
  end
endtask

// a lane that degrades in service is repaired by a retrain under traffic
task automatic test_repair();  /*verilator no_inline_task*/
  longint lower_count[NUM_CNT];
  longint upper_count[NUM_CNT];
  longint receiver_count[NUM_CNT];
  longint sender_count[NUM_CNT];
  logic [LANES-1:0] repaired;
  logic [LANES-1:0] other_used;
  int dir;
  int receiver;
  int sender;
  int group;
  int lane;
  int degrade_flips;

  bring_up("bring-up");
  dir = $urandom % 2;
  receiver = (dir == UP) ? UPPER : LOWER;
  sender = 1 - receiver;
  group = $urandom % LANE_GROUPS;
  lane = group * GROUP_LANES + int'($urandom % GROUP_LOGICAL);
  repaired = lane_bit(lane);
  $display("lane %0d degrades %s", lane, dir == UP ? "up" : "down");

  reg_expect(receiver, DREG_CTRL, 32'h1 << DCTRL_AUTO_REPAIR, 32'h1 << DCTRL_AUTO_REPAIR, {
             die_name(receiver), " auto-repair"});
  reg_write(LOWER, DREG_REPAIR_WINDOW, REPAIR_WINDOW_SHORT);
  reg_write(UPPER, DREG_REPAIR_WINDOW, REPAIR_WINDOW_SHORT);

  // a quiet background on every lane, and the one lane failing often
  clear_counters();
  bond.clear_tally();
  bond.set_rate(UP, 2000);
  bond.set_rate(DOWN, 2000);
  bond.set_degrade(dir, lane, 4);
  bond.set_enable(1'b1);
  traffic(6000, 300);
  bond.set_enable(1'b0);
  drain(20000, "traffic through the repair");
  check(outages >= 1, "no retrain while a lane failed in 1 of 4 frames");
  check(both_up, "link down after the repair");
  check(rise_cycle - fall_cycle <= RETRAIN_BUDGET, $sformatf(
        "repair retrain: link up %0d cycles after it left ACTIVE", rise_cycle - fall_cycle));
  check(flow_cycle > rise_cycle - 1 && flow_cycle - fall_cycle <= RETRAIN_BUDGET, $sformatf(
        "repair retrain: first flit out %0d cycles after the link left ACTIVE",
        flow_cycle - fall_cycle
        ));

  expect_lanes(receiver, DREG_RX_MAP, repaired, "RX_MAP after the repair");
  expect_lanes(receiver, DREG_REPAIRED, repaired, "REPAIRED after the repair");
  expect_lanes(sender, DREG_TX_MAP, repaired, "TX_MAP after the repair");
  expect_lanes(sender, DREG_RX_MAP, '0, "RX_MAP after the far repair");
  expect_lanes(sender, DREG_REPAIRED, '0, "REPAIRED after the far repair");
  expect_lanes(receiver, DREG_TX_MAP, '0, "TX_MAP after the repair");
  read_counters(LOWER, lower_count);
  read_counters(UPPER, upper_count);
  check_flit_counters(lower_count, upper_count, "repair");
  if (receiver == LOWER) begin
    receiver_count = lower_count;
    sender_count   = upper_count;
  end else begin
    receiver_count = upper_count;
    sender_count   = lower_count;
  end
  check_value(receiver_count[CNT_RETRAINS], 1, {die_name(receiver), " retrains for the repair"});
  check_value(sender_count[CNT_RETRAINS], 1, {die_name(sender), " retrains for the far repair"});
  check_idle_status(LOWER, "lower adapter after the repair", 1'b0);
  check_idle_status(UPPER, "upper adapter after the repair", 1'b0);

  // the repaired lane keeps failing but no longer carries a frame, and the spare does
  clear_counters();
  bond.clear_tally();
  bond.set_rate(UP, 500);
  bond.set_rate(DOWN, 500);
  bond.set_enable(1'b1);
  traffic(10000, 300);
  bond.set_enable(1'b0);
  drain(20000, "traffic after the repair");
  degrade_flips = bond.flips[dir][lane];
  check(degrade_flips > 100, $sformatf("%0d flips on the repaired lane", degrade_flips));
  read_counters(LOWER, lower_count);
  read_counters(UPPER, upper_count);
  check_flit_counters(lower_count, upper_count, "after the repair");
  if (receiver == LOWER) begin
    receiver_count = lower_count;
    sender_count   = upper_count;
  end else begin
    receiver_count = upper_count;
    sender_count   = lower_count;
  end
  check_value(receiver_count[CNT_CRC_ERR], bond.flips_on(dir, used_lanes(repaired)), {
              die_name(receiver), " CRC errors with the lane repaired"});
  other_used = used_lanes('0);
  check_value(sender_count[CNT_CRC_ERR], bond.flips_on(1 - dir, other_used), {
              die_name(sender), " CRC errors"});
  check_value(receiver_count[CNT_RETRAINS], 0, {die_name(receiver), " retrains after the repair"});
  check_value(sender_count[CNT_RETRAINS], 0, {die_name(sender), " retrains after the repair"});
  check_value(outages, 1, "link outages");
endtask

// firmware retrains each end in turn, then both at once, under traffic
task automatic test_retrain();  /*verilator no_inline_task*/
  localparam int ROUNDS = 3;
  longint lower_count[NUM_CNT];
  longint upper_count[NUM_CNT];
  bit [31:0] train_status = 0;
  bit [31:0] state_mask = 0;
  bit [31:0] retrain = (32'h1 << DCTRL_RETRAIN) | (32'h1 << DCTRL_AUTO_REPAIR);
  int first;

  bring_up("bring-up");
  clear_counters();
  first = $urandom % 2;
  train_status[DST_STATE_HI:DST_STATE_LO] = LS_TRAIN;
  state_mask[DST_STATE_HI:DST_STATE_LO] = '1;

  for (int round = 0; round < ROUNDS; round++) begin
    int die = (round == 1) ? 1 - first : first;
    bit both = round == ROUNDS - 1;
    string who = both ? "both adapters" : die_name(die);
    int outages_before = outages;
    longint write_cycle;
    fork
      traffic(3000, 350);
      begin
        wait_cycles(600 + $urandom % 400);
        reg_write(die, DREG_CTRL, retrain);
        write_cycle = cycle;
        if (both) reg_write(1 - die, DREG_CTRL, retrain);
        while (both_up && cycle < write_cycle + 20) @(negedge clk);
        check(!both_up && fall_cycle <= write_cycle + 8, $sformatf(
              "%s left ACTIVE %0d cycles after the RETRAIN write", who, fall_cycle - write_cycle));

        // RETRAIN outside ACTIVE is ignored
        if (!both) begin
          reg_write(die, DREG_CTRL, retrain);
          reg_expect(die, DREG_STATUS, train_status, state_mask, {who, " STATUS in training"});
          reg_expect(die, DREG_CTRL, 32'h1 << DCTRL_AUTO_REPAIR, '1, {who, " CTRL reads RETRAIN 0"
                     });
        end
        while (!both_up && cycle < write_cycle + 2 * RETRAIN_BUDGET) @(negedge clk);
        check(
            both_up && rise_cycle <= write_cycle + RETRAIN_BUDGET, $sformatf(
            "%s retrain: link up %0d cycles after the RETRAIN write", who, rise_cycle - write_cycle
            ));
        while (await_flow && cycle < write_cycle + 2 * RETRAIN_BUDGET) @(negedge clk);
        check(!await_flow && flow_cycle <= write_cycle + RETRAIN_BUDGET, $sformatf(
              "%s retrain: first flit out %0d cycles after the RETRAIN write",
              who,
              flow_cycle - write_cycle
              ));
      end
    join
    check_value(outages - outages_before, 1, {who, " retrain outages"});
  end
  drain(20000, "traffic through retrains");

  read_counters(LOWER, lower_count);
  read_counters(UPPER, upper_count);
  check_flit_counters(lower_count, upper_count, "retrains");
  check_value(lower_count[CNT_RETRAINS], ROUNDS, "lower adapter retrains");
  check_value(upper_count[CNT_RETRAINS], ROUNDS, "upper adapter retrains");
  for (int die = 0; die < 2; die++) begin
    expect_lanes(die, DREG_RX_MAP, '0, "RX_MAP after retrains");
    expect_lanes(die, DREG_TX_MAP, '0, "TX_MAP after retrains");
    check_idle_status(die, {die_name(die), " after retrains"});
  end
endtask
