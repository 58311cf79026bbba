module bn_d2d_ctl_chk (
    clk,
    rst_n,
    ln_rx_raw,
    rx_good,
    treq_rx,
    vt_valid,
    vt_bit,
    rg_train_timeout,
    rg_train_attempts,
    rg_backoff_cycles,
    lc_state,
    lc_step,
    lc_attempts,
    lc_been_active,
    lc_tx_frame,
    lc_tx_pat,
    lc_rx_en,
    lc_active,
    lc_enter_active,
    lc_down,
    lc_map_load,
    lc_rx_map,
    lc_tx_map,
    lc_repaired,
    lc_link_up,
    lc_link_down,
    lc_err,
    lc_ev_retrain,
    lc_ev_train_fail,
    lc_break
);

  parameter int FLIT_W = 128;
  parameter int SEQ_W = 6;
  parameter int LANES = 184;
  parameter int LANE_GROUPS = 4;
  parameter int GROUP_SPARES = 2;

  // the shared definitions are wider than this checker needs
  /* verilator lint_off UNUSEDPARAM */
  `include "bn_d2d_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [LANES-1:0] ln_rx_raw;
  input logic rx_good;
  input logic treq_rx;
  input logic vt_valid;
  input logic vt_bit;
  input logic [TTO_W-1:0] rg_train_timeout;
  input logic [ATTEMPTS_W-1:0] rg_train_attempts;
  input logic [BACKOFF_W-1:0] rg_backoff_cycles;
  input logic [LS_W-1:0] lc_state;
  input logic [TS_W-1:0] lc_step;
  input logic [ATTEMPTS_W-1:0] lc_attempts;
  input logic lc_been_active;
  input logic lc_tx_frame;
  input logic [LANES-1:0] lc_tx_pat;
  input logic lc_rx_en;
  input logic lc_active;
  input logic lc_enter_active;
  input logic lc_down;
  input logic lc_map_load;
  input logic [LANES-1:0] lc_rx_map;
  input logic [LANES-1:0] lc_tx_map;
  input logic [LANES-1:0] lc_repaired;
  input logic lc_link_up;
  input logic lc_link_down;
  input logic [NUM_ERR-1:0] lc_err;
  input logic lc_ev_retrain;
  input logic lc_ev_train_fail;
  input logic lc_break;

  localparam int ONE_LIMIT = LANES - VOTE_DISSENT;

  logic reset_seen;

  bn_d2d_chk_start u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(reset_seen)
  );

  logic [1:0] started_q;
  logic [LANES-1:0] raw_d1_q;
  logic [LANES-1:0] raw_d2_q;
  logic [LS_W-1:0] state_q;
  logic [TS_W-1:0] step_q;
  logic active_q;
  logic enter_active_q;
  logic map_load_q;
  logic been_active_q;
  logic good_q;
  logic treq_q;
  logic [ATTEMPTS_W-1:0] attempts_q;
  logic [ATTEMPTS_W-1:0] limit_q;
  logic [LANES-1:0] rx_map_q;
  logic [LANES-1:0] tx_map_q;
  logic [LANES-1:0] repaired_q;
  int step_count_q;
  logic [TTO_W-1:0] timeout_q;
  logic [BACKOFF_W-1:0] backoff_q;
  int active_count_q;

  logic seen;
  logic new_step;
  logic state_changed;
  int step_cycles;
  int timeout_cycles;
  int active_cycles;
  int raw_ones;
  logic pat_uniform;
  logic maps_in_bounds;

  assign seen = started_q != 2'd0;
  assign state_changed = seen && lc_state != state_q;
  assign new_step = state_changed || (seen && lc_step != step_q) || lc_ev_train_fail;
  assign step_cycles = new_step ? 1 : step_count_q + 1;
  assign timeout_cycles = (timeout_q == '0) ? (1 << TTO_W) : int'(timeout_q);
  assign active_cycles = (lc_state != LS_ACTIVE) ? 0 : (state_changed ? 1 : active_count_q + 1);
  assign raw_ones = $countones(raw_d2_q);
  assign pat_uniform = (lc_tx_pat == '0) || (lc_tx_pat == '1);

  always_comb begin
    maps_in_bounds = 1'b1;
    for (int group = 0; group < LANE_GROUPS; group++) begin
      if ($countones(lc_rx_map[group*GROUP_LANES+:GROUP_LANES]) > GROUP_SPARES) begin
        maps_in_bounds = 1'b0;
      end
      if ($countones(lc_tx_map[group*GROUP_LANES+:GROUP_LANES]) > GROUP_SPARES) begin
        maps_in_bounds = 1'b0;
      end
    end
  end

  // previous values and cycle counts, kept in registers of their own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 2'd0;
      raw_d1_q <= '0;
      raw_d2_q <= '0;
      state_q <= LS_RESET;
      step_q <= TS_REQ;
      active_q <= 1'b0;
      enter_active_q <= 1'b0;
      map_load_q <= 1'b0;
      been_active_q <= 1'b0;
      good_q <= 1'b0;
      treq_q <= 1'b0;
      attempts_q <= '0;
      limit_q <= '0;
      rx_map_q <= '0;
      tx_map_q <= '0;
      repaired_q <= '0;
      step_count_q <= 0;
      timeout_q <= '0;
      backoff_q <= '0;
      active_count_q <= 0;
    end else begin
      if (started_q != 2'd3) started_q <= started_q + 2'd1;
      raw_d1_q <= ln_rx_raw;
      raw_d2_q <= raw_d1_q;
      state_q <= lc_state;
      step_q <= lc_step;
      active_q <= lc_active;
      enter_active_q <= lc_enter_active;
      map_load_q <= lc_map_load;
      been_active_q <= lc_been_active;
      good_q <= rx_good;
      treq_q <= treq_rx;
      attempts_q <= lc_attempts;
      limit_q <= rg_train_attempts;
      rx_map_q <= lc_rx_map;
      tx_map_q <= lc_tx_map;
      repaired_q <= lc_repaired;
      step_count_q <= step_cycles;
      timeout_q <= rg_train_timeout;
      backoff_q <= rg_backoff_cycles;
      active_count_q <= active_cycles;
    end
  end

  // encodings
  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_state inside {LS_RESET, LS_TRAIN,
                                                                          LS_ACTIVE, LS_FAILED,
                                                                          LS_DOWN})
  else $error("bn_d2d_ctl_chk: unknown link state %0d", lc_state);

  a_step_in_train :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_state == LS_TRAIN |-> lc_step inside {
      TS_REQ, TS_ACK, TS_PRBS, TS_MAP, TS_READY})
  else $error("bn_d2d_ctl_chk: step %0d in TRAIN", lc_step);

  a_step_in_active :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lc_state == LS_ACTIVE |-> lc_step == TS_GUARD)
  else $error("bn_d2d_ctl_chk: step %0d in ACTIVE", lc_step);

  a_step_elsewhere :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lc_state inside {LS_RESET, LS_FAILED, LS_DOWN} |-> lc_step == TS_REQ)
  else $error("bn_d2d_ctl_chk: step %0d in state %0d", lc_step, lc_state);

  // state transitions
  a_state_from_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) state_changed && state_q == LS_RESET |->
      lc_state == LS_TRAIN)
  else $error("bn_d2d_ctl_chk: RESET left for state %0d", lc_state);

  a_state_from_train :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) state_changed && state_q == LS_TRAIN |->
      (lc_state == LS_ACTIVE && step_q == TS_READY) || (lc_state == LS_DOWN && step_q == TS_REQ) ||
      lc_state == LS_FAILED)
  else $error("bn_d2d_ctl_chk: TRAIN step %0d left for state %0d", step_q, lc_state);

  a_state_from_active :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) state_changed && state_q == LS_ACTIVE |->
      lc_state == LS_TRAIN)
  else $error("bn_d2d_ctl_chk: ACTIVE left for state %0d", lc_state);

  a_state_from_failed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) state_changed && state_q == LS_FAILED |->
      lc_state == LS_TRAIN)
  else $error("bn_d2d_ctl_chk: FAILED left for state %0d", lc_state);

  a_down_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seen && state_q == LS_DOWN |->
      lc_state == LS_DOWN)
  else $error("bn_d2d_ctl_chk: DOWN left without a reset");

  a_train_enters_at_req :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) state_changed && lc_state == LS_TRAIN |->
      lc_step == TS_REQ)
  else $error("bn_d2d_ctl_chk: TRAIN entered at step %0d", lc_step);

  a_step_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seen && state_q == LS_TRAIN && lc_state == LS_TRAIN && lc_step != step_q |->
      lc_step == TS_REQ || lc_step == step_q + 3'd1)
  else $error("bn_d2d_ctl_chk: step %0d followed by step %0d", step_q, lc_step);

  // guard and active
  a_active_after_guard :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_active |-> lc_state == LS_ACTIVE &&
      active_cycles > ACTIVE_GUARD)
  else $error("bn_d2d_ctl_chk: lc_active after %0d ACTIVE cycles", active_cycles);

  a_guard_ends :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lc_state == LS_ACTIVE && active_cycles > ACTIVE_GUARD |-> lc_active)
  else $error("bn_d2d_ctl_chk: guard longer than %0d cycles", ACTIVE_GUARD);

  a_enter_active_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lc_enter_active == (lc_state == LS_ACTIVE && active_cycles == ACTIVE_GUARD))
  else $error("bn_d2d_ctl_chk: lc_enter_active outside the last guard cycle");

  a_active_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_active && !active_q |-> enter_active_q)
  else $error("bn_d2d_ctl_chk: lc_active rose without lc_enter_active");

  a_frame_path :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lc_tx_frame == (lc_state == LS_ACTIVE) && lc_rx_en == (lc_state == LS_ACTIVE))
  else $error("bn_d2d_ctl_chk: frame path or receiver enable outside ACTIVE");

  a_link_status :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lc_link_up == (lc_state == LS_ACTIVE) && lc_link_down == (lc_state == LS_DOWN))
  else $error("bn_d2d_ctl_chk: link status disagrees with state %0d", lc_state);

  a_down_only_in_down :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_down == (lc_state == LS_DOWN))
  else $error("bn_d2d_ctl_chk: lc_down %0d in state %0d", lc_down, lc_state);

  // maps
  // the maps load in the last READY cycle, so that the lanes use them from the first GUARD cycle
  a_map_load_at_guard :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seen |-> map_load_q == (state_changed && lc_state == LS_ACTIVE))
  else $error("bn_d2d_ctl_chk: lc_map_load not followed by the GUARD entry");

  a_map_load_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_map_load |->
      lc_state == LS_TRAIN && lc_step == TS_READY)
  else $error("bn_d2d_ctl_chk: lc_map_load outside step READY");

  a_map_spares :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_map_load |-> maps_in_bounds)
  else $error("bn_d2d_ctl_chk: a map in use holds more than %0d lanes of a group", GROUP_SPARES);

  a_maps_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seen && !lc_map_load |->
      lc_rx_map == rx_map_q && lc_tx_map == tx_map_q)
  else $error("bn_d2d_ctl_chk: a map in use changed without lc_map_load");

  a_repaired_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (repaired_q & ~lc_repaired) == '0)
  else $error("bn_d2d_ctl_chk: a REPAIRED lane was cleared");

  // voted channel, two stages after the raw lanes
  a_vote_dissent :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) started_q == 2'd3 |->
      vt_valid == (raw_ones >= ONE_LIMIT || raw_ones <= VOTE_DISSENT) &&
      (!vt_valid || vt_bit == (raw_ones >= ONE_LIMIT)))
  else
    $error(
        "bn_d2d_ctl_chk: vote valid %0d bit %0d with %0d of %0d lanes at one",
        vt_valid,
        vt_bit,
        raw_ones,
        LANES
    );

  // lane pattern
  a_pattern_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lc_state inside {LS_RESET, LS_FAILED} && !lc_break |-> lc_tx_pat == '0)
  else $error("bn_d2d_ctl_chk: lanes not idle in state %0d", lc_state);

  a_pattern_voted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lc_state == LS_DOWN || (lc_state == LS_TRAIN && lc_step != TS_PRBS && !lc_break) |->
      pat_uniform)
  else $error("bn_d2d_ctl_chk: lanes differ outside the pattern step");

  a_break_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_break |->
      ((lc_state == LS_TRAIN && lc_step == TS_REQ) || (state_changed && lc_state == LS_FAILED)) &&
      ($countones(
      lc_tx_pat
  ) == LANES / 2))
  else $error("bn_d2d_ctl_chk: break cycle outside a restart at REQ or the entry into FAILED");

  a_break_on_fail :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_ev_train_fail |-> lc_break)
  else $error("bn_d2d_ctl_chk: failed attempt without a break cycle");

  // step timer (a limit of 0 standing for 2**TTO_W cycles) and back-off, against the limits of the
  // previous cycle
  a_step_timeout :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seen && lc_state == LS_TRAIN && step_cycles >= timeout_cycles |=> new_step)
  else $error("bn_d2d_ctl_chk: step %0d held past %0d cycles", step_q, timeout_cycles);

  a_backoff_end :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      seen && lc_state == LS_FAILED && step_cycles >= int'(backoff_q) |=> lc_state != LS_FAILED)
  else $error("bn_d2d_ctl_chk: FAILED held past %0d cycles", backoff_q);

  a_backoff_length :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) state_changed && state_q == LS_FAILED |->
      step_count_q >= int'(backoff_q) || treq_q)
  else $error("bn_d2d_ctl_chk: FAILED left after %0d cycles without a far TREQ", step_count_q);

  // Attempts, where a limit of 0 never enters FAILED. The limit is the one in force in the cycle
  // of the failed attempt, so a limit written below the count acts at the next failed attempt.
  a_attempts_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_attempts > attempts_q |->
      lc_ev_train_fail && (limit_q == 0 || lc_attempts < limit_q || lc_state == LS_FAILED))
  else
    $error("bn_d2d_ctl_chk: attempts %0d with a limit of %0d outside FAILED", lc_attempts, limit_q);

  a_failed_when_due :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lc_ev_train_fail && limit_q != 0 && lc_attempts >= limit_q |-> lc_state == LS_FAILED)
  else
    $error(
        "bn_d2d_ctl_chk: attempt %0d failed at a limit of %0d outside FAILED", lc_attempts, limit_q
    );

  a_attempts_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_state == LS_ACTIVE |-> lc_attempts == 0)
  else $error("bn_d2d_ctl_chk: attempts %0d in ACTIVE", lc_attempts);

  a_failed_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) state_changed && lc_state == LS_FAILED |->
      lc_ev_train_fail && limit_q != 0 && lc_attempts >= limit_q && lc_err[ERR_LINK_FAILED])
  else $error("bn_d2d_ctl_chk: FAILED entered after %0d attempts, limit %0d", lc_attempts, limit_q);

  // FRESH history and events
  a_been_active :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_been_active != been_active_q |->
      lc_been_active && good_q)
  else $error("bn_d2d_ctl_chk: been_active changed without a good frame");

  a_retrain_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lc_ev_retrain == (state_changed && state_q == LS_ACTIVE))
  else $error("bn_d2d_ctl_chk: lc_ev_retrain disagrees with the ACTIVE exits");

  a_far_reset_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lc_err[ERR_FAR_RESET] == (state_changed && lc_state == LS_DOWN))
  else $error("bn_d2d_ctl_chk: FAR_RESET disagrees with the DOWN entry");

  a_link_failed_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lc_err[ERR_LINK_FAILED] == (state_changed && lc_state == LS_FAILED))
  else $error("bn_d2d_ctl_chk: LINK_FAILED disagrees with the FAILED entry");

  a_fail_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_ev_train_fail |->
      lc_err[ERR_TRAIN_TIMEOUT] || lc_err[ERR_MAP_CRC] || lc_err[ERR_SPARE_FAIL] ||
      lc_err[ERR_FAR_DOWN])
  else $error("bn_d2d_ctl_chk: failed attempt without a cause");

endmodule

bind bn_d2d_ctl bn_d2d_ctl_chk #(
    .FLIT_W      (FLIT_W),
    .SEQ_W       (SEQ_W),
    .LANES       (LANES),
    .LANE_GROUPS (LANE_GROUPS),
    .GROUP_SPARES(GROUP_SPARES)
) u_bn_d2d_ctl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ln_rx_raw(ln_rx_raw),
    .rx_good(rx_good),
    .treq_rx(lc_treq_rx),
    .vt_valid(vt_valid),
    .vt_bit(vt_bit),
    .rg_train_timeout(rg_train_timeout),
    .rg_train_attempts(rg_train_attempts),
    .rg_backoff_cycles(rg_backoff_cycles),
    .lc_state(lc_state),
    .lc_step(lc_step),
    .lc_attempts(lc_attempts),
    .lc_been_active(lc_been_active),
    .lc_tx_frame(lc_tx_frame),
    .lc_tx_pat(lc_tx_pat),
    .lc_rx_en(lc_rx_en),
    .lc_active(lc_active),
    .lc_enter_active(lc_enter_active),
    .lc_down(lc_down),
    .lc_map_load(lc_map_load),
    .lc_rx_map(lc_rx_map),
    .lc_tx_map(lc_tx_map),
    .lc_repaired(lc_repaired),
    .lc_link_up(lc_link_up),
    .lc_link_down(lc_link_down),
    .lc_err(lc_err),
    .lc_ev_retrain(lc_ev_retrain),
    .lc_ev_train_fail(lc_ev_train_fail),
    .lc_break(lc_break_q)
);
