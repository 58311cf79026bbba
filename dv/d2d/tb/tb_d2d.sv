`timescale 1ns / 1ps

module tb_d2d #(
    parameter int FLIT_W = 128,
    parameter int SEQ_W = 6,
    parameter int LANES = 184,
    parameter int LANE_GROUPS = 4,
    parameter int GROUP_SPARES = 2,
    parameter int REPLAY_DEPTH = 32,
    parameter int TXQ_DEPTH = 64,
    parameter int PATTERN_CYCLES = 128
);
  import bn_d2d_ref_pkg::*;

  localparam realtime CLOCK_HIGH = 1.388ns;
  localparam realtime CLOCK_LOW = 1.389ns;
  localparam int RESET_CYCLES = 6;

  logic clk = 1'b0;
  logic rst_n[SIDES];

  // APB of each end
  logic psel[SIDES];
  logic penable[SIDES];
  logic pwrite[SIDES];
  logic [11:0] paddr[SIDES];
  logic [31:0] pwdata[SIDES];
  logic [31:0] prdata[SIDES];
  logic pready[SIDES];
  logic pslverr[SIDES];
  logic running[SIDES];

  // router links
  logic fi_valid[SIDES];
  logic [2:0] fi_vc[SIDES];
  logic fi_head[SIDES];
  logic fi_tail[SIDES];
  logic fi_epoch[SIDES];
  logic [6:0] fi_la[SIDES];
  logic [FLIT_W-1:0] fi_flit[SIDES];
  logic [7:0] co_credit[SIDES];
  logic fo_valid[SIDES];
  logic [2:0] fo_vc[SIDES];
  logic fo_head[SIDES];
  logic fo_tail[SIDES];
  logic fo_epoch[SIDES];
  logic [6:0] fo_la[SIDES];
  logic [FLIT_W-1:0] fo_flit[SIDES];
  logic [7:0] ci_credit[SIDES];

  // bond and status
  logic [LANES-1:0] tx_lane[SIDES];
  logic [LANES-1:0] rx_lane[SIDES];
  logic link_up[SIDES];
  logic link_down[SIDES];
  logic [1:0] epoch_held[SIDES];

  longint cycle_budget = 200000;
  int release_edges[SIDES];
  int low_edges[SIDES];
  bit powered[SIDES];
  realtime rise_time = 0;
  longint lane_changes_off_edge[SIDES] = '{0, 0};
  longint active_exits[SIDES] = '{0, 0};
  longint e2_edge[SIDES];
  bit been_active[SIDES];
  event started[SIDES];

  string test_name = "smoke";
  int seed = 1;

  bn_d2d #(
      .FLIT_W(FLIT_W),
      .SEQ_W(SEQ_W),
      .LANES(LANES),
      .LANE_GROUPS(LANE_GROUPS),
      .GROUP_SPARES(GROUP_SPARES),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .TXQ_DEPTH(TXQ_DEPTH),
      .PATTERN_CYCLES(PATTERN_CYCLES)
  ) end_a (
      .clk(clk),
      .rst_n(rst_n[SIDE_A]),
      .psel(psel[SIDE_A]),
      .penable(penable[SIDE_A]),
      .pwrite(pwrite[SIDE_A]),
      .paddr(paddr[SIDE_A]),
      .pwdata(pwdata[SIDE_A]),
      .prdata(prdata[SIDE_A]),
      .pready(pready[SIDE_A]),
      .pslverr(pslverr[SIDE_A]),
      .fi_valid(fi_valid[SIDE_A]),
      .fi_vc(fi_vc[SIDE_A]),
      .fi_head(fi_head[SIDE_A]),
      .fi_tail(fi_tail[SIDE_A]),
      .fi_epoch(fi_epoch[SIDE_A]),
      .fi_la(fi_la[SIDE_A]),
      .fi_flit(fi_flit[SIDE_A]),
      .co_credit(co_credit[SIDE_A]),
      .fo_valid(fo_valid[SIDE_A]),
      .fo_vc(fo_vc[SIDE_A]),
      .fo_head(fo_head[SIDE_A]),
      .fo_tail(fo_tail[SIDE_A]),
      .fo_epoch(fo_epoch[SIDE_A]),
      .fo_la(fo_la[SIDE_A]),
      .fo_flit(fo_flit[SIDE_A]),
      .ci_credit(ci_credit[SIDE_A]),
      .tx_lane(tx_lane[SIDE_A]),
      .rx_lane(rx_lane[SIDE_A]),
      .st_link_up(link_up[SIDE_A]),
      .st_link_down(link_down[SIDE_A]),
      .st_epoch_held(epoch_held[SIDE_A])
  );

  bn_d2d #(
      .FLIT_W(FLIT_W),
      .SEQ_W(SEQ_W),
      .LANES(LANES),
      .LANE_GROUPS(LANE_GROUPS),
      .GROUP_SPARES(GROUP_SPARES),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .TXQ_DEPTH(TXQ_DEPTH),
      .PATTERN_CYCLES(PATTERN_CYCLES)
  ) end_b (
      .clk(clk),
      .rst_n(rst_n[SIDE_B]),
      .psel(psel[SIDE_B]),
      .penable(penable[SIDE_B]),
      .pwrite(pwrite[SIDE_B]),
      .paddr(paddr[SIDE_B]),
      .pwdata(pwdata[SIDE_B]),
      .prdata(prdata[SIDE_B]),
      .pready(pready[SIDE_B]),
      .pslverr(pslverr[SIDE_B]),
      .fi_valid(fi_valid[SIDE_B]),
      .fi_vc(fi_vc[SIDE_B]),
      .fi_head(fi_head[SIDE_B]),
      .fi_tail(fi_tail[SIDE_B]),
      .fi_epoch(fi_epoch[SIDE_B]),
      .fi_la(fi_la[SIDE_B]),
      .fi_flit(fi_flit[SIDE_B]),
      .co_credit(co_credit[SIDE_B]),
      .fo_valid(fo_valid[SIDE_B]),
      .fo_vc(fo_vc[SIDE_B]),
      .fo_head(fo_head[SIDE_B]),
      .fo_tail(fo_tail[SIDE_B]),
      .fo_epoch(fo_epoch[SIDE_B]),
      .fo_la(fo_la[SIDE_B]),
      .fo_flit(fo_flit[SIDE_B]),
      .ci_credit(ci_credit[SIDE_B]),
      .tx_lane(tx_lane[SIDE_B]),
      .rx_lane(rx_lane[SIDE_B]),
      .st_link_up(link_up[SIDE_B]),
      .st_link_down(link_down[SIDE_B]),
      .st_epoch_held(epoch_held[SIDE_B])
  );

  bn_d2d_bond #(
      .LANES(LANES)
  ) bond (
      .clk(clk),
      .a_link_up(link_up[SIDE_A]),
      .b_link_up(link_up[SIDE_B]),
      .a_running(running[SIDE_A]),
      .b_running(running[SIDE_B]),
      .a_tx_lane(tx_lane[SIDE_A]),
      .b_rx_lane(rx_lane[SIDE_B]),
      .b_tx_lane(tx_lane[SIDE_B]),
      .a_rx_lane(rx_lane[SIDE_A])
  );

  bn_d2d_port_bfm #(
      .FLIT_W(FLIT_W)
  ) port_a (
      .side(SIDE_A),
      .clk(clk),
      .rst_n(rst_n[SIDE_A]),
      .running(running[SIDE_A]),
      .fi_valid(fi_valid[SIDE_A]),
      .fi_vc(fi_vc[SIDE_A]),
      .fi_head(fi_head[SIDE_A]),
      .fi_tail(fi_tail[SIDE_A]),
      .fi_epoch(fi_epoch[SIDE_A]),
      .fi_la(fi_la[SIDE_A]),
      .fi_flit(fi_flit[SIDE_A]),
      .co_credit(co_credit[SIDE_A]),
      .fo_valid(fo_valid[SIDE_A]),
      .fo_vc(fo_vc[SIDE_A]),
      .fo_head(fo_head[SIDE_A]),
      .fo_tail(fo_tail[SIDE_A]),
      .fo_epoch(fo_epoch[SIDE_A]),
      .fo_la(fo_la[SIDE_A]),
      .fo_flit(fo_flit[SIDE_A]),
      .ci_credit(ci_credit[SIDE_A])
  );

  bn_d2d_port_bfm #(
      .FLIT_W(FLIT_W)
  ) port_b (
      .side(SIDE_B),
      .clk(clk),
      .rst_n(rst_n[SIDE_B]),
      .running(running[SIDE_B]),
      .fi_valid(fi_valid[SIDE_B]),
      .fi_vc(fi_vc[SIDE_B]),
      .fi_head(fi_head[SIDE_B]),
      .fi_tail(fi_tail[SIDE_B]),
      .fi_epoch(fi_epoch[SIDE_B]),
      .fi_la(fi_la[SIDE_B]),
      .fi_flit(fi_flit[SIDE_B]),
      .co_credit(co_credit[SIDE_B]),
      .fo_valid(fo_valid[SIDE_B]),
      .fo_vc(fo_vc[SIDE_B]),
      .fo_head(fo_head[SIDE_B]),
      .fo_tail(fo_tail[SIDE_B]),
      .fo_epoch(fo_epoch[SIDE_B]),
      .fo_la(fo_la[SIDE_B]),
      .fo_flit(fo_flit[SIDE_B]),
      .ci_credit(ci_credit[SIDE_B])
  );

  bn_apb_bfm apb_a (
      .clk(clk),
      .rst_n(rst_n[SIDE_A]),
      .running(running[SIDE_A]),
      .psel(psel[SIDE_A]),
      .penable(penable[SIDE_A]),
      .pwrite(pwrite[SIDE_A]),
      .paddr(paddr[SIDE_A]),
      .pwdata(pwdata[SIDE_A]),
      .prdata(prdata[SIDE_A]),
      .pready(pready[SIDE_A]),
      .pslverr(pslverr[SIDE_A])
  );

  bn_apb_bfm apb_b (
      .clk(clk),
      .rst_n(rst_n[SIDE_B]),
      .running(running[SIDE_B]),
      .psel(psel[SIDE_B]),
      .penable(penable[SIDE_B]),
      .pwrite(pwrite[SIDE_B]),
      .paddr(paddr[SIDE_B]),
      .pwdata(pwdata[SIDE_B]),
      .prdata(prdata[SIDE_B]),
      .pready(pready[SIDE_B]),
      .pslverr(pslverr[SIDE_B])
  );

  // clock, 2.777 ns
  always begin
    #(CLOCK_LOW) clk = 1'b1;
    #(CLOCK_HIGH) clk = 1'b0;
  end

  always @(posedge clk) begin
    rise_time = $realtime;
    cycle <= cycle + 1;
    bn_tb_pkg::reset_checks <= 1'b1;
    if (cycle == cycle_budget) watchdog();
  end

  // Edges with rst_n low (A1, A2, ...) and high (E1, E2, ...) at each end. The adapter takes
  // its reset through two stages at both edges of rst_n, so it runs as usual up to A2 and again
  // from the cycle after E2.
  for (genvar s = 0; s < SIDES; s++) begin : g_side
    always @(posedge clk) begin
      if (!rst_n[s]) begin
        if (low_edges[s] < 3) low_edges[s] <= low_edges[s] + 1;
        release_edges[s] <= 0;
        been_active[s]   <= 1'b0;
      end else begin
        if (release_edges[s] < 3) release_edges[s] <= release_edges[s] + 1;
        if (release_edges[s] == 1) begin
          low_edges[s] <= 0;
          powered[s]   <= 1'b1;
          // set before the event, so that a process woken by it reads this edge's count in every
          // simulator, whichever order it runs in with the cycle counter's update
          e2_edge[s] = cycle;
          ->started[s];
        end
        if (link_up[s] === 1'b1) been_active[s] <= 1'b1;
      end
    end

    // Whether the adapter ran in the cycle that ends at this edge. At power-on its outputs are
    // judged only from the third edge with rst_n low.
    assign running[s] = low_edges[s] < (powered[s] ? 2 : 3);

    // link status changes for the log, and exits from ACTIVE other than by reset
    always @(posedge clk) begin
      logic [1:0] last;
      if ({link_up[s], link_down[s]} !== last && rst_n[s] === 1'b1) begin
        $display("cycle %0d: end %s st_link_up %b st_link_down %b", cycle, side_name(s),
                 link_up[s], link_down[s]);
        if (last[1] === 1'b1) active_exits[s]++;
      end
      last = {link_up[s], link_down[s]};
    end

    // status low in every cycle after A2 until E2, lanes all zero from A3
    always @(posedge clk) begin
      if (bn_tb_pkg::reset_checks && !running[s]) begin
        if (link_up[s] !== 1'b0 || link_down[s] !== 1'b0 || epoch_held[s] !== '0) begin
          fail($sformatf("end %s: status driven while the adapter is in reset", side_name(s)));
        end
        if (low_edges[s] >= 3 && tx_lane[s] !== '0) begin
          fail($sformatf("end %s: lanes driven while the adapter is in reset", side_name(s)));
        end
      end else if (bn_tb_pkg::reset_checks && powered[s]) begin
        if ($isunknown({tx_lane[s], link_up[s], link_down[s], epoch_held[s]})) begin
          fail($sformatf("end %s: unknown lanes or status", side_name(s)));
        end
      end
    end

    // the lanes come from a register, also while rst_n falls between edges
    always @(tx_lane[s]) begin
      if ($realtime > 0 && $realtime != rise_time) begin
        lane_changes_off_edge[s]++;
        fail($sformatf("end %s: tx_lane changed at %0.3f ns, between edges of clk",
                       side_name(s), $realtime));
      end
    end

    always @(posedge rst_n[s]) begin
      if ($realtime > 0 && low_edges[s] < 3) begin
        fail($sformatf("end %s: reset released after %0d edges, three are needed", side_name(s),
                       low_edges[s]));
      end
    end
  end

  `include "d2d_bench.svh"

  `include "d2d_smoke.svh"
  `include "d2d_replay.svh"
  `include "d2d_training.svh"
  `include "d2d_repair.svh"
  `include "d2d_review.svh"
  `include "d2d_registers.svh"
  `include "d2d_measure.svh"
  `include "d2d_gate.svh"
  `include "d2d_corners.svh"
  `include "d2d_train_corners.svh"
  `include "d2d_model_cases.svh"
  `include "d2d_limits.svh"

  task automatic summary();  /*verilator no_inline_task*/
    longint failed = checks_failed + bn_tb_pkg::errors;
    $display("%s: %0d cycles, A sent %0d received %0d, B sent %0d received %0d", test_name, cycle,
             streams[SIDE_A].pushed, streams[SIDE_B].delivered, streams[SIDE_B].pushed,
             streams[SIDE_A].delivered);
    $display("%0d passed, %0d failed", checks_passed, failed);
  endtask

  task automatic watchdog();  /*verilator no_inline_task*/
    checks_failed++;
    summary();
    $display("TEST %s FAILED", test_name);
    $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, cycle_budget);
  endtask

  task automatic finish_test();  /*verilator no_inline_task*/
    wait_cycles(20);
    for (int d = 0; d < SIDES; d++) begin
      check_value($sformatf("frames sent by %s against the specification", side_name(d)),
                  bond.bad_frames[d], 0);
      check_value($sformatf("training words sent by %s with a bad CRC", side_name(d)),
                  bond.bad_words[d], 0);
      check_value($sformatf("pattern cycles sent by %s against the PRBS", side_name(d)),
                  bond.bad_patterns[d], 0);
    end
    summary();
    if (checks_failed + bn_tb_pkg::errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED", test_name);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  initial begin
    longint budget;
    bn_d2d_geometry g;

    rst_n[SIDE_A] = 1'b1;
    rst_n[SIDE_B] = 1'b1;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    g = new(FLIT_W, SEQ_W, LANES, LANE_GROUPS, GROUP_SPARES, REPLAY_DEPTH, TXQ_DEPTH,
            PATTERN_CYCLES);
    new_model(g);
    bench_init();

    case (test_name)
      "random_err", "d2_long", "throughput_err": cycle_budget = 400000;
      "train_timeout", "train_map_crc", "train_spare_fail", "reset_a", "reset_b",
          "ready_lost_timer_zero":
      cycle_budget = 150000;
      default: cycle_budget = 100000;
    endcase
    if ($value$plusargs("CYCLES=%d", budget)) cycle_budget = budget;
    $display("test %s, seed %0d, LANES %0d in %0d groups with %0d spares, FLIT_W %0d", test_name,
             seed, LANES, LANE_GROUPS, GROUP_SPARES, FLIT_W);

    case (test_name)
      "smoke": test_smoke();
      "first_cycle": test_first_cycle();
      "random_err": test_random_err();
      "rx_bad_frame": test_rx_bad_frame();
      "rx_duplicate": test_rx_duplicate();
      "rx_ahead": test_rx_ahead();
      "rx_idle": test_rx_idle();
      "lost_nak": test_lost_nak();
      "nak_holdoff": test_nak_holdoff();
      "rewind_in_rewind": test_rewind_in_rewind();
      "rewind_limit": test_rewind_limit();
      "retrain_mid": test_retrain_mid();
      "train_timeout": test_train_timeout();
      "train_map_crc": test_train_map_crc();
      "train_spare_fail": test_train_spare_fail();
      "ready_lost": test_ready_lost();
      "ready_lost_timer_zero": test_ready_lost_timer_zero();
      "repair_bringup": test_repair_bringup();
      "repair_service": test_repair_service();
      "repair_counter": test_repair_counter();
      "lanes_walk": test_lanes_walk();
      "txq_bound": test_txq_bound();
      "lane_excess_exclude": test_lane_excess_exclude();
      "lane_excess_counter": test_lane_excess_counter();
      "d1_treq": test_d1_treq();
      "d2_long": test_d2_long();
      "reset_a": test_reset_one(SIDE_A);
      "reset_b": test_reset_one(SIDE_B);
      "epoch_held": test_epoch_held();
      "registers": test_registers();
      "reg_meet": test_reg_meet();
      "latency": test_latency();
      "throughput": test_throughput();
      "throughput_err": test_throughput_err();
      "recovery": test_recovery();
      "retrain_time": test_retrain_time();
      "gate_mix": test_gate_mix();
      "train_ack_timeout": test_train_ack_timeout();
      "treq_late": test_treq_late();
      "timer_nak": test_timer_nak();
      "timer_in_rewind": test_timer_in_rewind();
      "ack_nak": test_ack_nak();
      "window_wrap": test_window_wrap();
      "repair_group3": test_repair_group3();
      "apb_unaligned": test_apb_unaligned();
      "active_long": test_active_long();
      "fresh_mixed": test_fresh_mixed();
      "tack_in_req": test_tack_in_req();
      "treq_in_pattern": test_treq_in_pattern();
      "guard_frame": test_guard_frame();
      "timer_zero": test_timer_zero();
      "timer_zero_replay": test_timer_zero_replay();
      "timer_below_ack": test_timer_below_ack();
      "fail_cut": test_fail_cut();
      "attempts_written": test_attempts_written();
      "timeout_written": test_timeout_written();
      "reset_off_edge": test_reset_off_edge();
      default: fail($sformatf("no test named %s", test_name));
    endcase

    finish_test();
  end

endmodule
