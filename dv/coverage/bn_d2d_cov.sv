module bn_d2d_cov #(
    parameter int SEQ_W = 6,
    parameter int LANES = 184,
    parameter int LANE_GROUPS = 4,
    parameter int GROUP_SPARES = 2,
    parameter int REPLAY_DEPTH = 32,
    parameter int TXQ_DEPTH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    // ports
    input logic fi_valid,
    input logic psel,
    input logic penable,
    input logic [7:0] ci_credit,

    // receiver in the check cycle
    input logic rx_take,
    input logic rx_crc_ok,
    input logic rx_sequenced,
    input logic rx_in_order,
    input logic rx_ahead,
    input logic [SEQ_W-1:0] rx_expect,

    // repair counters
    input logic rx_clear,
    input logic [LANES*8-1:0] rx_repair_cnt,
    input logic [LANES-1:0] rx_at_thr,
    input logic [7:0] rg_repair_threshold,

    // sender in F0
    input logic tx_on,
    input logic rx_nak,
    input logic tx_ack_hit,
    input logic [$clog2(REPLAY_DEPTH):0] tx_window,
    input logic [$clog2(REPLAY_DEPTH):0] tx_window_f0,
    input logic [7:0] tx_holdoff,
    input logic tx_nak_trigger,
    input logic tx_timeout,
    input logic tx_rewind_start,
    input logic tx_rewinding,
    input logic tx_new,
    input logic [SEQ_W-1:0] tx_send_ptr,
    input logic [$clog2(REPLAY_DEPTH):0] tx_ev_drop,

    // TX queue
    input logic tq_flit_valid,
    input logic tq_cr_valid,
    input logic tq_bypass,
    input logic [$clog2(TXQ_DEPTH):0] tq_count,
    input logic [8*($clog2(TXQ_DEPTH)+1)-1:0] tq_pend_cnt,
    input logic [7:0] tq_cr_gnt,
    input logic tx_cr_take,
    input logic [7:0] tq_drop_credit,

    // link controller
    input logic [2:0] lc_state,
    input logic [2:0] lc_step,
    input logic [7:0] lc_err,
    input logic lc_ev_train_fail,
    input logic lc_treq_rx,
    input logic lc_far_tack,
    input logic lc_join,
    input logic lc_armed,
    input logic lc_rg_retrain,
    input logic lc_repair_trigger,
    input logic lc_tx_frame,
    input logic lc_active,
    input logic lc_enter_active,
    input logic lc_down,
    input logic [LANES-1:0] lc_rx_map,
    input logic [LANES-1:0] lc_tx_map,
    input logic [LANES-1:0] lc_repaired,
    input logic [LANES-1:0] rg_lane_exclude,

    // map computation
    input logic mp_start,
    input logic [LANES-1:0] mp_left,
    input logic [LANES-1:0] mp_thr,

    // lane selects
    input logic [LANES*(GROUP_SPARES+1)-1:0] ln_tx_pick,
    input logic [LANE_GROUPS*(LANES/LANE_GROUPS-GROUP_SPARES)*2-1:0] ln_rx_sel
);

  localparam int GROUP_LANES = LANES / LANE_GROUPS;
  localparam int GROUP_LOGICAL = GROUP_LANES - GROUP_SPARES;
  localparam int PICK_W = GROUP_SPARES + 1;
  localparam int TQ_CNT_W = $clog2(TXQ_DEPTH) + 1;
  localparam logic [SEQ_W-1:0] SEQ_LAST = '1;

  // a bn_router input port holds six VCs of 4 flits and two of 6
  localparam int CREDIT_BOUND = 36;

  localparam logic [2:0] LS_RESET = 3'd0;
  localparam logic [2:0] LS_TRAIN = 3'd1;
  localparam logic [2:0] LS_ACTIVE = 3'd2;
  localparam logic [2:0] LS_FAILED = 3'd3;
  localparam logic [2:0] LS_DOWN = 3'd4;
  localparam logic [2:0] TS_REQ = 3'd0;
  localparam logic [2:0] TS_ACK = 3'd1;
  localparam logic [2:0] TS_PRBS = 3'd2;
  localparam logic [2:0] TS_MAP = 3'd3;
  localparam logic [2:0] TS_READY = 3'd4;
  localparam logic [2:0] TS_GUARD = 3'd5;
  localparam int ERR_LANE_EXCESS = 1;
  localparam int ERR_FAR_RESET = 2;
  localparam int ERR_TRAIN_TIMEOUT = 3;
  localparam int ERR_MAP_CRC = 4;
  localparam int ERR_SPARE_FAIL = 5;
  localparam int ERR_FAR_DOWN = 6;
  localparam int ERR_REWIND_LIMIT = 7;

  // receiver table
  logic rx_good;
  logic rx_bad;
  logic rx_deliver;
  logic rx_duplicate;
  logic rx_ahead_frame;
  logic rx_idle;

  assign rx_good = rx_take && rx_crc_ok;
  assign rx_bad = rx_take && !rx_crc_ok;
  assign rx_deliver = rx_good && rx_sequenced && rx_in_order;
  assign rx_duplicate = rx_good && rx_sequenced && !rx_in_order && !rx_ahead;
  assign rx_ahead_frame = rx_good && rx_sequenced && rx_ahead;
  assign rx_idle = rx_good && !rx_sequenced;

  // training
  logic in_train;
  logic in_active;
  logic active_join;

  assign in_train = lc_state == LS_TRAIN;
  assign in_active = lc_state == LS_ACTIVE;
  assign active_join = in_active && lc_armed && lc_treq_rx;

  // join from ACTIVE, DOWN entry and vector edges
  logic joined_q;
  logic down_q;
  logic [LANES-1:0] at_thr_q;
  logic [LANES-1:0] repaired_q;
  logic [LANES-1:0] exclude_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      joined_q   <= 1'b0;
      down_q     <= 1'b0;
      at_thr_q   <= '0;
      repaired_q <= '0;
      exclude_q  <= '0;
    end else begin
      if (active_join) joined_q <= 1'b1;
      else if (in_active) joined_q <= 1'b0;
      down_q     <= lc_down;
      at_thr_q   <= rx_at_thr;
      repaired_q <= lc_repaired;
      if (mp_start) exclude_q <= rg_lane_exclude;
    end
  end

  // credits and repair counters
  logic credit_own_cycle;
  logic window_clears_count;

  always_comb begin
    credit_own_cycle = 1'b0;
    for (int vc = 0; vc < 8; vc++) begin
      if (tq_cr_gnt[vc] && run && ci_credit[vc] && tq_pend_cnt[vc*TQ_CNT_W+:TQ_CNT_W] == '0) begin
        credit_own_cycle = 1'b1;
      end
    end

    window_clears_count = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (rx_repair_cnt[lane*8+:8] != '0 && rx_repair_cnt[lane*8+:8] < rg_repair_threshold) begin
        window_clears_count = 1'b1;
      end
    end
  end

  // failed lanes and select positions per group
  int rx_map_count[LANE_GROUPS];
  int tx_map_count[LANE_GROUPS];
  logic [2:0] tx_shift_used[LANE_GROUPS];
  logic [2:0] rx_shift_used[LANE_GROUPS];

  always_comb begin
    for (int group = 0; group < LANE_GROUPS; group++) begin
      rx_map_count[group]  = $countones(lc_rx_map[group*GROUP_LANES+:GROUP_LANES]);
      tx_map_count[group]  = $countones(lc_tx_map[group*GROUP_LANES+:GROUP_LANES]);
      tx_shift_used[group] = '0;
      rx_shift_used[group] = '0;
      for (int lane = 0; lane < GROUP_LANES; lane++) begin
        for (int shift = 0; shift < PICK_W; shift++) begin
          if (ln_tx_pick[(group*GROUP_LANES+lane)*PICK_W+shift]) tx_shift_used[group][shift] = 1'b1;
        end
      end
      for (int lane = 0; lane < GROUP_LOGICAL; lane++) begin
        rx_shift_used[group][ln_rx_sel[(group*GROUP_LOGICAL+lane)*2+:2]] = 1'b1;
      end
    end
  end

  logic maps_up;
  logic tx_frames;

  assign maps_up   = lc_state == LS_ACTIVE;
  assign tx_frames = lc_tx_frame && lc_active;

  // Idle and bad frames are counted only after the guard, which produces both at every entry.
  c_rx_deliver :
  cover property (@(posedge clk) disable iff (!rst_n) rx_deliver);
  c_rx_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) rx_duplicate);
  c_rx_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) rx_ahead_frame);
  c_rx_idle :
  cover property (@(posedge clk) disable iff (!rst_n) rx_idle && lc_active);
  c_rx_bad :
  cover property (@(posedge clk) disable iff (!rst_n) rx_bad && lc_active);

  // link states
  c_state_reset :
  cover property (@(posedge clk) disable iff (!rst_n) lc_state == LS_RESET && run);
  c_state_train :
  cover property (@(posedge clk) disable iff (!rst_n) lc_state == LS_TRAIN);
  c_state_active :
  cover property (@(posedge clk) disable iff (!rst_n) lc_state == LS_ACTIVE);
  c_state_failed :
  cover property (@(posedge clk) disable iff (!rst_n) lc_state == LS_FAILED);
  c_state_down :
  cover property (@(posedge clk) disable iff (!rst_n) lc_state == LS_DOWN);

  // transitions
  c_reset_to_train :
  cover property (@(posedge clk) disable iff (!rst_n) lc_state == LS_RESET ##1 in_train);
  c_train_to_active :
  cover property (@(posedge clk) disable iff (!rst_n) in_train ##1 in_active);
  c_train_to_failed :
  cover property (@(posedge clk) disable iff (!rst_n) in_train ##1 lc_state == LS_FAILED);
  c_train_to_down :
  cover property (@(posedge clk) disable iff (!rst_n) in_train ##1 lc_state == LS_DOWN);
  c_active_to_train :
  cover property (@(posedge clk) disable iff (!rst_n) in_active ##1 in_train);
  c_failed_to_train :
  cover property (@(posedge clk) disable iff (!rst_n)
      lc_state == LS_FAILED && !lc_treq_rx ##1 in_train);
  c_failed_join_treq :
  cover property (@(posedge clk) disable iff (!rst_n) lc_state == LS_FAILED && lc_treq_rx);
  c_train_retry :
  cover property (@(posedge clk) disable iff (!rst_n) lc_ev_train_fail && in_train);
  c_restart_treq_late :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_train && lc_join && (lc_step == TS_MAP || lc_step == TS_READY));
  c_treq_before_tack :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_train && lc_treq_rx && !lc_far_tack && (lc_step == TS_ACK || lc_step == TS_PRBS));
  c_treq_after_tack :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_train && lc_treq_rx && lc_far_tack && (lc_step == TS_ACK || lc_step == TS_PRBS));

  // each step ends with the next one
  c_step_req :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_train && lc_step == TS_REQ ##1 in_train && lc_step == TS_ACK);
  c_step_ack :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_train && lc_step == TS_ACK ##1 in_train && lc_step == TS_PRBS);
  c_step_prbs :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_train && lc_step == TS_PRBS ##1 in_train && lc_step == TS_MAP);
  c_step_map :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_train && lc_step == TS_MAP ##1 in_train && lc_step == TS_READY);
  c_step_ready :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_train && lc_step == TS_READY ##1 in_active && lc_step == TS_GUARD);
  c_step_guard :
  cover property (@(posedge clk) disable iff (!rst_n) in_active && lc_enter_active);

  // failed attempts, logged with the transition that they cause
  c_timeout_req :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_train && lc_step == TS_REQ ##1 lc_err[ERR_TRAIN_TIMEOUT]);
  c_timeout_ack :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_train && lc_step == TS_ACK ##1 lc_err[ERR_TRAIN_TIMEOUT]);
  c_timeout_prbs :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_train && lc_step == TS_PRBS ##1 lc_err[ERR_TRAIN_TIMEOUT]);
  c_timeout_map :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_train && lc_step == TS_MAP ##1 lc_err[ERR_TRAIN_TIMEOUT]);
  c_timeout_ready :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_train && lc_step == TS_READY ##1 lc_err[ERR_TRAIN_TIMEOUT]);
  c_fail_map_crc :
  cover property (@(posedge clk) disable iff (!rst_n) lc_err[ERR_MAP_CRC]);
  c_fail_spare :
  cover property (@(posedge clk) disable iff (!rst_n) lc_err[ERR_SPARE_FAIL]);
  c_fail_far_down :
  cover property (@(posedge clk) disable iff (!rst_n) lc_err[ERR_FAR_DOWN]);

  // retrain triggers
  c_retrain_register :
  cover property (@(posedge clk) disable iff (!rst_n) in_active && lc_rg_retrain);
  c_rewind_limit :
  cover property (@(posedge clk) disable iff (!rst_n) lc_err[ERR_REWIND_LIMIT]);
  c_auto_repair_retrain :
  cover property (@(posedge clk) disable iff (!rst_n) in_active && lc_repair_trigger);
  c_armed :
  cover property (@(posedge clk) disable iff (!rst_n) lc_active && !lc_armed ##1 lc_armed);
  c_active_join_treq :
  cover property (@(posedge clk) disable iff (!rst_n) active_join);

  // replay
  c_nak_in_holdoff :
  cover property (@(posedge clk) disable iff (!rst_n)
      tx_on && rx_nak && tx_holdoff != '0 && tx_window_f0 != '0);
  c_timer_rewind :
  cover property (@(posedge clk) disable iff (!rst_n)
      tx_rewind_start && tx_timeout && !tx_nak_trigger);
  c_timer_meets_nak :
  cover property (@(posedge clk) disable iff (!rst_n)
      tx_rewind_start && tx_timeout && tx_nak_trigger);
  c_rewind_in_rewind_nak :
  cover property (@(posedge clk) disable iff (!rst_n)
      tx_rewind_start && tx_rewinding && tx_nak_trigger);
  c_rewind_in_rewind_timer :
  cover property (@(posedge clk) disable iff (!rst_n)
      tx_rewind_start && tx_rewinding && tx_timeout);
  c_nak_with_ack :
  cover property (@(posedge clk) disable iff (!rst_n)
      tx_nak_trigger && tx_ack_hit && tx_rewind_start);
  c_nak_ack_empties :
  cover property (@(posedge clk) disable iff (!rst_n)
      tx_nak_trigger && tx_ack_hit && tx_window_f0 == '0);

  // window and sequence numbers
  c_window_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      tx_on && !tx_rewinding && int'(tx_window) == REPLAY_DEPTH && (tq_flit_valid || tq_cr_valid));
  c_tx_seq_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      tx_new && tx_send_ptr == SEQ_LAST && tx_window != '0);
  c_rx_seq_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) rx_deliver && rx_expect == SEQ_LAST);

  // TX queue
  c_txq_credit_bound :
  cover property (@(posedge clk) disable iff (!rst_n) int'(tq_count) == CREDIT_BOUND);
  c_txq_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) tq_bypass);
  c_credit_own_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) tx_cr_take && credit_own_cycle);

  // repair
  c_repair_window_clear :
  cover property (@(posedge clk) disable iff (!rst_n) rx_clear && window_clears_count);
  c_repair_threshold :
  cover property (@(posedge clk) disable iff (!rst_n) (rx_at_thr & ~at_thr_q) != '0);
  c_repaired_lane :
  cover property (@(posedge clk) disable iff (!rst_n) (lc_repaired & ~repaired_q) != '0);
  c_lane_excess_exclude :
  cover property (@(posedge clk) disable iff (!rst_n)
      lc_err[ERR_LANE_EXCESS] && (mp_left & exclude_q) != '0);
  c_lane_excess_counter :
  cover property (@(posedge clk) disable iff (!rst_n)
      lc_err[ERR_LANE_EXCESS] && (mp_left & mp_thr) != '0);

  // far reset and DOWN
  c_down_far_reset :
  cover property (@(posedge clk) disable iff (!rst_n) lc_err[ERR_FAR_RESET] && joined_q);
  c_down_drop_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      lc_down && !down_q && (tx_ev_drop != '0 || tq_count != '0));
  c_down_drop_arrival :
  cover property (@(posedge clk) disable iff (!rst_n) lc_down && run && fi_valid);
  c_down_credit :
  cover property (@(posedge clk) disable iff (!rst_n) tq_drop_credit != '0);

  // first cycle after the reset release
  c_first_cycle_flit :
  cover property (@(posedge clk) disable iff (!rst_n) lc_state == LS_RESET && run && fi_valid);
  c_first_cycle_apb :
  cover property (@(posedge clk) disable iff (!rst_n)
      lc_state == LS_RESET && run && psel && !penable);

  // Lane points are written out for the default four groups. Points on one line of a generate loop
  // merge into one count, which would hide a group that misses them.
  if (LANE_GROUPS > 0) begin : g_group0
    c_group0_rx_map_none :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && rx_map_count[0] == 0);
    c_group0_rx_map_one :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && rx_map_count[0] == 1);
    c_group0_rx_map_two :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && rx_map_count[0] == 2);
    c_group0_tx_map_none :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && tx_map_count[0] == 0);
    c_group0_tx_map_one :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && tx_map_count[0] == 1);
    c_group0_tx_map_two :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && tx_map_count[0] == 2);
    c_group0_tx_shift0 :
    cover property (@(posedge clk) disable iff (!rst_n) tx_frames && tx_shift_used[0][0]);
    c_group0_tx_shift1 :
    cover property (@(posedge clk) disable iff (!rst_n) tx_frames && tx_shift_used[0][1]);
    c_group0_tx_shift2 :
    cover property (@(posedge clk) disable iff (!rst_n) tx_frames && tx_shift_used[0][2]);
    c_group0_rx_shift0 :
    cover property (@(posedge clk) disable iff (!rst_n) rx_good && rx_shift_used[0][0]);
    c_group0_rx_shift1 :
    cover property (@(posedge clk) disable iff (!rst_n) rx_good && rx_shift_used[0][1]);
    c_group0_rx_shift2 :
    cover property (@(posedge clk) disable iff (!rst_n) rx_good && rx_shift_used[0][2]);
  end

  if (LANE_GROUPS > 1) begin : g_group1
    c_group1_rx_map_none :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && rx_map_count[1] == 0);
    c_group1_rx_map_one :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && rx_map_count[1] == 1);
    c_group1_rx_map_two :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && rx_map_count[1] == 2);
    c_group1_tx_map_none :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && tx_map_count[1] == 0);
    c_group1_tx_map_one :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && tx_map_count[1] == 1);
    c_group1_tx_map_two :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && tx_map_count[1] == 2);
    c_group1_tx_shift0 :
    cover property (@(posedge clk) disable iff (!rst_n) tx_frames && tx_shift_used[1][0]);
    c_group1_tx_shift1 :
    cover property (@(posedge clk) disable iff (!rst_n) tx_frames && tx_shift_used[1][1]);
    c_group1_tx_shift2 :
    cover property (@(posedge clk) disable iff (!rst_n) tx_frames && tx_shift_used[1][2]);
    c_group1_rx_shift0 :
    cover property (@(posedge clk) disable iff (!rst_n) rx_good && rx_shift_used[1][0]);
    c_group1_rx_shift1 :
    cover property (@(posedge clk) disable iff (!rst_n) rx_good && rx_shift_used[1][1]);
    c_group1_rx_shift2 :
    cover property (@(posedge clk) disable iff (!rst_n) rx_good && rx_shift_used[1][2]);
  end

  if (LANE_GROUPS > 2) begin : g_group2
    c_group2_rx_map_none :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && rx_map_count[2] == 0);
    c_group2_rx_map_one :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && rx_map_count[2] == 1);
    c_group2_rx_map_two :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && rx_map_count[2] == 2);
    c_group2_tx_map_none :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && tx_map_count[2] == 0);
    c_group2_tx_map_one :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && tx_map_count[2] == 1);
    c_group2_tx_map_two :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && tx_map_count[2] == 2);
    c_group2_tx_shift0 :
    cover property (@(posedge clk) disable iff (!rst_n) tx_frames && tx_shift_used[2][0]);
    c_group2_tx_shift1 :
    cover property (@(posedge clk) disable iff (!rst_n) tx_frames && tx_shift_used[2][1]);
    c_group2_tx_shift2 :
    cover property (@(posedge clk) disable iff (!rst_n) tx_frames && tx_shift_used[2][2]);
    c_group2_rx_shift0 :
    cover property (@(posedge clk) disable iff (!rst_n) rx_good && rx_shift_used[2][0]);
    c_group2_rx_shift1 :
    cover property (@(posedge clk) disable iff (!rst_n) rx_good && rx_shift_used[2][1]);
    c_group2_rx_shift2 :
    cover property (@(posedge clk) disable iff (!rst_n) rx_good && rx_shift_used[2][2]);
  end

  if (LANE_GROUPS > 3) begin : g_group3
    c_group3_rx_map_none :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && rx_map_count[3] == 0);
    c_group3_rx_map_one :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && rx_map_count[3] == 1);
    c_group3_rx_map_two :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && rx_map_count[3] == 2);
    c_group3_tx_map_none :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && tx_map_count[3] == 0);
    c_group3_tx_map_one :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && tx_map_count[3] == 1);
    c_group3_tx_map_two :
    cover property (@(posedge clk) disable iff (!rst_n) maps_up && tx_map_count[3] == 2);
    c_group3_tx_shift0 :
    cover property (@(posedge clk) disable iff (!rst_n) tx_frames && tx_shift_used[3][0]);
    c_group3_tx_shift1 :
    cover property (@(posedge clk) disable iff (!rst_n) tx_frames && tx_shift_used[3][1]);
    c_group3_tx_shift2 :
    cover property (@(posedge clk) disable iff (!rst_n) tx_frames && tx_shift_used[3][2]);
    c_group3_rx_shift0 :
    cover property (@(posedge clk) disable iff (!rst_n) rx_good && rx_shift_used[3][0]);
    c_group3_rx_shift1 :
    cover property (@(posedge clk) disable iff (!rst_n) rx_good && rx_shift_used[3][1]);
    c_group3_rx_shift2 :
    cover property (@(posedge clk) disable iff (!rst_n) rx_good && rx_shift_used[3][2]);
  end

