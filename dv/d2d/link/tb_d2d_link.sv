`timescale 1ns / 1ps

module tb_d2d_link;
  import tb_d2d_link_pkg::*;

  localparam int FLIT_W = 128;
  localparam int SEQ_W = 6;
  localparam int LANES = 184;
  localparam int LANE_GROUPS = 4;
  localparam int GROUP_SPARES = 2;
  localparam int REPLAY_DEPTH = 32;
  localparam int TXQ_DEPTH = 64;

  `include "bn_d2d_defs.vh"
  `include "bn_d2d_regs.vh"

  localparam int LOWER_NODE = 21;
  localparam int UPPER_NODE = 37;
  localparam realtime CLOCK_HIGH = 1.388ns;
  localparam realtime CLOCK_LOW = 1.389ns;
  localparam int RESET_CYCLES = 6;

  // die and bond direction indices
  localparam int LOWER = 0;
  localparam int UPPER = 1;
  localparam int UP = 0;
  localparam int DOWN = 1;

  // the specification's figures that the tests measure
  localparam int LINK_LATENCY = 4;
  localparam int RETRAIN_BUDGET = 1000;
  localparam int BRING_UP_BUDGET = 3000;
  localparam int REPAIR_WINDOW_SHORT = 2048;

  // reset values of the timer and threshold registers
  localparam int RESET_REPLAY_TIMEOUT = 64;
  localparam int RESET_NAK_HOLDOFF = 12;
  localparam int RESET_RETRAIN_REWINDS = 8;
  localparam int RESET_TRAIN_TIMEOUT = 1024;
  localparam int RESET_TRAIN_ATTEMPTS = 4;
  localparam int RESET_BACKOFF_CYCLES = 4096;
  localparam int RESET_TRAIN_ARM = 16;
  localparam int RESET_REPAIR_THRESHOLD = 32;
  localparam int RESET_REPAIR_WINDOW = 65536;

  logic clk = 1'b0;
  logic lower_rst_n = 1'b1;
  logic upper_rst_n = 1'b1;

  wire [LANES-1:0] lower_tx;
  wire [LANES-1:0] lower_rx;
  wire [LANES-1:0] upper_tx;
  wire [LANES-1:0] upper_rx;
  wire lower_running;
  wire upper_running;
  wire lower_up;
  wire upper_up;
  wire lower_down;
  wire upper_down;
  wire [1:0] lower_held;
  wire [1:0] upper_held;
  wire lower_out_valid;
  wire upper_out_valid;
  link_t lower_out;
  link_t upper_out;
  wire [7:0] lower_out_credit;
  wire [7:0] upper_out_credit;
  wire lower_in_valid;
  wire upper_in_valid;
  link_t lower_in;
  link_t upper_in;
  wire [7:0] lower_in_credit;
  wire [7:0] upper_in_credit;

  wire judging = lower_running === 1'b1 && upper_running === 1'b1;
  wire both_up = lower_up && upper_up;

  string name = "link_smoke";
  int seed = 1;
  bit moved_map = 1'b0;
  longint cycle_budget = 150000;

  // the lower router's Up port and the upper router's Down port, each through its own adapter
  tb_d2d_link_die #(
      .NODE_ID(LOWER_NODE),
      .FAR_NODE(UPPER_NODE),
      .LINK_PORT(PORT_U),
      .LANES(LANES),
      .NAME("lower")
  ) lower (
      .clk(clk),
      .rst_n(lower_rst_n),
      .tx_lane(lower_tx),
      .rx_lane(lower_rx),
      .running(lower_running),
      .link_up(lower_up),
      .link_down(lower_down),
      .epoch_held(lower_held),
      .link_out_valid(lower_out_valid),
      .link_out(lower_out),
      .link_out_credit(lower_out_credit),
      .link_in_valid(lower_in_valid),
      .link_in(lower_in),
      .link_in_credit(lower_in_credit)
  );

  tb_d2d_link_die #(
      .NODE_ID(UPPER_NODE),
      .FAR_NODE(LOWER_NODE),
      .LINK_PORT(PORT_D),
      .LANES(LANES),
      .NAME("upper")
  ) upper (
      .clk(clk),
      .rst_n(upper_rst_n),
      .tx_lane(upper_tx),
      .rx_lane(upper_rx),
      .running(upper_running),
      .link_up(upper_up),
      .link_down(upper_down),
      .epoch_held(upper_held),
      .link_out_valid(upper_out_valid),
      .link_out(upper_out),
      .link_out_credit(upper_out_credit),
      .link_in_valid(upper_in_valid),
      .link_in(upper_in),
      .link_in_credit(upper_in_credit)
  );

  tb_d2d_link_bond #(
      .LANES(LANES)
  ) bond (
      .clk(clk),
      .active(both_up),
      .up_tx(lower_tx),
      .up_rx(upper_rx),
      .down_tx(upper_tx),
      .down_rx(lower_rx)
  );

  tb_d2d_link_mon #(
      .NAME("link up")
  ) up_mon (
      .clk(clk),
      .judging(judging),
      .in_valid(lower_out_valid),
      .in_link(lower_out),
      .in_credit(lower_out_credit),
      .out_valid(upper_in_valid),
      .out_link(upper_in),
      .out_credit(upper_in_credit),
      .epoch_held(lower_held)
  );

  tb_d2d_link_mon #(
      .NAME("link down")
  ) down_mon (
      .clk(clk),
      .judging(judging),
      .in_valid(upper_out_valid),
      .in_link(upper_out),
      .in_credit(upper_out_credit),
      .out_valid(lower_in_valid),
      .out_link(lower_in),
      .out_credit(lower_in_credit),
      .epoch_held(upper_held)
  );

  initial begin
    forever begin
      #(CLOCK_LOW) clk = 1'b1;
      #(CLOCK_HIGH) clk = 1'b0;
    end
  end

  // link outages and the first flit after each
  bit was_up = 1'b0;
  bit down_reported = 1'b0;
  bit await_flow = 1'b0;
  int outages = 0;
  longint fall_cycle = 0;
  longint rise_cycle = 0;
  longint flow_cycle = 0;

  // each end's ACTIVE state in the log
  bit lower_was_up = 1'b0;
  bit upper_was_up = 1'b0;

  function automatic void show_state(string who, logic up);
    if (up) $display("cycle %0d: %s up", cycle, who);
    else $display("cycle %0d: %s leaves ACTIVE", cycle, who);
  endfunction

  always @(posedge clk) begin
    if (judging && lower_up !== lower_was_up) show_state("lower adapter", lower_up);
    if (judging && upper_up !== upper_was_up) show_state("upper adapter", upper_up);
    lower_was_up <= judging && lower_up;
    upper_was_up <= judging && upper_up;
  end

  // every process sees one cycle number at an edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == cycle_budget) watchdog();
    if (!judging) begin
      was_up <= 1'b0;
    end else begin
      if (was_up && !both_up) begin
        outages++;
        fall_cycle = cycle;
      end
      if (!was_up && both_up) begin
        rise_cycle = cycle;
        await_flow = 1'b1;
      end
      if (await_flow && (lower_in_valid || upper_in_valid)) begin
        flow_cycle = cycle;
        await_flow = 1'b0;
      end
      was_up <= both_up;

      // no end is reset alone here, so neither may report a far reset
      if ((lower_down || upper_down) && !down_reported) begin
        fail("an adapter entered DOWN without a reset of the far die");
        down_reported = 1'b1;
      end
    end
  end

  function automatic void summary();
    show_crossed();
    $display("%0d flits delivered in %0d cycles", delivered, cycle);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
  endfunction

  function automatic void watchdog();
    fail($sformatf("watchdog: still running after %0d cycles", cycle_budget));
    summary();
    $fatal(1, "%s timed out", name);
  endfunction

  // registers
  task automatic reg_read(int die, bit [11:0] addr,
                          output bit [31:0] data);  /*verilator no_inline_task*/
    if (die == LOWER) lower.u_apb.read(addr, data);
    else upper.u_apb.read(addr, data);
  endtask

  task automatic reg_write(int die, bit [11:0] addr, bit [31:0] data);  /*verilator no_inline_task*/
    if (die == LOWER) lower.u_apb.write(addr, data);
    else upper.u_apb.write(addr, data);
  endtask

  task automatic reg_expect(int die, bit [11:0] addr, bit [31:0] expected, bit [31:0] mask,
                            string what);  /*verilator no_inline_task*/
    if (die == LOWER) lower.u_apb.expect_read(addr, expected, mask, what);
    else upper.u_apb.expect_read(addr, expected, mask, what);
  endtask

  function automatic string die_name(int die);
    return die == LOWER ? "lower adapter" : "upper adapter";
  endfunction

  task automatic read_counters(int die,
                               output longint value[NUM_CNT]);  /*verilator no_inline_task*/
    bit [31:0] data;
    for (int k = 0; k < NUM_CNT; k++) begin
      reg_read(die, DREG_CNT + 12'(4 * k), data);
      value[k] = longint'(data);
    end
  endtask

  task automatic read_lanes(int die, bit [11:0] base,
                            output logic [LANES-1:0] lanes);  /*verilator no_inline_task*/
    bit [32*LANE_WORDS-1:0] words;
    bit [31:0] data;
    for (int k = 0; k < LANE_WORDS; k++) begin
      reg_read(die, base + 12'(4 * k), data);
      words[32*k+:32] = data;
    end
    lanes = words[LANES-1:0];
    if (words[32*LANE_WORDS-1:LANES] != '0) begin
      fail($sformatf(
           "%s: lane vector at 0x%03h sets bits beyond lane %0d", die_name(die), base, LANES - 1));
    end
  endtask

  task automatic expect_lanes(int die, bit [11:0] base, logic [LANES-1:0] expected,
                              string what);  /*verilator no_inline_task*/
    logic [LANES-1:0] lanes;
    read_lanes(die, base, lanes);
    if (lanes == expected) pass();
    else fail($sformatf("%s: %s is %h, expected %h", die_name(die), what, lanes, expected));
  endtask

  task automatic read_repair_counts(int die, output int count[LANES]);  /*verilator no_inline_task*/
    bit [31:0] data;
    for (int k = 0; k < (LANES + 3) / 4; k++) begin
      reg_read(die, DREG_REPAIR_CNT + 12'(4 * k), data);
      for (int b = 0; b < 4; b++) if (4 * k + b < LANES) count[4*k+b] = int'(data[8*b+:8]);
    end
  endtask

  task automatic clear_counters();  /*verilator no_inline_task*/
    reg_write(LOWER, DREG_CNT_CTRL, 32'h1 << DCNT_CTRL_CLEAR);
    reg_write(UPPER, DREG_CNT_CTRL, 32'h1 << DCNT_CTRL_CLEAR);
    up_mon.clear_counts();
    down_mon.clear_counts();
  endtask

  // physical lanes that carry a frame, the lowest GROUP_LOGICAL of each group outside the map
  function automatic logic [LANES-1:0] used_lanes(logic [LANES-1:0] failed);
    logic [LANES-1:0] used = '0;
    for (int group = 0; group < LANE_GROUPS; group++) begin
      int taken = 0;
      for (int local_lane = 0; local_lane < GROUP_LANES; local_lane++) begin
        int lane = group * GROUP_LANES + local_lane;
        if (!failed[lane] && taken < GROUP_LOGICAL) begin
          used[lane] = 1'b1;
          taken++;
        end
      end
    end
    return used;
  endfunction

  function automatic logic [LANES-1:0] lane_bit(int lane);
    logic [LANES-1:0] bits = '0;
    bits[lane] = 1'b1;
    return bits;
  endfunction

  // sequencing
  task automatic wait_cycles(int count);  /*verilator no_inline_task*/
    repeat (count) @(negedge clk);
  endtask

  // both dies reset together, each router with its own adapter
  task automatic reset_dies();  /*verilator no_inline_task*/
    @(negedge clk);
    lower_rst_n = 1'b0;
    upper_rst_n = 1'b0;
    clear_state();
    lower_node = LOWER_NODE;
    upper_node = UPPER_NODE;
    repeat (RESET_CYCLES) @(negedge clk);
    lower_rst_n = 1'b1;
    upper_rst_n = 1'b1;
    while (!judging) @(negedge clk);
  endtask

  task automatic wait_link(int budget, string what);  /*verilator no_inline_task*/
    int waited = 0;
    while (!both_up && waited < budget) begin
      @(negedge clk);
      waited++;
    end
    if (both_up) begin
      pass();
      $display("%s: link up after %0d cycles", what, waited);
    end else begin
      fail($sformatf(
           "%s: link not up after %0d cycles (lower %0b, upper %0b)",
           what,
           budget,
           lower_up,
           upper_up
           ));
    end
  endtask

  function automatic bit bench_idle();
    return outstanding == 0 && lower.idle() && upper.idle() && up_mon.idle() && down_mon.idle();
  endfunction

  // everything sent has left, credits are home and the adapters hold no flit
  task automatic drain(int budget, string what);  /*verilator no_inline_task*/
    int waited = 0;
    while (!bench_idle() && waited < budget) begin
      @(negedge clk);
      waited++;
    end
    wait_cycles(40);
    if (outstanding != 0) begin
      fail($sformatf(
           "%s: %0d flits not delivered after %0d cycles (lower %0d and upper %0d queued)",
           what,
           outstanding,
           budget,
           lower.queued(),
           upper.queued()
           ));
      report_lost(what);
    end
    up_mon.report_idle(what);
    down_mon.report_idle(what);
    lower.check_credits(what);
    upper.check_credits(what);
    check_value(lower_held, 0, $sformatf("%s: lower adapter epoch flags at idle", what));
    check_value(upper_held, 0, $sformatf("%s: upper adapter epoch flags at idle", what));
  endtask

  // random packets from both routers with changing backpressure at their exits
  task automatic traffic(int cycles, int per_mille);  /*verilator no_inline_task*/
    for (int count = 0; count < cycles; count++) begin
      @(negedge clk);
      if (count % 400 == 0) begin
        lower.set_backpressure(($urandom % 4 == 0) ? 100 : 10 + $urandom % 90);
        upper.set_backpressure(($urandom % 4 == 0) ? 100 : 10 + $urandom % 90);
        lower.set_inject_rate(40 + $urandom % 61);
        upper.set_inject_rate(40 + $urandom % 61);
      end
      if (lower.queued() < 24 && ($urandom % 1000) < per_mille) lower.send_random();
      if (upper.queued() < 24 && ($urandom % 1000) < per_mille) upper.send_random();
    end
    lower.set_backpressure(100);
    upper.set_backpressure(100);
    lower.set_inject_rate(100);
    upper.set_inject_rate(100);
  endtask

  // the partition's columns move onto this column's elevator in both routers, at idle
  task automatic move_map();  /*verilator no_inline_task*/
    bn_ref_pkg::cfg_t moved = moved_config();
    fork
      lower.load_bank(moved);
      upper.load_bank(moved);
    join
    bank[1-run_epoch] = moved;
    fork
      lower.switch_epoch();
      upper.switch_epoch();
    join
    run_epoch = 1 - run_epoch;
    wait_cycles(2);
    check_value(lower.epoch(), run_epoch, "lower router running epoch");
    check_value(upper.epoch(), run_epoch, "upper router running epoch");
  endtask

  task automatic bring_up(string what);  /*verilator no_inline_task*/
    reset_dies();
    wait_link(BRING_UP_BUDGET, what);
    drain(2000, what);
    if (moved_map) begin
      move_map();
      $display("%s: elevator map moved, epoch %0d", what, run_epoch);
    end
  endtask

  // counters of a run with no bit errors and no retrain
  task automatic check_clean_counters(int die, longint value[NUM_CNT],
                                      string what);  /*verilator no_inline_task*/
    string who = {what, ": ", die_name(die)};
    check_value(value[CNT_CRC_ERR], 0, {who, " CRC errors"});
    check_value(value[CNT_NAK_TX], 0, {who, " NAKs sent"});
    check_value(value[CNT_NAK_RX], 0, {who, " NAKs received"});
    check_value(value[CNT_REWINDS], 0, {who, " rewinds"});
    check_value(value[CNT_TIMEOUTS], 0, {who, " replay timeouts"});
    check_value(value[CNT_RETRAINS], 0, {who, " retrains"});
  endtask

  // flits counted by both adapters against both monitors, and nothing dropped
  task automatic check_flit_counters(longint lower_count[NUM_CNT], longint upper_count[NUM_CNT],
                                     string what);  /*verilator no_inline_task*/
    check_value(lower_count[CNT_FLITS_TX], up_mon.flits_in, {what, ": lower adapter flits sent"});
    check_value(upper_count[CNT_FLITS_RX], up_mon.flits_out, {
                what, ": upper adapter flits delivered"});
    check_value(upper_count[CNT_FLITS_TX], down_mon.flits_in, {what, ": upper adapter flits sent"});
    check_value(lower_count[CNT_FLITS_RX], down_mon.flits_out, {
                what, ": lower adapter flits delivered"});
    check_value(lower_count[CNT_DROPPED], 0, {what, ": lower adapter dropped flits"});
    check_value(upper_count[CNT_DROPPED], 0, {what, ": upper adapter dropped flits"});
    check_value(lower_count[CNT_TRAIN_FAILS], 0, {what, ": lower adapter failed trainings"});
    check_value(upper_count[CNT_TRAIN_FAILS], 0, {what, ": upper adapter failed trainings"});
  endtask

  // status of an end that is up and holds nothing. RX_ERROR is judged only where the last frame
  // checked must have been a delivery.
  task automatic check_idle_status(int die, string what,
                                   bit error_free = 1'b1);  /*verilator no_inline_task*/
    bit [31:0] active_status = 0;
    bit [31:0] status_mask = '1;
    active_status[DST_STATE_HI:DST_STATE_LO] = LS_ACTIVE;
    active_status[DST_STEP_HI:DST_STEP_LO] = TS_GUARD;
    active_status[DST_BEEN_ACTIVE] = 1'b1;
    if (!error_free) status_mask[DST_RX_ERROR] = 1'b0;
    reg_expect(die, DREG_STATUS, active_status, status_mask, {what, ": STATUS"});
    reg_expect(die, DREG_CREDITS, 0, '1, {what, ": CREDITS"});
    reg_expect(die, DREG_ERR_STATUS, 0, '1, {what, ": ERR_STATUS"});
  endtask

  `include "tb_d2d_link_tests.svh"

  initial begin
    int budget;
    void'($value$plusargs("TEST=%s", name));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    moved_map = $test$plusargs("MOVED_MAP");
    if ($value$plusargs("CYCLES=%d", budget)) cycle_budget = budget;
    test_name = name;
    $display("test %s, seed %0d%s", name, seed, moved_map ? ", moved elevator map" : "");

    // power-on reset, a falling edge after time zero also in a two-state start
    #(0.1ns);
    lower_rst_n = 1'b0;
    upper_rst_n = 1'b0;

    case (name)
      "link_smoke": test_smoke();
      "link_errors": test_errors();
      "link_repair": test_repair();
      "link_retrain": test_retrain();
      default: fail($sformatf("no test named %s", name));
    endcase

    summary();
    if (checks_failed != 0 || checks_passed == 0) $fatal(1, "%s failed", name);
    $finish;
  end

endmodule
