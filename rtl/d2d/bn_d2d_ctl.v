module bn_d2d_ctl (
    clk,
    rst_n,
    run,
    ln_rx_raw,
    rx_bad,
    rx_good,
    rx_at_thr,
    tx_retrain_req,
    rg_retrain,
    rg_auto_repair,
    rg_lane_exclude,
    rg_train_timeout,
    rg_train_attempts,
    rg_backoff_cycles,
    rg_train_arm,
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
    lc_err_group,
    lc_ev_retrain,
    lc_ev_train_fail
);

  parameter FLIT_W = 128;
  parameter SEQ_W = 6;
  parameter LANES = 184;
  parameter LANE_GROUPS = 4;
  parameter GROUP_SPARES = 2;
  parameter PATTERN_CYCLES = 128;

  `include "bn_d2d_defs.vh"

  localparam TIMER_W = (TTO_W > BACKOFF_W) ? TTO_W : BACKOFF_W;
  localparam TREQ_CNT_W = 2;
  localparam [TIMER_W-1:0] TIMER_ONE = 1;
  localparam [TIMER_W-1:0] TIMER_GUARD_LAST = ACTIVE_GUARD - 1;
  localparam [TIMER_W-1:0] TIMER_MAX = {TIMER_W{1'b1}};
  localparam [TIMER_W:0] TTO_ZERO_LIMIT = 1 << TTO_W;
  localparam [TTO_W-1:0] TTO_ONE = 1;
  localparam [BACKOFF_W-1:0] BACKOFF_ONE = 1;
  localparam [ATTEMPTS_W-1:0] ATTEMPTS_ZERO = {ATTEMPTS_W{1'b0}};
  localparam [ARM_W-1:0] ARM_ZERO = {ARM_W{1'b0}};
  localparam [ARM_W-1:0] ARM_MAX = {ARM_W{1'b1}};
  localparam [2*LANES-1:0] BREAK_WIDE = {LANES{2'b10}};
  localparam [LANES-1:0] BREAK_PAT = BREAK_WIDE[LANES-1:0];
  localparam [TREQ_CNT_W-1:0] TREQ_NONE = 2'd0;
  localparam [TREQ_CNT_W-1:0] TREQ_ONE = 2'd1;
  localparam [TREQ_CNT_W-1:0] TREQ_TWO = 2'd2;

  input clk;
  input rst_n;
  input run;

  // raw lanes and receiver status
  input [LANES-1:0] ln_rx_raw;
  input rx_bad;
  input rx_good;
  input [LANES-1:0] rx_at_thr;

  // retrain requests and settings
  input tx_retrain_req;
  input rg_retrain;
  input rg_auto_repair;
  input [LANES-1:0] rg_lane_exclude;
  input [TTO_W-1:0] rg_train_timeout;
  input [ATTEMPTS_W-1:0] rg_train_attempts;
  input [BACKOFF_W-1:0] rg_backoff_cycles;
  input [ARM_W-1:0] rg_train_arm;

  // status
  output [LS_W-1:0] lc_state;
  output [TS_W-1:0] lc_step;
  output [ATTEMPTS_W-1:0] lc_attempts;
  output lc_been_active;

  // lanes, sender and receiver control
  output lc_tx_frame;
  output [LANES-1:0] lc_tx_pat;
  output lc_rx_en;
  output lc_active;
  output lc_enter_active;
  output lc_down;
  output lc_map_load;
  output [LANES-1:0] lc_rx_map;
  output [LANES-1:0] lc_tx_map;
  output [LANES-1:0] lc_repaired;
  output lc_link_up;
  output lc_link_down;

  // errors and events
  output [NUM_ERR-1:0] lc_err;
  output [LGROUP_W-1:0] lc_err_group;
  output lc_ev_retrain;
  output lc_ev_train_fail;

  // state
  reg [LS_W-1:0] lc_state_q;
  reg [TS_W-1:0] lc_step_q;
  reg [TIMER_W-1:0] lc_timer_q;
  reg lc_timeout_hit_q;
  reg lc_backoff_hit_q;
  reg [ATTEMPTS_W-1:0] lc_attempts_q;
  reg lc_been_active_q;
  reg lc_active_q;
  reg lc_enter_active_q;
  reg lc_tx_frame_q;
  reg lc_rx_en_q;
  reg lc_down_q;
  reg lc_link_up_q;
  reg lc_link_down_q;
  reg lc_commit_q;
  reg lc_break_q;

  // progress of the attempt
  reg [TREQ_CNT_W-1:0] lc_treq_sent_q;
  reg [TREQ_CNT_W-1:0] lc_treq_recv_q;
  reg [1:0] lc_fresh_q;
  reg lc_far_tack_q;
  reg lc_far_checked_q;
  reg lc_own_pattern_q;
  reg lc_map_ready_q;
  reg lc_map_sent_q;
  reg lc_far_map_q;
  reg lc_far_map_ok_q;
  reg lc_far_ready_q;

  // maps
  reg [LANES-1:0] lc_rx_map_q;
  reg [LANES-1:0] lc_tx_map_q;
  reg [LANES-1:0] lc_tx_new_q;
  reg [LANE_GROUPS-1:0] lc_group_full_q;
  reg [LANES-1:0] lc_repaired_q;
  reg [LANES-1:0] lc_latch_q;

  // ACTIVE watch
  reg [ARM_W-1:0] lc_arm_q;
  reg lc_armed_q;
  reg lc_rg_retrain_q;
  reg lc_tx_retrain_q;
  reg [LANES-1:0] lc_repair_cand_q;

  // errors and events
  reg [NUM_ERR-1:0] lc_err_q;
  reg [LGROUP_W-1:0] lc_err_group_q;
  reg lc_ev_retrain_q;
  reg lc_ev_train_fail_q;

  // next state
  reg [LS_W-1:0] lc_state_next;
  reg [TS_W-1:0] lc_step_next;
  reg [ATTEMPTS_W-1:0] lc_attempts_next;
  reg lc_restart;
  reg lc_attempt_fail;
  reg lc_retrain;
  reg lc_join;
  reg [NUM_ERR-1:0] lc_err_next;
  reg [LGROUP_W-1:0] lc_err_group_next;
  reg [LANES-1:0] lc_far_clip;
  reg [GROUP_LANES-1:0] lc_far_rest;
  reg [GROUP_LANES-1:0] lc_far_low;
  reg [ARM_W-1:0] lc_arm_next;
  integer group_idx;
  integer spare_idx;

  // sub-unit signals
  wire vt_valid;
  wire vt_bit;
  wire pr_word;
  wire pr_map_bad;
  wire [TW_TYPE_W-1:0] pr_type;
  wire [LANES-1:0] pr_payload;
  wire tw_enable;
  wire tw_req;
  reg [TW_TYPE_W-1:0] tw_req_type;
  reg [LANES-1:0] tw_req_payload;
  wire tw_bit;
  wire tw_busy;
  wire tw_last;
  wire tw_next_last;
  wire [TW_TYPE_W-1:0] tw_type;
  wire pg_start;
  wire pg_stop;
  wire pg_active;
  wire pg_last;
  wire [LANES-1:0] pg_window;
  wire pc_start;
  wire pc_stop;
  wire pc_last;
  wire [LANES-1:0] pc_fail;
  wire mp_start;
  wire mp_done;
  wire [LANES-1:0] mp_map;
  wire [LANES-1:0] mp_added_thr;
  wire mp_spare_fail;
  wire mp_excess;
  wire [LGROUP_W-1:0] mp_err_group;
  wire [LANE_GROUPS-1:0] mp_group_full;

  // decoded conditions
  wire lc_in_train;
  wire lc_in_active;
  wire lc_step_req;
  wire lc_step_ack;
  wire lc_step_prbs;
  wire lc_step_map;
  wire lc_step_ready;
  wire lc_treq_rx;
  wire lc_tack_rx;
  wire lc_map_rx;
  wire lc_ready_rx;
  wire lc_down_rx;
  wire lc_treq_done;
  wire lc_tack_done;
  wire lc_map_done;
  wire lc_treq_restart;
  wire lc_treq_recv_two;
  wire [1:0] lc_fresh_now;
  wire lc_far_reset;
  wire lc_fresh_match;
  wire lc_far_map_take;
  wire lc_map_crc_fail;
  wire lc_spare_fail;
  wire lc_commit;
  wire lc_progress;
  wire lc_timeout;
  wire lc_timer_reload;
  wire [TIMER_W:0] lc_timer_plus;
  wire [TIMER_W:0] lc_timeout_limit;
  wire lc_attempt_last;
  wire [ATTEMPTS_W-1:0] lc_attempts_inc;
  wire lc_repair_trigger;
  wire [LANES-1:0] lc_group_free;
  wire lc_next_train;
  wire [LANES-1:0] lc_group_full_lane;

  assign lc_state = lc_state_q;
  assign lc_step = lc_step_q;
  assign lc_attempts = lc_attempts_q;
  assign lc_been_active = lc_been_active_q;
  assign lc_tx_frame = lc_tx_frame_q;
  assign lc_rx_en = lc_rx_en_q;
  assign lc_active = lc_active_q;
  assign lc_enter_active = lc_enter_active_q;
  assign lc_down = lc_down_q;
  assign lc_map_load = lc_commit_q;
  assign lc_rx_map = lc_rx_map_q;
  assign lc_tx_map = lc_tx_map_q;
  assign lc_repaired = lc_repaired_q;
  assign lc_link_up = lc_link_up_q;
  assign lc_link_down = lc_link_down_q;
  assign lc_err = lc_err_q;
  assign lc_err_group = lc_err_group_q;
  assign lc_ev_retrain = lc_ev_retrain_q;
  assign lc_ev_train_fail = lc_ev_train_fail_q;

  // voted channel
  bn_d2d_vote #(
      .FLIT_W      (FLIT_W),
      .SEQ_W       (SEQ_W),
      .LANES       (LANES),
      .LANE_GROUPS (LANE_GROUPS),
      .GROUP_SPARES(GROUP_SPARES)
  ) u_vote (
      .clk      (clk),
      .rst_n    (rst_n),
      .ln_rx_raw(ln_rx_raw),
      .vt_valid (vt_valid),
      .vt_bit   (vt_bit)
  );

  bn_d2d_tword_rx #(
      .FLIT_W      (FLIT_W),
      .SEQ_W       (SEQ_W),
      .LANES       (LANES),
      .LANE_GROUPS (LANE_GROUPS),
      .GROUP_SPARES(GROUP_SPARES)
  ) u_tword_rx (
      .clk       (clk),
      .rst_n     (rst_n),
      .vt_valid  (vt_valid),
      .vt_bit    (vt_bit),
      .pr_word   (pr_word),
      .pr_map_bad(pr_map_bad),
      .pr_type   (pr_type),
      .pr_payload(pr_payload)
  );

  bn_d2d_tword_tx #(
      .FLIT_W      (FLIT_W),
      .SEQ_W       (SEQ_W),
      .LANES       (LANES),
      .LANE_GROUPS (LANE_GROUPS),
      .GROUP_SPARES(GROUP_SPARES)
  ) u_tword_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .tw_enable     (tw_enable),
      .tw_restart    (lc_restart & lc_in_train),
      .tw_req        (tw_req),
      .tw_req_type   (tw_req_type),
      .tw_req_payload(tw_req_payload),
      .tw_bit        (tw_bit),
      .tw_busy       (tw_busy),
      .tw_last       (tw_last),
      .tw_next_last  (tw_next_last),
      .tw_type       (tw_type)
  );

  bn_d2d_prbs #(
      .FLIT_W        (FLIT_W),
      .SEQ_W         (SEQ_W),
      .LANES         (LANES),
      .LANE_GROUPS   (LANE_GROUPS),
      .GROUP_SPARES  (GROUP_SPARES),
      .PATTERN_CYCLES(PATTERN_CYCLES)
  ) u_prbs (
      .clk      (clk),
      .rst_n    (rst_n),
      .pg_start (pg_start),
      .pg_stop  (pg_stop),
      .pg_active(pg_active),
      .pg_last  (pg_last),
      .pg_window(pg_window),
      .pc_start (pc_start),
      .pc_stop  (pc_stop),
      .ln_rx_raw(ln_rx_raw),
      .pc_last  (pc_last),
      .pc_fail  (pc_fail)
  );

  bn_d2d_map #(
      .FLIT_W      (FLIT_W),
      .SEQ_W       (SEQ_W),
      .LANES       (LANES),
      .LANE_GROUPS (LANE_GROUPS),
      .GROUP_SPARES(GROUP_SPARES)
  ) u_map (
      .clk          (clk),
      .rst_n        (rst_n),
      .mp_start     (mp_start),
      .mp_prbs_fail (pc_fail),
      .mp_exclude   (rg_lane_exclude | lc_repaired_q),
      .mp_thr       (rx_at_thr | lc_latch_q),
      .mp_done      (mp_done),
      .mp_map       (mp_map),
      .mp_added_thr (mp_added_thr),
      .mp_spare_fail(mp_spare_fail),
      .mp_excess    (mp_excess),
      .mp_err_group (mp_err_group),
      .mp_group_full(mp_group_full)
  );

  // state decode
  assign lc_in_train = (lc_state_q == LS_TRAIN);
  assign lc_in_active = (lc_state_q == LS_ACTIVE);
  assign lc_step_req = lc_in_train & (lc_step_q == TS_REQ);
  assign lc_step_ack = lc_in_train & (lc_step_q == TS_ACK);
  assign lc_step_prbs = lc_in_train & (lc_step_q == TS_PRBS);
  assign lc_step_map = lc_in_train & (lc_step_q == TS_MAP);
  assign lc_step_ready = lc_in_train & (lc_step_q == TS_READY);

  // received words
  assign lc_treq_rx = pr_word & (pr_type == TW_TREQ);
  assign lc_tack_rx = pr_word & (pr_type == TW_TACK);
  assign lc_map_rx = pr_word & (pr_type == TW_MAP);
  assign lc_ready_rx = pr_word & (pr_type == TW_READY);
  assign lc_down_rx = pr_word & (pr_type == TW_DOWN);

  // words sent
  assign lc_treq_done = tw_last & (tw_type == TW_TREQ);
  assign lc_tack_done = tw_last & (tw_type == TW_TACK);
  assign lc_map_done = tw_last & (tw_type == TW_MAP);

  // TREQs in ACK and PRBS are ignored: a far end that is late in REQ still sends them, and a
  // restart on them can chase the far end's own restart for ever. A far end that did start over
  // fails this end's pattern check, which then times out.
  assign lc_treq_restart = lc_treq_rx & (lc_step_map | lc_step_ready);

  // REQ ends at the end of a TREQ word, counting that word and a TREQ received in its last cycle
  assign lc_treq_recv_two = (lc_treq_recv_q == TREQ_TWO) |
      ((lc_treq_recv_q == TREQ_ONE) & lc_treq_rx);
  assign lc_fresh_now = lc_treq_rx ? {lc_fresh_q[0], pr_payload[TW_FRESH]} : lc_fresh_q;
  assign lc_far_reset = lc_been_active_q & (&lc_fresh_now);

  // REQ goes on only with two TREQs that agree with this end's own history. A pair that mixes a
  // TREQ sent before a far reset with one sent after it must not let a survivor train on.
  assign lc_fresh_match = (lc_fresh_now == {2{~lc_been_active_q}});

  // map exchange
  assign lc_far_map_take = (lc_step_prbs | lc_step_map) & lc_map_rx & ~lc_far_map_q;
  assign lc_map_crc_fail = (lc_step_prbs | lc_step_map) & pr_map_bad;
  assign lc_spare_fail = lc_step_map & mp_done & mp_spare_fail;

  // READY ends with its word. The decision is taken one bit early, so that the new maps are in
  // use for the last READY cycle and the lanes unit holds their selects for the first GUARD frame.
  assign lc_commit = lc_step_ready & tw_next_last & (tw_type == TW_READY) &
      (lc_far_ready_q | lc_ready_rx) & ~lc_down_rx & ~lc_treq_rx & ~lc_timeout_hit_q;

  assign lc_progress = (lc_step_req & lc_treq_done & (lc_treq_sent_q != TREQ_NONE) &
      lc_treq_recv_two & (lc_far_reset | lc_fresh_match)) |
      (lc_step_ack & lc_tack_done) | (lc_step_prbs & lc_own_pattern_q & lc_far_checked_q) |
      (lc_step_map & (lc_map_sent_q | lc_map_done) & lc_far_map_ok_q) |
      (lc_step_ready & lc_commit_q);
  assign lc_timeout = lc_in_train & lc_timeout_hit_q & ~lc_progress;

  // a limit of zero never enters FAILED, and the count then stops at its top
  assign lc_attempts_inc = (lc_attempts_q == {ATTEMPTS_W{1'b1}}) ? lc_attempts_q :
      lc_attempts_q + 1'b1;
  assign lc_attempt_last = (rg_train_attempts != ATTEMPTS_ZERO) &
      (lc_attempts_inc >= rg_train_attempts);

  // ACTIVE triggers
  assign lc_repair_trigger = rg_auto_repair & (|lc_repair_cand_q);

  genvar lane_gen;
  generate
    for (lane_gen = 0; lane_gen < LANES; lane_gen = lane_gen + 1) begin : g_group_free
      assign lc_group_full_lane[lane_gen] = lc_group_full_q[lane_gen/GROUP_LANES];
    end
  endgenerate
  assign lc_group_free = ~lc_group_full_lane;

  // the lowest GROUP_SPARES lanes of each group of the far map
  always @* begin
    lc_far_clip = {LANES{1'b0}};
    for (group_idx = 0; group_idx < LANE_GROUPS; group_idx = group_idx + 1) begin
      lc_far_rest = lc_tx_new_q[group_idx*GROUP_LANES+:GROUP_LANES];
      for (spare_idx = 0; spare_idx < GROUP_SPARES; spare_idx = spare_idx + 1) begin
        lc_far_low = lc_far_rest & (~lc_far_rest + 1'b1);
        lc_far_clip[group_idx*GROUP_LANES+:GROUP_LANES] =
            lc_far_clip[group_idx*GROUP_LANES+:GROUP_LANES] | lc_far_low;
        lc_far_rest = lc_far_rest & ~lc_far_low;
      end
    end
  end

  // link state and training step
  always @* begin
    lc_state_next = lc_state_q;
    lc_step_next = lc_step_q;
    lc_attempts_next = lc_attempts_q;
    lc_restart = 1'b0;
    lc_attempt_fail = 1'b0;
    lc_retrain = 1'b0;
    lc_join = 1'b0;
    lc_err_next = {NUM_ERR{1'b0}};
    lc_err_group_next = {LGROUP_W{1'b0}};

    case (lc_state_q)
      LS_RESET: begin
        if (run) begin
          lc_state_next = LS_TRAIN;
          lc_step_next  = TS_REQ;
        end
      end

      LS_TRAIN: begin
        if (lc_step_ready & lc_commit_q) begin
          lc_state_next = LS_ACTIVE;
          lc_step_next = TS_GUARD;
          lc_attempts_next = ATTEMPTS_ZERO;
        end else if (lc_down_rx | lc_map_crc_fail | lc_spare_fail | lc_timeout) begin
          lc_attempt_fail = 1'b1;
          lc_attempts_next = lc_attempts_inc;
          lc_err_next[ERR_FAR_DOWN] = lc_down_rx;
          lc_err_next[ERR_MAP_CRC] = lc_map_crc_fail;
          lc_err_next[ERR_SPARE_FAIL] = lc_spare_fail;
          lc_err_next[ERR_TRAIN_TIMEOUT] = lc_timeout;
          if (lc_spare_fail) lc_err_group_next = mp_err_group;
          if (lc_attempt_last) begin
            lc_state_next = LS_FAILED;
            lc_err_next[ERR_LINK_FAILED] = 1'b1;
          end else begin
            lc_step_next = TS_REQ;
            lc_restart   = 1'b1;
          end
        end else if (lc_treq_restart) begin
          lc_step_next = TS_REQ;
          lc_restart = 1'b1;
          lc_join = 1'b1;
        end else begin
          if (lc_step_map & mp_done & mp_excess) begin
            lc_err_next[ERR_LANE_EXCESS] = 1'b1;
            lc_err_group_next = mp_err_group;
          end
          if (lc_progress) begin
            case (lc_step_q)
              TS_REQ: begin
                if (lc_far_reset) begin
                  lc_state_next = LS_DOWN;
                  lc_err_next[ERR_FAR_RESET] = 1'b1;
                end else begin
                  lc_step_next = TS_ACK;
                end
              end
              TS_ACK:  lc_step_next = TS_PRBS;
              TS_PRBS: lc_step_next = TS_MAP;
              default: lc_step_next = TS_READY;
            endcase
          end
        end
      end

      LS_ACTIVE: begin
        if (lc_rg_retrain_q | lc_tx_retrain_q | lc_repair_trigger | (lc_armed_q & lc_treq_rx)) begin
          lc_state_next = LS_TRAIN;
          lc_step_next = TS_REQ;
          lc_restart = 1'b1;
          lc_retrain = 1'b1;
          lc_join = lc_armed_q & lc_treq_rx;
          lc_err_next[ERR_REWIND_LIMIT] = lc_tx_retrain_q;
        end
      end

      // a far TREQ ends the back-off, so two ends never take turns backing off
      LS_FAILED: begin
        if (lc_backoff_hit_q | lc_treq_rx) begin
          lc_state_next = LS_TRAIN;
          lc_step_next = TS_REQ;
          lc_attempts_next = ATTEMPTS_ZERO;
          lc_restart = 1'b1;
          lc_join = lc_treq_rx;
        end
      end

      // DOWN is left only by reset
      default: begin
        lc_state_next = lc_state_q;
      end
    endcase

    if ((lc_state_next != LS_TRAIN) & (lc_state_next != LS_ACTIVE)) begin
      lc_step_next = TS_REQ;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_state_q <= LS_RESET;
      lc_step_q <= TS_REQ;
      lc_timer_q <= TIMER_ONE;
      lc_attempts_q <= ATTEMPTS_ZERO;
      lc_been_active_q <= 1'b0;
      lc_active_q <= 1'b0;
      lc_enter_active_q <= 1'b0;
      lc_tx_frame_q <= 1'b0;
      lc_rx_en_q <= 1'b0;
      lc_down_q <= 1'b0;
      lc_link_up_q <= 1'b0;
      lc_link_down_q <= 1'b0;
      lc_commit_q <= 1'b0;
      lc_break_q <= 1'b0;
    end else begin
      lc_state_q <= lc_state_next;
      lc_step_q <= lc_step_next;
      lc_attempts_q <= lc_attempts_next;

      // cycles in the step, from one
      if (lc_timer_reload) begin
        lc_timer_q <= TIMER_ONE;
      end else if (lc_timer_q != TIMER_MAX) begin
        lc_timer_q <= lc_timer_plus[TIMER_W-1:0];
      end

      // A good frame, rather than the entry into ACTIVE, shows that the far end reached ACTIVE too.
      // An end whose far end lost the last READY and trained again therefore stays fresh.
      if (rx_good) begin
        lc_been_active_q <= 1'b1;
      end

      // lc_enter_active marks the last guard cycle, and lc_active follows it
      lc_enter_active_q <= lc_in_active & (lc_state_next == LS_ACTIVE) & ~lc_active_q &
          ~lc_enter_active_q & (lc_timer_q == TIMER_GUARD_LAST);
      lc_active_q <= (lc_active_q | lc_enter_active_q) & (lc_state_next == LS_ACTIVE);
      lc_tx_frame_q <= (lc_state_next == LS_ACTIVE);
      lc_rx_en_q <= (lc_state_next == LS_ACTIVE);
      lc_down_q <= (lc_state_next == LS_DOWN);
      lc_link_up_q <= (lc_state_next == LS_ACTIVE);
      lc_link_down_q <= (lc_state_next == LS_DOWN);
      lc_commit_q <= lc_commit;
      lc_break_q <= (lc_restart & lc_in_train) | lc_attempt_fail;
    end
  end

  // Limits compared one cycle ahead against the timer's next value, which keeps the register
  // inputs off the next-state logic. A write to a limit is seen one cycle later.
  assign lc_timer_reload = (lc_state_next != lc_state_q) | (lc_step_next != lc_step_q) | lc_restart;
  assign lc_timer_plus = {1'b0, lc_timer_q} + 1'b1;

  // A step limit of 0 stands for 2**TTO_W cycles, so that a word lost in a step that waits for the
  // far end always ends the attempt. The timer saturates at TIMER_MAX, and lc_timer_plus then
  // still reaches that limit.
  assign lc_timeout_limit = (rg_train_timeout == {TTO_W{1'b0}}) ? TTO_ZERO_LIMIT :
      {{(TIMER_W + 1 - TTO_W) {1'b0}}, rg_train_timeout};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_timeout_hit_q <= 1'b0;
      lc_backoff_hit_q <= 1'b0;
    end else if (lc_timer_reload) begin
      lc_timeout_hit_q <= (rg_train_timeout == TTO_ONE);
      lc_backoff_hit_q <= (rg_backoff_cycles <= BACKOFF_ONE);
    end else begin
      lc_timeout_hit_q <= (lc_timer_plus >= lc_timeout_limit);
      lc_backoff_hit_q <=
          (lc_timer_plus >= {{(TIMER_W + 1 - BACKOFF_W) {1'b0}}, rg_backoff_cycles});
    end
  end

  // TREQ exchange
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_treq_sent_q <= TREQ_NONE;
      lc_treq_recv_q <= TREQ_NONE;
      lc_fresh_q <= 2'b00;
    end else if (lc_restart) begin
      lc_treq_sent_q <= TREQ_NONE;
      lc_treq_recv_q <= lc_join ? TREQ_ONE : TREQ_NONE;
      lc_fresh_q <= {1'b0, lc_join & pr_payload[TW_FRESH]};
    end else if (lc_step_req) begin
      if (lc_treq_done && lc_treq_sent_q != TREQ_TWO) begin
        lc_treq_sent_q <= lc_treq_sent_q + 1'b1;
      end
      if (lc_treq_rx) begin
        if (lc_treq_recv_q != TREQ_TWO) begin
          lc_treq_recv_q <= lc_treq_recv_q + 1'b1;
        end
        lc_fresh_q <= lc_fresh_now;
      end
    end
  end

  // pattern, map and READY progress of the attempt
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_far_tack_q <= 1'b0;
      lc_far_checked_q <= 1'b0;
      lc_own_pattern_q <= 1'b0;
      lc_map_ready_q <= 1'b0;
      lc_map_sent_q <= 1'b0;
      lc_far_map_q <= 1'b0;
      lc_far_map_ok_q <= 1'b0;
      lc_far_ready_q <= 1'b0;
    end else if (lc_restart) begin
      lc_far_tack_q <= 1'b0;
      lc_far_checked_q <= 1'b0;
      lc_own_pattern_q <= 1'b0;
      lc_map_ready_q <= 1'b0;
      lc_map_sent_q <= 1'b0;
      lc_far_map_q <= 1'b0;
      lc_far_map_ok_q <= 1'b0;
      lc_far_ready_q <= 1'b0;
    end else begin
      if (pc_start) lc_far_tack_q <= 1'b1;
      if (lc_in_train & lc_far_tack_q & pc_last) lc_far_checked_q <= 1'b1;
      if (lc_step_prbs & pg_last) lc_own_pattern_q <= 1'b1;
      if (lc_step_map & mp_done & ~mp_spare_fail) lc_map_ready_q <= 1'b1;
      if (lc_step_map & lc_map_done) lc_map_sent_q <= 1'b1;
      if (lc_far_map_take) lc_far_map_q <= 1'b1;
      lc_far_map_ok_q <= lc_far_map_ok_q | lc_far_map_q;
      if ((lc_step_map | lc_step_ready) & lc_ready_rx) lc_far_ready_q <= 1'b1;
    end
  end

  // maps: the ones in use change with lc_map_load, in the last READY cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_rx_map_q <= {LANES{1'b0}};
      lc_tx_map_q <= {LANES{1'b0}};
      lc_tx_new_q <= {LANES{1'b0}};
      lc_group_full_q <= {LANE_GROUPS{1'b0}};
      lc_repaired_q <= {LANES{1'b0}};
      lc_latch_q <= {LANES{1'b0}};
    end else begin
      if (lc_far_map_take) begin
        lc_tx_new_q <= pr_payload;
      end
      if (lc_commit) begin
        lc_rx_map_q <= mp_map;
        lc_tx_map_q <= lc_far_clip;
        lc_group_full_q <= mp_group_full;
      end
      if (lc_step_map & mp_done & ~mp_spare_fail) begin
        lc_repaired_q <= lc_repaired_q | mp_added_thr;
      end
      if (lc_step_map & mp_done & ~mp_spare_fail) begin
        lc_latch_q <= {LANES{1'b0}};
      end else if (lc_in_active & lc_repair_trigger) begin
        lc_latch_q <= lc_latch_q | lc_repair_cand_q;
      end
    end
  end

  // ACTIVE watch: bad frames in a row after the guard, and lanes at the repair threshold with a
  // free spare
  always @* begin
    if (~lc_active_q | rx_good) begin
      lc_arm_next = ARM_ZERO;
    end else if (rx_bad & (lc_arm_q != ARM_MAX)) begin
      lc_arm_next = lc_arm_q + 1'b1;
    end else begin
      lc_arm_next = lc_arm_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_arm_q <= ARM_ZERO;
      lc_armed_q <= 1'b0;
      lc_rg_retrain_q <= 1'b0;
      lc_tx_retrain_q <= 1'b0;
      lc_repair_cand_q <= {LANES{1'b0}};
    end else begin
      // retrain requests are registered before they reach the state logic
      lc_rg_retrain_q <= rg_retrain & lc_in_active & (lc_state_next == LS_ACTIVE);
      lc_tx_retrain_q <= tx_retrain_req & lc_in_active & (lc_state_next == LS_ACTIVE);

      lc_arm_q <= lc_arm_next;
      lc_armed_q <= (lc_state_next == LS_ACTIVE) & (lc_arm_next >= rg_train_arm);

      // from the first GUARD cycle, when the new map is in use
      lc_repair_cand_q <= (lc_in_active & (lc_state_next == LS_ACTIVE)) ?
          (rx_at_thr & ~lc_rx_map_q & lc_group_free) : {LANES{1'b0}};
    end
  end

  // errors and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lc_err_q <= {NUM_ERR{1'b0}};
      lc_err_group_q <= {LGROUP_W{1'b0}};
      lc_ev_retrain_q <= 1'b0;
      lc_ev_train_fail_q <= 1'b0;
    end else begin
      lc_err_q <= lc_err_next;
      lc_err_group_q <= lc_err_group_next;
      lc_ev_retrain_q <= lc_retrain;
      lc_ev_train_fail_q <= lc_attempt_fail;
    end
  end

  // training words, chosen from the next step so that a word follows the last one at once
  assign lc_next_train = (lc_state_next == LS_TRAIN);
  assign tw_enable = lc_next_train | (lc_state_next == LS_DOWN);
  assign tw_req = (lc_state_next == LS_DOWN) |
      (lc_next_train & ((lc_step_next == TS_REQ) | (lc_step_next == TS_ACK) |
      (lc_step_next == TS_READY) | ((lc_step_next == TS_MAP) & lc_map_ready_q & ~lc_map_sent_q &
      ~(tw_busy & (tw_type == TW_MAP)))));

  always @* begin
    tw_req_payload = {LANES{1'b0}};
    if (lc_state_next == LS_DOWN) begin
      tw_req_type = TW_DOWN;
    end else begin
      case (lc_step_next)
        TS_ACK:   tw_req_type = TW_TACK;
        TS_MAP: begin
          tw_req_type = TW_MAP;
          tw_req_payload = mp_map;
        end
        TS_READY: tw_req_type = TW_READY;
        default: begin
          tw_req_type = TW_TREQ;
          tw_req_payload[TW_FRESH] = ~lc_been_active_q;
        end
      endcase
    end
  end

  // The pattern units start and stop from registered state to keep the next-state logic off
  // their wide registers. The lanes take the window only in the PRBS step, and a checker run left
  // over from an earlier attempt is ignored because lc_far_tack_q was cleared.
  assign pg_start = lc_step_ack & lc_tack_done;
  assign pg_stop = ~lc_step_prbs;
  assign pc_start = (lc_step_ack | lc_step_prbs) & lc_tack_rx & ~lc_far_tack_q;
  assign pc_stop = ~lc_in_train | ~lc_far_tack_q;
  assign mp_start = lc_step_prbs & lc_own_pattern_q & lc_far_checked_q;

  // A restarted or failed attempt cuts the word in flight. One cycle of alternate lanes then gives
  // the far vote no bit, which resets the far parser, so that it does not read the TREQs or the
  // zeros of FAILED that follow as the rest of the cut word.
  assign lc_tx_pat = lc_break_q ? BREAK_PAT : (pg_active & lc_step_prbs) ? pg_window :
      {LANES{tw_bit}};

endmodule