endmodule

bind bn_d2d bn_d2d_cov #(
    .SEQ_W       (SEQ_W),
    .LANES       (LANES),
    .LANE_GROUPS (LANE_GROUPS),
    .GROUP_SPARES(GROUP_SPARES),
    .REPLAY_DEPTH(REPLAY_DEPTH),
    .TXQ_DEPTH   (TXQ_DEPTH)
) u_bn_d2d_cov (
    .clk                (clk),
    .rst_n              (rs_rst_n),
    .run                (rs_run),
    .fi_valid           (fi_valid),
    .psel               (psel),
    .penable            (penable),
    .ci_credit          (ci_credit),
    .rx_take            (u_rx.rx_take_c3),
    .rx_crc_ok          (u_rx.rx_crc_ok_c3),
    .rx_sequenced       (u_rx.rx_sequenced_c3),
    .rx_in_order        (u_rx.rx_in_order_c3),
    .rx_ahead           (u_rx.rx_ahead_c3),
    .rx_expect          (u_rx.rx_expect_q),
    .rx_clear           (u_rx.rx_clear_c5),
    .rx_repair_cnt      (rx_repair_cnt),
    .rx_at_thr          (rx_at_thr),
    .rg_repair_threshold(rg_repair_threshold),
    .tx_on              (u_tx.tx_on),
    .rx_nak             (rx_nak),
    .tx_ack_hit         (u_tx.tx_ack_hit),
    .tx_window          (tx_window),
    .tx_window_f0       (u_tx.tx_window_f0),
    .tx_holdoff         (u_tx.tx_holdoff_q),
    .tx_nak_trigger     (u_tx.tx_nak_trigger),
    .tx_timeout         (u_tx.tx_timeout),
    .tx_rewind_start    (u_tx.tx_rewind_start),
    .tx_rewinding       (tx_rewinding),
    .tx_new             (u_tx.tx_new),
    .tx_send_ptr        (u_tx.tx_send_ptr_q),
    .tx_ev_drop         (tx_ev_drop),
    .tq_flit_valid      (tq_flit_valid),
    .tq_cr_valid        (tq_cr_valid),
    .tq_bypass          (u_txq.tq_bypass),
    .tq_count           (tq_count),
    .tq_pend_cnt        (u_txq.tq_pend_cnt_q),
    .tq_cr_gnt          (u_txq.tq_cr_gnt),
    .tx_cr_take         (tx_cr_take),
    .tq_drop_credit     (tq_drop_credit),
    .lc_state           (lc_state),
    .lc_step            (lc_step),
    .lc_err             (lc_err),
    .lc_ev_train_fail   (lc_ev_train_fail),
    .lc_treq_rx         (u_ctl.lc_treq_rx),
    .lc_far_tack        (u_ctl.lc_far_tack_q),
    .lc_join            (u_ctl.lc_join),
    .lc_armed           (u_ctl.lc_armed_q),
    .lc_rg_retrain      (u_ctl.lc_rg_retrain_q),
    .lc_repair_trigger  (u_ctl.lc_repair_trigger),
    .lc_tx_frame        (lc_tx_frame),
    .lc_active          (lc_active),
    .lc_enter_active    (lc_enter_active),
    .lc_down            (lc_down),
    .lc_rx_map          (lc_rx_map),
    .lc_tx_map          (lc_tx_map),
    .lc_repaired        (lc_repaired),
    .rg_lane_exclude    (rg_lane_exclude),
    .mp_start           (u_ctl.mp_start),
    .mp_left            (u_ctl.u_map.mp_cand_q),
    .mp_thr             (u_ctl.u_map.mp_thr_q),
    .ln_tx_pick         (u_lanes.ln_tx_pick_all),
    .ln_rx_sel          (ln_rx_sel)
);
